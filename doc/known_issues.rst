Known issues
============

This list holds every test that fails, every target that is missed and every
feature that is not built yet, one line and a reason each. Work may land with
them. A release has all its features and no known data corruption or hang.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - ``probe_init`` on c1000_open
     - The cable model's open 1,000 m line discharges slowly, so about -30 dB of
       the echo energy falls after the 96-symbol span. The residual check fails on
       every attempt and the 45 dB target is out of reach on this cable. The
       channel was not changed to meet the target.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - two PHYs on one line
     - The master-first probing rule is in the specification but not in the RTL or
       the model, so two of these blocks facing each other still block each other.
   * - master-mode main tap phase
     - The main tap does not yet start on the stronger T/2 phase, so ``FFE_MAIN``
       must be set for the cable (3 for the long cables, 2 for the short one).
   * - coverage, formal proofs, mutants beyond the first 30
     - Not run yet. They join CI once every unit runs at the top level.
   * - layout and equivalence
     - ``make pnr`` is a stub that fails, and no equivalence check is run.

Weaknesses
----------

- The unit testbenches were written by the designers of their units from the
  specification. Their expected values are independent code, but not an
  independent reading. The top-level tests and the reference model are.
- The cell area is 96.0% of the limit by ``make synth``, against the plan's
  estimate of about 87.6%. hek_ecctl, hek_dfe and hek_ffe are over their shares.
- Setup slack is met only by the synthesis estimate with wires and clock tree
  (+0.05 ns). With ideal clocks and wires priced by fan-out it is -2.2 ns. Timing
  is not closed until the layout flow runs.
- The reference model predicts readback completion, TDR completion and a few
  status bits only within bounds, so the testbench masks those bits for a few
  cycles after they can change.
