# Elaboration check, synthesis and layout rules, included by the Makefile

STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF := $(STDCELL_DIR)/lef/sg13g2_tech.lef
CLOCK_GATE_CELL := sg13g2_lgcp_1
CLOCK_GATE_MODULES :=
SDC := syn/hek.sdc
UNITS := hek_probe hek_rxfront hek_lanes hek_ecctl hek_ectail hek_ffe hek_dfe hek_timing hek_regs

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

.PHONY: check-units synth-units pnr tools-check

# Every tool that the CI stages call must be on PATH, and Yosys must carry its
# SystemVerilog reader. A missing one fails here, before any stage starts.
CI_TOOLS := verilator verilator_coverage slang gatesyn poppy sby yosys yices-smt2 bitwuzla

tools-check:
	@missing=0; for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; missing=1; }; \
	done; \
	if command -v yosys > /dev/null && ! yosys -p 'help read_slang' > /dev/null 2>&1; then \
	  echo "yosys has no read_slang" >&2; missing=1; \
	fi; \
	exit $$missing
	@echo "tools-check: $(CI_TOOLS) found, yosys reads SystemVerilog"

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

# Layout: the stock flow with laypnr on the synthesized netlist, then the check
# of its reports. A fresh folder each time, so no stage is taken from a run
# with other sources.
PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 4
FLOW_REPORTS = $(PNR_DIR)/reports/ihp-sg13g2/$(TOP)/base
FLOW_LOGS = $(PNR_DIR)/logs/ihp-sg13g2/$(TOP)/base
FLOW_RESULTS = $(PNR_DIR)/results/ihp-sg13g2/$(TOP)/base
LAYPNR = $(shell command -v laypnr)
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(PNR_DIR)) OPENROAD_EXE=$(LAYPNR) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(TOP).v) NUM_CORES=$(PNR_CORES)

pnr: synth
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(LAYPNR)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && $(MAKE) --no-print-directory $(FLOW_ARGS) finish > flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	python3 syn/check_layout.py $(FLOW_REPORTS) $(FLOW_LOGS) $(PNR_DIR)/layout.rpt

# Equivalence of the routed netlist with the RTL, in two jobs that chain through
# the netlist of the last synthesis, which the layout read (1_2_yosys.v).
# - synth: the RTL against that netlist, guided by the stages of synthesis. The
#   reference is written flat from the sources, and the keys that the hints ask
#   for are added to the job. An x in the reference (a unique case with no match)
#   makes the job read it as don't-care.
# - layout: that netlist against the routed one, register by register (mode
#   strict). The layout's timing repair rebuilds cones of logic, which the stages
#   of synthesis do not foresee, so the routed netlist is never compared with the
#   RTL directly.
# Both must pass. Each job has its own budget of EQ_WALL_S.
EQ_DIR ?= $(BUILD)/eq
EQ_WALL_S ?= 1200
EQ_THREADS ?= 2
EQ_JOBS := synth layout

.PHONY: layout-current eq gls gls-routed
# The last layout must be of the last synthesis, and that of the current RTL
layout-current: check-units
	@test -f $(FLOW_RESULTS)/6_final.v || { echo "no routed netlist, run make pnr first"; exit 1; }
	@cmp -s $(FLOW_RESULTS)/1_2_yosys.v $(SYNTH_DIR)/$(TOP).v \
	  || { echo "the layout is not of the last synthesis, run make pnr"; exit 1; }
	@for file in $(RTL_FILES); do \
	  test $(SYNTH_DIR)/$(TOP).v -nt $$file \
	    || { echo "$$file is newer than the synthesis, run make pnr"; exit 1; }; \
	done

