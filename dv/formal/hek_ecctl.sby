[tasks]
prove

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_ecctl.sv dv/formal/hek_ecctl_props.sv --top hek_ecctl
prep -flatten -top hek_ecctl
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
