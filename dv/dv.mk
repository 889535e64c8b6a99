# Top-level testbench: build with Verilator, run one test or the suite
#   make test                                    the suite in dv/tests/suite.txt
#   make test TEST=link CABLE=c1000 PPM=-100 SEED=3
#   make test TEST=link2 CABLE=c1000 PPM=+100 SEED=3    two blocks back to back (dv/tb/hek_tb2.sv)
#   make test SIM=... TEST=reset_apb             one test in the simulator (name and SIM value in tools/README.rst)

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

# compiler settings of the C++ builds, passed to Verilator's own make
SIM_OPT_MK := dv/sim_opt.mk
SIM_MAKEFLAGS := -MAKEFLAGS --file=$(abspath $(SIM_OPT_MK))

VERILATOR_TB_FLAGS := --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Wno-ZERODLY --timescale 1ps/1ps --x-initial unique --x-assign unique --top-module $(TB_TOP) \
  --build-jobs $(JOBS) $(SIM_MAKEFLAGS)

# the C side is compiled as C, then linked into the simulation
$(SIM_DIR)/dpi/%.o: dv/c/%.c $(DPI_HDR)
	@mkdir -p $(dir $@)
	$(DPI_CC) $(DPI_CFLAGS) -c $< -o $@

# Verilator's own make does not see the C objects change, so the old binary goes first
$(SIM_BIN): $(RTL_F) $(RTL_SRC) $(TB_SRC) $(TB_INC) $(DPI_OBJ) $(SIM_OPT_MK)
	@mkdir -p $(SIM_DIR)
	@rm -f $@
	verilator $(VERILATOR_TB_FLAGS) -Mdir $(SIM_DIR) +incdir+dv/tb -f $(RTL_F) $(TB_SRC) \
	  $(abspath $(DPI_OBJ)) -LDFLAGS -lm > $(SIM_DIR)/build.log 2>&1 \
	  || { tail -40 $(SIM_DIR)/build.log; exit 1; }

# link testbench: a master and a slave over the two-ended line (dv/tb/hek_tb2.sv)
TB2_TOP := hek_tb2
TB2_DIR := $(BUILD)/sim2
TB2_BIN := $(TB2_DIR)/Vhek_tb2
TB2_SRC := dv/tb/hek_tb_pkg.sv dv/tb/hek_tb2_pkg.sv dv/tb/hek_tb2_end.sv dv/tb/hek_tb2.sv
TB2_TEST_REGEX := ^(link2|order_.*|sweep2_[0-9]|slave_alone|master_alone|gate_.*)$$
TEST_BIN = $(if $(shell echo '$(TEST)' | grep -E '$(TB2_TEST_REGEX)'),$(TB2_BIN),$(SIM_BIN))
SUITE_LINK_TESTS = $(shell grep -v '^\s*\#' dv/tests/suite.txt | awk '{print $$1}' | grep -E '$(TB2_TEST_REGEX)')

# Verilator's own make does not see the C objects change, so the old binary goes first
$(TB2_BIN): $(RTL_F) $(RTL_SRC) $(TB2_SRC) $(TB_INC) $(DPI_OBJ) $(SIM_OPT_MK)
	@mkdir -p $(TB2_DIR)
	@rm -f $@
	verilator $(subst --top-module $(TB_TOP),--top-module $(TB2_TOP),$(VERILATOR_TB_FLAGS)) \
	  -Mdir $(TB2_DIR) +incdir+dv/tb -f $(RTL_F) $(TB2_SRC) $(abspath $(DPI_OBJ)) -LDFLAGS -lm \
	  > $(TB2_DIR)/build.log 2>&1 || { tail -40 $(TB2_DIR)/build.log; exit 1; }

# directed checks of the reference model, worked out by hand from the specification
MODEL_TEST := $(BUILD)/model/model_test
$(MODEL_TEST): dv/c/test/model_test.c $(DPI_SRC) $(DPI_HDR)
	@mkdir -p $(dir $@)
	$(DPI_CC) $(DPI_CFLAGS) dv/c/test/model_test.c $(wildcard dv/c/hek_model*.c) dv/c/hek_twin.c -lm -o $@

.PHONY: model-test
model-test: $(MODEL_TEST)
	$(MODEL_TEST)

