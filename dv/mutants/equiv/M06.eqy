# Proves mutant M06 (history shift loop bound <= HistDepth) equivalent to hek_ecctl

[gold]
read_slang -D SYNTHESIS -I rtl rtl/hek_pkg.sv rtl/hek_ec_pkg.sv rtl/hek_ecctl.sv --top hek_ecctl
prep -top hek_ecctl
memory_map
async2sync

# mutant copy in the default build folder
[gate]
exec -expect-return 0 -- python3 dv/mutants/mutate.py apply M06 build/eqy/M06_rtl
read_slang -D SYNTHESIS -I build/eqy/M06_rtl build/eqy/M06_rtl/hek_pkg.sv build/eqy/M06_rtl/hek_ec_pkg.sv build/eqy/M06_rtl/hek_ecctl.sv --top hek_ecctl
prep -top hek_ecctl
memory_map
async2sync

# We use abc pdr because the sat strategy did not finish on the load scaling multiplier.
[strategy pdr]
use sby
engine abc pdr
