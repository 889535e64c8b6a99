# Coverage of the RTL over the test suite, and the formal proofs

COV_DIR := $(BUILD)/cov
COV_BIN := $(COV_DIR)/obj/V$(TB_TOP)
COV_MIN ?= 90
PROPERTY_SRC := $(sort $(wildcard dv/formal/hek_*_props.sv))
BIND_SRC := $(PROPERTY_SRC) dv/cov/hek_cover.sv dv/cov/hek_cover_bind.sv

VERILATOR_COV_FLAGS := --cc --exe --build --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Wno-ZERODLY --timescale 1ps/1ps --x-initial unique --x-assign unique --top-module $(TB_TOP) \
  --build-jobs $(JOBS) --coverage-line --coverage-user

$(COV_BIN): $(RTL_F) $(RTL_SRC) $(TB_SRC) $(TB_INC) $(DPI_OBJ) $(BIND_SRC) dv/formal/hek_props.svh \
  dv/cov/hek_cov_main.cpp dv/cov/hek_cov.vlt
	@mkdir -p $(COV_DIR)
	verilator $(VERILATOR_COV_FLAGS) -Mdir $(COV_DIR)/obj +incdir+dv/tb +incdir+dv/formal dv/cov/hek_cov.vlt \
	  -f $(RTL_F) $(TB_SRC) $(BIND_SRC) $(abspath dv/cov/hek_cov_main.cpp) $(abspath $(DPI_OBJ)) \
	  -LDFLAGS -lm > $(COV_DIR)/build.log 2>&1 || { tail -40 $(COV_DIR)/build.log; exit 1; }

.PHONY: coverage coverage-build coverage-report formal
coverage-build: $(COV_BIN)

# The report is written even when a test fails, and the target then fails. The link
# testbench's tests are left out: the coverage build is of the single testbench.
coverage: $(COV_BIN)
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs && mkdir -p $(COV_DIR)/data
	@awk '$$1 !~ /$(TB2_TEST_REGEX)/' dv/tests/suite.txt > $(COV_DIR)/suite.txt
	@COV_BIN=$(abspath $(COV_BIN)) COV_DATA=$(abspath $(COV_DIR)/data) \
	  dv/scripts/run_suite.sh dv/cov/run_test.sh $(COV_DIR)/suite.txt $(COV_DIR)/logs $(JOBS); \
	  suite=$$?; \
	  $(MAKE) --no-print-directory coverage-report || exit 1; \
	  exit $$suite

coverage-report:
	@ls $(COV_DIR)/data/*.dat > /dev/null 2>&1 || { echo "no coverage data in $(COV_DIR)/data"; exit 1; }
	verilator_coverage -write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	python3 dv/cov/cov_report.py $(COV_DIR)/merged.dat dv/cov/exclusions.txt \
	  $(COV_DIR)/report.txt --minimum $(COV_MIN)

# every proof must end in PASS; a failure, a time-out or a missing tool fails the target
FORMAL_DIR := $(BUILD)/formal
FORMAL_LIMIT ?= 180

# The same properties then run as concurrent assertions in one top-level test of the
# simulator (props-sim, in tools/tools.mk).
formal:
	dv/formal/run_formal.sh $(abspath $(FORMAL_DIR)) $(JOBS) $(FORMAL_LIMIT)
	$(MAKE) --no-print-directory props-sim
