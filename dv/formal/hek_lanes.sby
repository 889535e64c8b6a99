[tasks]
banks
tails0_5
tails6_11
tails12_17
tails18_23

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
banks: read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails0_5: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=0 -D HEK_FORMAL_TAIL_LAST=5 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails6_11: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=6 -D HEK_FORMAL_TAIL_LAST=11 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails12_17: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=12 -D HEK_FORMAL_TAIL_LAST=17 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails18_23: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=18 -D HEK_FORMAL_TAIL_LAST=23 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
prep -flatten -top hek_lanes
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