# self-test of the two-ended line against the single-ended channel
LINE_TEST := $(BUILD)/line/line_test
$(LINE_TEST): dv/c/test/line_test.c dv/c/hek_line.c dv/c/hek_channel.c $(DPI_HDR)
	@mkdir -p $(dir $@)
	$(DPI_CC) $(DPI_CFLAGS) dv/c/test/line_test.c dv/c/hek_line.c dv/c/hek_channel.c -lm -o $@

.PHONY: test test-build test-build2 line-test dpi
dpi: $(DPI_OBJ)
test-build: $(SIM_BIN)
test-build2: $(TB2_BIN)
line-test: $(LINE_TEST)
	$(LINE_TEST) dv/tests/cases

# The suite runs its longest tests first. Their seconds come from the last run in
# $(SIM_DIR)/logs, and on a clean tree from dv/tests/suite_times.txt, which this
# target writes from the last complete run.
SUITE_TIMES := dv/tests/suite_times.txt
.PHONY: suite-times
suite-times:
	@test -s $(SIM_DIR)/logs/times.txt || { echo "no times of a finished suite in $(SIM_DIR)/logs"; exit 1; }
	{ echo "# seconds per suite line of a run of make test, written by make suite-times"; \
	  cat $(SIM_DIR)/logs/times.txt; } > $(SUITE_TIMES)

ifeq ($(SIM),verilator)
ifeq ($(TEST),)
test: $(SIM_BIN) $(if $(SUITE_LINK_TESTS),$(TB2_BIN))
	LINK_BINARY=$(TB2_BIN) LINK_TESTS='$(TB2_TEST_REGEX)' \
	  dv/scripts/run_suite.sh $(SIM_BIN) dv/tests/suite.txt $(SIM_DIR)/logs $(JOBS) $(SUITE_TIMES)
else
test: $(TEST_BIN)
	$(TEST_BIN) $(TB_ARGS) +verilator+seed+$(SEED) +verilator+rand+reset+2
endif
else
test:
	@test -n '$(SIM_RUN_$(SIM))' || { echo "no run rule for SIM=$(SIM)"; exit 1; }
	$(SIM_RUN_$(SIM))
endif

# unit testbenches: make unit, or make unit GROUP=ec (groups of dv/scripts/run_unit.sh);
# make -j5 unit builds the groups side by side
UNIT_GROUPS := probe ec tail front dfe regs
.PHONY: unit mutants
unit: $(addprefix unit-,$(if $(GROUP),$(GROUP),$(UNIT_GROUPS)))
unit-%:
	dv/scripts/run_unit.sh $* rtl $(BUILD)/unit/$*

# A mutant's testbench differs from the clean one in a single unit, so most of its C++
# comes out of the compiler cache when one is installed. The flags let the cache take
# the precompiled header that the builds use.
ifneq ($(shell command -v ccache),)
unit-% mutants: export OBJCACHE := ccache
unit-% mutants: export CCACHE_DIR := $(abspath $(BUILD)/ccache)
unit-% mutants: export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
unit-% mutants: export USER_CPPFLAGS := -fpch-preprocess
endif

# the planted test bugs of dv/mutants, each against the test in its row, or only the rows
# named in MUTANTS (make mutants MUTANTS="M37 M38")
mutants:
	dv/mutants/run.sh $(BUILD)/mutants $(JOBS) $(MUTANTS)

