Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
saw only the requirements and the plan. A second set of cases came later from a
reading of the plan and the requirements. Every case below was worked through
against the plan, and the plan or the specification was changed where it held.
The last column names the test or run that covers the case. A test that is not
yet in the suite, or that is in it as a listed known failure, says so, and the
known issues carry the same line.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - O1
     - EC LMS driven by the slicer error through the FFE never moves the odd taps
       while the FFE holds its start value, and sees only about 104 of the 192
       directions afterwards, so 55 dB is out of reach.
     - major
     - EC LMS uses the residual at the subtraction point. The large gear runs only
       in the residual check, where the far end is silent, and the correlation
       carries the initial ERLE.
     - ``probe_init`` on every cable
   * - O2
     - The filter pass for pair n starts when pair n - 1 closes, so the phase-0
       estimate is ready after the phase-0 sample arrives and a partial sum would
       be subtracted.
     - major
     - The lanes flag each phase's estimate valid and the front end holds the
       sample until it is there.
     - ``slots`` (model comparison of every residual with 4-cycle gaps and
       9-cycle slots)
   * - O3
     - Once b[1] has converged, the Mueller-Muller mean depends on the first
       precursor only, which FFE LMS drives to zero at any phase, and opposite
       side taps move the pulse. At +100 ppm the phase slides until the taps run
       out.
     - major
     - The loop uses a Gardner detector on the equalizer input, which needs no
       decisions and keeps its reference while the equalizer adapts, and in slave
       mode the FFE and DFE hold for the first 1,024 symbols so the loop settles
       first. On the twin (c1000, 200,000 symbols from DATA entry, the same loop
       and hold for both detectors), Gardner made -1,281 and +1,275 net steps
       against -1,280 and +1,280 expected at +100 and -100 ppm, with no symbol
       error and a slicer SNR of 30.01 and 30.13 dB. Mueller-Muller held
       +100 ppm (-1,288 steps, no error) but ran away at -100 ppm (-3,519 steps,
       130,502 errors).
     - ``link`` on c1000 at +100 and -100 ppm and on c300_stub at +100 ppm, and
       ``make twin-timing`` for the detector comparison
   * - O4
     - A phase step moves the sampling of symbols already launched, so each step
       leaves an echo transient of about -32 dB that a time-invariant channel
       model would hide.
     - moderate
     - The channel evaluates every echo term at its true launch and sample
       instants. The transient is a stated limitation measured in slave mode.
     - ``slots`` (steps with the channel's transient), ``link`` at +-100 ppm
   * - O5
     - The DFE needs about 100 adder operations per symbol against 54 available,
       and the FFE's 16 updates had no hardware.
     - major
     - DFE taps in six rotating banks with a tail incrementer each and a one-cycle
       merge. FFE taps in two rotating banks with an update adder at each tail.
     - ``startup_master`` and ``slots`` (model comparison of z, q and err),
       ``make synth``
   * - L1
     - One missing strobe gives a 15-cycle pair that passes a "pair under 9" and a
       "32 cycles without strobe" check, and every later pair mixes two symbols.
     - critical
     - Every gap is checked against 4 to 6 cycles and every pair against 9 to 11.
       A violation fails the attempt, and pairing restarts at QUIET.
     - ``strobe_glitch`` (listed known failure: two error-path faults remain)
   * - L2
     - Strobe loss in CONVERGE led to BACKOFF, whose wait counted slots that never
       came, and START and STOP waited for a slot boundary.
     - critical
     - Strobe loss goes to FAIL at once, and START and STOP act after 12 cycles
       when no slot starts.
     - ``strobe_loss``
   * - L3
     - An APB access whose setup phase falls before a reset and whose access phase
       falls after it hangs the bus or runs a stale write.
     - major
     - Such an access completes in one cycle with PSLVERR and no side effect.
     - ``reset_apb``
   * - L4
     - After the retries ran out, START from FAIL only reached IDLE.
     - major
     - START in FAIL enters QUIET with the retries reloaded and the cause cleared.
     - ``retries``
   * - L5
     - With a PCS on a fixed 10-cycle cadence, a 9 or 11-cycle slot repeats or
       drops a symbol about 20 times in 200,000 symbols at 100 ppm.
     - major
     - A TX request per slot at a fixed cycle, and the PCS holds each symbol until
       it is taken.
     - ``pcs_once`` (manual steps), ``link`` at 100 ppm
   * - B1
     - Without a full-adder cell an adder bit costs about 6 NAND2, and the recount
       came to about 89,000 with a 24:1 TDR mux.
     - major
     - The TDR scan and readback go through the reduction tree in select mode, so
       the mux is gone.
     - ``make synth``
   * - B2
     - The library has no enable flop, so held bits outside the banks cost 9.25
       NAND2 each and the total reached about 96,000 before buffers.
     - major
     - All storage is written with enables and synthesis maps enable groups to
       clock gates. The synthesis report counts the gated groups.
     - ``make synth``
   * - B3
     - The TDR scan holds the tree for 24 slots and the banks stand still after
       strobe loss, so readback had no bound.
     - moderate
     - Readback is polled and captured when the word is at the head and the tree is
       free, with a bound per phase.
     - ``readback`` (listed known failure: the last equalizer updates of a DATA
       phase are lost, the capture bounds hold)
   * - B4
     - The quiet-window mean is biased by up to 0.145 LSB because the ADC is not
       dithered there, which limits ERLE to about 43 dB at a 200 LSB rms echo.
     - major
     - The DC estimate comes from the period itself through the sum pass and a
       constant multiply.
     - ``probe_init`` with a fractional ADC offset
   * - B5
     - With a converter latency of two symbols or more, a window that starts with
       the period is not cyclic at the largest lags.
     - minor
     - Tap 0's lag includes the converter latency, and the window is the 32,767
       pairs whose lag span falls on the lead-in and the period.
     - ``exact_taps`` at latency 0 and 7
   * - S1
     - Two of these PHYs on one cable never both reach DATA. The one that loads
       first transmits and keeps the other in QUIET, then times out, and the roles
       swap until the retries run out.
     - major
     - The master probes first and then stays silent with its taps held while the
       slave probes. Not built yet.
     - two-instance test, not yet in the suite
   * - S2
     - A silent far end looks like a perfect link, because zero is a legal decision
       and the MSE stays low, so link loss is never seen and collapsed taps can
       pass the DATA test.
     - major
     - DATA entry and link loss also require far-end activity, a minimum count of
       nonzero decisions per 256-symbol window.
     - ``link_loss`` (the far end stops in DATA)
   * - S3
     - In master mode the arriving signal's phase is set by the cable, and a
       delay-preserving FFE keeps a half-symbol offset where cursor and precursor
       are equal, so some lengths fail as master.
     - major
     - The delay rule applies only in slave mode. In master mode the main tap starts
       on the stronger T/2 phase and adaptation is free. Not built yet.
     - far-end phase sweep, not yet in the suite
