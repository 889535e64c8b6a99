[options]
mode bmc
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_lanes.sv dv/formal/hek_lanes_props.sv --top hek_lanes
prep -flatten -top hek_lanes
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