# Studies on the double-precision twin (gcc -O2, no testbench)
#   make twin-tail JOBS=3      echo tail beyond the span, every cable, three seeds, PN seeds, offset, far end
#   make twin-master JOBS=2    master-mode far-end phase sweep with the main-tap rule
#   make twin-timing JOBS=4    slave timing loop, Mueller-Mueller against Gardner, c1000 at +-100 ppm
#   make twin-acquire JOBS=3   slave acquisition over the far-end phase at m_c, with the FFE reload
TWIN_DIR := $(BUILD)/twin
TWIN_CFLAGS := -O2 -std=c11 -Wall -Wextra -Isw -Idv/c
TWIN_LIB := dv/c/hek_channel.c $(wildcard dv/c/hek_model*.c) dv/c/hek_twin.c
TWIN_SEEDS ?= 7 11 13
TWIN_PN_SEEDS ?= 0x0089 0x7FFF
TWIN_SWEEP_PN_SEEDS ?= 0x0000 0x0001 0x0089 0x0253 0x1234 0x2AAA 0x4000 0x5555 0x6B1D 0x7FFF
TWIN_TAIL_STEP ?= 18
TWIN_FAR_STEPS ?= 15 16 17 18
TWIN_OFFSETS ?= 300 600
TWIN_TAIL_FAR_CABLES ?= c_noecho short c_tail c1000 c300_stub
TWIN_NO_ECHO_CABLES ?= c_noecho
TWIN_REACH_POLES ?= 6,7 7,0 8,9 8,0 9,10 9,0
TWIN_CABLES ?= c1000 c300_stub short c_tail c1000_open c_noecho
TWIN_FAR_CABLES ?= c_noecho short c300_stub c1000 c_tail
TWIN_PHASES ?= 0 0.125 0.25 0.375 0.5 0.625 0.75 0.875
TWIN_RULE ?= spec
TWIN_MAIN_PAIRS ?= 256
TWIN_MAIN_HOLD ?= 8192
TWIN_MASTER_SEED ?= 1
TWIN_MASTER_SYMBOLS ?= 50000

