[tasks]
banks
tails0_5
tails6_11
tails12_17
tails18_23
level1
level2
level3
level4
accs

[options]
mode prove
banks: depth 2
tails0_5: depth 2
tails6_11: depth 2
tails12_17: depth 2
tails18_23: depth 2
level1: depth 1
level2: depth 1
level3: depth 1
level4: depth 1
accs: depth 2

[engines]
smtbmc bitwuzla

[script]
banks: read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails0_5: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=0 -D HEK_FORMAL_TAIL_LAST=5 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails6_11: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=6 -D HEK_FORMAL_TAIL_LAST=11 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails12_17: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=12 -D HEK_FORMAL_TAIL_LAST=17 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails18_23: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -D HEK_FORMAL_TAIL_FIRST=18 -D HEK_FORMAL_TAIL_LAST=23 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
level1: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_SUMS -D HEK_FORMAL_LEVEL1 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
level2: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_SUMS -D HEK_FORMAL_LEVEL2 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
level3: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_SUMS -D HEK_FORMAL_LEVEL3 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
level4: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_SUMS -D HEK_FORMAL_LEVEL4 -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
accs: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_SUMS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
prep -flatten -top hek_lanes
level2: cutpoint w:level1 w:u_lanes_props.pair_sum
level3: cutpoint w:level2 w:u_lanes_props.quad_sum
level4: cutpoint w:level3 w:u_lanes_props.octet_sum
accs: cutpoint w:tree_sum w:u_lanes_props.expected_tree
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
