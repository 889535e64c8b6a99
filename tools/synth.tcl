# gatesyn script: synthesis of one top for IHP SG13G2 at the slow corner
# words: top output_dir liberty tech_lef sdc clock_gate kept_modules include_dir sources..

lassign $argv top out_dir liberty tech_lef sdc clock_gate kept include_dir
set sources [lrange $argv 8 end]

read_liberty $liberty
read_lef -tech $tech_lef
read_rtl -top $top -include $include_dir {*}$sources
set_design_rules -same_polarity
set_reset_inputs rst_ni
if {[llength $kept] > 0} {
  set_keep_hierarchy {*}$kept
}
# Up to 32 bits behind one gate. The lane banks still get eight flops a gate, taken in
# the order in which the RTL stores them, against about six under cost and drive alone.
set_clock_gating -cells $clock_gate -max_bits 32
read_sdc $sdc
# Aim at 85% of the period, so that paths also meet the clock with ideal clocks and
# wires priced by fan-out, not only by the layout estimate.
set_layout_estimate -figures {aim 0.85}

synthesize -stages $out_dir/stages
write_hints $out_dir/hints

puts "== results"
report_results
puts "== cell usage"
report_cell_usage
puts "== worst setup slack"
report_worst_slack -max
puts "== end"

write_netlist $out_dir/$top.v
