# Elaboration check, synthesis and layout rules, included by the Makefile

STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF := $(STDCELL_DIR)/lef/sg13g2_tech.lef
CLOCK_GATE_CELL := sg13g2_lgcp_1
CLOCK_GATE_MODULES :=
SDC := syn/hek.sdc
UNITS := hek_probe hek_rxfront hek_lanes hek_ecctl hek_ffe hek_dfe hek_timing hek_regs

SYNTH_DIR ?= $(BUILD)/synth
SYNTH_TOP ?= $(TOP)

RTL_FILES := $(filter %.sv,$(file < $(RTL_F)))
MISSING := $(filter-out $(wildcard $(RTL_FILES)),$(RTL_FILES))
PACKAGES := $(filter %_pkg.sv,$(wildcard $(RTL_FILES)))

# The whole design for the top, else the packages and the unit's own files
ifeq ($(SYNTH_TOP),$(TOP))
SYNTH_SOURCES := $(RTL_FILES)
SYNTH_KEEP := $(UNITS)
else
SYNTH_SOURCES := $(PACKAGES) $(wildcard rtl/$(SYNTH_TOP).sv rtl/$(SYNTH_TOP)_*.sv)
SYNTH_KEEP :=
endif

.PHONY: check-units synth-units pnr

check-units:
	@if [ -n "$(MISSING)" ]; then echo "missing units: $(MISSING)"; exit 1; fi

elab: check-units
	gatesyn lint --top $(TOP) --rules chip --no-latches \
	  $(addprefix --blackbox ,$(CLOCK_GATE_MODULES)) -f $(RTL_F)

synth: $(if $(filter $(TOP),$(SYNTH_TOP)),check-units)
	@mkdir -p $(SYNTH_DIR)
	gatesyn tools/synth.tcl $(SYNTH_TOP) $(SYNTH_DIR) $(SLOW_LIB) $(TECH_LEF) $(SDC) \
	  $(CLOCK_GATE_CELL) "$(SYNTH_KEEP)" rtl $(SYNTH_SOURCES) \
	  > $(SYNTH_DIR)/$(SYNTH_TOP).log 2> $(SYNTH_DIR)/$(SYNTH_TOP).msg \
	  || { tail -n 20 $(SYNTH_DIR)/$(SYNTH_TOP).msg; exit 1; }
	python3 tools/synth_report.py $(SYNTH_DIR)/$(SYNTH_TOP) $(SYNTH_DIR)/$(SYNTH_TOP).rpt

# Each unit alone, as far as its files exist
synth-units:
	@status=0; for unit in $(UNITS); do \
	  if [ -f rtl/$$unit.sv ]; then \
	    $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit || status=1; \
	  else echo "$$unit: missing"; status=1; fi; \
	done; exit $$status

pnr:
	@echo "pnr: not built yet"; exit 1

# Simulator runs: the top-level test for dv/dv.mk, and a unit testbench
# (make unit-poppy UNIT=regs runs dv/unit/regs with top tb_hek_regs)
SIM_RUN_poppy = poppy sim --timescale 1ns/1ps -f $(RTL_F) +incdir+dv/tb -I$(CURDIR)/sw \
  -I$(CURDIR)/dv/c $(TB_SRC) $(DPI_SRC) --top $(TB_TOP) --seed $(SEED) $(TB_ARGS)

UNIT ?= regs
UNIT_TOP ?= tb_hek_$(UNIT)

.PHONY: unit-poppy
unit-poppy:
	poppy sim --timescale 1ns/1ps +incdir+rtl -I$(CURDIR)/sw $(PACKAGES) \
	  $(wildcard rtl/hek_$(UNIT).sv rtl/hek_$(UNIT)_*.sv) \
	  $(wildcard dv/unit/$(UNIT)/*.sv dv/unit/$(UNIT)/*.c) --top $(UNIT_TOP) --seed $(SEED)

# The property and cover bind files of dv/formal and dv/cov in one top-level test
# (make formal runs this after the proofs)
PROPS_TEST ?= startup_master
PROPS_DIR := $(BUILD)/props

.PHONY: props-sim
props-sim:
	@mkdir -p $(PROPS_DIR)
	poppy sim --timescale 1ns/1ps -f $(RTL_F) +incdir+dv/tb +incdir+dv/formal -I$(CURDIR)/sw \
	  -I$(CURDIR)/dv/c \
	  $(TB_SRC) $(BIND_SRC) $(DPI_SRC) --top $(TB_TOP) --seed 1 \
	  +TEST=$(PROPS_TEST) +CABLE=c_noecho +PPM=0 +SEED=1 > $(PROPS_DIR)/$(PROPS_TEST).log 2>&1 \
	  || { grep -m5 -A1 -E 'ERROR|Error' $(PROPS_DIR)/$(PROPS_TEST).log; exit 1; }
	@grep -q '^VERDICT.*: PASSED' $(PROPS_DIR)/$(PROPS_TEST).log \
	  || { echo "props-sim: no passing verdict in $(PROPS_DIR)/$(PROPS_TEST).log"; exit 1; }
	@echo "props-sim: $(PROPS_TEST) passed with every bound property file"
