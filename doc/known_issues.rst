Known issues
============

This list holds every test that fails, every target that is missed and every
feature that is not built yet, one line and a reason each. Work may land with
them. A release has all its features and no known data corruption or hang.

Failing tests and missed targets
--------------------------------

These tests stay in the suite as listed known failures, so ``make test`` runs them
and reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - ``probe_init`` on c_noecho, seeds 7 and 11
     - On the line without echo the residual error power after 50,000 symbols of
       LMS (the estimate and the DC error against the truth, with the far end
       transmitting) is 1.88 and 1.53 dB higher with the tail than without it,
       above the 0.5 dB that the test allows. The tail's sign-sign LMS moves k_p
       on the far end's signal alone there. Seed 13 loses 0.25 dB. The 0.5 dB
       rule is stated for ERLE, which this line does not have, so the test holds
       the error power to it instead.
   * - 55 dB after 50,000 symbols of LMS on c1000_open
     - The target is stated with the far end transmitting, and the open line has
       none (its table's far-end response is zero). ``probe_init`` takes the figure
       with the line silent instead and prints it beside the target without
       checking it: 47.92, 48.20 and 47.13 dB on seeds 7, 11 and 13, against
       47.96 dB initial (``make test TEST=probe_init CABLE=c1000_open SEED=7``,
       and 11 and 13).

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - proofs not done
     - The lane accumulators are checked in simulation only, because their proof
       did not end within five minutes. The LOAD and HOLD bounds are proved under
       an assumption on the block results of ``hek_rxfront`` (at most one a slot,
       and the next within 64 slots), which is checked in simulation only.
   * - gate-level tests beyond reset
     - Synthesis drops the slicer fields q, d and data from hek_dfe's port because no
       unit reads them, so the testbench's slicer stream cannot be compared on the
       netlist and only ``reset_apb`` and ``retries`` run on it.

Weaknesses
----------

- The unit testbenches were written by the designers of their units from the
  specification. Their expected values are independent code, but not an
  independent reading. The top-level tests and the reference model are.
- The cell area is 94.2% of the limit by ``make synth`` (94,192 NAND2), against the
  plan's estimate of about 87.6%.
- Synthesis aims at 85% of the period. At the full period it gives spare time back
  for area until its own layout estimate is just met, and the slack with ideal
  clocks then moved by up to 1 ns between runs of nearly the same RTL.
- With ideal clocks the slack of ``make synth`` is +0.51 ns. The thinnest paths are
  the load constant in ``hek_ecctl`` (from the phase select through the ten-term
  sum into ``load_q``), which measured +0.24 to +0.77 ns over several runs, and the
  DFE's MSE (+0.11 to +0.82 ns), against about +1.3 ns for the lane ALU paths. They
  move with small changes to the RTL elsewhere, so they are the next ones to
  restructure.
- The layout carries about 7,100 hold delay cells, because the clock uncertainty of
  0.2 ns in the constraints also applies to hold. The constraint was not changed.
- The master enters DATA far from converged. Over the first 2,000 DATA symbols of
  the eight start-order tests on c1000 its slicer SNR was 20.3 to 20.9 dB, against
  28.8 to 32.8 dB at the slave (``make test TEST=order_together CABLE=c1000
  PPM=+100 SEED=1``). It reaches 31.3 to 31.8 dB over 200,000 symbols in ``link2``
  on c1000 at +100 and -100 ppm with seeds 1 to 4.
- In the link phase sweep on c1000 at +100 and -100 ppm every point reaches DATA
  with no symbol error, but the master's slicer SNR over the 5,000 symbols after
  DATA entry is as low as 19.7 dB at two of the sixteen points (far-end phases
  about 0.73 and 0.23), against 29.3 to 30.7 dB at the slave. The sweep has no SNR
  target.
- ``make twin-master`` fails on a row without DATA or with symbol errors, but not
  on a low SNR. Its lowest rows are c1000 at far-end phases 0.375 and 0.875, at
  26.0 dB, and it runs one seed at 0 ppm.
- In the echo-tail study (``make twin-tail``) HOLD on c1000_open ends on the
  design's own leftover echo (about 1,930 LSB^2 against a ``RESID_THR`` of 64)
  rather than on the far end, because the study switches the residual check off
  to reach HOLD at all on that cable.
- The converged ERLE on c_tail is 55.3 to 55.9 dB over three seeds, within 1 dB of
  the target, and on short 56.6 to 56.9 dB.
- With the echo tail, the converged ERLE with the far end transmitting comes
  closest to the 0.5 dB allowed on c_tail and short with seed 7: 56.62 against
  57.09 dB (0.46 dB) and 56.67 against 57.08 dB (0.41 dB) without the tail, on
  the same line (``make test TEST=probe_init CABLE=c_tail SEED=7``). The other
  cables and seeds lose at most 0.32 dB, and the initial figures at most 0.07 dB.
- The reference model predicts readback completion, TDR completion and a few
  status bits only within bounds, so the testbench masks those bits for a few
  cycles after they can change.
- ``make test`` runs in Verilator. The same testbench builds in the simulator named
  in ``tools/README.rst`` with ``SIM=poppy``, which was run for single tests only.
- Coverage is measured on the single-instance testbench only. The link testbench's
  tests are not in it.
- The single-instance tests end HOLD after two loud blocks of the channel's
  far-end source (``PEER_BLOCKS`` = 2). The full count of 548 runs only in the link
  testbench.
- The single-instance testbench's stand-in for a master's probe cannot follow a
  START in DATA or a quick STOP and START in slave mode, so ``retrain_slave`` and
  ``link_all`` drive the far end themselves.
- In slave mode a pair cut short by an extra strobe reaches the timing loop about
  four cycles later than usual, so its step could go out one slot late. This comes
  only after a spacing violation, which ends the attempt, and no test reaches it.
- An EC_FREEZE or gear write that completes in slot cycle 7 or 8 takes effect one
  update later than the cycle after the write, because the lane command is built
  a cycle ahead. ``probe_init`` and ``tail_freeze`` therefore time their
  EC_FREEZE writes to complete in slot cycle 3.
- In slave mode with the timing loop running, bursts of manual steps written in
  slot cycles 8 and 9 of CONVERGE made the model and the block issue their steps
  in a different order (c1000 at +100 ppm, seed 41, first at cycle 687,233, on the
  block before the echo tail). Which of the two departs from the specification
  was not worked out. ``tail_exact`` holds the loop with TIMING_FREEZE during its
  bursts, so it does not meet the case.
- No test makes two 9-cycle slots in a row. A slot is 9 cycles long when a phase
  step moves a strobe across a clock edge, which a step of 1/64 symbol does once
  in six or seven steps, and at most one step is issued per slot.
- A CI run takes 23.8 minutes and 169 processor-minutes on eight cores of an
  otherwise idle machine (``.ci/run`` on a clean clone of this tree). The proofs run
  alone first (1.7 minutes), because their time limit is wall time and the lane
  proofs ran out of it twice when they shared the cores. The suite (19.8 minutes),
  coverage (16.5) and the unit tests with the mutants (21.7) then run side by side.
  Each run writes its stage times to ``build/ci/times.txt``.
- Two surviving mutants are waived, not proved: M05 and M11 change reset values
  that are overwritten before they are read, but the k-induction proofs did not
  finish.
- The DFE and timing unit testbenches repeat the same checking and random number
  helpers, which could be shared.
- The equalizer checks of ``make model-test`` repeat the same start-up sequence of
  register writes, which could be one function.
- The lane tail proof checks lane 0 of 24, and the two lane proofs take 80 to 110
  seconds each, over the one minute aimed at.
- The phase of the far end printed by ``link2`` is taken at the end of the test,
  after a failing end has left DATA, so for a failing run it can be stale.
- The cause cover points of ``dv/cov/hek_cover.sv`` count every phase change while
  the cause is latched, not only the failure that latched it. Their counts
  therefore overstate the failures (``c_cause_timeout`` counts 17 in
  ``hold_timeout`` and ``converge_timeout``, which have four timeouts between them),
  though a hit still needs one failure with that cause.
