`verilator_config

// The assertion macros disable on the reset, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously. hek_regs also
// masks the ready of a straddling APB access with the reset on purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/hek_*.sv" -match "*'rst_ni'*"

// Address bits 1 and 0 are ignored by the register map.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_regs.sv" -match "*'paddr_i'[1:0]*"

// The clip and load flags of the EC status are meant for the phase machine only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_regs.sv" -match "*'ec_status_i'[30:29]*"

// Units take the shared configuration, control, slot, command and status structs
// whole and read only the fields they act on.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_*.sv" -match "Bits of signal are not used: 'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_*.sv" -match "Bits of signal are not used: 'ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_*.sv" -match "Bits of signal are not used: 'slot_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_*.sv" -match "Bits of signal are not used: 'cmd_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_*.sv" -match "Bits of signal are not used: 'ec_status_i'*"

// These two exist only as probe points for the testbench.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_top.sv" -match "Signal is not used: 'phase'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_top.sv" -match "Signal is not used: 'ec_loaded'"

// The FFE uses only the sign of the slicer error.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_ffe.sv" -match "Bits of signal are not used: 'slicer_i'*"

// hek_ecctl takes the raw sample whole; the pair's phase comes to it from the slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hek_ecctl.sv" -match "Bits of signal are not used: 'sample_i'*"
