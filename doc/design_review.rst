Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
saw only the requirements and the plan. A second set of cases came later from a
reading of the plan and the requirements. Rows R1 to R5 come from a review of the
plan's revisions after the first build, and rows T1 to T9 from a review of the
specification of two PHYs on one line and the master-mode main tap, by a reviewer
who had not written it and worked each start order through slot by slot. Every case below was worked through
against the plan, and the plan or the specification was changed where it held.
The last column names the test or run that covers the case. A test that is not
yet in the suite, or that is in it as a listed known failure, says so, and the
known issues carry the same line.

Rows H1 to H8 come from a review of the master's equalizer hold of 8,192 symbols
in the specification, which replaces the fix of row T9. They were worked through
by number against the specification's loop equations, phase rules and register
defaults, with the reference model and the double-precision twin read and run
but no RTL read. The fixes in the fourth column are what the specification, the
model and the RTL took afterwards, and the review's own proposals are kept where
they differ. In them d is the one-way cable delay
(40 symbols for 1,000 m) and the far end is a slave at 100 ppm unless a row says
otherwise.

Rows V1 to V4 come from the review of the architecture's revisions after the
second build, the echo tail beyond the span and the gate on the DFE's MSE
estimate, before their specification was written.

Rows G1 to G9 come from a review of the change that widened the tail's gain to
Q7.18 and moved the reset ``TAIL_STEP`` to 18, by a reviewer who had not written
it. The reviewer stepped the specification's recursions by hand and with a small
program of its own, checked the figures against the twin's rows, and read the
register header and the reference model's register write, but no RTL.

Rows M1 to M10 come from a review of the change from the Gardner detector to a
Mueller-Mueller detector, with the slave's fixed precursor taps, by a reviewer who
had not written it. The reviewer worked the cases through the specification and
ran the double-precision twin on a grid of far-end phases, seeds and cables, with
a scratch option of its own that replays a slave's recorded phase as a master's
far end. It read the RTL's loop and decision timing but ran no RTL or model. The
fourth column gives what the specification took, which for M1 and M2 is the
acquisition gain.

Rows A1 to A10 come from a review of the slave's FFE reload from half a symbol
off (Timing recovery), by a reviewer who had not written it. The reviewer worked
the window edges, the pipeline latencies, the phase leaving CONVERGE, the freeze
bits, every ``FFE_MAIN`` from 0 to 15, readback and the documented start orders
through the specification with small computations of its own, and read no RTL or
model.

