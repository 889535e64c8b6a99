# Top-level testbench: build with Verilator, run one test or the suite
#   make test                                    the suite in dv/tests/suite.txt
#   make test TEST=link CABLE=c1000 PPM=-100 SEED=3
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

.PHONY: test test-build
test-build: $(SIM_BIN)

ifeq ($(SIM),verilator)
ifeq ($(TEST),)
test: $(SIM_BIN)
	dv/scripts/run_suite.sh $(SIM_BIN) dv/tests/suite.txt $(SIM_DIR)/logs $(JOBS)
else
test: $(SIM_BIN)
	$(SIM_BIN) $(TB_ARGS) +verilator+seed+$(SEED) +verilator+rand+reset+2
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
