# Sign-off figures after the final extraction, read by the layout check

set ::signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc signoff_puts {line} {
  puts $::signoff_file $line
}

proc worst_slack {corner delay} {
  set worst none
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq "none"} {
    return none
  }
  return [format %.3f $worst]
}

signoff_puts "== clocks"
foreach clock [all_clocks] {
  signoff_puts "[get_name $clock] period [format %.3f [get_property $clock period]]"
}

# Worst slack per corner
signoff_puts "== corners"
foreach corner [sta::corners] {
  set name [$corner name]
  signoff_puts "$name setup [worst_slack $name max] hold [worst_slack $name min]"
}

# Port budgets as timed: the arrival at a data input, the required time at an
# output, each for the early and the late check
proc port_time {from_or_to port delay column} {
  set paths [find_timing_paths $from_or_to $port -path_delay $delay]
  if {[llength $paths] == 0} {
    return none
  }
  set points [get_property [lindex $paths 0] points]
  if {$from_or_to eq "-from"} {
    set point [lindex $points 0]
  } else {
    set point [lindex $points end]
  }
  return [format %.3f [get_property $point $column]]
}

# An input that nothing reads has no path to time
proc port_unread {name} {
  set net [[[ord::get_db_block] findBTerm $name] getNet]
  return [expr {[llength [$net getITerms]] == 0}]
}

signoff_puts "== ports"
set clock_ports [get_ports -quiet [get_property [lindex [all_clocks] 0] sources]]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact [get_full_name $clock_ports] $name] >= 0} {
    continue
  }
  if {[port_unread $name]} {
    signoff_puts "input $name unread"
    continue
  }
  signoff_puts "input $name min [port_time -from $port min arrival] max [port_time -from $port max arrival]"
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  signoff_puts "output $name min [port_time -to $port min required] max [port_time -to $port max required]"
}

# Input to output paths through logic alone
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact [get_full_name $clock_ports] [get_full_name $port]] < 0} {
    lappend data_inputs $port
  }
}

proc port_path_worst {corner delay inputs} {
  set worst none
  foreach path [find_timing_paths -from $inputs -to [all_outputs] -corner $corner \
                  -path_delay $delay -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [get_property $path startpoint]] \
                   [get_full_name [get_property $path endpoint]]]
    }
  }
  if {$worst eq "none"} {
    return none
  }
  lassign $worst slack from to
  return "[format %.3f $slack] from $from to $to"
}

proc bus_name {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

signoff_puts "== port paths"
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {setup max hold min} {
    signoff_puts "$name $check [port_path_worst $name $delay $data_inputs]"
  }
}

# Outputs that each input bus reaches
set reached [dict create]
foreach port $data_inputs {
  set input [bus_name [get_full_name $port]]
  foreach path [find_timing_paths -from $port -to [all_outputs] -path_delay max \
                  -group_path_count 10000 -endpoint_path_count 1] {
    set output [bus_name [get_full_name [get_property $path endpoint]]]
    if {![dict exists $reached $input] || [lsearch -exact [dict get $reached $input] $output] < 0} {
      dict lappend reached $input $output
    }
  }
}
foreach input [dict keys $reached] {
  signoff_puts "from $input to [join [dict get $reached $input] { }]"
}

# Signal nets with more than one pin and no wire
signoff_puts "== wiring"
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    signoff_puts "unrouted [$net getName]"
  }
}
signoff_puts "signal nets $signal_nets unrouted $unrouted"
# Hold buffers of timing repair, which names them hold<N>. Each one is counted
# under the register group that takes most of the flops in its fan-out, found
# by following the nets through logic up to flops, clock gates and ports.
proc fanout_groups {start} {
  set groups {}
  set pending [list $start]
  set seen [dict create [$start getName] 1]
  while {[llength $pending] > 0 && [dict size $seen] < 256} {
    set pending [lassign $pending inst]
    foreach iterm [$inst getITerms] {
      if {[$iterm getSigType] ne "SIGNAL" || [$iterm getIoType] ne "OUTPUT"} {
        continue
      }
      set net [$iterm getNet]
      if {$net eq "NULL"} {
        continue
      }
      foreach sink [$net getITerms] {
        set load [$sink getInst]
        if {[$sink getIoType] ne "INPUT" || [dict exists $seen [$load getName]]} {
          continue
        }
        dict set seen [$load getName] 1
        if {[[$load getMaster] isSequential]} {
          lappend groups [register_group [$load getName]]
        } else {
          lappend pending $load
        }
      }
      foreach port [$net getBTerms] {
        lappend groups "top port"
      }
    }
  }
  return $groups
}

# Unit and register of a flop, without bit indices and cell suffix
proc register_group {name} {
  regsub -all {\\?\[[0-9]+\\?\]} $name {} name
  regsub {\$.*$} $name {} name
  if {![string match */* $name]} {
    return "top $name"
  }
  regexp {^([^/]+)/(?:.*/)?([^/]+)$} $name -> unit register
  return "$unit $register"
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set hold_count 0
set hold_area 0.0
set group_count [dict create]
foreach inst [$block getInsts] {
  if {![regexp {(^|/)hold[0-9]+$} [$inst getName]]} {
    continue
  }
  set master [$inst getMaster]
  incr hold_count
  set hold_area [expr {$hold_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set tally [dict create]
  foreach group [fanout_groups $inst] {
    dict incr tally $group
  }
  set best "none reached"
  set most 0
  foreach group [lsort [dict keys $tally]] {
    if {[dict get $tally $group] > $most} {
      set best $group
      set most [dict get $tally $group]
    }
  }
  dict incr group_count $best
}
signoff_puts "== hold buffers"
signoff_puts "count $hold_count area [format %.1f $hold_area]"
foreach {group count} [lsort -stride 2 -index 1 -integer -decreasing $group_count] {
  signoff_puts "group $group buffers $count"
}

signoff_puts "== end"
close $::signoff_file
