Verification plan
=================

The block is checked at the top level against one bit-exact, transaction-level
reference model written in C from the interface specification. The testbench is
SystemVerilog with APB and PCS bus-functional tasks and runs the channel model,
the reference model and the double-precision twin in lockstep through DPI-C. Each
cycle the channel turns the block's DAC symbols and phase steps into ADC strobes
and samples, the model sees the same inputs, and a scoreboard compares every
stream of the model with the block in order. The units with the most state have
small testbenches of their own, with expected values computed in the testbench
from the specification's formulas.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - part
     - where
     - what it does
   * - testbench
     - ``dv/tb``
     - clock, reset, APB and PCS tasks, watchdog, scoreboard, tests
   * - channel
     - ``dv/c/hek_channel.c``
     - hybrid and cable echo, insertion loss, far-end PAM3 source at its own clock,
       noise, ADC offset and clipping, phase interpolator, strobe timing
   * - cable tables
     - ``dv/tests/cases``
     - echo and far-end responses written by ``dv/scripts/gen_cables.py`` from
       RLGC values
   * - reference model
     - ``dv/c/hek_model*.c``
     - every computation of the specification, bit for bit, the echo tail in
       ``hek_model_tail.c``
   * - twin
     - ``dv/c/hek_twin.c``
     - the same DSP in double precision, to bound the fixed-point loss
   * - unit testbenches
     - ``dv/unit``
     - the phase machine, the echo canceller core, the echo tail, the front end and
       FFE, the DFE, the registers

Compared streams
----------------

The scoreboard compares the phase at every slot start, the DAC symbol of every
slot, every TX request, every residual, every equalizer input, every FFE output,
every slicer result (q, d and err), every decision delivered to the PCS, every
phase step and every interrupt event. APB reads are compared under the model's
mask of bits it predicts exactly at that cycle. The first mismatch stops the test
with its seed, cycle, slot, stream, index, expected and observed values.

The model has directed checks of its own (``make model-test``). For DATA entry
they count good symbols and run the MSE gate themselves on the model's slicer
stream, with the register settings that each case writes, and compare the first
DATA slot, ``GATE_EXPIRED`` and the CONVERGE timeout slot with the model's.
The cases are a pass on the threshold in both roles (the master after a wait), the
specification's own example of a bound of two windows, a bound of 0, a bound
shortened by a write during the wait, a bad symbol that ends a wait and a second
wait with its own bound, ``GATE_EXPIRED`` kept through link loss, strobe loss and
STOP and cleared by START, a START during a wait, and the CONVERGE timeout held
off while a wait runs and taken one slot after a bad symbol ends it.

For the slave's reload from half a symbol off the checks work the taps, the DFE,
the held updates and the gears after a reload out by hand from the model's own
sample and error streams, on a line made for it and on symbols given one at a
time. They cover an mse of 16,383 and 16,384 after m_c + 4,092, a tie of the two
phases, the window's first and last pairs, DATA and STOP at slot
m_c + 4,096 and STOP one slot later, ``FFE_MAIN`` 15, the freeze bits, master
mode, and the good symbols around m_c + 4,095 and m_c + 5,120 with and without a
reload.

Tests
-----

``make test TEST=name CABLE=cable PPM=ppm SEED=n`` runs one test and ``make test``
runs the suite in ``dv/tests/suite.txt``. Every test is self-checking and runs
from a random initial state with assertions on.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``reset_apb``
     - reset values and access types of every register, PSLVERR cases, W1C and
       event collisions, an access straddling reset, an access in the first cycle
       after reset
   * - ``startup_master``
     - startup to DATA in master mode on the echo-free and short cables, decisions
       against the far-end source, the model throughout
   * - ``slots``
     - model comparison with 9, 10 and 11-cycle slots and 4-cycle gaps made by
       manual phase steps
   * - ``strobe_glitch``
     - a missing, an extra and an early strobe in each phase
   * - ``strobe_loss``
     - strobes stop in each phase, then START, then STOP
   * - ``retrain``
     - START in DATA, no symbol or decision repeated or torn
   * - ``pcs_once``
     - every PCS symbol taken reaches the DAC once and in order
   * - ``retries``
     - failed attempts until FAIL, then START trains again
   * - ``probe_init``
     - initial ERLE, load slot and ERLE after 50,000 symbols of LMS with the far
       end on, against the targets, beside the model's and the twin's figures,
       once without the echo tail and once with it on the same line (below)
   * - ``exact_taps``
     - with no noise and an echo on the ADC grid, every loaded tap read back over
       APB equals the true echo within one LSB, at converter latency 0 and 7
   * - ``link``
     - slave-mode startup to DATA, slicer SNR and symbol errors at +-100 ppm, with
       the echo transient of every phase step present in the channel, and the
       slicer SNR from DATA entry on (below)
   * - ``link_loss``
     - the far end stops in DATA, and the block goes to IDLE with cause LINK_LOSS
   * - ``readback``
     - EC, FFE and DFE words read in several phases against the model's words and
       the capture bounds, also with the strobes stopped