Rows E1 to E12 come from a review of the echo tail's specification by a reviewer
who had not written it. The reviewer worked each case by number against the
specification, with the cable tables and small programs of its own, and read no
RTL or model. E5 and E12 concern the MSE gate's specification, which was
reviewed at the same time. Figures in the failing cases are the reviewer's own
arithmetic, and figures in the fixes name the run that measured them.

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
     - In slave mode the FFE's precursor taps take no update and f[M - 2] starts at
       -3/32, so the FFE cannot zero the first precursor and the loop locks on the
       rising edge of the pulse. The loop starts at m - m_c = 256 and acquires as
       row M1 gives. A Gardner detector on the equalizer input held the phase in an
       earlier build and is kept in ``make twin-timing`` as the rejected
       alternative.
     - ``link`` on c1000 at +100 and -100 ppm and on c300_stub at +100 ppm, and
       ``make twin-timing``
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
     - ``strobe_glitch``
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
     - ``readback``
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
     - The master probes first and then stays silent in HOLD with its taps held
       while the slave probes (rows R1 to R3 and T1 to T8).
     - ``link2`` and the start-order tests of the two-instance testbench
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
     - The delay rule applies only in slave mode. In master mode the main tap moves
       to the stronger T/2 phase at the end of the equalizer's hold, and adaptation
       is free after it (row T9).
     - ``make twin-master`` (every cable, eight phases), and the master-mode phase
       sweep of the two-instance testbench
   * - R1
     - The master's HOLD count expires after the slave's residual check failed, the
       master enters CONVERGE against a silent line, all decisions are 0 and the
       MSE falls, so DATA would be declared.
     - critical
     - DATA entry and link loss require far-end activity (row S2), and every block
       of the HOLD count must be loud, so a slave that stops fails the master in
       HOLD.
     - ``link_loss``, two-instance test with a slave residual failure
   * - R2
     - Any end of the master's transmission releases the slave. At a retrain from
       the slave, the slave counts the master's DATA as the loud block and probes
       before the master, then blocks the master's QUIET for good. A master that
       fails its own residual check releases a waiting slave the same way.
     - critical
     - The slave arms only on a quiet-to-loud change after QUIET entry followed by
       a run of 512 loud blocks, and its quiet window is longer than the master's
       longest backoff plus quiet window.
     - two-instance tests: retrain from the slave, master residual failure, slave
       started during the master's probe; probe unit test of every arc of the slave
       QUIET table
   * - R3
     - For 96 + L symbols after the master stops transmitting, its raw samples
       still carry its own PN echo, so a raw-sample detector starts the HOLD count
       at HOLD entry and the master transmits inside the slave's residual check.
     - critical
     - HOLD measures energy on the EC residual with the EC filtering and its LMS
       frozen, and every block of the count must stay loud.
     - two-instance ``order_master_first``, model comparison of the HOLD count
       start
   * - R4
     - An echo-tail extension would turn a reflection in the last four taps into a
       false tail (about 18 dB of residual on c_tail).
     - major
     - The tail gain is loaded only when the phase's last taps share one sign and
       decay at the programmed rate. The tail was studied on the twin and not
       built, because it reached 35.7 dB, not 45 dB, on c1000_open (known issues).
       On c_tail the rule loaded a gain of zero on every seed.
     - ``make twin-tail``
   * - R5
     - This round's additions (pipeline stage, HOLD, master phase measurement,
       tail) come to about 2,700 NAND2 against 2,966 left before upsizing.
     - major
     - Savings were found per unit and measured with synthesis before the additions
       landed. The tail was not built.
     - ``make synth`` at every landing
   * - T1
     - A peer that starts late never links. With the master at slot 0 and the
       slave at 125,000, the slave enters QUIET during the master's last probe,
       the master ends in FAIL after four HOLD timeouts and the slave fails BUSY
       until it reaches FAIL too. Firmware has a rule for LINK_DOWN only.
     - critical
     - A HOLD timeout with no loud block uses no retry, and a slave's QUIET timeout
       does not run in SEEK_LOUD. An absent peer costs time but no retry.
     - probe unit test (HOLD timeout at zero retries, slave waiting in SEEK_LOUD);
       two-instance test with the slave started late
   * - T2
     - The slave's QUIET timeout is shorter than a master retry cycle. With the
       slave started 10,000 slots after the master, it arms at 73,745 on the
       master's second probe and fails BUSY at 75,536.
     - major
     - The slave's QUIET timer restarts when it enters RUN, and the fourth relation
       of the settings counts from there.
     - two-instance ``order_slave_in_probe``
   * - T3
     - After a slave residual failure with a master draw of 0 and a slave draw of
       15, the master's retry probe starts before the slave is back in QUIET, so
       the slave ignores it.
     - moderate
     - Every BACKOFF of a slave lasts one slot.
     - two-instance ``order_slave_resid``
   * - T4
     - With PEER_BLOCKS at 560 the slave's CONVERGE faces a silent line for about
       900 symbols, and its AGC climbs from code 16 to 30 on silence.
     - moderate
     - PEER_BLOCKS resets to 548, and an upper-bound relation keeps the silent wait
       under 192 + 2d symbols.
     - ``link2``
   * - T5
     - The default FFE and DFE gear 0 has DUR 10, so it covers exactly the symbols
       whose updates the 1,024-symbol hold skips, and the large step never runs.
     - moderate
     - None. The gear defaults were chosen on the twin with the hold in place and
       meet the slave-mode targets. Firmware can lengthen gear 0 with DUR0.
     - ``link`` at +-100 ppm
   * - T6
     - HOLD did not name its loud threshold. With QUIET_THR, a master whose check
       passes near RESID_THR finds its first HOLD block loud from the draining
       error of its own last PN symbols and fails on the next quiet block.
     - moderate
     - HOLD compares its blocks with RESID_THR, the threshold that the draining
       error has just passed in the residual check.
     - two-instance ``order_master_first``
   * - T7
     - It was open whether the first loud block of HOLD counts as 1, and whether
       the last residual block's decision falls in HOLD's energy restart slot.
     - minor
     - The first loud block sets the count to 1, and HOLD begins at slot n + 2 of
       the last residual block, which is the decision itself.
     - model comparison of the HOLD entry and exit slots
   * - T8
     - The settings text gave SLAVE_QUIET to the master.
     - minor
     - Each relation names the end whose settings it reads.
     - none, a text fix
   * - T9
     - The master's phase window at the start of CONVERGE carries the slave's
       symbols while the slave's timing loop is still pulling in, so the phase
       measured can differ by half a symbol from the one that follows.
     - moderate
     - The window is the last 256 pairs of the 1,024-symbol hold, and the reload
       applies from z[m_c + 1024].
     - master-mode phase sweep of the two-instance testbench
   * - H1
     - The specification now gives the master an equalizer hold of 8,192 symbols
       with the phase window at m_c + 7,936 to m_c + 8,191, but the reference model
       still holds for 1,024 symbols and derives the window from that, and the known
       issues say the RTL does the same. Every master-mode test compares the RTL
       with the model, so the suite passes against the rule that was replaced. When
       the longer hold was tried, ``strobe_glitch`` ended in a phase mismatch
       between the RTL and the model and ``strobe_loss`` ran past its cycle
       budget, and the known issues give no cause for the mismatch.
     - major
     - The model and the RTL took the new hold in one change. The ``strobe_glitch``
       mismatch was the model's: after a spacing violation in BACKOFF it skipped
       BACKOFF's own end, so a one-slot BACKOFF lasted two, while the specification
       lets such a violation set ``STROBE_ERR`` only. The model was fixed. The test
       had reached that stage only with the longer hold.
     - ``link2`` on c1000 at +100 and -100 ppm, ``strobe_glitch``, and the BACKOFF
       check of ``make model-test``
   * - H2
     - ``make twin-master``, which row S3 cites, no longer measures anything. Its
       far-end source starts at CONVERGE, but a master waits in HOLD for a loud
       block first, so every attempt times out in HOLD. All 40 rows read "no" for
       DATA and the target still exits 0. Its window is also the first 256 pairs of
       CONVERGE with the reload at m_c + 256, which is neither the old rule nor the
       new one.
     - major
     - The study starts the source at HOLD entry with ``PEER_BLOCKS`` at 2, as the
       single-instance tests do, the twin follows the specified hold, window and
       gears, and the target fails on a missing or unparsed row, a row without
       DATA and a row with symbol errors. 40 of 40 rows reached DATA with no
       error, the master's main tap moving on the points that need it. The same
       defect stopped the slave test of ``make twin-timing``, which now also fails
       on a bad row.
     - ``make twin-master``, ``make twin-timing``
   * - H3
     - The window opens when the slave has heard the master for 7,936 - 2d
       symbols (7,856 on 1,000 m), whatever ``PEER_BLOCKS`` is, and the
       specification says that the slave's pull-in lasts about 8,000. From the
       loop equations the envelope of the slave's phase error decays with a time
       constant of 2^(21 + ``KP_SHIFT``) / Kd symbols, where Kd is the detector's
       slope in u per symbol (about 7,900 on c1000 at an ``AGC_TARGET`` of 500,
       from the cable table's far response). That is 2,130 symbols at the default
       ``KP_SHIFT`` of 3, and a mean-field run of the loop equations with that
       detector curve (not in the tree) leaves at most 0.04 symbol of phase motion
       when the window opens. At a ``KP_SHIFT`` of 4 it
       leaves 0.12 symbol and at 5 up to 0.35 symbol, which is the motion that made
       the old window pick the weaker phase. ``KI_SHIFT`` mostly changes the
       damping (0.49 at 13, 0.69 at 14), but at 15 the integrator covers only
       61 ppm and the loop carries the rest on its proportional path. A slave that
       is still moving makes the master's CONVERGE time out (cause ``TIMEOUT``, one
       retry), and the slave, which is in DATA by then, sees link loss and
       ``LINK_DOWN``.
     - moderate
     - The settings for two PHYs gained two rows: the slave's integrator covers
       100 ppm (2^(1 - ``KI_SHIFT``) * 10^6 ppm), and ``KP_SHIFT`` <= 3 with
       ``KI_SHIFT`` >= 11. The twin's slave test measured the pull-in with the
       AGC and the detector noise in it, on c1000 over 40 far-end phases at 0,
       +-50 and +-100 ppm per setting. With the defaults the worst pull-in to
       within 1/32 symbol was 9,016 symbols, but the phase moved by at most
       3.1/64 symbol after the window opened. With ``KP_SHIFT`` 4 the pull-in
       took up to 16,494 symbols and the phase moved by 13.4/64 symbol after the
       window. On c300_stub and short every setting settled within 3,100
       symbols. The link phase sweep now also runs at 100 ppm on c1000.
     - ``link2`` on c1000 at +100 and -100 ppm, and the link phase sweep
       (``sweep2_0`` to ``sweep2_7``) on c1000 at +100 and -100 ppm, 16 of 16
       points in DATA with no symbol error. The pull-in figures are from
       ``dv/c/test/twin_study.c`` run by hand with ``--test slave --loop 1
       --horizon 65536``.
   * - H4
     - A master can reach DATA during its hold. The MSE falls from 2^20 - 1 below
       ``DATA_THR`` in 352 symbols at the earliest, and the first activity window
       ends at m_c + 255, so DATA can begin at slot m_c + 1,377 with the unit tap
       at M and no DFE. With the default ``AGC_TARGET`` the twin never met the DATA
       rule inside the hold on any of the 40 points of row H6. At an
       ``AGC_TARGET`` of 300 it met the rule 1,491 to 1,599 symbols after m_c on
       short and c_noecho, and at 350 after 2,726 to 4,052 symbols. The twin's
       own rule puts the unit tap on the stronger phase at m_c + 256, so a master
       that keeps M until m_c + 8,192 gets there less often. The master then
       passes decisions from an equalizer that does not adapt while the slave's
       phase still moves, and the reload at m_c + 8,192 changes the main tap
       inside DATA, which can end in link loss.
     - moderate
     - No symbol inside the equalizer hold is good, in either mode, so in master
       mode DATA begins at slot m_c + 8,192 + 2^``HOLD_EXP`` + 2 at the earliest.
     - the DFE unit testbench and ``make model-test`` (good symbols cut off by the
       hold in both modes), and ``make twin-master`` (earliest DATA at
       m_c + 10,100)
   * - H5
     - The slave is in DATA from about m_c + 3,100 of the master, and the master
       now reaches DATA at m_c + 12,100 to 27,400 on the twin, so for 9,000 to
       24,000 symbols the slave is in DATA and the master in CONVERGE (up to
       about 7,000 with the 1,024-symbol hold). CONVERGE has no link-loss test, so a
       slave retrain, reset or link loss in that span is not seen as link loss,
       as the retrain case of the settings assumes. The master waits for its
       CONVERGE timeout (49,152 slots) and uses a retry, and the slave waits in
       SEEK_QUIET for about 46,100 slots after a retrain at m_c + 3,100, under its
       QUIET timeout of 65,536, then arms on the master's next probe. A slave that
       restarts at the master's m_c waits 1,024 * ``CONV_TIMEOUT`` + d slots, so a
       master ``CONV_TIMEOUT`` above 63 ends that wait with ``BUSY``.
     - moderate
     - The start orders list this case, and the settings gained the relation
       1,024 * ``QUIET_TIMEOUT`` (slave) > 1,024 * ``CONV_TIMEOUT`` (master) +
       64 + 2d (65,536 > 49,296 with the defaults).
     - no test. ``order_retrain_slave`` retrains only once both ends are in DATA.
   * - H6
     - With the default gears the master adapts in gear 2 only, and its time to
       DATA on the twin at 0 ppm went from m_c + 2,989 to 10,150 with the
       1,024-symbol hold to m_c + 12,146 to 27,413 with 8,192. The slowest points
       are c1000 at far-end phases 0.375 and 0.875, which use 56% of the default
       CONVERGE timeout. Counted from its own probe end, the master reaches DATA
       after about 2,079 + 64 * (``SLAVE_QUIET`` + ``PEER_BLOCKS``) + 27,413 =
       66,600 symbols there.
     - minor
     - The master's FFE and DFE gears count from m_c + 7,168, so they start at the
       same point after the hold as a slave's. On the twin the master then reached
       DATA at m_c + 10,100 to 17,123 over the same 40 points.
     - ``make twin-master``, the FFE and DFE unit testbenches (master updates in
       every gear after the hold), and ``link2``
   * - H7
     - "Hold" now names three things: the HOLD phase, the equalizer hold of
       1,024 or 8,192 symbols, and the good-symbol count of ``HOLD_EXP`` ("DATA
       after the hold window" in the phase table). The equalizer section's "hold
       counters restart" reads as either.
     - minor
     - The specification says "equalizer hold" for the update hold and
       "good-symbol counter" for the count that ``HOLD_EXP`` ends.
     - none, a text fix
   * - H8
     - Row T5 says that gear 0 covers exactly the held symbols, and row T9 that the
       window closes the 1,024-symbol hold. In master mode both now read wrong,
       because gears 0 and 1 (to m_c + 5,120) fall inside the 8,192-symbol hold.
     - minor
     - This review's rows record the change. T5 and T9 still describe slave mode
       and the rule as it was when they were written.
     - none, a text fix
   * - V1
     - The first form of the tail computed g_p * u for both phases in every slot.
       From CONVERGE on, the FFE's two multipliers carry 16 products and the
       timing detector's product, and a 9-cycle slot has 18 issue cycles against
       the 19 needed, with 9-cycle slots able to come back to back. A multiplier
       of the tail's own would take most of its area budget.
     - major
     - Each phase keeps t_p = k_p * u as a state, advanced by the decay and an add
       or subtract of k_p, and set once for pair L + 32870 by one product on the
       multipliers, which are idle from PROBE to LOAD (specification, Echo tail).
       k_p adapts by sign-sign LMS, so t_p follows it by a shift of u. The RTL
       lends the FFE's multipliers to ``hek_ectail`` from PROBE to LOAD, with
       assertions that a loan never meets an FFE pass.
     - ``tail_exact`` (bit-exact against the model through LOAD, CONVERGE and DATA
       in slave mode at +100 and -100 ppm, with 9-cycle slots, and readback of
       ``HEK_TAIL_GAIN``), ``tail_freeze``, ``tail_reset``, the EC unit testbench
       and the echo tail's unit testbench (t_p from its product, and no multiplier
       request in CONVERGE or DATA)
   * - V2
     - A gate that holds DATA until the MSE estimate is below a threshold can stop
       a link that works. A master that converges to 21.5 dB, error-free with a
       decision margin of about 7 sigma, never passes a 22 dB gate. It times out
       in CONVERGE, falls silent, drops the slave to IDLE and repeats this on every
       retry, ending in FAIL where the build without the gate linked. A threshold
       right at 22 dB also makes the outcome depend on the estimator's noise.
     - major
     - The gate waits at most ``GATE_WINDOWS`` activity windows after the
       good-symbol count is met, then enters DATA on the old conditions with
       ``GATE_EXPIRED`` set, and the CONVERGE timeout is held off during the wait.
       The default ``GATE_THR`` of 439 (26.0 dB) was set from the master-mode phase
       sweep of the twin, in which every point passed it within 11,165 symbols
       against the default bound of 32,768, with at least 24.9 dB over the first
       2,000 DATA symbols. The slave's 60,000-symbol time to DATA holds even when
       its gate runs out (a relation in the specification's settings for two PHYs).
     - ``make twin-master``, which fails on a row below 22 dB over the first 2,000
       DATA symbols or over the run, or on a gate that ran out; the probe and
       register unit testbenches; the gate checks of ``make model-test``; the
       top-level tests ``gate_bound``, which forces the bound to run out at both
       ends, and ``gate_timeout``, where the CONVERGE timeout falls due during a
       wait; and the 22 dB checks from DATA entry at both ends of every ``link2``,
       start-order and sweep test and at the block of ``link``.

   * - V3
     - Carrying the tap formula's "+ sum of y" over to the tail's gain adds the raw
       DC offset's share, about 0.046 times the offset. At a 20 LSB offset and a
       300 LSB rms echo that costs about -37 dB on every cable. The PN-mean term is
       worth only about -70 dB, and a unit state that is partly cold for the
       window's first 40 pairs about -75 dB.
     - major
     - The gain removes the offset's share with the offset that the period itself
       gives (the load constant C_p), and the PN-mean term is left out and stated
       at about -81 dB. u starts warm, so the window is cyclic for u as for the
       taps and the cold-start floor is gone. A large offset still leaves a
       residue (row E2).
     - ``dc_fraction`` on c1000_open and short with the tail on, and ``make
       twin-tail`` (rows dc300 and dc600)
   * - V4
     - g_0 and g_1 already name the lanes' per-phase LMS errors. An LMS update of
       the gain built like the EC's own would carry 1/(1 - r^2), about 21.6 times
       a symbol's power, and add about 0.9 dB of LMS noise on a 55 dB figure that
       c_tail meets by under 1 dB.
     - minor
     - The gain is k_p and adapts by sign-sign LMS with its own step
       ``TAIL_STEP``. The reset step is 18, from the far-end rows of row E4 and
       the line without echo of row G1.
     - ``probe_init`` on every cable and three seeds with the tail on and off, and
       ``make twin-tail`` (far-end rows)
   * - E1
     - The paper count of the tail is about 3,900 NAND2 against the plan's 2,500.
       One shared adder cannot meet a 9-cycle slot, because t_p for pair n needs
       the sign taken in slot cycle 3 of slot n - 1, which leaves cycles 4 to 8
       for eight dependent operations. A second adder brings the tail to about
       4,300, and with the gate's synthesis figure of 94,246 and the first
       build's overrun the block comes to about 99,000, the trigger for savings.
     - major
     - The specification keeps its form. The RTL shares one adder and reads the
       signs in slot cycle 3, and synthesis gave the tail 4,798 NAND2. The total
       passed 99,000, so savings in the lanes (the load pass doubles the head) and
       in the tail's gain step paid for it, and the block is at 98,862.
     - ``make synth``
   * - E2
     - A large DC offset on a cable without a tail, reset pole, short cable. With
       truncating shifts in the decay the mean of u drifts, the sum of u over the
       window comes to 63.6 symbols instead of 1/a = 42.7, and the load constant
       no longer removes the offset's share. k_p carries about 4.5e-5 LSB per LSB of
       offset, and a 300 LSB offset costs about 9 dB of initial ERLE.
     - moderate
     - The decay rounds both shifts, for u and for t_p. This halves the residue
       but does not remove it. On short a 300 LSB offset now costs 2.1 dB of
       initial ERLE and 600 LSB 6.4 dB (``make twin-tail``). What remains comes
       from the load pass's constant 32,865, which leaves the period's DC estimate
       8.8e-6 of the offset low, so taking the QUIET window's offset out of the
       samples before the product did not help in the twin. The residue is listed
       in the known issues, and a more exact constant is open.
     - ``make twin-tail`` (rows dc300 and dc600), and ``dc_fraction`` on
       c1000_open and short
   * - E3
     - ``PN_SEED`` 0 with a warm start built by stepping the generator back 512
       times. The all-zero state steps back to itself, so that start is wrong,
       while the block sends the sequence of state 0x4000. On short the wrong
       warm start costs about 20 dB of initial ERLE.
     - moderate
     - The warm start follows the symbols actually sent, so a seed of 0 has the
       warm start of 0x4000, and an RTL that steps back starts from 0x4000.
     - ``tail_freeze`` (``PN_SEED`` 0 written by the test, bit-exact against the
       model), the EC unit testbench, the echo tail's unit testbench (u through the
       window products with seeds 0 and 0x4000), and ``make twin-tail`` (PN-seed
       sweep, where 0x0000 and 0x4000 give the same rows)
   * - E4
     - The tail's sign-sign noise with the far end transmitting was never measured.
       Worked out for step 14 on short it costs about 0.6 dB of converged ERLE
       with a far end of 100 LSB rms and 1.7 dB at 300 LSB, against the 0.5 dB
       allowed.
     - moderate
     - ``TAIL_STEP`` resets to 18, after 15 at first (row G1). With the far end
       on and seeds 7, 11 and 13, the twin's loss at step 18 rounds to 0.00 dB or
       is a gain on short, c_tail, c300_stub and c1000, and is at most 0.04 dB on
       the line without echo, against up to 0.36 dB on those cables and 1.43 dB
       on the line without echo at step 15 (``make twin-tail``).
     - ``make twin-tail`` (far-end rows), and ``probe_init`` on every cable and
       three seeds with the tail on and off
   * - E5
     - The far end falls silent during the MSE gate's wait, early in an activity
       window. With every decision 0 the mse falls below ``GATE_THR`` in about 66
       symbols while the last finished window is still active, so the gate
       passes, DATA begins with ``LINK_UP`` and about 140 zero decisions go to
       the PCS as valid before link loss.
     - moderate
     - No change to the gate. The DATA rule without the gate has the same hole,
       and the link-loss rule ends it within one activity window with
       ``LINK_DOWN``. The case is listed in the known issues as a weakness.
     - no test
   * - E6
     - ``POLE`` 12 to 15. The 512 warm steps leave 0.05 to 0.37 of the cold start
       in u, which on short leaves about -66 dB of the echo against -88 dB with a
       full warm-up. P_p saturates partway through the window once the raw offset
       reaches 352 to 465 LSB at pole 15, and at 400 LSB k_p reaches 0.53 LSB on
       short.
     - minor
     - The specification states both limits under Slow poles, with the offset at
       which P_p fills for each pole and both PN seeds, and advises firmware to
       keep ``POLE`` at 11 or below. The legal range is unchanged.
     - ``make twin-tail`` (rows reach). No simulation runs a slow pole.
   * - E7
     - The specification still took ``EC_FREEZE`` as the slot's first update cycle
       sees it and gave ``PN_SEED`` a reset value of 0x7FFF, and it quoted
       0x7FFF's figures as those of the reset seed.
     - minor
     - ``EC_FREEZE`` and ``TAIL_STEP`` are taken in slot cycle 3 of slot s, the
       reset ``PN_SEED`` is 0x0089 with its rule stated, 0x7FFF's figures are
       named as such, and ``POLE``, ``TAIL_EN`` and ``PN_SEED`` are taken at QUIET
       entry in the register map too.
     - the model's directed checks in ``make model-test``
   * - E8
     - The study's claims did not match its run. The converged ERLE with the tail
       was said to be within 0.02 dB of the figure without it, but c_tail at seed
       7 with 0x7FFF was 0.24 dB higher. "Every 32-symbol sum within +-8" picks
       0x0089 for aligned blocks and 0x0253 for sliding windows, and the PN-seed
       sweep was not in the run.
     - minor
     - The specification quotes the run's worst cases, says aligned 32-symbol
       blocks, and gives the sweep's range over ten seeds on c1000_open, 43.5 dB
       (0x7FFF) to 52.5 dB (0x0253).
     - ``make twin-tail``
   * - E9
     - The phase-1 strobe of an LMS slot never comes, so the slot never ends and
       FAIL follows. The tail's update lands at a slot boundary that never comes,
       so ``HEK_TAIL_GAIN`` after the FAIL is undefined.
     - minor
     - The update stays pending and lands at the next slot start, whenever that
       comes. Until then k_p and t_p read as before.
     - the model's directed checks in ``make model-test``
   * - E10
     - A cut slot between L + 98 and L + 32866 was said to leave k_p undefined,
       although k_p is only written in slot L + 32867 and is 0 until then.
     - minor
     - A cut slot before L + 32867 leaves k_p at 0, and only a cut in slot
       L + 32867 leaves it undefined.
     - the model's directed checks in ``make model-test``
   * - E11
     - A small ``TAIL_STEP`` (0 to about 4) drives k_p into its limit of 128 LSB
       (26 bits since row G1), while t_p keeps adding the step times u and leaves
       k_p * u, by up to 67 LSB over 200,000 slots at pole 5.
     - minor
     - When the step of k_p saturates, t_p's correction of that slot is skipped
       for that phase.
     - the model's directed checks in ``make model-test``
   * - E12
     - A gate wait starts at the slot start where the CONVERGE timeout falls due.
       One section of the specification takes the timeout, because no wait was
       running before that slot start, and another lets the start of the wait
       win.
     - minor
     - One sentence in the gate's specification (CONVERGE and DATA): a wait that
       starts there wins, and the timeout stays due.
     - none, a text fix
   * - G1
     - ``probe_init`` on the line without echo, far end transmitting, reset
       ``TAIL_STEP`` 15. The residual error power after 50,000 symbols of LMS is
       1.88 dB (seed 7) and 1.53 dB (seed 11) higher with the tail than without
       it, against 0.5 dB allowed, because k_p walks on the far end's signal
       alone and that line has almost no error to hide the walk in.
     - moderate
     - k_p gets two more fraction bits (26 bits, Q7.18), and t_p takes it as
       k_p >>> 2, so the first product is unchanged. ``TAIL_STEP`` is bits 16 to
       12, resets to 18, and 19 to 31 act as 18. At step 18 the twin loses at
       most 0.04 dB on that line over three seeds.
     - ``make twin-tail``, which fails when a far-end row at the reset step loses
       more than 0.5 dB, and ``probe_init`` on c_noecho with seeds 7, 11 and 13,
       where the RTL now loses 0.13, 0.16 and 0.06 dB and passes.
   * - G2
     - The register header kept the 4-bit field. ``HEK_SET(HEK_TAIL_STEP, 18)``
       gives 0x2000, which is ``TAIL_STEP`` 2, a step 65,536 times the intended
       one that drives k_p into its limit (row E11). The header's reset value and
       the ``HEK_TAIL_GAIN`` bits were stale too, and the reference model masks
       its register write with the same constant.
     - moderate
     - The header has ``HEK_TAIL_STEP_MASK`` 0x0001F000, ``HEK_TAIL_RESET``
       0x00012105 and ``HEK_TAIL_GAIN`` as bits 25 to 10 of k_p. The reference
       model must take the wider field and k_p's two bits as well.
     - the register unit testbench, which compares the header's masks and reset
       values with its own map, reads the reset value 0x00012105, and writes and
       reads every ``TAIL_STEP`` from 0 to 31 and bit 16 alone, ``make
       model-test``, and the top-level tail tests, which read ``HEK_TAIL_GAIN``
       against the model taken up to the wider field and k_p.
   * - G3
     - The bound of t_p against k_p * u grows with 1 / (1 - r). At pole 15 it is
       1,536 units of 2^-16 LSB (0.023 LSB), six steps of t_p >>> 8, and the
       specification gave neither the figure nor why it is acceptable.
     - minor
     - The specification gives 0.023 LSB at pole 15 and its most added error
       power, 5.5e-4 LSB^2, which is 0.33 dB on the line without echo.
     - none, a text fix. No simulation runs a slow pole.
   * - G4
     - The bound left out the rounding of u's own decay, which k_p carries into
       t_p as up to abs(k_p) units of 2^-16 LSB per pair. Pole 5, k_p at 24 LSB, no
       LMS, ``PN_SEED`` 0x0089: t_p leaves k_p * u by 154 units, above the stated
       128.
     - minor
     - The specification states the bound against an exactly decayed u, and
       (3 + abs(k_p)) * 2^-16 / (1 - r) LSB against the block's own u.
     - none, a text fix
   * - G5
     - The table of far-end losses gave 0.00 dB for c1000 10 dB below at step 18,
       where the twin's rows give -0.01 dB on all three seeds.
     - minor
     - The cell reads -0.01.
     - ``make twin-tail``
   * - G6
     - The table of far-end losses, said to run at ``probe_init``'s level, reads
       as if it were the test's. Its figures are the twin's, and they differ from
       ``probe_init`` per seed: 0.55 dB at step 15 and seed 7 on the line without
       echo, where ``probe_init`` measured 1.88 dB.
     - minor
     - The specification says that the figures are the twin's and that
       ``probe_init`` measures the RTL, with that example.
     - ``make twin-tail``, and ``probe_init`` on c_noecho (see row G1)
   * - G7
     - One step of ``HEK_TAIL_GAIN`` is 1,024 updates at step 18, and k_p moves
       only about 224 of its units over 50,000 updates of random sign, so the
       readback seldom changes. That values 19 to 31 act as 18 can then be seen
       only with a residual of one sign over more than 2,000 slots.
     - minor
     - The EC unit testbench draws ``TAIL_STEP`` from 0 to 31, runs one attempt
       above 18 in every run, and compares k_p in full and t_p with its own model
       in every slot, so a step taken as anything but 18 shows in the next slot.
       ``tail_step`` runs ``TAIL_STEP`` 31, 19, 18 and 17 at the top level on a
       residual whose sign the testbench holds to that of u, and every read of
       ``HEK_TAIL_GAIN`` must match the count of LMS slots.
     - the EC unit testbench and ``tail_step``
   * - G8
     - The table's column "LMS off" is the twin's run without the tail's LMS,
       while a ``TAIL_STEP`` of 0 is a step of 1 LSB, not off.
     - minor
     - The column reads "no LMS (twin only)", and the text says why.
     - none, a text fix
   * - G9
     - Rows V4 and E4 gave the reset step as 15 and row E11 the limit of k_p as
       24 bits.
     - minor
     - The rows give the reset step 18 and the 26-bit k_p.
     - none, a text fix
   * - M1
     - A slave on the 1,000 m cable at -100 ppm, default settings, far-end phase
       0.25 (seeds 1 and 2), 0.5 or 0.625 (seed 2): the loop's integrator runs to
       its limit again and again, the phase slips by about 28 symbols in 92,000
       symbols, and DATA never comes (about 11 dB). 4 of 21 runs at the seven
       nonzero phases failed, where Gardner reached DATA in all.
     - critical
     - The loop acquires with its proportional term at ``KI_SHIFT`` and the
       integrator on until the mse has been below ``GATE_THR`` for 1,024
       consecutive symbols, then tracks with ``KI_SHIFT`` - ``KP_SHIFT``. In the
       twin, with steps in slot m + 3, 128 of 128 runs (1,000 m on five seeds at
       eight far-end phases, three other cables on two seeds at four phases, +100
       and -100 ppm) reached DATA with no symbol error and at least 24.8 dB over
       the first 2,000 DATA symbols, one of them 402 symbols after the CONVERGE
       timeout. Without the acquisition gain 14 of the 128 failed.
     - ``make twin-timing`` (six of these runs, three of them at phases that
       failed before), ``link`` and ``link2`` on c1000 at +100 and -100 ppm
   * - M2
     - Master on c1000 with the slave at +100 ppm: after the master's phase window
       (m_c + 7,936 to 8,191) the slave's phase still moved by 6.5 to 86 steps over
       40 seeds, against 1.7 with Gardner, and in an emulation of the master 7 of
       32 runs found no DATA.
     - major
     - With the acquisition gain the slave's phase moved by at most 8.9 steps
       (0.14 symbol) after the window over 80 twin runs on c1000. The settings row
       and the main-tap section give that figure.
     - ``link2`` on c1000 at +100 and -100 ppm, the sweep lines ``sweep2_0`` to
       ``sweep2_7`` at +100 and -100 ppm
   * - M3
     - The settings row "``KP_SHIFT`` <= 3 and ``KI_SHIFT`` >= 11" was measured with
       Gardner. ``HEK_TIMING`` 0x0B03, which it allows, left 4 of 7 seeds on c1000
       at +100 ppm without DATA with the Mueller-Mueller loop.
     - major
     - The row names the measured gains only (``KP_SHIFT`` 3, ``KI_SHIFT`` 13).
     - ``make twin-timing`` at the defaults
   * - M4
     - A slave with ``FFE_MAIN`` 0 or 1 has no fixed tap f[M - 2]. 0 of 24 twin runs
       on c1000 reached DATA (Gardner reached it with ``FFE_MAIN`` 1).
     - major
     - A settings row requires ``FFE_MAIN`` >= 2 for a slave.
     - ``make model-test`` (the fixed taps for ``FFE_MAIN`` 3, 1 and 0)
   * - M5
     - The 60,000-symbol settings row assumes good symbols from the end of the
       equalizer hold, which no longer holds once the loop needs thousands of
       symbols to acquire.
     - major
     - The row names the acquisition and its measured length, and the gate passes
       at the next window end once the loop tracks, because both use ``GATE_THR``.
     - ``link`` on c1000 at +100 and -100 ppm (DATA after probe end)
   * - M6
     - A pair cut by an extra strobe (gaps 5 and 2, then short slots): slot cycle 2
       of slot m + 3 can come before q[m] exists, so "issued in slot m + 3" cannot
       be built.
     - moderate
     - A step due from symbol m goes out in slot cycle 2 of the first slot that
       starts at least 18 cycles after the phase-1 strobe of pair m (slot m + 3 for
       slots of 9 to 11 cycles). Steps that meet in one slot after a cut slot keep
       the earlier symbol's, and a step whose slot ends before its cycle 2 is lost.
     - ``loop_cut`` on c1000 at +100 and -100 ppm, ``make model-test``
   * - M7
     - The quoted figures came from an uncommitted twin, and "make twin-timing runs
       the default settings" did not hold.
     - moderate
     - The twin's slave loop follows the specification by default, ``make
       twin-timing`` holds the specified loop to DATA with no symbol error, and the
       figures were measured again with the committed twin.
     - ``make twin-timing``
   * - M8
     - "The DFE removes the postcursor" does not hold from m - m_c = 256 to 1,024,
       when the DFE taps are still 0, and the mean of u leaves out the factor 2/3.
     - minor
     - The text says that the postcursor is gone once the DFE has learned b[1], and
       gives the factor.
     - none, a text fix
   * - M9
     - "``ROLE`` = 1 at m_c" disagrees with ``ROLE`` being sampled at QUIET entry.
     - minor
     - Slave mode is the attempt's ``ROLE``.
     - ``make model-test`` (a ``ROLE`` write during an attempt)
   * - M10
     - "Issued even if a new CONVERGE begins before its slot" can no longer happen,
       and a step due when the strobes stop had no rule.
     - minor
     - A due step is issued in its slot whatever the phase, or in the first slot
       after the strobes resume.
     - ``make model-test``

   * - A1
     - The reload compared the mse with ``LOSS_THR``, which no relation bounds. With
       ``LOSS_THR`` = 50,000 a slave half a symbol off (mse 25,000 to 48,000) is
       never reloaded, and with 1,103 a slave whose eye is open is.
     - major
     - The mse after m_c + 4,092 is compared with the fixed value 2^14.
     - ``slave_phase_0`` to ``slave_phase_7``, ``make model-test``
   * - A2
     - With ``LOSS_THR`` below ``DATA_THR`` a symbol can be good and call for a
       reload, so DATA can begin at slot m_c + 4,096 to 4,098 on taps that were
       just reloaded and do not adapt until err[m_c + 5,120].
     - major (settings other than the defaults)
     - A reload needs CONVERGE at the start of slot m_c + 4,096, symbols from
       m_c + 4,095 on are past the hold only at m - m_c >= 5,120 after a reload,
       and a relation row requires ``DATA_THR`` <= 15,360, so symbols 4,093 and
       4,094 are not good when the reload is called for.
     - ``make model-test``
   * - A3
     - "Past the equalizer hold" kept m - m_c >= 1,024 after a reload, so with
       ``HOLD_EXP`` = 8 a reloaded slave could enter DATA at about m_c + 4,480,
       before its equalizer adapts.
     - moderate
     - After a reload a symbol from m_c + 4,095 on is past the hold only when
       m - m_c >= 5,120 (CONVERGE and DATA).
     - ``make model-test``
   * - A4
     - An attempt that ends exactly at slot m_c + 4,096 (STOP, START, a spacing
       violation, ``CONV_TIMEOUT`` = 4) left open whether readback shows the
       reloaded taps.
     - moderate
     - The reload needs CONVERGE at the start of slot m_c + 4,096. An attempt that
       ends there keeps its taps as at the end of any CONVERGE. The same gap at the
       master's reload at m_c + 8,192 was not taken up (a listed weakness).
     - ``make model-test``
   * - A5
     - The cycle at which ``LOSS_THR`` was sampled for the check was not given.
     - moderate
     - Gone with A1, the threshold is fixed.
     - none, a text fix
   * - A6
     - DFE readback near the reload had no capture rule, so a request in slot
       m_c + 4,095 could return the old b, 0, or come late.
     - moderate
     - A word requested around the reload is captured within the usual two slots
       and gives its value from before or after the reload (Coefficient readback).
     - none, a text fix. The model's readback check skips the cycles around a
       coefficient change, as for every LMS update
   * - A7
     - The gains row no longer gave the quantity the master's window depends on,
       and its movement figure did not say that the ppm trend was taken out.
     - moderate
     - The row gives the movement against the far end's symbols with the trend
       taken out, from m_c + 7,000 on, and the 0.14-symbol figure of Main tap in
       master mode says it was measured before the reload. The two-block lines
       ``order_drawn_*`` run the master against a slave that reloads.
     - ``make twin-acquire``, ``order_drawn_*``
   * - A8
     - The check assumes that the master's signal has arrived by m_c + 3,840, but
       the row that keeps the slave's silent start short was only a
       recommendation. With ``PEER_BLOCKS`` = 700 the window falls on silence.
     - moderate
     - That row is a relation now, and it names the reload check.
     - none, a relation row
   * - A9
     - Wording: the twin figures of Timing recovery read as if every run had the
       reload, and "in slave mode 1,024" in Main tap in master mode left out the
       reload.
     - minor
     - Reworded.
     - none, a text fix
   * - A10
     - After a reload the loop's gain was not stated, and the 60,000-symbol row
       assumed a hold that ends at m_c + 1,024.
     - minor
     - The loop carries on with its gain, and the row's constant is 6,175 for a
       hold that ends at m_c + 5,120 (40,992 <= 60,000 with the defaults).
     - none, a relation row

The review of rows H1 to H8 also checked cases that held. The master transmits the PCS symbols
throughout CONVERGE, and its TX does not depend on its equalizer, so the reload at
m_c + 8,192 leaves the slave's DATA untouched. With ``PEER_BLOCKS`` at its least
legal value of 547 (35,008 >= 35,004 for L = 1), the silent stretch at the start
of the slave's CONVERGE is 64 symbols shorter, and the time the slave hears the
master before the window opens stays 7,936 - 2d. The window now falls after the
64 AGC blocks end at m_c + 4,096, so both phases are measured at the final gain,
and A_p reaches at most 256 * 2,048 = 524,288, which fits in its 20 bits. In the
specification and the verification plan, every other 1,024 is the residual check's
16 blocks or a timeout unit, and the old window's 768 appears nowhere else.

The review of rows E1 to E12 also worked through cases that held: the load's
scaling and the NORM table, the widths at the load, the fit of the products on
the FFE's multipliers, the slot numbers at L = 0 and 7, the warm start and its
timing for nonzero seeds, the drift of t_p against k_p * u at step 14, HOLD,
9-cycle slots after the load, readback, and the far end mid-probe. It did not
read the RTL or the model, did not synthesize the tail, and did not work through
a timing phase step with the tail on.