$(TWIN_DIR)/%: dv/c/test/%.c $(TWIN_LIB) $(wildcard dv/c/*.h) sw/hek_regs.h
	@mkdir -p $(dir $@)
	$(DPI_CC) $(TWIN_CFLAGS) $(TWIN_LIB) $< -lm -o $@

.PHONY: twin-tail twin-master twin-timing twin-acquire
# Designs: no tail, the specified tail in fixed point, the same with its unit
# state started cold at the window or with truncating decay shifts, its float
# twin, and the one-pole least-squares bound from the cable table (best pole,
# white input). The grid runs every cable, channel seed and PN seed with the
# far end silent. Then come a PN-seed sweep on c1000_open, a large ADC offset
# on short and c1000_open, and the far end on (at the table's level, as in
# probe_init, and 10 dB below the echo) with the tail's LMS at several steps
# and off, on every channel seed. A line without echo has no level below its
# echo and is judged by its residual error power instead of its ERLE. The
# reach rows are the warm start's residue and the offset that fills P at the
# slow poles. A run that does not reach its LMS window, or a missing or
# unparsed row, fails the target, and so does a far-end row at the reset
# step that loses more than 0.5 dB against the block without the tail. The
# rest of the summary holds the tail against the 45 dB target on c1000_open
# and against a loss of 0.5 dB on the other cables, and prints, not fails.
twin-tail: $(TWIN_DIR)/tail_study
	@for cable in $(TWIN_CABLES); do for seed in $(TWIN_SEEDS); do \
	  echo "--cable $$cable --seed $$seed --design bound"; \
	  for pn in $(TWIN_PN_SEEDS); do for design in off fixed cold float; do \
	    echo "--cable $$cable --seed $$seed --pn-seed $$pn --step $(TWIN_TAIL_STEP) --design $$design"; \
	  done; done; done; done > $(TWIN_DIR)/tail.jobs; \
	for pn in $(TWIN_SWEEP_PN_SEEDS); do for design in off fixed; do \
	  echo "--cable c1000_open --seed 7 --pn-seed $$pn --step $(TWIN_TAIL_STEP) --design $$design"; \
	done; done >> $(TWIN_DIR)/tail.jobs; \
	for cable in short c1000_open; do for offset in $(TWIN_OFFSETS); do for design in off fixed floor; do \
	  echo "--cable $$cable --seed 7 --pn-seed 0x0089 --step $(TWIN_TAIL_STEP) --offset $$offset --design $$design"; \
	done; done; done >> $(TWIN_DIR)/tail.jobs; \
	for cable in $(TWIN_TAIL_FAR_CABLES); do for seed in $(TWIN_SEEDS); do for level in table below; do \
	  far="--far on"; \
	  if [ $$level = below ]; then \
	    case " $(TWIN_NO_ECHO_CABLES) " in *" $$cable "*) continue;; esac; far="--far-below 10"; \
	  fi; \
	  echo "--cable $$cable --seed $$seed --pn-seed 0x0089 --step $(TWIN_TAIL_STEP) $$far --design off"; \
	  for step in $(TWIN_FAR_STEPS) 0; do \
	    echo "--cable $$cable --seed $$seed --pn-seed 0x0089 --step $$step $$far --design fixed"; \
	  done; done; done; done >> $(TWIN_DIR)/tail.jobs; \
	sort -u -o $(TWIN_DIR)/tail.jobs $(TWIN_DIR)/tail.jobs; \
	$< --header 1; \
	xargs -P $(JOBS) -L 1 $< < $(TWIN_DIR)/tail.jobs > $(TWIN_DIR)/tail.rows; \
	status=$$?; sort -s -k5,5 -k1,1 -k2,2n -k3,3 -k4,4 -k7,7n $(TWIN_DIR)/tail.rows; \
	for pole in $(TWIN_REACH_POLES); do for pn in $(TWIN_PN_SEEDS); do \
	  $< --reach 1 --pole $$pole --pn-seed $$pn || status=1; \
	done; done > $(TWIN_DIR)/tail.reach; \
	echo "reach pole   pn        r^512 v_sum_max  dc_lsb"; cat $(TWIN_DIR)/tail.reach; \
	awk -v no_echo='$(TWIN_NO_ECHO_CABLES)' 'BEGIN { split(no_echo, list, " "); for (i in list) echo_free[list[i]] = 1 } \
	  FNR == 1 { file++ } \
	  file == 1 { pn = "-"; design = "off"; offset = ""; far = ""; step = "-"; \
	    for (i = 1; i < NF; i++) { \
	      if ($$i == "--cable") cable = $$(i + 1); else if ($$i == "--seed") seed = $$(i + 1); \
	      else if ($$i == "--pn-seed") pn = $$(i + 1); else if ($$i == "--design") design = $$(i + 1); \
	      else if ($$i == "--offset") offset = "dc" $$(i + 1); else if ($$i == "--far") far = "far"; \
	      else if ($$i == "--far-below") far = "far" $$(i + 1); else if ($$i == "--step") step = $$(i + 1) } \
	    kase = offset; if (far != "") kase = kase (kase != "" ? "+" : "") far; if (kase == "") kase = "-"; \
	    if (design == "bound") step = "-"; \
	    wanted[cable " " seed " " pn " " design " " kase " " step] = 1; next } \
	  file == 2 { key = $$1 " " $$2 " " $$3 " " $$4 " " $$5 " " $$7; \
	    if (NF != 14 || !(key in wanted) || (key in seen) || \
	        ($$4 != "bound" && ($$10 !~ /^-?[0-9.]+$$/ || $$11 !~ /^-?[0-9.]+$$/))) \
	      { print "twin-tail: unparsed or unexpected row: " $$0; bad++; next } \
	    seen[key] = 1; init[key] = $$10; lms[key] = $$11; next } \
	  file == 3 { if (NF != 6 || $$1 != "reach" || $$6 !~ /^[0-9]+$$/) { print "twin-tail: unparsed reach row: " $$0; bad++ } \
	    reach++; next } \
	  END { for (key in wanted) if (!(key in seen)) { print "twin-tail: no row for " key; bad++ } \
	    if (reach != $(words $(TWIN_REACH_POLES)) * $(words $(TWIN_PN_SEEDS))) { print "twin-tail: reach rows missing"; bad++ } \
	    for (key in seen) { split(key, f, " "); if (f[4] != "fixed" && f[4] != "float" && f[4] != "floor") continue; \
	      base = f[1] " " f[2] " " f[3] " off " f[5] " $(TWIN_TAIL_STEP)"; \
	      if (f[5] ~ /far/) { loss = lms[base] - lms[key]; \
	        printf("twin-tail: far end on: %s converged %.2f against %.2f without the tail, loss %.2f dB%s\n", \
	          key, lms[key], lms[base], loss, (loss > 0.5) ? " (above 0.5 dB)" : "") | "sort"; \
	        if (f[6] != "$(TWIN_TAIL_STEP)") continue; \
	        group = (f[1] in echo_free) ? 1 : 0; \
	        if (!(group in worst) || loss > worst[group]) { worst[group] = loss; worst_key[group] = key } \
	        if (loss > 0.5) { print "twin-tail: far end on, loss above 0.5 dB at the reset step: " key | "sort"; bad++ } \
	        continue } \
	      if (f[1] == "c1000_open") { if (init[key] < 45.0) print "twin-tail: below 45 dB initial: " key " " init[key] | "sort"; continue } \
	      if (init[base] - init[key] > 0.5) print "twin-tail: initial loss above 0.5 dB: " key " " init[key] " against " init[base] | "sort"; \
	      if (lms[base] - lms[key] > 0.5) print "twin-tail: converged loss above 0.5 dB: " key " " lms[key] " against " lms[base] | "sort" } \
	    close("sort"); \
	    for (group = 1; group >= 0; group--) { \
	      name = group ? "lines without echo" : "the other cables"; \
	      if (!(group in worst)) { print "twin-tail: no far-end row at the reset step on " name; bad++; continue } \
	      printf "twin-tail: far end on, TAIL_STEP $(TWIN_TAIL_STEP), %s: worst loss %.2f dB (%s)\n", \
	        name, worst[group], worst_key[group] } \
	    for (design = 0; design < 2; design++) { name = design ? "fixed" : "off"; low = 999; high = -999; \
	      for (key in seen) { split(key, f, " "); \
	        if (f[1] != "c1000_open" || f[2] != 7 || f[4] != name || f[5] != "-" || f[6] != $(TWIN_TAIL_STEP)) continue; \
	        if (init[key] < low) { low = init[key]; low_pn = f[3] } if (init[key] > high) { high = init[key]; high_pn = f[3] } } \
	      printf "twin-tail: PN-seed sweep, c1000_open seed 7, %s: initial %.2f dB (%s) to %.2f dB (%s)\n", \
	        name, low, low_pn, high, high_pn } \
	    if (bad) { print "twin-tail: FAILED with " bad " faults"; exit 1 } \
	    print "twin-tail: every row present" }' $(TWIN_DIR)/tail.jobs $(TWIN_DIR)/tail.rows $(TWIN_DIR)/tail.reach \
	  || status=1; exit $$status

# The far end starts at HOLD entry and two loud blocks end HOLD, as in the
# single-instance testbench. The twin decides DATA entry on its own slicer, hold
# and MSE gate (HEK_DATA_GATE at its reset value, or TWIN_GATE), and CONV_TIMEOUT
# and LOSS_THR are raised so that the model keeps the slots running whatever its
# own equalizer does. to_data counts slots from the first CONVERGE slot and wait
# the symbols of the gate's wait. Every cable and phase must give one row that
# reaches DATA through the gate's threshold, has a slicer SNR of at least
# TWIN_MIN_SNR dB over the first 2,000 DATA symbols and over the run, and has no
# symbol errors in TWIN_MASTER_SYMBOLS checked symbols.
TWIN_GATE ?=
TWIN_MIN_SNR ?= 22
twin-master: $(TWIN_DIR)/twin_study
	@printf '%-10s %9s %8s %6s %10s %8s %6s %9s %8s %8s %8s\n' cable far_phase main_tap data to_data wait gate \
	  snr_2000 snr_db errors symbols
	@for cable in $(TWIN_FAR_CABLES); do for phase in $(TWIN_PHASES); do \
	  echo "--cable $$cable --chan far_phase=$$phase"; done; done \
	| xargs -P $(JOBS) -L 1 sh -c '$< --test master --seed $(TWIN_MASTER_SEED) --symbols $(TWIN_MASTER_SYMBOLS) \
	    --follow twin --main-rule $(TWIN_RULE) --main-pairs $(TWIN_MAIN_PAIRS) --main-hold $(TWIN_MAIN_HOLD) \
	    --write CONVERGE=0x00400AFF --write MSE_THR=0xFFFF1000 $(if $(TWIN_GATE),--write DATA_GATE=$(TWIN_GATE)) \
	    "$$@" > $(TWIN_DIR)/master.$$$$.log \
	    && sed -n "s/^ROW //p" $(TWIN_DIR)/master.$$$$.log | grep . && rm -f $(TWIN_DIR)/master.$$$$.log' sh \
	  > $(TWIN_DIR)/master.rows; status=$$?; sort -s -k1,1 -k2,2n $(TWIN_DIR)/master.rows; \
	awk -v cables='$(TWIN_FAR_CABLES)' -v phases='$(TWIN_PHASES)' -v symbols=$(TWIN_MASTER_SYMBOLS) \
	    -v min_snr=$(TWIN_MIN_SNR) ' \
	  BEGIN { count = split(cables, cable, " "); total = count * split(phases, phase, " "); \
	    for (i = 1; i <= count; i++) for (j in phase) wanted[cable[i] " " sprintf("%.3f", phase[j])] = 1 } \
	  { key = $$1 " " sprintf("%.3f", $$2) } \
	  NF != 11 || $$2 !~ /^[0-9.]+$$/ || $$5 !~ /^-?[0-9]+$$/ || $$6 !~ /^-?[0-9]+$$/ \
	    || $$8 !~ /^-?[0-9.]+$$/ || $$9 !~ /^-?[0-9.]+$$/ || $$10 !~ /^-?[0-9]+$$/ || $$11 !~ /^[0-9]+$$/ \
	    || !(key in wanted) || (key in seen) { print "twin-master: unparsed or unexpected row: " $$0; bad++; next } \
	  { seen[key] = 1; rows++; if (max_wait == "" || $$6 > max_wait) max_wait = $$6 } \
	  $$4 != "yes" { print "twin-master: no DATA on " key; bad++; next } \
	  $$7 != "mse" { print "twin-master: the gate ran out of windows on " key; bad++ } \
	  $$8 < min_snr || $$9 < min_snr \
	    { print "twin-master: slicer SNR " $$8 " dB (first 2000) and " $$9 " dB (run) on " key " (" min_snr " dB needed)"; bad++ } \
	  $$10 != 0 || $$11 < symbols { print "twin-master: " $$10 " errors in " $$11 " checked symbols on " key " (0 in " symbols " needed)"; bad++ } \
	  END { for (key in wanted) if (!(key in seen)) { print "twin-master: no row for " key; bad++ } \
	    if (bad) { print "twin-master: FAILED with " bad " faults, " total " rows expected"; exit 1 } \
	    print "twin-master: " rows " of " total " rows reached DATA through the gate, at least " min_snr \
	      " dB and no symbol errors, longest wait " max_wait " symbols" }' \
	  $(TWIN_DIR)/master.rows || status=1; exit $$status

# The specified slave loop (Mueller-Mueller on the slicer input and decisions,
# from m - m_c = 256, acquiring at gain KI_SHIFT until the twin's mse has been
# below GATE_THR for 1,024 symbols, with the FFE taps ahead of FFE_MAIN fixed and
# f[FFE_MAIN - 2] at -3/32) against the Gardner detector of the earlier design
# (equalizer input, loop from m_c at the tracking gain, every FFE tap adapting),
# on c1000. Both drive the specified second-order loop at the reset gains, with
# steps in slot m + 3, and only the twin's steps reach the channel. Mueller-Mueller runs on channel seeds
# 1 and 3 at far-end phase 0 at +100 and -100 ppm, and on seed 2 at phases 0.25
# and 0.5 at -100 ppm, where the phase ran away without the acquisition gain.
# LOSS_THR is raised so that the model, which shares the slots but not the steps,
# cannot end the run with a link loss of its own, and its CONVERGE timeout stays
# as it is. Every run must exit cleanly and give a result row in one of the
# study's forms, and a loop row with every full result. Mueller-Mueller must reach
# DATA on the twin within 60,000 symbols of probe end and then make no symbol
# error in TWIN_TIMING_SYMBOLS symbols. Gardner is the rejected alternative, so
# its rows are shown but not held to that.
TWIN_TIMING_SYMBOLS ?= 200000
# seed:far-end phase:ppm
TWIN_TIMING_MM := 1:0:+100 1:0:-100 3:0:+100 3:0:-100 2:0.25:-100 2:0.5:-100
TWIN_TIMING_GARDNER_RUNS := 1:0:+100 1:0:-100 3:0:+100 3:0:-100
TWIN_TIMING_LOOP := --loop 1 --steps twin --follow twin --write MSE_THR=0xFFFF1000
TWIN_TIMING_GARDNER := --timing detector=6 --timing pinned=0 --timing pre_value=0 --hold 0 --timing close_mse=0
twin-timing: $(TWIN_DIR)/twin_study
	@{ for run in $(TWIN_TIMING_MM); do echo "mueller-mueller $$run" | tr ':' ' '; done; \
	  for run in $(TWIN_TIMING_GARDNER_RUNS); do echo "gardner $$run $(TWIN_TIMING_GARDNER)" | tr ':' ' '; done; } \
	| xargs -P $(JOBS) -L 1 sh -c 'detector=$$1; seed=$$2; phase=$$3; ppm=$$4; shift 4; \
	    log=$(TWIN_DIR)/timing.$$detector.$$seed.$$phase.$$ppm.log; \
	    $< --test slave --cable c1000 --seed $$seed --symbols $(TWIN_TIMING_SYMBOLS) --ppm $$ppm \
	      --chan far_phase=$$phase $(TWIN_TIMING_LOOP) "$$@" > $$log; run=$$?; \
	    sed -n "s/^RESULT /$$detector $$seed $$phase $$ppm result /p; s/^LOOP /$$detector $$seed $$phase $$ppm loop /p" $$log; \
	    test $$run -eq 0' sh \
	  > $(TWIN_DIR)/timing.rows; status=$$?; sort -s -k1,1r -k2,2n -k3,3n -k4,4r -k5,5r $(TWIN_DIR)/timing.rows; \
	awk -v symbols=$(TWIN_TIMING_SYMBOLS) -v mm='$(TWIN_TIMING_MM)' -v gardner='$(TWIN_TIMING_GARDNER_RUNS)' \
	    -v data_limit=60000 ' \
	  BEGIN { listed = split(mm, list, " "); for (i = 1; i <= listed; i++) { gsub(":", " ", list[i]); \
	      runs["mueller-mueller " list[i]] = 1; total_mm++ } \
	    listed = split(gardner, list, " "); for (i = 1; i <= listed; i++) { gsub(":", " ", list[i]); \
	      runs["gardner " list[i]] = 1; total_gardner++ } } \
	  { run = $$1 " " $$2 " " $$3 " " $$4; key = run " " $$5 } \
	  !(run in runs) || (key in seen) { print "twin-timing: unparsed or unexpected row: " $$0; bad++; next } \
	  $$5 == "result" && NF == 23 && $$6 == "slave" && $$14 == "twin_data_at" && $$15 ~ /^-?[0-9]+$$/ \
	    && $$18 == "errors" && $$19 ~ /^[0-9]+\/[0-9]+$$/ && $$20 == "symbols" && $$21 ~ /^[0-9]+$$/ \
	    { seen[key] = 1; full[run] = 1; data[run] = $$15; split($$19, count, "/"); errors[run] = count[2]; \
	      checked[run] = $$21; next } \
	  $$5 == "result" && ($$0 ~ / result slave c1000 too few symbols to measure \([0-9]+\)$$/ \
	    || $$0 ~ / result no CONVERGE: phase [0-9]+ cause [0-9]+$$/) { seen[key] = 1; data[run] = -1; next } \
	  $$5 == "loop" && (($$6 == "closed_at" && $$8 == "steps" && $$9 ~ /^-?[0-9]+$$/ && $$10 == "expected") \
	    || $$0 ~ / loop no tap record for the measured symbols$$/) { seen[key] = 1; next } \
	  { print "twin-timing: unparsed or unexpected row: " $$0; bad++ } \
	  END { for (run in runs) { \
	      if (!((run " result") in seen)) { print "twin-timing: no result row for " run; bad++; continue } \
	      if (full[run] && !((run " loop") in seen)) { print "twin-timing: no loop row for " run; bad++ } \
	      if (run !~ /^mueller-mueller /) { if (data[run] >= 0) reached++; continue } \
	      if (data[run] < 0) { print "twin-timing: no twin DATA on " run; bad++; continue } \
	      if (data[run] > data_limit) \
	        { print "twin-timing: twin DATA " data[run] " symbols after probe end on " run " (" data_limit " allowed)"; bad++ } \
	      if (errors[run] != 0 || checked[run] < symbols) \
	        { print "twin-timing: " errors[run] " twin errors in " checked[run] " symbols on " run " (0 in " symbols " needed)"; bad++ } } \
	    if (bad) { print "twin-timing: FAILED with " bad " faults"; exit 1 } \
	    printf "twin-timing: every row present, Mueller-Mueller reached DATA with no symbol errors on all %d runs, " \
	      "Gardner (rejected) reached DATA on %d of %d\n", total_mm, reached, total_gardner }' \
	  $(TWIN_DIR)/timing.rows || status=1; exit $$status

# Slave acquisition over the far-end phase at m_c (the far end's launch grid
# is moved to each phase when CONVERGE begins), with the slave's FFE reload of
# Timing recovery (TWIN_RELOAD empty runs without it). The model's CONVERGE
# timeout and LOSS_THR are raised so that only the twin decides, and the
# reload is given LOSS_THR's reset value as its limit. Every run must reach
# DATA on the twin within TWIN_ACQUIRE_LIMIT symbols of m_c and make no
# symbol error. Columns: cable, ppm, seed, far_phase, phase at m_c, the far
# pulse's peak after our phase-0 sample in cycles, reload, end of
# acquisition and DATA in symbols from m_c, slicer SNR over the first 2,000
# DATA symbols, errors, checked symbols, the largest movement of the loop
# phase in steps within 2,500 symbols from m_c + 7,000 on, the main tap at
# the end and the mse of the check.
TWIN_ACQUIRE_CABLES ?= short:1 short:2 short:3 short:4 c300_stub:1 c300_stub:2 c300_stub:3 c300_stub:4 \
  c1000:1 c1000:2 c1000:3 c1000:4 c_tail:1 c_tail:2
TWIN_ACQUIRE_PPMS ?= +100 -100
TWIN_ACQUIRE_SYMBOLS ?= 20000
TWIN_ACQUIRE_LIMIT ?= 20000
TWIN_RELOAD ?= --timing reload_at=4096 --timing reload_test=2 --timing reload_limit=16384 --timing reload_gears=1
twin-acquire: $(TWIN_DIR)/twin_study
	@for run in $(TWIN_ACQUIRE_CABLES); do for ppm in $(TWIN_ACQUIRE_PPMS); do for phase in $(TWIN_PHASES); do \
	  echo "$$run $$ppm $$phase" | tr ':' ' '; done; done; done \
	| xargs -P $(JOBS) -L 1 sh -c 'timeout 600 $< --test slave --cable $$1 --seed $$2 --ppm $$3 --mc-phase $$4 \
	    --symbols $(TWIN_ACQUIRE_SYMBOLS) --loop 1 --steps twin --follow twin \
	    --write MSE_THR=0xFFFF1000 --write CONVERGE=0x00400AFF $(TWIN_RELOAD) | sed -n "s/^ACQ //p" | grep . \
	    || echo "$$1 $$3 $$2 - $$4 failed"' sh > $(TWIN_DIR)/acquire.rows; \
	sort -k1,1 -k2,2 -k3,3n -k5,5n $(TWIN_DIR)/acquire.rows; \
	awk -v limit=$(TWIN_ACQUIRE_LIMIT) -v total=$$(( $(words $(TWIN_ACQUIRE_CABLES)) * $(words $(TWIN_ACQUIRE_PPMS)) * $(words $(TWIN_PHASES)) )) ' \
	  NF != 15 || $$9 !~ /^-?[0-9]+$$/ { print "twin-acquire: failed or unparsed row: " $$0; bad++; next } \
	  { rows++; if ($$9 > worst) { worst = $$9; worst_run = $$1 " " $$2 " seed " $$3 " phase " $$5 } \
	    if ($$13 > move) { move = $$13; move_run = $$1 " " $$2 " seed " $$3 " phase " $$5 } } \
	  $$9 < 0 || $$9 > limit || $$11 != 0 { print "twin-acquire: DATA at " $$9 ", " $$11 " errors on " $$1 " " $$2 " seed " $$3 " phase " $$5; bad++ } \
	  END { printf "twin-acquire: %d of %d rows, slowest DATA %d (%s), largest movement %.1f steps (%s)\n", \
	      rows, total, worst, worst_run, move, move_run; \
	    if (bad || rows != total) { print "twin-acquire: FAILED with " bad " faults"; exit 1 } }' $(TWIN_DIR)/acquire.rows
