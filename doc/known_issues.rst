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
       reference model, and the link testbench runs two blocks against each other.
   * - plan cover points
     - Five cover points of ``dv/cov/hek_cover.sv`` are not hit and are listed in
       ``dv/cov/exclusions.txt``, so ``make coverage`` passes without them. No test
       clips the ADC during the probe (``c_cause_clip``, ``c_clip_in_probe``), lets
       CONVERGE or HOLD time out (``c_cause_timeout``), or writes START and STOP
       together or one over a pending one at the top level (``c_start_and_stop``,
       ``c_command_replaced``).
   * - proofs not done
     - The phase bounds of LOAD, BACKOFF and HOLD are not proved. BACKOFF's and
       HOLD's are checked in simulation. The lane accumulators are checked in
       simulation only, because their proof did not end within five minutes.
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
- Under the four-state simulator, ``reset_apb`` with seed 1 trips the RTL's own
  ``a_read_known`` in ``hek_regs`` twice (``HEK_COEF_DATA`` read at 6.38 and
  6.47 us with VALID set and DATA unknown), so that run exits 1 although its
  verdict is PASSED. The read-write loop of the test writes ``HEK_COEF_SEL`` back
  to 0, which requests EC tap 0. The EC bank words have no reset and are first
  written by a correlation pass, so the word captured at 4.86 us is unknown (in
  silicon it is whatever the flops power up with). The specification does not
  say what an EC readback returns before the first correlation pass. A fix
  would clear the EC banks after reset, as the DFE does. It is not made yet.
  The Verilator suite starts from random two-state values and cannot see it.
- The lane tail proof checks lane 0 of 24. The two lane proofs take 80 to 110
  seconds each, over the one minute aimed at.
- Two surviving mutants are waived, not proved: M05 and M11 change reset values
  that are overwritten before they are read, but the k-induction proofs did not
  finish. The DFE and timing unit testbenches repeat the same checking and random
  number helpers, which could be shared.
