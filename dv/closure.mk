# Coverage of the RTL over the test suite, and the formal proofs

COV_DIR := $(BUILD)/cov
COV_BIN := $(COV_DIR)/obj/V$(TB_TOP)
COV_LINK_BIN := $(COV_DIR)/obj2/V$(TB2_TOP)
COV_MIN ?= 90
PROPERTY_SRC := $(sort $(wildcard dv/formal/hek_*_props.sv))
BIND_SRC := $(PROPERTY_SRC) dv/cov/hek_cover.sv dv/cov/hek_cover_bind.sv
COV_DEPS := $(RTL_F) $(RTL_SRC) $(TB_INC) $(DPI_OBJ) $(BIND_SRC) dv/formal/hek_props.svh \
  dv/cov/hek_cov_main.cpp dv/cov/hek_cov.vlt $(SIM_OPT_MK)

# Suite lines of the coverage run. Every line of the single-instance testbench runs,
# and of the link testbench every start-order test, link2 on c1000 at +100 ppm and
# gate_bound_max. Run one by one on the coverage build, the other link2 lines,
# slave_alone, master_alone and three sweep points reached no RTL line, branch or
# cover point that these missed, and the 56 sweep points alone would take more than
# twice as long as the chosen lines. gate_bound_max alone lets the MSE gate both run
# out and hold off the CONVERGE timeout, where gate_bound and gate_timeout reach one
# of the two each and take longer together.
COV_LINK_LINES := ^(order_[a-z_]+ .*|link2 c1000 \+100|gate_bound_max c300_stub -100)$$

# Both testbenches are built with the same flags and bind files. Each hek_top
# instance of the link testbench counts towards the same RTL lines and branches,
# because the report sums a point over its instances.
VERILATOR_COV_FLAGS := --cc --exe --build --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Wno-ZERODLY --timescale 1ps/1ps --x-initial unique --x-assign unique \
  --build-jobs $(JOBS) --coverage-line --coverage-user $(SIM_MAKEFLAGS)

# build top, folder, sources
define cov_build
@mkdir -p $(2)
@rm -f $(2)/V$(1)
verilator $(VERILATOR_COV_FLAGS) --top-module $(1) -CFLAGS -DHEK_COV_TOP=V$(1) -Mdir $(2) \
  +incdir+dv/tb +incdir+dv/formal dv/cov/hek_cov.vlt -f $(RTL_F) $(3) $(BIND_SRC) \
  $(abspath dv/cov/hek_cov_main.cpp) $(abspath $(DPI_OBJ)) -LDFLAGS -lm > $(2)/build.log 2>&1 \
  || { tail -40 $(2)/build.log; exit 1; }
endef

# Verilator's own make does not see the C objects change, so the old binary goes first
$(COV_BIN): $(COV_DEPS) $(TB_SRC)
	$(call cov_build,$(TB_TOP),$(COV_DIR)/obj,$(TB_SRC))

$(COV_LINK_BIN): $(COV_DEPS) $(TB2_SRC)
	$(call cov_build,$(TB2_TOP),$(COV_DIR)/obj2,$(TB2_SRC))

.PHONY: coverage coverage-build coverage-report formal
coverage-build: $(COV_BIN) $(COV_LINK_BIN)

# The report is written even when a test fails, and the target then fails.
coverage: $(COV_BIN) $(COV_LINK_BIN)
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs && mkdir -p $(COV_DIR)/data
	@awk '{ line = $$1 " " $$2 " " $$3 } $$1 !~ /$(TB2_TEST_REGEX)/ || line ~ /$(COV_LINK_LINES)/' \
	  dv/tests/suite.txt > $(COV_DIR)/suite.txt
	@COV_BIN=$(abspath $(COV_BIN)) COV_LINK_BIN=$(abspath $(COV_LINK_BIN)) \
	  COV_LINK_TESTS='$(TB2_TEST_REGEX)' COV_DATA=$(abspath $(COV_DIR)/data) \
	  dv/scripts/run_suite.sh dv/cov/run_test.sh $(COV_DIR)/suite.txt $(COV_DIR)/logs $(JOBS); \
	  suite=$$?; \
	  $(MAKE) --no-print-directory coverage-report || exit 1; \
	  exit $$suite

# every line of the run's suite must have left its coverage file
coverage-report:
	@test -s $(COV_DIR)/suite.txt || { echo "no suite file in $(COV_DIR)"; exit 1; }
	@missing=$$(grep -v '^\s*#' $(COV_DIR)/suite.txt | awk 'NF >= 5 { print $$1 "_" $$2 "_" $$3 "_" $$4 }' \
	  | while read -r tag; do test -s $(COV_DIR)/data/$$tag.dat || echo $$tag; done); \
	  test -z "$$missing" || { echo "no coverage data of" $$missing; exit 1; }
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
