# Top-level testbench: build with Verilator, run one test or the suite
#   make test                                    the suite in dv/tests/suite.txt
#   make test TEST=link CABLE=c1000 PPM=-100 SEED=3
#   make test TEST=link2 CABLE=c1000 PPM=+100 SEED=3    two blocks back to back (dv/tb/hek_tb2.sv)
#   make test SIM=poppy TEST=reset_apb           one test in the team simulator (tools/tools.mk)

SIM ?= verilator
TEST ?=
CABLE ?= c_noecho
PPM ?= 0
SEED ?= 1
JOBS ?= $(shell nproc)

SIM_DIR := $(BUILD)/sim
SIM_BIN := $(SIM_DIR)/Vhek_tb
TB_TOP := hek_tb
TB_SRC := dv/tb/hek_tb_pkg.sv dv/tb/hek_tb.sv
TB_INC := $(wildcard dv/tb/*.svh)
DPI_SRC := $(wildcard dv/c/*.c)
DPI_HDR := $(wildcard dv/c/*.h) sw/hek_regs.h
RTL_SRC = $(filter %.sv,$(shell cat $(RTL_F)))
TB_ARGS = +TEST=$(TEST) +CABLE=$(CABLE) +PPM=$(PPM) +SEED=$(SEED)

DPI_CC ?= gcc
DPI_CFLAGS := -O2 -std=c11 -Wall -Wextra -Isw -Idv/c
DPI_OBJ := $(patsubst dv/c/%.c,$(SIM_DIR)/dpi/%.o,$(DPI_SRC))

VERILATOR_TB_FLAGS := --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Wno-ZERODLY --timescale 1ps/1ps --x-initial unique --x-assign unique --top-module $(TB_TOP) \
  --build-jobs $(JOBS)

# the C side is compiled as C, then linked into the simulation
$(SIM_DIR)/dpi/%.o: dv/c/%.c $(DPI_HDR)
	@mkdir -p $(dir $@)
	$(DPI_CC) $(DPI_CFLAGS) -c $< -o $@

$(SIM_BIN): $(RTL_F) $(RTL_SRC) $(TB_SRC) $(TB_INC) $(DPI_OBJ)
	@mkdir -p $(SIM_DIR)
	verilator $(VERILATOR_TB_FLAGS) -Mdir $(SIM_DIR) +incdir+dv/tb -f $(RTL_F) $(TB_SRC) \
	  $(abspath $(DPI_OBJ)) -LDFLAGS -lm > $(SIM_DIR)/build.log 2>&1 \
	  || { tail -40 $(SIM_DIR)/build.log; exit 1; }

# link testbench: a master and a slave over the two-ended line (dv/tb/hek_tb2.sv)
TB2_TOP := hek_tb2
TB2_DIR := $(BUILD)/sim2
TB2_BIN := $(TB2_DIR)/Vhek_tb2
TB2_SRC := dv/tb/hek_tb_pkg.sv dv/tb/hek_tb2_pkg.sv dv/tb/hek_tb2_end.sv dv/tb/hek_tb2.sv
TB2_TEST_REGEX := ^(link2|order_.*|sweep2_[0-9]|slave_alone|master_alone)$$
TEST_BIN = $(if $(shell echo '$(TEST)' | grep -E '$(TB2_TEST_REGEX)'),$(TB2_BIN),$(SIM_BIN))
SUITE_LINK_TESTS = $(shell grep -v '^\s*\#' dv/tests/suite.txt | awk '{print $$1}' | grep -E '$(TB2_TEST_REGEX)')

$(TB2_BIN): $(RTL_F) $(RTL_SRC) $(TB2_SRC) $(TB_INC) $(DPI_OBJ)
	@mkdir -p $(TB2_DIR)
	verilator $(subst --top-module $(TB_TOP),--top-module $(TB2_TOP),$(VERILATOR_TB_FLAGS)) \
	  -Mdir $(TB2_DIR) +incdir+dv/tb -f $(RTL_F) $(TB2_SRC) $(abspath $(DPI_OBJ)) -LDFLAGS -lm \
	  > $(TB2_DIR)/build.log 2>&1 || { tail -40 $(TB2_DIR)/build.log; exit 1; }

# self-test of the two-ended line against the single-ended channel
LINE_TEST := $(BUILD)/line/line_test
$(LINE_TEST): dv/c/test/line_test.c dv/c/hek_line.c dv/c/hek_channel.c $(DPI_HDR)
	@mkdir -p $(dir $@)
	$(DPI_CC) $(DPI_CFLAGS) dv/c/test/line_test.c dv/c/hek_line.c dv/c/hek_channel.c -lm -o $@

.PHONY: test test-build test-build2 line-test
test-build: $(SIM_BIN)
test-build2: $(TB2_BIN)
line-test: $(LINE_TEST)
	$(LINE_TEST) dv/tests/cases

ifeq ($(SIM),verilator)
ifeq ($(TEST),)
test: $(SIM_BIN) $(if $(SUITE_LINK_TESTS),$(TB2_BIN))
	LINK_BINARY=$(TB2_BIN) LINK_TESTS='$(TB2_TEST_REGEX)' \
	  dv/scripts/run_suite.sh $(SIM_BIN) dv/tests/suite.txt $(SIM_DIR)/logs $(JOBS)
else
test: $(TEST_BIN)
	$(TEST_BIN) $(TB_ARGS) +verilator+seed+$(SEED) +verilator+rand+reset+2
endif
else
test:
	@test -n '$(SIM_RUN_$(SIM))' || { echo "no run rule for SIM=$(SIM)"; exit 1; }
	$(SIM_RUN_$(SIM))
endif

# unit testbenches: make unit, or make unit GROUP=ec (groups of dv/scripts/run_unit.sh)
UNIT_GROUPS := probe ec front dfe regs
.PHONY: unit mutants
unit:
	@for group in $(if $(GROUP),$(GROUP),$(UNIT_GROUPS)); do \
	  dv/scripts/run_unit.sh $$group rtl $(BUILD)/unit/$$group || exit 1; \
	done

# the planted test bugs of dv/mutants, each against the test in its row
mutants:
	dv/mutants/run.sh $(BUILD)/mutants $(JOBS)