``probe_init`` runs the block twice. The first pass writes ``TAIL_EN`` 0, then
the block is reset and the channel is opened again with the same seed, so the
second pass, with the tail at its reset settings, sees the same ADC samples, far
end and PCS symbols. A hash of every ADC sample up to the end of each ERLE window
must be the same in both passes, or the comparison is not fair and the test
fails. The second pass must meet the targets, and its initial and converged
figures may be at most 0.5 dB below those of the first. The TDR result must be
the same in both, and k_p read after the load must be the least-squares gain of
the cable table's own echo beyond the span for the pole, within 5% plus 1/64 LSB,
so that an open line's tail is found and c_tail's reflection in the last four
taps does not become one. On c_noecho, which has no echo, the figures are the
residual error power instead and the targets do not apply. c1000_open has no far
end (its table's far-end response is zero), so the residual check cannot pass
without the tail and the first pass ends after its initial window. With the tail,
noise 20 dB below the echo stands in for the two loud blocks that end HOLD, because
nothing else can end it, and the line is silent again before CONVERGE. HOLD
adapts nothing, so the noise leaves no trace. The figure after LMS is then taken
with the line silent. It is printed beside the 55 dB target, which is stated with
the far end transmitting, and not checked against it.

The far end of these tests is the channel's PAM3 source, not a second block, so
it has no probe of its own. A master listens for it in HOLD, so the source starts
when the master enters HOLD, and the tests set ``PEER_BLOCKS`` to 2 so that HOLD
ends after two loud blocks instead of the 548 that a real slave's probe needs. A
slave waits in QUIET for a master's probe, so there the source stands in for one.
It sends for 520 blocks from the third block of QUIET on and then stays silent
until the slave reaches CONVERGE, and the tests set ``SLAVE_QUIET`` to 2. The
FFE main tap is left at its reset value, because a master picks the stronger
phase itself.

Slicer SNR from DATA entry
--------------------------

The slicer SNR is taken from the slicer probe point over the symbols of DATA pairs
(the probe's data flag). With err[m] = q[m] - 8192 d[m] and the far end's PAM3
symbols equally likely at +-8192, it is

    SNR = 10 log10((2/3) * 8192^2 * N / sum of err[m]^2)

over N symbols, so it counts every symbol, also one that would be decided wrongly.
``dv/tb/hek_tb_data_snr.svh`` keeps two figures per block: the first 2,000 DATA
symbols after each DATA entry, and every DATA symbol of the run. A DATA stretch
starts with the first DATA symbol that follows a CONVERGE symbol, so a retrain
gets a figure of its own, and a stretch cut short before 2,000 symbols counts only
in the run's figure. ``link`` checks both figures at its one block, and ``link2``,
every ``order_*`` test and every ``sweep2_*`` point check them at both ends. Every
entry figure that is complete and the run's figure must be at least 22 dB, the
requirements' slave-mode target, and at least one entry figure must be complete.
Each test prints both figures and ``GATE_EXPIRED`` of each end, read from
``HEK_STATUS`` over APB and compared with the model.

Each test runs on the fixed cable and seed of its line in ``dv/tests/suite.txt``.
A test that fails for a reason outside the testbench stays in the suite, listed as
a known failure with its reason, and the known issues carry the same line.

The unit testbenches run with ``make unit`` (or ``make unit GROUP=ec``). Each has
its own reference code written from the specification and a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - group
     - testbenches
     - checks
   * - ``probe``
     - ``hek_probe_tb``
     - slot timing and pairing, strobe checks, PN15, the phase machine, commands,
       failures and retries
   * - ``ec``
     - ``tb_ec``
     - every estimate, the correlation words, the load, DC seed, TDR, LMS and
       readback, over a short and a full correlation window
   * - ``tail``
     - ``hek_ectail_tb``
     - u through the window products, k_p at the load and after every LMS step,
       t_p where the lanes take it, every ``TAIL_STEP``, cut slots, resets and
       every pole
   * - ``front``
     - ``hek_rxfront_tb``, ``hek_ffe_tb``
     - residual, DC loop, AGC, energy blocks, every FFE output, LMS and readback,
       every term of the main tap measurement, the master's reload and the slave's
       (moved, kept on the mse, kept on a DATA pair), and in two runs of ``hek_rxfront_tb`` the residuals in arrival order under
       extra strobes (one or two in a gap, at every slot cycle from 0 to 9) and
       the cut slots they make
   * - ``dfe``
     - ``hek_dfe_tb``, ``hek_timing_tb``
     - slicer, DFE taps and LMS, the zero taps and restarted hold after a slave's
       reload, MSE and activity, decisions, manual steps, the timing loop and the
       measurement sum beside it
   * - ``regs``
     - ``tb_hek_regs``
     - every register and field, collisions, PSLVERR cases, the straddling access

The echo tail's testbench drives ``hek_ectail`` alone. It stands in for the phase
machine, the EC control, the front end and the FFE's multipliers with the port
timing they have in ``hek_top``, which the testbench's first lines describe. Its
reference is the echo tail section of the specification, written in the testbench
with the formats as named widths. It reads k_p on ``gain_o`` in every cycle, t_0
and t_1 in slot cycles 0 and 1 of every filter slot, where the lanes start their
accumulators, and in every window slot it checks that the products of the
multiplier requests are v[n] times the pair's two raw samples, which is how u is
seen at the ports.

A run goes through 24 attempts. One has the whole correlation window and the others
shorten it by a jump of the slot index, as ``tb_ec`` does. Every pole loads a gain
once, and the PN seeds include 0, 0x4000, 0x0089, 0x7FFF and 0x0001. The attempts
drive raw samples that fill P_p to its limit and others that take K_p to its limit
with P_p below it, residuals that push k_p into its limits and hold it there, PCS
symbol runs that fill u and t_p, EC_FREEZE and TAIL_STEP that differ in slot cycle
3 from the cycles around it, cut slots in the window, in the load and gain slots
and in CONVERGE, resets in the window and in CONVERGE and during the warm start,
a second QUIET entry, and ends by STOP, retrain, strobe loss and START or STOP
between slots. Each end leaves an update pending that must land at the next slot
start. The testbench counts what it reached and fails when a case is missing.

``TAIL_STEP`` is drawn from all 32 values of its field. The reference takes 19 to
31 as 18, and the run fails unless every value has moved k_p at least once, so
the checks of k_p and t_p that follow hold the unit to that rule. A step
of 2^-18 LSB is first seen in t_p, because ``HEK_TAIL_GAIN`` shows only bits 25
to 10 of k_p. One attempt therefore pushes k_p with ``TAIL_STEP`` 16 to 31 in
slot cycle 3 for 4,000 slots, about four steps of the readback, and the run also
fails unless a value of 19 to 31 has moved the readback.

The load cannot saturate k_p, so the 26-bit limits are reached by LMS instead.
Two attempts push phase 0 up and phase 1 down with ``TAIL_STEP`` 0 to 2 in slot
cycle 3 in three draws of four, which takes k_p to its limits in a few hundred
slots. The run fails unless a step was clipped at each limit both while k_p sat
there and while the exact sum only just passed it, since either must leave t_p
without its correction. Each seed clips 560 to 610 steps at each limit, two of
them cut short (``make unit GROUP=tail``).

``make unit GROUP=tail`` runs two seeds of about 690,000 cycles and 1.6 million
checks each, in about 3.5 seconds each after a build of about a minute.

Three things are not checked. The load's saturation of k_p cannot be reached at the
ports, because the correlation part is at most 8,191 * 1,984 / 8 and the 19-bit
C_p adds at most 4 * 2^18, well inside 24 bits. No attempt makes u exactly 0, so
sgn(u) = 0 is not reached, and the LMS steps with sigma 0 come from residuals of 0.
In slot cycle 0 of slot 0 of an attempt the unit still shows the previous attempt's
k_p and clears it a cycle later. The specification sets k_p to 0 at slot 0 without
naming the cycle, so the testbench accepts either value in that one cycle and
counts it. Note also that bits 9 to 0 of k_p are never read directly. They are
checked only through t_p, which takes k_p >>> 2, and through their carries into
the readback.

Targets
-------

The targets are those of the requirements. Each measured figure is printed by the
test named beside it, and the README's results table names the make target.

.. list-table::
   :header-rows: 1

   * - target
     - measured by
   * - coefficients loaded within 33,000 symbols of probe start
     - ``make test TEST=probe_init``
   * - at least 45 dB ERLE on every cable, far end silent
     - ``make test TEST=probe_init CABLE=...``
   * - at least 55 dB ERLE after 50,000 symbols of LMS, far end on
     - ``make test TEST=probe_init CABLE=...``
   * - DATA within 60,000 symbols of probe end at +-100 ppm on c1000, SNR at least
       22 dB, no symbol errors in 200,000 symbols
     - ``make test TEST=link CABLE=c1000 PPM=+100``
   * - cell area at most 100,000 NAND2
     - ``make synth``

Mutants
-------

Thirty one-line faults were drawn once by ``dv/mutants/draw.sh``: 15 lines of
control logic and 15 of datapath, chosen with ``shuf`` on a fixed seed from every
line of the units that can take a fault, each fault being the first operator of
``dv/mutants/operators.txt`` that applies to the line. These are deliberate test
bugs. Each is applied to a copy of the RTL and run against the unit test group in
its row, and ``make mutants`` fails when a mutant survives without an excuse. The
table is ``dv/mutants/mutants.tsv``, with old text, new text and the test. A row
leaves it only if it does not build or its line is gone, and later draws only add
rows.

A survivor is excused by a proof of equivalence named in its last column, which
``make mutants`` runs again and requires to pass, or by a written waiver, of which
there may be two at most. The classifier of control and datapath lines is a word
list, so a few reset-branch lines were drawn as control. Their faults change only
a reset value that is overwritten before it is read.

A unit that came after the first draw gets its share with ``draw.sh unit NAME``.
For each kind it draws the number of rows that the unit's lines would have drawn
out of 15 among the lines of every unit, rounded, and at least one of a kind it
has lines of. The draw uses ``shuf`` on a seed made from the unit's name, the rows
are numbered from the next unused id, and they run against the unit's group in
``dv/mutants/tests.txt``. ``hek_ectail`` has 58 of the 442 control lines and 53 of
the 325 data lines, so it got two rows of each kind, M37 to M40, which were
committed before they first ran. ``make mutants MUTANTS="M37 M38"`` runs only the
rows named.

.. list-table:: Rows of ``hek_ectail`` (``make mutants MUTANTS="M37 M38 M39 M40"``)
   :header-rows: 1

   * - row
     - line, kind and operator
     - result
   * - M37
     - 72, data, ``sub_add`` on ``width - 1`` of a saturation limit
     - killed, k_p wrong after the load
   * - M38
     - 222, control, ``ge_gt`` on ``cycle >= Cycle3``
     - killed, k_p wrong after the load
   * - M39
     - 390, data, ``one_zero`` on ``decay = 1'b1``
     - killed, window products not v[n] times the samples
   * - M40
     - 648, control, ``ne_eq`` on ``pole.shift_b != '0``
     - killed by the unit's own assertion ``a_sum_exact`` only

Line 648 lies in the unit's assertion model, which synthesis does not see, so M40
changes the exact sum that ``a_sum_exact`` compares the adder with, and the
assertion fails in the first warm start. The testbench's own checks pass with this
fault (both seeds run with ``+verilator+noassert``). The candidate list takes lines
inside ``ifndef SYNTHESIS`` blocks like any other.

Corner cases
------------

These tests are in ``dv/tb/hek_tb_corner.svh`` and run on the single-instance
testbench like the others.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``far_mid_probe``
     - the far end starts during PROBE, the residual check fails with cause
       RESIDUAL at the slot worked out from the specification, the block backs off
       and the retry passes its check once the far end is silent, with a tail gain
       from its own period. On c1000_open, which has no far end, noise 20 dB
       below the echo stands in for it
   * - ``clip_probe``
     - the ADC clips during CORRELATE, the count passes CLIP_LIMIT, the attempt
       fails with cause CLIP at the first filter slot and the retry passes
   * - ``dc_fraction``
     - an ADC offset of 0.37 LSB with an echo 20 dB below full scale still gives
       45 dB initial ERLE, on c1000, and with the tail on c1000_open and short
   * - ``step_in_lms``
     - manual phase steps land in the update cycles of 9-cycle slots, and the model
       comparison stays exact
   * - ``retrain_slave``
     - START in DATA in slave mode at +100 ppm, no decision repeated or torn, and
       the block reaches DATA again
   * - ``reset_phases``
     - reset in every phase, an access in the first cycle after each reset, and an
       access that straddles reset
   * - ``link_all``
     - DATA on every cable in both modes with no symbol errors
   * - ``pcs_order``
     - every PCS symbol reaches the DAC once and in order at +100 and -100 ppm
   * - ``train_commands``
     - START and STOP in one write, and a START or STOP written over a pending
       one, with strobes running and with them stopped. STOP must win, a replaced
       command must leave no trace in the phase or RETRIES_LEFT, and the command
       that stays must take effect at the slot start or cycle the specification
       gives
   * - ``hold_timeout``
     - a master whose far end stays silent times out in HOLD after
       ``PEER_TIMEOUT`` * 1,024 slots, and after one slot for a timeout of 0. Each
       time it goes to BACKOFF with cause TIMEOUT and ATTEMPT_FAILED, and RETRIES_LEFT
       stays at 0
   * - ``converge_timeout``
     - with ``DATA_THR`` at 0 no symbol is good, so CONVERGE times out after
       ``CONV_TIMEOUT`` * 1,024 slots and uses the last retry. The next attempt,
       with a timeout of 0, leaves CONVERGE after one slot for FAIL with FAILED set

Echo tail
---------

These tests are in ``dv/tb/hek_tb_tail.svh``. Every residual is compared with
the model in all of them, so the tail's estimate is checked bit for bit in every
filter slot, and ``HEK_TAIL_GAIN`` is read against the model's k_p. The model
changes k_p at slot boundaries only, so such a read is checked in every bit, and
the tests count these exact reads by phase.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``tail_exact``
     - slave mode on c1000 at +100 and -100 ppm with ``TAIL_STEP`` 10: the tail
       through PROBE, LOAD, CONVERGE and DATA, bursts of manual steps in the
       update cycles of CONVERGE for 9-cycle slots (the timing loop holds during
       the bursts) and the timing loop's 9 and 11-cycle slots in DATA. k_p is read
       at the load (at least two exact reads), in CONVERGE (six) and in DATA (24),
       must move after the load, and the residuals of every CONVERGE and DATA slot
       are compared
   * - ``tail_freeze``
     - a pole drawn from the seed, ``TAIL_STEP`` 8 and ``PN_SEED`` 0 (which sends
       the sequence of state 0x4000) on c1000 in master mode. ``HEK_TAIL`` reads
       back as written, k_p moves with the LMS on, holds for 20 reads while
       ``EC_FREEZE`` is set and moves again after it
   * - ``tail_reset``
     - reset in the middle of CORRELATE on c1000_open, a write of ``HEK_TAIL`` in
       the first cycle after it, ``HEK_TAIL_GAIN`` at 0, then a new attempt on the
       former reset ``PN_SEED`` 0x7FFF, compared through the load and 1,000 filter
       slots, with k_p against the cable table's gain
   * - ``tail_step``
     - ``TAIL_STEP`` 31, 19, 18 and 17 in turn for 3,072 slots each on c1000_open
       with the far end silent. The testbench adds 48 LSB times the sign of the
       model's u to every sample of a CONVERGE or DATA pair, so the residual keeps
       the sign of u and every LMS slot moves k_p up by 2^-shift LSB. The test
       counts the slots and takes each one's sigma from the residual it saw, and
       every read of ``HEK_TAIL_GAIN`` (every 1,024 slots) must equal bits 25 to
       10 of k_p as counted, so 19 and 31 must move k_p exactly as 18 does.
       ``HEK_TAIL`` reads back 16, 19 and 31 as written
   * - ``start_in_correlate``
     - a master at reset settings on c1000 and short, with START taking effect
       at attempt slots L + 98, L + 99, a slot in the middle half of CORRELATE
       drawn from the seed, the last CORRELATE slot and L + 32864, so that the
       first QUIET slot runs a correlation pass while the tail's warm start
       begins. The block's assertions must hold, and each following attempt is
       compared through the load and 256 filter slots, with k_p read at the load
       and four EC taps read back
   * - ``tail_off_first``
     - ``TAIL_EN`` clear with ``POLE`` 9 and ``TAIL_STEP`` 12 in the first attempt
       after reset from the random initial state of the seed (four seeds on
       c1000). ``HEK_TAIL_GAIN`` must read 0 in LOAD and CONVERGE, six EC taps are
       read back after the load, and every residual is compared through the
       product steps of slot L + 32870 and 2,000 slots of CONVERGE

Timing loop
-----------

These tests are in ``dv/tb/hek_tb_timing.svh``. The slot offset of a loop step
from the symbol it is due from with slots of 9 to 11 cycles (3) is the constant
``LoopStepDelay`` there.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``loop_silent``
     - a slave on short with ``HEK_TIMING`` at 0x0B00 and ``AGC_BLOCKS`` 0 arms on
       the stand-in's probe, and its far end then stays silent. From the first
       CONVERGE slot the line carries the echo and 4 LSB rms of noise. Every
       decision of 30,000 symbols must be 0 (slicer probe point), CONVERGE must
       last through them, and no ``pi_step_o`` pulse may come
   * - ``loop_cut``
     - a slave on c1000 at +100 and -100 ppm with ``KP_SHIFT`` and ``KI_SHIFT``
       0 and ``DATA_THR`` 0, so that CONVERGE lasts and a step falls due from
       nearly every symbol. After eight slots with a step each, an extra strobe
       cuts slot m, one position per round. At slot cycle 2 the phase-0 strobe
       that follows closes the cut pair at slot cycle 4, and at slot cycles 5
       and 6 the extra strobe closes it itself. The channel takes no steps from
       slot m - 2 on, so the other strobes of slots m and m + 1 keep slot cycles
       4 and 9. The attempt must fail with SPACING into one slot of BACKOFF at
       m + 1 and QUIET at m + 2. Every slot from m to m + 6 is compared with the
       model's step stream both ways, slot and direction, and a round counts only
       with three model steps in that window, so the steps due from the symbols
       around the cut are checked against the specification's 18-cycle rule
   * - ``loop_cut_late``
     - the same with the extra strobe at slot cycle 7, two cycles before the
       next strobe, in two rounds, so that the second attempt runs from its
       first CONVERGE slot after a cut. Both tests read ``HEK_MSE`` in the
       QUIET after each cut, and ``HEK_MSE`` and ``HEK_AGC_DC`` in the IDLE
       before each later round, where the model knows every bit of both
   * - ``slave_phase_0`` to ``slave_phase_7``
     - a slave with every register but ``ROLE`` at reset, on short, c300_stub and
       c1000 at +100 and -100 ppm, whose phase-0 sample of pair m_c falls k/8
       symbol after the far end's latest launch. The test places the far end's
       launch grid at the first PROBE strobe, allowing for the ppm drift over the
       m_c pairs to that sample, and the channel's own figure at m_c must agree
       within 0.002 symbol. m_c must be the slot that the specification gives.
       The slave must enter DATA within 60,000 symbols of its probe end and
       within 24,576 symbols of m_c, half the default CONVERGE timeout, with at
       least 22 dB over its first 2,000 DATA symbols and no symbol error in
       10,000 decisions. Each run prints one ``SLAVE_PHASE`` line with the
       phase at m_c, where the pulse peak falls after the phase-0 sample, and
       the symbols from m_c to DATA

The model's own checks in ``make model-test`` cover the tail's arithmetic with
values worked out by hand (u on a short sequence with the rounding decay, v, the
product sums, k_p from given sums with its two low bits 0, t_p's load and
recursion on k_p >>> 2, the LMS step and the skipped correction when k_p's step
saturates, each at its saturation limits, the step of every ``TAIL_STEP`` from 0
to 31 with 19 to 31 acting as 18, the readback of bits 25 to 10, and the pole
table against r and NORM). They also compare the model slot by slot with
their own few-line code from the specification: the warm start of u (``PN_SEED``
0 against 0x4000 included), the load of the taps and of k_p from the raw samples,
t_p and the estimate of the first 256 filter pairs, and 3,000 CONVERGE slots of
the tail's LMS with ``EC_FREEZE`` and ``TAIL_STEP`` written at slot starts (16,
17, 18, 19 and 31 among the values), 9 and 11-cycle slots and a cut slot that
drops its update. ``HEK_TAIL`` must reset to 0x00012105 and read back a
``TAIL_STEP`` of 16, 18, 19 and 31 as written. The twin's k_p must agree
with the model's within 0.2% plus 0.002 LSB on a line with a known one-pole
tail.

Two blocks on one line
----------------------

The link testbench (``dv/tb/hek_tb2.sv``) runs two blocks back to back, one master
and one slave, over the two-ended line model ``dv/c/hek_line.c``. Each end's DAC
drives its own hybrid echo into its own ADC and the cable's far-end response into
the other end's ADC, every term at its true launch and sample instants, from the
same cable tables. The slave samples at PPM from the master and follows its own
phase steps, and it launches its symbols on its own slots. Each end has its own APB
and PCS tasks, PCS source, decision checker against the other end's symbols, and
reference model instance (``hek_model_select``). Firmware on each end writes START
with RETRIES(3) and answers LINK_DOWN with START. ``make line-test`` checks the line
model against the single-ended channel and against a direct sum.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``link2``
     - both ends reach DATA, the slave within 60,000 symbols of its probe end, SNR
       of at least 22 dB over the 200,000 checked symbols and from DATA entry, and
       no symbol errors in 200,000 symbols at both ends
   * - ``order_together``, ``order_master_first``, ``order_slave_first``,
       ``order_slave_in_probe``, ``order_slave_resid``, ``order_master_resid``,
       ``order_retrain_master``, ``order_retrain_slave``, ``order_slave_reset``
     - the start orders of the specification's two-PHY settings, each ending in
       DATA on both ends with the retries it is specified to use, and the phase
       sequence of both ends compared with the model
   * - ``order_drawn_together``, ``order_drawn_master_first``,
       ``order_drawn_slave_first``, ``order_drawn_slave_in_probe``
     - the same four start orders on short and c300_stub, each with a one-way
       delay of up to 40 symbols both ways, a slave clock offset within 100 ppm
       either way and a place of the slave's converter instants in the cycle,
       all drawn from the line's seed (its PPM is not used), and drawn gaps
       between the STARTs. Both ends must reach DATA with no link loss and no
       failed attempt but the master's HOLD timeout when the slave starts in its
       probe, the slave within 60,000 symbols of its probe end, and both must
       hold DATA for 20,000 symbols with the SNR and error checks of ``link2``.
       Each run prints one ``ORDER_DRAWN`` line with the draws and the slave's
       symbols from m_c to DATA
   * - ``slave_alone``, ``master_alone``
     - a slave waits in QUIET without a timeout, and a master's HOLD times out
       without using a retry
   * - ``sweep2_0`` to ``sweep2_7``
     - master-mode phase sweep: the slave-to-master path is delayed by k/8 symbol on
       every cable at 0 ppm, and on c1000 also at +100 and -100 ppm, where the
       master's phase window meets a slave that is still pulling in. Every point
       reaches DATA with no symbol errors and 22 dB from DATA entry at both ends
   * - ``gate_bound``, ``gate_bound_max``
     - ``GATE_THR`` is 0 at both ends, so no mse passes the MSE gate and each end
       enters DATA when ``GATE_WINDOWS`` window ends have passed after m0 (4, and
       the largest bound of 255, which also holds off the default CONVERGE
       timeout at both ends). The scoreboard holds each block's phase to its model
       in every cycle, the test holds the model's DATA slot to the last window end
       of the bound plus 3, worked out from the model's own m_c and m0, and
       ``GATE_EXPIRED`` must read 1 at both ends. The SNR figures are printed but
       not held to 22 dB, because this entry does not wait for the gate
   * - ``gate_timeout``
     - the slave's ``CONV_TIMEOUT`` (6,144 slots) falls due while its gate waits on
       a ``GATE_THR`` of 0, and no attempt fails. The master's signal then drops
       by 60 dB at the slave's ADC, one of the next two activity windows ends
       inactive, and the timeout must come one slot after that window end's
       decision slot, with cause TIMEOUT and two retries left. The line makes the
       bad symbol rather than a register write, because the specification does
       not give the cycle in which a symbol is judged against the thresholds

Coverage
--------

``make coverage`` builds both top-level testbenches once more in Verilator with
line and branch coverage and the cover points, runs suite lines on them, merges
the coverage files and writes ``build/cov/report.txt``. Only ``rtl/`` is counted.
The testbenches, the models and the property files are left out. The link
testbench holds two ``hek_top`` instances, and the report adds up each point over
its instances, so a line counts as hit when either block runs it. The target
fails below 90% of the lines or of the branches, when a plan cover point is not
hit and not listed, when an exclusion no longer matches anything, when a suite
line leaves no coverage file, or when a test outside the known failures fails.

Every line of the single-instance testbench runs, listed known failures included,
since they still run most of their test. Of the link testbench, the run takes
every start-order test and ``link2`` on c1000 at +100 ppm. These are the tests in
which HOLD waits for the full 548 loud blocks of a real slave's probe, a slave arms
on a master's probe rather than on the channel's stand-in, and a retrain starts
from either end. The run also takes ``gate_bound_max``, the one line in which an
MSE gate's bound runs out and a wait holds off the CONVERGE timeout.
``gate_bound`` and ``gate_timeout`` reach one of the two each. Run side by side on
the binaries of ``make coverage-build`` (``dv/cov/run_test.sh``, on a machine
shared with other builds), they took 187 and 184 seconds against 335 for
``gate_bound_max``, so the one line is the smaller addition. We ran every link
line except the sweep, and three sweep points, one by one on the coverage build
and compared each with the single-instance data.
The other three ``link2`` lines, ``slave_alone``, ``master_alone`` and the three
sweep points reached no line, branch or cover point that the chosen lines missed,
so they are left out with the rest of the sweep, whose 56 points would take more
than twice as long as the chosen lines. The other 53 sweep points were not run on
the coverage build. ``COV_LINK_LINES`` in ``dv/closure.mk``
picks the lines.

The link tests add little to the line and branch figures. Over the
single-instance tests they reach 4 more lines (``hek_timing``), 6 more branch arms
(``hek_timing``, ``hek_probe``, ``hek_ecctl`` and ``hek_rxfront``) and the unit
cover point ``c_slave_rearmed``, because the single-instance tests already run
the same statements with smaller counts. For example, HOLD there ends after 2 loud
blocks instead of 548, on the same lines. ``gate_bound_max`` reaches no line or
branch that the other lines of the run miss, but it hits the unit cover points
``c_gate_bound_out`` and ``c_gate_timeout_held`` of ``hek_probe``, which no other
line of the run hits. ``gate_bound`` and ``gate_timeout``, run outside the suite on
the coverage build, reached no line, branch or unit cover point that the run
missed.

A line counts as hit when every statement block that lists it was run, and a
branch is one arm of an ``if``, a ``case`` or a ``?:``. The report gives the figures
by unit and lists the lines and branch arms that were not reached.

On three jobs of a machine shared with other builds (a load of 8 to 16), the
target took 35.5 minutes with the two builds side by side (``make -j2 coverage
JOBS=3``), of which 14.5 went to the builds. That run also had ``slave_alone`` and
``master_alone``, which were dropped afterwards. In it the single-instance lines
took 2,250 seconds of test time and the chosen link lines 1,438, so the link lines
add about two thirds to the test time. ``strobe_glitch`` on short with seed 4
failed in that run on a one-LSB residual mismatch at cycle 1,863,980, and the
target itself failed.

The figures below come from a later run of ``make coverage JOBS=3`` on a machine
shared with other builds, with the builds already done and ``gate_bound_max`` among the link
lines. Every test passed except the two listed known failures, and the target
passed. The run took 2,414 seconds for 7,229 seconds of tests, 5,120 of them on the
single-instance lines and 2,109 on the 11 link lines, of which ``gate_bound_max``
took 192.

Exclusions and cover points that are still waiting for a test are listed with their
reason in ``dv/cov/exclusions.txt``. A line or branch may be excluded only when it
cannot be reached, and none is. Two of the lines that were not reached cannot be:
the ``default`` arms of the write decode and of the readback bank select in
``hek_regs``, whose other arms already take every value that gets there. No plan
cover point waits for a test.

The plan cover points are in ``dv/cov/hek_cover.sv``, bound into ``hek_top``:

- every arc of the phase table, every failure cause (once for each failure) and the
  end of the retries,
- a spacing violation and strobe loss in each checked phase,
- slots of 9, 10 and 11 cycles,
- START and STOP in one write, a command that replaces a pending one, a seed write
  in the cycle the backoff LFSR advances,
- the load pass at converter latency 0 and 7, a TDR peak in the last four taps, an
  ADC clip during PROBE or CORRELATE,
- a timing step in CONVERGE or DATA and a manual step,
- readback of each bank and a readback request in DATA,
- DATA reached in master and in slave mode, the PCS code 2'b10, an APB access in
  the first cycle after reset and an error response,
- HOLD ended by the full count of loud blocks,
- a wait of the MSE gate, a pass after a long wait, a bound that runs out and the
  CONVERGE timeout held off by a wait.

Most points are reached on the way by the tests above. Three need tests of their
own. ``train_commands`` hits START and STOP in one write (``c_start_and_stop``) and
a command written over a pending one (``c_command_replaced``). The TIMEOUT cause
(``c_cause_timeout``) is hit by ``hold_timeout`` in HOLD and by
``converge_timeout`` in CONVERGE.

A cause point counts the failure itself: the phase change into BACKOFF or FAIL with
that cause, or for link loss and a spacing violation in DATA the change from DATA
to IDLE that sets ``LINK_DOWN``. A STOP in DATA sets no ``LINK_DOWN`` and is not
counted, even with a cause still latched from an earlier attempt. On single runs of
the coverage build ``c_cause_timeout`` counted 2 in each of ``hold_timeout`` and
``converge_timeout``, one for each timeout, and ``c_cause_link_loss`` 1 in
``link_loss``.

``c_hold_full_count``, ``c_gate_expired`` and ``c_gate_holds_timeout`` need the
link testbench, because the single-instance tests end HOLD after two loud blocks
and only the link testbench's gate tests write ``HEK_DATA_GATE``. The gate points
follow the wait from the block's own status of each equalizer symbol
(``eq_status`` in ``hek_top``). They count good CONVERGE symbols in a row from the
end of the equalizer hold, and m0 is the symbol at which the count reaches
2^``HOLD_EXP``.

.. list-table:: Cover points of HOLD and the MSE gate
   :header-rows: 1

   * - point
     - hit when
     - reached by
   * - ``c_hold_full_count``
     - HOLD ends in CONVERGE after at least 64 * 547 slots, with ``PEER_BLOCKS``
       at 548 throughout
     - ``order_together`` and the gate tests
   * - ``c_gate_wait``
     - symbol m0 + 3 is a good CONVERGE symbol, so the wait did not end at m0
     - ``link_loss``, ``link`` on c1000 at +100 ppm, ``order_together`` and the
       gate tests
   * - ``c_gate_passed_late``
     - DATA is entered with ``GATE_EXPIRED`` clear and a count of at least
       2^``HOLD_EXP`` + 258, so at least 256 symbols, and with them one window
       end, lie between m0 and the symbol that passed the gate
     - ``link`` on c1000 at +100 ppm and ``order_together`` (both ends)
   * - ``c_gate_expired``
     - DATA is entered with ``GATE_EXPIRED`` set
     - ``gate_bound`` and ``gate_bound_max``
   * - ``c_gate_holds_timeout``
     - CONVERGE is still running two slots after ``CONV_TIMEOUT`` * 1,024 slots
     - ``gate_timeout`` and ``gate_bound_max``

The last column gives the runs in which we saw a point hit, one by one on the
coverage build or on a copy of it. In ``gate_bound``, ``c_gate_wait`` and
``c_gate_expired`` counted 2 (one at each end), and ``c_gate_holds_timeout``
counted 2 in ``gate_bound_max``, 1 in ``gate_timeout`` and 0 in
``converge_timeout``, whose CONVERGE times out without a wait. A copy of the cover
module that printed its m0 put it on the symbol that the model gives as the start
of the wait, at both ends of ``gate_bound``, and showed ``link`` on c1000 at +100
ppm passing the gate 1,977 symbols after m0.

The units' own ``HEK_COVER`` points are reported beside them but do not fail the
target.

.. list-table:: Coverage measured by ``make coverage``
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - ``hek_dfe``
     - 98.0% (193 of 197)
     - 88.6% (62 of 70)
   * - ``hek_ecctl``
     - 99.1% (115 of 116)
     - 91.4% (106 of 116)
   * - ``hek_ectail``
     - 96.6% (144 of 149)
     - 97.1% (99 of 102)
   * - ``hek_ffe``
     - 98.4% (121 of 123)
     - 94.3% (83 of 88)
   * - ``hek_lanes``
     - 100.0% (8 of 8)
     - 100.0% (20 of 20)
   * - ``hek_probe``
     - 96.1% (149 of 155)
     - 98.4% (120 of 122)
   * - ``hek_regs``
     - 99.0% (202 of 204)
     - 100.0% (14 of 14)
   * - ``hek_rxfront``
     - 100.0% (75 of 75)
     - 89.5% (77 of 86)
   * - ``hek_timing``
     - 100.0% (77 of 77)
     - 100.0% (54 of 54)
   * - all units
     - 98.2% (1,084 of 1,104)
     - 94.5% (635 of 672)

Every one of the 64 plan cover points was hit. The points of HOLD and the MSE gate
counted 13 (``c_hold_full_count``), 79 (``c_gate_wait``), 53
(``c_gate_passed_late``), 2 (``c_gate_expired``) and 2
(``c_gate_holds_timeout``). ``c_gate_wait`` and the unit point of the same name in
``hek_probe`` counted the same 79 waits.

Formal proofs
-------------

``make formal`` runs every SymbiYosys task in ``dv/formal`` and then one top-level
test (``startup_master`` on ``c_noecho``) in the simulator named in
``tools/README.rst`` with every property file bound in. A task passes only when
SymbiYosys ends in PASS. A failed or undecided proof, a time-out (180 s a task) or
a missing tool or solver fails the target. On eight cores that other builds kept
at a load average of 7 to 10, ``make formal JOBS=8`` ran its 17 tasks in 99
seconds and took 111 with the simulated test. Its longest task was
``hek_lanes_level1`` at 72 seconds, and no other task took more than 64. Run one at
a time (``make formal JOBS=1``, 262 seconds in all), the tasks took 2 to 28 seconds
each, ``hek_lanes_level4`` 40.

Each property file in ``dv/formal`` is bound to its unit and holds every property
twice: as a clocked ``assert property`` of one expression for the proof, because
the proof's reader takes no sequences, and as concurrent SVA for simulation. The
coverage builds bind the same files, so the concurrent forms are checked in every
test of the coverage run as well. Where a unit relies on another unit's behaviour, its
proof assumes it, and the other unit's proof asserts the same thing.

Each property is proved in one task only, so that a task does not spend its time on
another task's properties. The transmit and slot timing group of ``hek_probe`` is
proved by ``hek_probe_transmit``, which assumes less than the phase and BACKOFF
tasks. ``hek_lanes`` has ten tasks: the banks, the tails in four groups of six
lanes, one for each level of the reduction tree and one for the accumulators. The
tasks that leave a group out still close at their own depth without it. Every lane
task uses the bitwuzla solver, because yices needed close to three minutes for the
banks alone and did not finish the tails of four lanes within 150 seconds.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1

   * - task
     - what is proved
     - size and depth
   * - ``hek_regs``
     - After a setup phase, ``pready_o`` is low in the first access cycle and high
       in the second, only in an access, and low in reset. ``pslverr_o`` comes only
       with ``pready_o``. An access straddling reset ends in its first cycle with an
       error. An error transfer reads zero and changes no configuration, command,
       readback selection or interrupt enable, and clears no status bit.
     - full size, induction depth 6
   * - ``hek_probe_transmit``
     - ``pcs_tx_req_o`` comes only in CONVERGE and DATA, never twice in a row, and
       the next cycle carries a DAC strobe with the symbol taken. A DAC strobe of a
       CONVERGE or DATA slot always has its request. Outside PROBE to LOAD and
       CONVERGE and DATA the DAC symbol is 0, and a PN symbol is +1 or -1. The slot
       cycle and the attempt control behave as ``hek_ecctl`` assumes: they change
       between slot starts only towards IDLE, QUIET or FAIL, the slot index steps
       by one, and a phase change at a slot start follows the phase table. A slot
       never ends in its cycle 0, the converter latency changes only in QUIET, and
       PROBE and CORRELATE never run past their last slot index (95 and 32,862).
     - full size, induction depth 4
   * - ``hek_probe_phases``
     - PROBE ends within 96 slots and CORRELATE within 32,767. A master's QUIET
       and CONVERGE end within their timeout times 1,024 slots, or one slot for a
       timeout of 0. A slave's QUIET has no such bound, because its timer restarts
       on loud blocks and does not run while it seeks a loud block.
       LOAD lasts at most L + 2^``SETTLE_EXP`` + 1,053 slots: L + 28 up to the
       clip check, 2^``SETTLE_EXP`` of settling and 1,025 for the 16 residual
       blocks. HOLD ends within ``PEER_TIMEOUT`` * 1,024 slots (one slot for 0)
       while no loud block has come. Once the first loud block, ending with pair
       n, has been counted in slot n + 1, HOLD ends within 64 * (``PEER_BLOCKS``
       - 1) more slots, with a ``PEER_BLOCKS`` of 0 counted as 1.
       The bounds are proved for any settings, held from reset on. In simulation
       they are checked wherever the settings did not change within the phase.
     - full size, induction depth 4
   * - ``hek_probe_backoff``
     - BACKOFF ends within (2^``WIDTH`` - 1) * ``UNIT`` slots after its first, and
       after one slot in slave mode, for every ``WIDTH`` and ``UNIT`` held from
       reset on. The property file counts the slots in ``UNIT``-sized steps, and
       the proof ties these steps to the phase timer. This task uses the bitwuzla
       solver, because yices needed about five minutes for the product of the two
       settings.
     - full size, induction depth 4
   * - ``hek_ecctl``
     - A lane ALU writes only when its bank shifts. A selected head always starts
       the accumulator. No accumulator takes more than four tree results before it
       starts again. A product pass has a zero operand and neither the first nor
       the load operation, and no lane gets plus and minus together. The proof
       assumes the slot timing and attempt control that ``hek_probe_transmit``
       proves, including the phase table's arcs at slot starts. Because the
       registered lane command plans a pass from the next slot's plan a cycle
       early, the proof also assumes the last four facts of that row, which keep
       such a plan right or wrong only towards no pass. Without them the
       induction finds slots that gain a pass unplanned.
     - full size, induction depth 12
   * - ``hek_lanes_banks``
     - A bank that does not shift keeps its eight words, and a bank that shifts
       moves words 1 to 7 down unchanged, so one word is written per cycle, at the
       tail.
     - 24 lanes, induction depth 2
   * - ``hek_lanes_tails0_5`` to ``hek_lanes_tails18_23``
     - The tail written by the first, add and load operations equals the saturated
       result computed in 32 bits, so no word wraps. The load adds twice the head
       to the operand, which carries twice C_p.
     - 24 lanes, six in each task, induction depth 2
   * - ``hek_lanes_level1`` to ``hek_lanes_level4``
     - Every adder of the reduction tree gives the sum of its lanes' signed head
       coefficients plus its carry count (below), and the sum of each pair, four,
       eight and 24 lanes stays within 2, 4, 8 and 24 times 2^19. The tree's
       result plus the last lane's carry-in is the sum of all 24.
     - 24 lanes, one level a task, induction depth 1
   * - ``hek_lanes_accs``
     - Each accumulator equals its sum computed in 32 bits, the phase's start value
       plus every tree result since, so it never wraps. After n results since its
       start the sum stays within (1 + 24n) * 2^19, and n stays at most 4.
     - 24 lanes, induction depth 2
   * - ``hek_ffe``
     - A bank holds or shifts by one word, and an LMS write moves a tap by at most
       2^11, so it never wraps.
     - full size, induction depth 2
   * - ``hek_dfe``
     - A bank holds or shifts by one word, a clear pass writes zero, and an LMS
       write moves a tap by at most 256.
     - full size, induction depth 2

The read side of a bank needs no proof, because the lanes, the FFE and the DFE
read a bank only at word 0 and every bank is a shift register.

The whole tree in one proof had not ended after six minutes with boolector, nor
after ten with bitwuzla, so the accumulator proof climbs the tree a level at a time.
The tree adds a negated lane as the ones' complement of its head coefficient and
takes the missing 1 as a carry-in of another adder. Counting the 23 adders level by
level, adder b takes that of lane b, and the accumulator takes that of lane 23. The
property file sums the expected lane inputs in the same pairs, fours and eights, and
for every adder states that its result equals that sum plus its carry count (the
carry-ins it takes less the negated lanes below it), and that the sum stays within
its bound. ``hek_lanes_level1`` proves the first level from the heads and the
command. Each later task cuts the adders and the sums of the level below with the
``cutpoint`` command of its script, so that they can take any value, assumes that
level's statement and proves its own. ``hek_lanes_accs`` cuts the tree's result and
the expected total the same way, assumes the last statement and proves the
accumulators by induction. A level's statement holds in every cycle on its own, so
depth 1 proves it. This is sound because a cut signal can also take its real value,
and the statement assumed about it is proved for the real signal by the task below.
The statements were written from the adder structure of ``hek_lanes`` and name its
internal signals, so a change of the tree needs new ones. In simulation
``p_tree_levels`` checks all of them.

The lane proofs assume that no lane gets plus and minus together, which the
``hek_ecctl`` proof asserts, and that a load pass finds every head within 27 bits,
which ``hek_lanes`` asserts in simulation. The second holds because a head then
holds a correlation sum R[k] of 32,767 raw 12-bit samples, at most 2048 * 32,767 in
magnitude, which is below 2^26. The tree and accumulator tasks also assume two facts
that the ``hek_ecctl`` proof asserts. A product pass has a zero operand and neither
the first nor the load operation, because the tree takes each product from the
lane's ALU, which then passes the head through with the lane's sign. No accumulator
takes more than four tree results before it starts again. With a start value below
2^19 in magnitude (the 20-bit tail estimate) and each result at most 24 * 2^19, four
results keep a sum within 97 * 2^19, below the 2^26 that the 27-bit accumulator
holds.

LOAD and HOLD wait on block results from ``hek_rxfront``, so their proofs assume
how the results come. In LOAD and HOLD at most one result is counted in a slot,
and the next one comes at most 64 slot starts after the last counted result, the
energy restart or the phase entry. A result in the slot of an energy restart is
dropped and not counted. ``p_energy_once_per_slot`` and ``p_energy_spacing``
check this in simulation, and no proof of ``hek_rxfront`` states it yet.

Not covered yet
---------------

The synthesized netlist runs only ``reset_apb`` and ``retries`` (``make gls``),
the link phase sweep at 100 ppm runs on c1000 only, and no test makes two 9-cycle
slots in a row. The coverage run leaves out most link lines and the phase sweep.
The known issues list these with their reasons.
