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
- The cell area is 94.2% of the limit by ``make synth`` (94,246 NAND2), against the
  plan's estimate of about 87.6%.
- Synthesis aims at 85% of the period. At the full period it gives spare time back
  for area until its own layout estimate is just met, and the slack with ideal
  clocks then moved by up to 1 ns between runs of nearly the same RTL.
- With ideal clocks the slack of ``make synth`` is +0.52 ns. The thinnest paths are
  the load constant in ``hek_ecctl`` (from the phase select through the ten-term
  sum into ``load_q``), which measured +0.24 to +0.77 ns over several runs, and the
  DFE's MSE (+0.11 to +0.82 ns), against about +1.3 ns for the lane ALU paths. They
  move with small changes to the RTL elsewhere. The MSE gate's compare with
  ``GATE_THR`` first sat in ``hek_dfe`` beside the estimate, and the MSE path then
  had -0.11 ns, so the compare sits in ``hek_probe``. These paths are the next
  ones to restructure.
- The layout carries about 7,100 hold delay cells, because the clock uncertainty of
  0.2 ns in the constraints also applies to hold. The constraint was not changed.
- The master's margin at DATA entry is small. With the MSE gate its slicer SNR
  over the first 2,000 DATA symbols was 24.1 to 33.1 dB in the nine start-order
  tests (lowest in ``make test TEST=order_master_resid CABLE=c1000 PPM=0
  SEED=6``) and 24.7 to 30.8 dB over the 56 sweep points, against the 22 dB that
  every ``link``, ``link2``, start-order and sweep test now checks at both ends.
  Over the same tests the slave had 24.2 to 30.4 dB, and no end's gate ran out.
  Each figure comes from one seed.
- The specification does not say in which cycle a symbol is judged against
  ``DATA_THR``, ``GATE_THR`` and ``GATE_WINDOWS``. A write of ``DATA_THR`` that
  completed in slot cycle 3 of slot w made symbol w - 1 bad in the RTL, while the
  model judges a symbol when its pair closes and starts with symbol w, so the two
  took a CONVERGE timeout one slot apart. The top-level tests therefore make bad
  symbols from the line, and the model's own checks write the thresholds in slot
  cycle 0.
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
  held off during a wait (``gate_timeout``), each on one seed. ``dv/cov/hek_cover.sv`` has no cover point
  for the gate yet.
- The gate checks of ``make model-test`` count DATA entry with code written from
  the same reading of the specification as the model.
- ``make twin-master`` runs one seed at 0 ppm. With the MSE gate at its defaults
  its lowest rows over the first 2,000 DATA symbols are c1000 at far-end phases
  0.375 and 0.875 (24.9 and 25.6 dB), and the longest wait of the gate is 11,165
  symbols, at 0.875. With the gate passed at once (``make twin-master
  TWIN_GATE=0xFFFF``) the same sweep gave 18.4 to 20.8 dB at three c1000 points,
  which that target now fails.
- In the echo-tail study (``make twin-tail``) HOLD on c1000_open ends on the
  design's own leftover echo (about 1,930 LSB^2 against a ``RESID_THR`` of 64)
  rather than on the far end, because the study switches the residual check off
  to reach HOLD at all on that cable.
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
