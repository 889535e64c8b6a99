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
     - ``dv/c/hek_model.c``
     - every computation of the specification, bit for bit
   * - twin
     - ``dv/c/hek_twin.c``
     - the same DSP in double precision, to bound the fixed-point loss
   * - unit testbenches
     - ``dv/unit``
     - the phase machine, the echo canceller core, the front end and FFE, the DFE,
       the registers

Compared streams
----------------

The scoreboard compares the phase at every slot start, the DAC symbol of every
slot, every TX request, every residual, every equalizer input, every FFE output,
every slicer result (q, d and err), every decision delivered to the PCS, every
phase step and every interrupt event. APB reads are compared under the model's
mask of bits it predicts exactly at that cycle. The first mismatch stops the test
with its seed, cycle, slot, stream, index, expected and observed values.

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
       end on, against the targets, beside the twin's figures
   * - ``exact_taps``
     - with no noise and an echo on the ADC grid, every loaded tap read back over
       APB equals the true echo within one LSB, at converter latency 0 and 7
   * - ``link``
     - slave-mode startup to DATA, slicer SNR and symbol errors at +-100 ppm, with
       the echo transient of every phase step present in the channel
   * - ``link_loss``
     - the far end stops in DATA, and the block goes to IDLE with cause LINK_LOSS
   * - ``readback``
     - EC, FFE and DFE words read in several phases against the model's words and
       the capture bounds, also with the strobes stopped

The far end of these tests is the channel's PAM3 source, not a second block, so
it has no probe of its own. A master listens for it in HOLD, so the source starts
when the master enters HOLD, and the tests set ``PEER_BLOCKS`` to 2 so that HOLD
ends after two loud blocks instead of the 548 that a real slave's probe needs. A
slave waits in QUIET for a master's probe, so there the source stands in for one.
It sends for 520 blocks from the third block of QUIET on and then stays silent
until the slave reaches CONVERGE, and the tests set ``SLAVE_QUIET`` to 2. The
FFE main tap is left at its reset value, because a master picks the stronger
phase itself.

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
   * - ``front``
     - ``hek_rxfront_tb``, ``hek_ffe_tb``
     - residual, DC loop, AGC, energy blocks, every FFE output, LMS and readback
   * - ``dfe``
     - ``hek_dfe_tb``, ``hek_timing_tb``
     - slicer, DFE taps and LMS, MSE and activity, decisions, manual steps and the
       timing loop
   * - ``regs``
     - ``tb_hek_regs``
     - every register and field, collisions, PSLVERR cases, the straddling access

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

Thirty one-line faults are drawn once by ``dv/mutants/draw.sh``: 15 lines of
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

Planned tests
-------------

These tests wait for parts that are not built yet, and the known issues list them.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - two-instance link
     - two blocks back to back on one cable, one master and one slave, both reach
       DATA because the master probes first and holds silent while the slave probes
   * - master phase sweep
     - in master mode, the far end's phase swept over one symbol in steps of 1/8,
       DATA and the SNR target reached at every phase with the main tap chosen by
       the block
   * - far end mid-probe
     - the far end starts during PROBE, the residual check fails, the block backs
       off and the retry succeeds once the far end is silent
   * - clip during the probe
     - the ADC clips during CORRELATE, the count passes CLIP_LIMIT, the attempt
       fails with cause CLIP and the retries follow
   * - DC offset
     - a fractional ADC offset with an echo 20 dB below full scale still gives
       45 dB initial ERLE

Not covered yet
---------------

Coverage, formal proofs and the layout flow are not run yet. The known issues list
what is missing and why.
