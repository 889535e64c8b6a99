[tasks]
banks
tails

[options]
mode prove
depth 2

[engines]
banks: smtbmc bitwuzla
tails: smtbmc yices

[script]
banks: read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
tails: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_TAIL -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
prep -flatten -top hek_lanes
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
