# Helike-EC build entry points; the tool-specific rules are in tools/tools.mk
BUILD ?= build
RTL_F := rtl/hek_top.f
TOP := hek_top

.PHONY: all lint test elab synth mutants clean
all: lint test elab

# lint: Verilator -Wall and slang on the shipped build, waivers in rtl/hek_lint.vlt
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/hek_lint.vlt -f $(RTL_F)
# phase and ec_loaded in hek_top are set only for the testbench, which reads them by hierarchical reference
	slang --top $(TOP) -Weverything -Wno-unused-but-set-variable -f $(RTL_F)

include dv/dv.mk
include dv/closure.mk
include tools/tools.mk

clean:
	rm -rf $(BUILD)
