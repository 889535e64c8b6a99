[tasks]
transmit
phases
backoff

[options]
mode prove
transmit: depth 4
phases: depth 4
backoff: depth 4

[engines]
~backoff: smtbmc yices
backoff: smtbmc bitwuzla

[script]
transmit: read_slang -D FORMAL -D SYNTHESIS -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_probe.sv dv/formal/hek_probe_props.sv --top hek_probe
phases: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_PHASES -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_probe.sv dv/formal/hek_probe_props.sv --top hek_probe
backoff: read_slang -D FORMAL -D SYNTHESIS -D HEK_FORMAL_PHASES -D HEK_FORMAL_BACKOFF -I rtl -I dv/formal rtl/hek_pkg.sv rtl/hek_probe.sv dv/formal/hek_probe_props.sv --top hek_probe
prep -flatten -top hek_probe
memory_map
opt_clean

[files]
rtl rtl
dv/formal dv/formal
