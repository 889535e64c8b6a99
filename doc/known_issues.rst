Known issues
============

This list holds every test that fails, every target that is missed and every
feature that is not built yet, one line and a reason each. Work may land with
them. A release has all its features and no known data corruption or hang.

Every feature of the requirements is built, and every test of the suite passes.

Missed targets
--------------

One target cannot be measured as the requirements state it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - 55 dB after 50,000 symbols of LMS on c1000_open
     - The target is stated with the far end transmitting, and the open line has
       none (its table's far-end response is zero). ``probe_init`` takes the figure
       with the line silent instead and prints it beside the target without
       checking it: 47.91, 48.19 and 47.13 dB on seeds 7, 11 and 13, against
       47.96 dB initial (``make test TEST=probe_init CABLE=c1000_open SEED=7``,
       and 11 and 13).

Limits of the verification
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - assumptions of the proofs
     - The lane proofs assume that every bank head holds a correlation sum within
       27 bits at the load pass, which the requirements' bound on the period sum
       gives and an assertion checks in simulation, because no proof of the
       correlation pass states it. The echo tail (``hek_ectail``) has no proof of
       its own, and its arithmetic is checked by its own unit testbench, the EC
       unit testbench and the top-level tests. The LOAD and HOLD bounds are proved
       under an assumption on the block results of ``hek_rxfront`` (at most one a
       slot, and the next within 64 slots), which is checked in simulation only.
   * - gate-level tests beyond reset
     - Synthesis drops the slicer's data bit and the low 13 bits of err from
       hek_dfe's port because no unit reads them, so the testbench's slicer stream
       cannot be compared on the netlist and only ``reset_apb`` and ``retries`` run
       on it.

Weaknesses
----------

- The unit testbenches were written by the designers of their units from the
  specification. Their expected values are independent code, but not an
  independent reading. The top-level tests and the reference model are, and so is
  the echo tail's testbench, which was written from the specification and its
  neighbours' port timing without the unit's body.
- The cell area is 99.2% of the limit by ``make synth`` (99,202 NAND2), against the
  plan's estimate of about 87.6%, so the margin is 798 NAND2. The echo tail
  (``hek_ectail``, 5,074 NAND2) took about twice its budget of about 2,500. The
  Mueller-Mueller loop brought ``hek_timing`` from about 2,000 to 2,756 NAND2, and
  the slave's reload added about 220 more, most of it the 21-bit sum of the main
  tap measurement, which can no longer use the integrator because the slave's loop
  runs during its window (3,008 now). In the timing loop the shift of u by the gain
  costs about 500, the queue of the pairs' cycle ages about 200 and the queue of
  their settings about 210, which the exactness of the step rule and of the
  settings after a cut slot needs. The lane ALU written as a plain adder, and the
  gear lookup from masks, which the EC, FFE and DFE now share, saved about 1,000
  NAND2 with no change of behaviour (the old and new lane, DFE and EC control
  modules were proved equivalent with eqy). Synthesis
  results move by a few hundred NAND2 with RTL edits that leave the logic alone, so
  a small change elsewhere can still take the total past the limit.
- Synthesis aims at 85% of the period. At the full period it gives spare time back
  for area until its own layout estimate is just met, and the slack with ideal
  clocks then moved by up to 1 ns between runs of nearly the same RTL.
- With ideal clocks the slack of ``make synth`` is +0.76 ns. The thinnest paths in
  earlier runs were the load constant in ``hek_ecctl`` (from the phase select
  through the ten-term sum into ``load_q``), which measured +0.24 to +0.77 ns
  over several runs, and the DFE's MSE (+0.11 to +0.82 ns), against about +1.3 ns
  for the lane ALU paths. They move with small changes to the RTL elsewhere. The MSE gate's compare with
  ``GATE_THR`` first sat in ``hek_dfe`` beside the estimate, and the MSE path then
  had -0.11 ns, so the compare sits in ``hek_probe``. These paths are the next
  ones to restructure.
- The layout carries 5,965 hold buffers (44,402 um2, ``make pnr``), and 4,547 of
  them sit on the word-to-word shifts of the lane banks, flop to flop with no
  logic between. Such a path would pass without its buffer. In an earlier layout
  of the same banks, taking the buffer's delay off the routed timing of 294 of
  these paths left 0.02 to 0.10 ns of hold slack at the fast corner (0.07 ns typical), but the repair buffers every path
  below its margin of 0.1 ns (``HOLD_SLACK_MARGIN``). With a margin of 0.05 ns
  (``make pnr HOLD_SLACK_MARGIN=0.05``) 148 buffers (1,961 um2) were placed and
  every slack stayed positive. The margin was not changed. Storing the lane
  banks by bit slice, so that both flops of every shift sit behind one clock
  gate, was also tried and made no difference (6,077 buffers, and 147 with the
  smaller margin), because the skew between the gates of a bank is only about
  0.02 ns once the clock tree is built.
- The master's margin at DATA entry is small. Before the MSE gate its slicer SNR
  over the first 2,000 DATA symbols of the start-order tests on c1000 was 20.3 to
  20.9 dB. With the gate it was 24.1 to 33.1 dB in the nine start-order
  tests (lowest in ``make test TEST=order_master_resid CABLE=c1000 PPM=0
  SEED=6``) and 24.7 to 30.8 dB over the 56 sweep points, against the 22 dB that
  every ``link``, ``link2``, start-order and sweep test now checks at both ends.
  Over the same tests the slave had 24.2 to 30.4 dB, and no end's gate ran out.
  Each figure comes from one seed.
- The specification leaves open the cycle of slot m + 2 in which symbol m is
  judged against ``DATA_THR``, ``GATE_THR``, ``GATE_WINDOWS``, ``LOSS_THR`` and
  ``ACT_MIN``, so a test cannot time a write to a given symbol inside that slot.
  The model judges in the last cycle of the slot, while the RTL compares all but
  ``GATE_WINDOWS`` a few cycles into it, so a write inside the slot can make the
  two differ by one symbol. The top-level tests therefore make bad symbols from
  the line, and the model's own checks, which write the thresholds in slot cycle
  0, follow the model's choice.
- In the phase sweep the slave's figure over its first 2,000 DATA symbols is the
  same at every point of one cable and offset, because the sweep delays only the
  slave-to-master path and the slave enters DATA before the master. The sweep
  varies the master alone.
- The run figures of the start-order tests and the sweep cover only their short
  runs (2,000 and 5,000 checked decisions), so at the master they hold nearly the
  same symbols as the entry figure.
- START, STOP, strobe loss and link loss around a wait of the MSE gate, a write of
  ``GATE_WINDOWS`` during a wait, and ``GATE_EXPIRED`` being kept or cleared by
  them are checked on the model alone (``make model-test``). Against the RTL, the
  top level runs the bound (``gate_bound`` and ``gate_bound_max``) and the timeout
  held off during a wait (``gate_timeout``), each on one seed.
- The gate checks of ``make model-test`` count DATA entry with code written from
  the same reading of the specification as the model.
- A far end that falls silent while the MSE gate waits lets the gate pass: with
  every decision 0 the slicer error is small, so the mse falls below ``GATE_THR``
  within about 66 symbols while the last finished activity window is still
  active. DATA then begins with ``LINK_UP`` and ends in link loss with
  ``LINK_DOWN`` when the next window ends inactive. The DATA rule without the
  gate has the same hole, and the link-loss rule ends it within one activity
  window, so the gate was left as it is.
- ``make twin-master`` runs one seed at 0 ppm. With the MSE gate at its defaults
  its lowest rows over the first 2,000 DATA symbols are c1000 at far-end phases
  0.375 and 0.875 (24.9 and 25.6 dB), and the longest wait of the gate is 11,165
  symbols, at 0.875. With the gate passed at once (``make twin-master
  TWIN_GATE=0xFFFF``) the same sweep gave 18.4 to 20.8 dB at three c1000 points,
  which that target now fails.
- The echo-tail study (``make twin-tail``) switches the residual check off, and
  with the far end silent it raises the channel's noise to -20 dB of the echo for
  HOLD alone, so that a cable without a far end can leave HOLD. The DC loop and
  every LMS hold in HOLD, so no figure it prints depends on that noise. Its fixed
  point tail runs on the twin's double-precision echo canceller, and its LMS takes
  the sign of the twin's residual. Its PN-seed sweep and offset rows run
  channel seed 7 only.
- No simulation of the RTL drives k_p into its 26-bit limit. The EC unit
  testbench runs one attempt with a step of 1 to 1/4 LSB, but its residual is not
  correlated with u, so k_p only walks and 0 of its LMS steps saturate. The
  assertions of ``hek_ectail`` check every step of k_p against the saturated exact
  sum, and the model's own checks cover the rule (``make model-test``).
- The tail's initial figure on c1000_open depends on ``PN_SEED``. With the former
  reset value 0x7FFF it is 43.5 dB, below the 45 dB target, and over ten seeds
  it spreads from 43.5 to 52.5 dB, with four of the ten below 45 dB (``make
  twin-tail``, PN-seed sweep). Firmware that writes its own seed can miss the
  target on the open line.
- With ``PN_SEED`` 0x7FFF the tail costs up to 2.3 dB of the twin's initial
  ERLE on the cables without a tail beyond the span (short at 77.7 against 80.0
  dB), about -80 dB of the echo, because the first filter pairs see the
  unbalanced start of the sequence. The reference model's own initial figures on
  those cables are 70 to 77 dB with that seed (``make twin-tail``, column
  init_ref).
- A large ADC offset still reaches the tail's gain. On the short cable a raw
  offset of 300 LSB costs 2.1 dB of initial ERLE and 600 LSB costs 6.4 dB (72.7
  against 79.1 dB, about -74 dB of the echo), against the 0.5 dB allowed
  (``make twin-tail``, rows dc300 and dc600). The cause is the load pass's
  constant 32,865, which leaves the period's DC estimate 8.8e-6 of the offset low,
  so the load constant C_p that the gain uses carries about 0.29 LSB per LSB of
  offset. A more exact constant would remove it and was not built, because it
  lengthens one of the load pass's thinnest timing paths.
- ``POLE`` 12 to 15 leave 5 to 37% of a cold start in u after the warm start, and
  their P_p saturates at a raw offset of 352 to 1,127 LSB, which leaves a false
  tail (``make twin-tail``, rows reach).
- The converged ERLE with the far end transmitting is 56.42 to 57.05 dB on c_tail
  and 57.06 to 57.78 dB on short over seeds 7, 11 and 13, within 1.5 dB of the
  55 dB target (``make test TEST=probe_init CABLE=c_tail SEED=13``, and the
  other seeds and short).
- At the reset ``TAIL_STEP`` 18 the tail costs at most 0.04 dB of the converged
  ERLE with the far end transmitting, on c_tail with seed 7 (57.05 against 57.09
  dB) and on c1000 with seed 13 (61.04 against 61.08 dB), and at most 0.07 dB of
  an initial figure (short, seed 7, 77.34 against 77.42 dB). On the line without
  echo it raises the residual error power after LMS by 0.13, 0.16 and 0.06 dB on
  seeds 7, 11 and 13 (``make test TEST=probe_init CABLE=c_noecho SEED=11``, and
  the other cables and seeds). That is within the 0.5 dB allowed, but several
  times the 0.01 to 0.04 dB that the twin's table in the specification gives for
  the same seeds, so the table understates what the block loses there.
- The cover points of the MSE gate count good symbols from ``eq_status`` of
  ``hek_top``, which the specification does not name among its probe points, and
  apply the equalizer hold themselves. ``c_gate_passed_late`` asks for 256 symbols
  of waiting, a little more than the one window end that the bound counts.
- The reference model predicts readback completion, TDR completion and a few
  status bits only within bounds, so the testbench masks those bits for a few
  cycles after they can change.
- ``make test`` runs in Verilator. The same testbench builds in the simulator, whose
  name and ``SIM`` value are given in ``tools/README.rst``, and it was run there for
  single tests only.
- The coverage run takes 11 of the 71 link testbench lines (every start-order test,
  ``link2`` on c1000 at +100 ppm and ``gate_bound_max``) to keep CI near half an
  hour. ``gate_bound_max`` added 192 seconds of test time to a run of ``make
  coverage JOBS=3`` (335 seconds when run beside the other two gate tests), which
  the CI time below does not include yet. The other ``link2`` lines, the
  lone-end tests and three sweep points reached nothing more when they were run on
  the coverage build, but the other 53 sweep points were not run there.
- Line and branch coverage hardly tells the link tests apart from the
  single-instance ones. They added 4 lines, 6 branch arms and one unit cover
  point, because the single-instance tests run the same statements with smaller
  counts (HOLD ends after 2 loud blocks there).
- The single-instance tests end HOLD after two loud blocks of the channel's
  far-end source (``PEER_BLOCKS`` = 2). The full count of 548 runs only in the link
  testbench.
- The single-instance testbench's stand-in for a master's probe cannot follow a
  START in DATA or a quick STOP and START in slave mode, so ``retrain_slave`` and
  ``link_all`` drive the far end themselves.
- The testbench compares the phase-step stream on its directions alone, so a step
  issued a slot early or late passes unless it changes the order of manual and loop
  steps. Only ``loop_cut`` and ``loop_cut_late`` compare the slot of every step
  with the model's.
- The slave's acquisition rests on the double-precision twin and on one channel
  seed per cable in the RTL. ``make twin-acquire`` runs 224 slaves (short, c300_stub
  and c1000 on four seeds, c_tail on two, eight far-end phases at m_c, +100 and
  -100 ppm), and the suite runs 48 slaves on seed 60 (``slave_phase_0`` to
  ``slave_phase_7`` on short, c300_stub and c1000) and nine drawn start orders of
  two blocks. 32 more drawn start orders (seeds 100 to 131, four of each order on
  short and c300_stub, not in the suite) all linked, with the slave in DATA 3,685
  to 8,436 symbols after m_c. On these cable tables only short and c_tail start half a symbol off
  at eighths of a symbol, and c300_stub never did. The line models of two
  first-order sections that first showed the fault were not built.
- The reload is decided once per attempt, on one mse value and one comparison of
  the two phases, and a wrong reload has no second chance. In the twin grid 3 of
  its 18 reloads came where no hang was, and one of them took the slave from 5,811
  to 9,357 symbols to DATA. On c1000 with channel seed 7, outside that grid, two
  runs at +100 ppm reloaded and entered DATA 17,397 and 21,451 symbols after m_c,
  with up to 23.4 steps of movement after m_c + 7,000 (``make twin-acquire
  TWIN_ACQUIRE_CABLES="c1000:5 c1000:6 c1000:7"``), and that seed is slow without
  the reload too.
- The twin's reload (``make twin-acquire``) is the rule as first written: it
  compares the mse with 16,384 as a limit given on its command line, and leaves out
  the phase condition at slot m_c + 4,096 and the later hold end for good symbols,
  which the review added. Its figures in the specification come from that form.
- DATA, STOP or START at slot m_c + 4,096, and readback around the reload, are
  checked in the FFE and DFE unit testbenches and the model's own checks only. The
  top-level tests reach the reload only on the line (``slave_phase_1`` and
  ``slave_phase_2`` on short, and others).
- The master's reload at m_c + 8,192 has the gap that the slave's rule closes by
  its phase condition: for an attempt that ends exactly at slot m_c + 8,192 the
  specification does not say whether the taps are reloaded, so readback after it
  is not specified.
- The settings table's gains row holds for the default gains only. With the
  Mueller-Mueller loop but without its acquisition gain, ``KI_SHIFT`` 11 with
  ``KP_SHIFT`` 3 or 4 let the phase run away on some twin runs, and other gains
  were not measured with the acquisition gain. ``FFE_MAIN`` 0 or 1 in slave mode
  never reached DATA on the 1,000 m cable in the twin, and nothing but the
  settings table keeps firmware from writing them.
- At the top level the front end never forms a held phase-1 sample ahead of a
  held phase-0 sample (unit cover point ``c_phase1_older`` is 0 in ``make
  coverage``): in ``loop_cut_late`` the cut frees the waiting phase-0 sample first,
  so the phase-1 sample forms before the next phase-0 sample is held. That order
  is run in ``hek_rxfront_tb`` only.
- Two loop steps meet in one slot only after a slot cut by an extra strobe or
  after the strobes stop. The specification then issues the earlier symbol's step
  and drops the other, and drops a step whose slot ends before its cycle 2, so
  the phase can lose a step in an attempt that the spacing check or strobe loss
  has already ended.
- ``hek_timing_tb`` leaves out the cut-slot cases that a comment in it calls
  unspecified. The specification now gives them a step slot, and ``loop_cut``
  runs three of them at the top level.
- With ``TAIL_EN`` clear the assertions of ``hek_ectail`` check its adder on u
  only, because the product steps then run on the FFE's stale sum. A START
  taking effect between slots while the strobes have stopped in CORRELATE is
  covered by reasoning only.
- The write rules around slot starts and CONVERGE entry are checked on the model
  alone (``make model-test``): HEK_STEP in slot cycles 0 to 2 and 8 and 9,
  HEK_BACKOFF in the three cycles before a slot start, ``UNIT`` changed during
  BACKOFF, EC_FREEZE in slot cycles 6 to 8, FFE_FREEZE and DFE_FREEZE in a strobe
  cycle, a QUIET timeout of 0 after an entry between slots, and DFE readback
  requested from m_c - 12 to m_c + 1. Against the RTL, ``step_in_lms`` and
  ``tail_exact`` write HEK_STEP in slot cycles 8 and 9, and ``slots``,
  ``strobe_glitch`` and ``strobe_loss`` write HEK_BACKOFF at random cycles before
  a failure, without aiming at the two cycles before a slot start.
- No test makes two 9-cycle slots in a row. A slot is 9 cycles long when a phase
  step moves a strobe across a clock edge, which a step of 1/64 symbol does once
  in six or seven steps, and at most one step is issued per slot.
- Two surviving mutants are waived, not proved: M05 and M11 change reset values
  that are overwritten before they are read, but the k-induction proofs did not
  finish.
- M40 is killed only by ``hek_ectail``'s own assertion ``a_sum_exact``, because its
  line lies in the assertion model inside ``ifndef SYNTHESIS``. The tail's unit
  testbench passes with it when assertions are off. ``mutate.py`` offers such lines
  like any other, so a later draw can again land on checking code.
- ``draw.sh add`` brings each kind back to 15 rows, but the table holds 16 of each
  after M35 and M36 left it (their lines went with the main tap measurement's move
  out of the integrator). Rows that leave are therefore replaced only once two of
  one kind have left.
- ``hek_ectail`` reads the FFE's product sum later than the cycle after its request
  and relies on the FFE holding the sum until the next request. The comment on
  ``hek_mul_req_t`` says only that the sum comes a cycle after the request. With
  another value on the sum after that cycle, the tail's unit testbench saw k_1
  wrong after the load, so it holds the sum as the FFE does.
- In slot cycle 0 of slot 0 of an attempt ``hek_ectail`` still shows the previous
  attempt's k_p on its gain port and clears it a cycle later. The specification
  sets k_p to 0 at slot 0 without naming the cycle, and says that k_p changes only
  at slot boundaries. A ``HEK_TAIL_GAIN`` read that takes the port's value in that
  cycle would return the old gain. The tail's unit testbench accepts either value
  there.
- The DFE and timing unit testbenches repeat the same checking and random number
  helpers, which could be shared, and the echo tail's testbench repeats the slot
  length draw and parts of the slot driver of the EC unit testbench.
- The accumulator proof of the lanes climbs the reduction tree through statements
  about each of its adders, which were written from the RTL and name its internal
  signals. The accumulator property itself compares with sums computed from the
  specification, but a change of the tree's structure needs new statements.
- The phase of the far end printed by ``link2`` is taken at the end of the test,
  after a failing end has left DATA, so for a failing run it can be stale.
