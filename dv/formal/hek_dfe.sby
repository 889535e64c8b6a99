[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_dfe.sv dv/formal/hek_dfe_props.sv --top hek_dfe
prep -flatten -top hek_dfe
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
