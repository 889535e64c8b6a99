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
     - The cable model's open 1,000 m line discharges slowly, so about -30 dB of
       the echo energy falls after the 96-symbol span. The initial ERLE is 23 dB,
       the residual check fails on every attempt and CONVERGE is never reached.
       The TDR result on this cable is right (lag 159, +32 LSB). The channel was not
       changed to meet the target.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - two PHYs on one line
     - HOLD, the slave's QUIET states and ``HEK_PEER`` are in the RTL and the
       reference model. The single-instance tests run them against the channel's
       plain far-end source, which stands in for the other block. No test in the
       suite runs two blocks against each other yet.
   * - coverage, formal proofs
     - Not run yet. They join CI once every unit has run at the top level for a
       landing.
   * - layout and equivalence
     - ``make pnr`` is a stub that fails, and no equivalence check is run. The
       synthesized netlist has not been simulated.

Weaknesses
----------

- The unit testbenches were written by the designers of their units from the
  specification. Their expected values are independent code, but not an
  independent reading. The top-level tests and the reference model are.
- The cell area is 96.0% of the limit by ``make synth``, against the plan's
  estimate of about 87.6%. hek_ecctl (7,519), hek_dfe (11,439) and hek_ffe (8,612)
  are over their shares, and the timing loop added about 540.
- Setup slack is met only by the synthesis estimate with wires and clock tree
  (+0.05 ns). With ideal clocks and wires priced by fan-out it is -2.2 ns, on a
  path from hek_probe's slot index into the lane banks. Timing is not closed until
  the layout flow runs.
- The converged ERLE on the short and c_tail cables (56.6 and 55.5 dB) is within
  2 dB of the target, and only seed 7 is in the suite.
- The reference model predicts readback completion, TDR completion and a few
  status bits only within bounds, so the testbench masks those bits for a few
  cycles after they can change.
- ``make test`` runs in Verilator. The same testbench builds in the simulator named
  in ``tools/README.rst`` with ``SIM=poppy``, which was run for single tests only.
- ``make mutants`` builds one unit testbench per mutant and reruns three
  equivalence proofs, about ten minutes on eight cores and far longer on two. The
  whole CI run took about 15 minutes on eight cores, over its ten-minute aim.
- Two surviving mutants are waived, not proved: M05 and M11 change reset values
  that are overwritten before they are read, but the k-induction proofs did not
  finish. The DFE and timing unit testbenches repeat the same checking and random
  number helpers, which could be shared.
