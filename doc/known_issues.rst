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
   * - ``link2`` on c1000 at +100 and -100 ppm, seed 3
     - The slave reaches DATA about 5,400 symbols after its probe, but the master's
       equalizer does not converge (slicer SNR about 9 dB), so its CONVERGE times
       out and the link is lost. The reference model does the same cycle for cycle,
       so the fault is in the specified master-mode rule, not in the RTL. The
       slave's timing loop is still pulling in for about 8,000 symbols after the
       master's CONVERGE begins and moves the far-end phase at the master by up to
       half a symbol, so the phase window that closes at m_c + 1024 measures both
       T/2 phases within 0.5% of each other and picks the tap that suits the
       settled phase worse. A master-mode hold of 8,192 symbols with the window at
       its end made link2 pass on c1000 at both offsets (SNR 30.0 dB at the master,
       30.4 and 30.1 dB at the slave) and kept every sweep point and start order
       passing, but it made ``strobe_glitch`` end in a phase mismatch between the
       RTL and the model (BACKOFF expected, QUIET seen, in its extra-strobe stage)
       and ``strobe_loss`` run past its cycle budget, so it is not in this tree.
       link2 passes on c300_stub and short, and the phase sweep at 0 ppm passes
       on every cable.
   * - ``order_slave_reset`` on c1000
     - The same master convergence fault makes the master's second attempt time out
       in CONVERGE, which uses one more retry than specified. The third attempt
       reaches DATA.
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
