[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_ffe.sv dv/formal/hek_ffe_props.sv --top hek_ffe
prep -flatten -top hek_ffe
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
