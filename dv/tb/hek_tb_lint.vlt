`verilator_config
// The tests read only some fields of a register word and keep every offset of the map.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
// The testbench samples the reset it drives to keep the model in step.
lint_off -rule SYNCASYNCNET -file "*dv/tb/hek_tb.sv"
