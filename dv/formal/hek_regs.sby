[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_regs.sv dv/formal/hek_regs_props.sv --top hek_regs
prep -top hek_regs

[files]
rtl rtl
dv/formal dv/formal