eq: layout-current
	rm -rf $(EQ_DIR)
	@mkdir -p $(addsuffix /in,$(addprefix $(EQ_DIR)/,$(EQ_JOBS)))
	gatesyn ref --top $(TOP) --lib $(SLOW_LIB) -o $(EQ_DIR)/synth/in/ref.v \
	  --findings $(EQ_DIR)/synth/in/ref.findings $(RTL_FILES) > $(EQ_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }
	cp $(FLOW_RESULTS)/1_2_yosys.v $(EQ_DIR)/synth/in/net.v
	cp -r $(SYNTH_DIR)/hints $(EQ_DIR)/synth/in/hints
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: ['$(SLOW_LIB)']"; \
	  echo "mode: replace"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/hints']"; \
	  sed -n 's/^# the job needs //p' $(EQ_DIR)/synth/in/hints/hints.lec; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/synth/in/ref.findings; \
	  then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "report_json: report.json"; \
	} > $(EQ_DIR)/synth/job.yaml
	cp $(FLOW_RESULTS)/1_2_yosys.v $(EQ_DIR)/layout/in/synth.v
	cp $(FLOW_RESULTS)/6_final.v $(EQ_DIR)/layout/in/net.v
	@{ echo "input_paths:"; \
	  echo "  - ['in/synth.v']"; \
	  echo "  - ['in/net.v']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: ['$(SLOW_LIB)']"; \
	  echo "mode: strict"; \
	  echo "clock: ['clk_i']"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "report_json: report.json"; \
	} > $(EQ_DIR)/layout/job.yaml
	@status=0; for job in $(EQ_JOBS); do \
	  start=$$(date +%s); \
	  (cd $(EQ_DIR)/$$job && eqcheck --config job.yaml > eqcheck.log 2>&1); code=$$?; \
	  tail -n 5 $(EQ_DIR)/$$job/eqcheck.log; \
	  echo "eq $$job: eqcheck exit $$code after $$(( $$(date +%s) - start )) s"; \
	  test $$code -eq 0 || status=1; \
	done; exit $$status

# Gate-level runs of the synthesized netlist with the kit's cell models, timing
# checks off: the reset check from X, then one top-level test through a wrapper
# that gives the testbench its probes
GLS_DIR ?= $(BUILD)/gls
GLS_TEST ?= reset_apb
GLS_CABLE ?= c_noecho
GLS_SEED ?= 1
CELL_MODELS := $(STDCELL_DIR)/verilog/sg13g2_udp.v $(STDCELL_DIR)/verilog/sg13g2_stdcell.v
GLS_SIM = poppy sim --timescale 1ns/1ps -nospecify $(CELL_MODELS)

gls: synth
	@mkdir -p $(GLS_DIR)
	$(GLS_SIM) $(SYNTH_DIR)/$(TOP).v dv/gls/tb_hek_gls_reset.sv --top tb_hek_gls_reset \
	  --seed $(GLS_SEED) > $(GLS_DIR)/reset.log 2>&1 || { tail -n 20 $(GLS_DIR)/reset.log; exit 1; }
	@grep -E '^gate-level reset: [0-9]+ cycles, 0 errors$$' $(GLS_DIR)/reset.log \
	  || { echo "gls: no clean end in $(GLS_DIR)/reset.log"; exit 1; }
	python3 dv/gls/gls_top.py $(SYNTH_DIR)/$(TOP).v $(GLS_DIR)/$(TOP)_netlist.v $(GLS_DIR)/$(TOP)_gls.sv
	$(GLS_SIM) $(PACKAGES) $(GLS_DIR)/$(TOP)_netlist.v $(GLS_DIR)/$(TOP)_gls.sv +incdir+rtl \
	  +incdir+dv/tb -I$(CURDIR)/sw -I$(CURDIR)/dv/c $(TB_SRC) $(DPI_SRC) --top $(TB_TOP) \
	  --seed $(GLS_SEED) +TEST=$(GLS_TEST) +CABLE=$(GLS_CABLE) +PPM=0 +SEED=$(GLS_SEED) \
	  > $(GLS_DIR)/$(GLS_TEST).log 2>&1 || { tail -n 20 $(GLS_DIR)/$(GLS_TEST).log; exit 1; }
	@grep -E '^VERDICT $(GLS_TEST) .*: PASSED$$' $(GLS_DIR)/$(GLS_TEST).log \
	  || { echo "gls: no PASSED verdict in $(GLS_DIR)/$(GLS_TEST).log"; exit 1; }

# The reset check again on the routed netlist of the last layout
gls-routed: layout-current
	@mkdir -p $(GLS_DIR)
	$(GLS_SIM) $(FLOW_RESULTS)/6_final.v dv/gls/tb_hek_gls_reset.sv --top tb_hek_gls_reset \
	  --seed $(GLS_SEED) > $(GLS_DIR)/reset_routed.log 2>&1 \
	  || { tail -n 20 $(GLS_DIR)/reset_routed.log; exit 1; }
	@grep -E '^gate-level reset: [0-9]+ cycles, 0 errors$$' $(GLS_DIR)/reset_routed.log \
	  || { echo "gls-routed: no clean end in $(GLS_DIR)/reset_routed.log"; exit 1; }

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
	  || { grep -m5 -A1 -i 'error' $(PROPS_DIR)/$(PROPS_TEST).log; exit 1; }
	@grep -q '^VERDICT.*: PASSED' $(PROPS_DIR)/$(PROPS_TEST).log \
	  || { echo "props-sim: no passing verdict in $(PROPS_DIR)/$(PROPS_TEST).log"; exit 1; }
	@echo "props-sim: $(PROPS_TEST) passed with every bound property file"
