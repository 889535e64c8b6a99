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
   * - ``probe_init`` on c1000_open (45 dB initial and 55 dB converged ERLE)
     - The open 1,000 m line discharges slowly, so about -30 dB of the echo energy
       falls after the 96-symbol span. The initial ERLE is 23.3 dB, the residual
       check fails on every attempt and CONVERGE is never reached. The TDR result is
       right (lag 159, +32 LSB). A one-pole tail beyond the span was studied on the
       double-precision twin (``make twin-tail``) and not built: the buildable form,
       with its gain taken from the last four taps of each phase, reached 35.7 dB,
       and a least-squares gain from the cable table, which no gain rule can beat,
       39.6 dB. The cable table itself stops at 128 symbols, so part of the open
       line's echo is missing from it. The channel was not changed to meet the
       target.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - proofs not done
     - The phase bounds of LOAD, BACKOFF and HOLD are not proved. BACKOFF's and
       HOLD's are checked in simulation. The lane accumulators are checked in
       simulation only, because their proof did not end within five minutes.
   * - gate-level tests beyond reset
     - Synthesis drops the slicer fields q, d and data from hek_dfe's port because no
       unit reads them, so the testbench's slicer stream cannot be compared on the
       netlist and only ``reset_apb`` and ``retries`` run on it.

Weaknesses
----------

- The unit testbenches were written by the designers of their units from the
  specification. Their expected values are independent code, but not an
  independent reading. The top-level tests and the reference model are.
- The cell area is 94.1% of the limit by ``make synth``, against the plan's
  estimate of about 87.6%. It went from 97,034 to 94,122 NAND2 in this round, with
  HOLD, the slave's QUIET, the master-mode main tap and the lane command stage
  added, paid for by the lane ALU and tree, the Gardner product on the FFE
  multipliers and up to 32 bits behind one clock gate.
- Synthesis aims at 85% of the period. At the full period it gives spare time back
  for area until its own layout estimate is just met, and the slack with ideal
  clocks then moved by up to 1 ns between runs of nearly the same RTL.
- With ideal clocks the thinnest path of ``make synth`` is now the load constant
  in ``hek_ecctl`` (from the phase select through the ten-term sum into ``load_q``),
  at +0.26 ns, against +1.37 ns for the lane ALU paths. Like the others it moves
  with small changes to the RTL elsewhere, so it is the next one to restructure.
- The layout carries about 6,700 hold delay cells, because the clock uncertainty of
  0.2 ns in the constraints also applies to hold. The constraint was not changed.
- The master enters DATA far from converged. Over the first 2,000 DATA symbols of
  the eight start-order tests on c1000 its slicer SNR was 20.3 to 20.9 dB, against
  28.8 to 32.8 dB at the slave (``make test TEST=order_together CABLE=c1000
  PPM=+100 SEED=1``). It reaches 31.3 to 31.8 dB over 200,000 symbols in ``link2``
  on c1000 at +100 and -100 ppm with seeds 1 to 4.
- The converged ERLE on c_tail is 55.3 to 55.9 dB over three seeds, within 1 dB of
  the target, and on short 56.6 to 56.9 dB.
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
  a cycle ahead.
- ``make mutants`` builds one unit testbench per mutant and reruns two equivalence
  proofs, about ten minutes on eight cores. With the link tests, coverage and the
  proofs, a CI run took 32.5 minutes on eight cores, over its half-hour aim.
- Two surviving mutants are waived, not proved: M05 and M11 change reset values
  that are overwritten before they are read, but the k-induction proofs did not
  finish.
- The DFE and timing unit testbenches repeat the same checking and random number
  helpers, which could be shared.
- The lane tail proof checks lane 0 of 24, and the two lane proofs take 80 to 110
  seconds each, over the one minute aimed at.
- The phase of the far end printed by ``link2`` is taken at the end of the test,
  after a failing end has left DATA, so for a failing run it can be stale.
- The cause cover points of ``dv/cov/hek_cover.sv`` count every phase change while
  the cause is latched, not only the failure that latched it. Their counts
  therefore overstate the failures (``c_cause_timeout`` counts 17 in
  ``hold_timeout`` and ``converge_timeout``, which have four timeouts between them),
  though a hit still needs one failure with that cause.
