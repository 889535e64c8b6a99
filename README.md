# Helike-EC

Helike-EC is the receive DSP of a 10BASE-T1L PHY. It cancels the echo of its own
7.5 MBd PAM3 transmit signal with a 192-tap T/2 echo canceller that is loaded in
one PN15 period by cross-correlation, equalizes the far-end signal with a 16-tap
FFE and a 48-tap DFE, and hands PAM3 decisions to the PCS. It runs on one 75 MHz
clock and is written in SystemVerilog for IHP SG13G2.

```
            ADC 12 bit, 15 MS/s                                   PCS
   adc_*_i ──► hek_rxfront ──residual──► hek_ffe ──z──► hek_dfe ──► pcs_rx_*_o
                 │  ▲  DC loop, AGC        ▲  16 taps      │ 48 taps, slicer, MSE
           raw y │  │ echo estimate        └──── err ──────┤
                 ▼  │                                      ▼
              hek_ecctl ◄──► hek_lanes                  hek_timing ──► pi_*_o
              schedule,      24 lanes x 8 words         Mueller-Mueller, 2nd order
              sums, TDR      correlate/filter/LMS
                 │              ▲ tail estimate
                 └──► hek_ectail (one-pole tail, uses the FFE multipliers in PROBE to LOAD)
                 ▲
   pcs_tx_*  ──► hek_probe ──► dac_*_o        hek_regs ◄──► APB3, irq_o
                 slots, PN15, phases
```

## Features

- One coefficient store of 24 rotating banks of 8 words serves correlation,
  correction, filtering, TDR readout and partial-update LMS.
- Echo taps loaded in one PN15 period (x^15 + x^14 + 1), with the DC offset taken
  from the period itself.
- A one-pole echo tail beyond the 96-symbol span, for lines that are still
  discharging there (the open 1,000 m cable). Its gain comes from the same period
  by least squares on the FFE's idle multipliers, and it adapts by sign-sign LMS
  without a multiplier of its own.
- TDR result: lag in half symbols and signed amplitude of the largest tap beyond a
  programmable start lag.
- Startup phase machine with quiet-window energy detect, residual check, timeouts,
  LFSR backoff and retries, START, STOP and retrain.
- Two of these blocks link with each other: the master probes first and waits
  silent in HOLD while the slave probes, and the slave arms only on the master's
  probe.
- DATA is entered once the DFE's MSE estimate passes a register threshold, for at
  most a programmed number of windows, with a status bit when the bound ran out.
- In master mode the FFE main tap moves to the stronger T/2 phase at the end of the
  equalizer's hold.
- Slave-mode timing recovery with a Mueller-Mueller detector on the slicer input and
  the decisions and a second-order loop, 64 phase steps per symbol. The slave's FFE
  keeps its taps ahead of the main tap fixed, so the loop has a phase to lock to.
  A slave that starts about half a symbol from the far-end pulse peak, where the
  detector has no pull, moves its FFE main tap to the other T/2 phase once, at
  m_c + 4,096, without moving its sampling or transmit phase.
- Strobe spacing checks on every gap and pair, strobe-loss detection.
- APB3 registers with one wait state, coefficient readback and one interrupt.

## Using it

The interface specification is `doc/interface.rst`, the register header
`sw/hek_regs.h`, the file list `rtl/hek_top.f`.

| command | what it does |
| --- | --- |
| `make test` | the test suite (the command CI runs) |
| `make test TEST=probe_init CABLE=c1000 SEED=7` | one test |
| `make lint` | Verilator -Wall and slang on the shipped build |
| `make elab` | elaboration check for latches, loops and undriven nets |
| `make synth` | synthesis for IHP SG13G2, area and slack report |
| `make mutants` | the planted test bugs of `dv/mutants` |
| `make unit` | the unit testbenches of every unit |
| `make model-test`, `make line-test` | directed checks of the reference model, self-test of the two-ended line |
| `make coverage` | the suite on coverage builds of both testbenches (the link testbench's start orders, one `link2` line and `gate_bound_max`), at least 90% of RTL lines and branches, and the plan's cover points |
| `make formal` | the SymbiYosys proofs of `dv/formal`, then their properties in one simulated test |
| `make pnr` | synthesis, then layout of the whole design for IHP SG13G2 and its sign-off check (not in CI) |
| `make eq` | equivalence of the routed netlist with the RTL, through the synthesized netlist (not in CI) |
| `make gls` | the synthesized netlist from X through reset, and one top-level test on it (not in CI) |
| `make twin-tail`, `make twin-master`, `make twin-timing`, `make twin-acquire` | studies on the double-precision twin: echo tail, master-mode phase sweep, timing detectors, the slave's acquisition with its reload |

The tools behind each step and their versions are listed in `tools/README.rst`.
The cable tables in `dv/tests/cases` are written by `dv/scripts/gen_cables.py`
(NumPy and SciPy), so a test run does not need Python packages.

## Measured results

Each figure was measured in this tree by the make target beside it, with the
register defaults unless the test sets a field. The cable models are those of
`dv/tests/cases`. Failing items are in `doc/known_issues.rst`.

Every feature is built, every line of the suite passes, and every target of the
requirements is met except the 55 dB after LMS on the open line, which is stated
with a far end transmitting and the open line has none. That item and the
weaknesses found so far are listed in `doc/known_issues.rst`. `make pnr`, `make eq`
and `make gls` pass on this tree's RTL.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cell area | at most 100,000 NAND2 | 99,202 NAND2 (99.2%), of which the echo tail 5,074 and the timing loop 3,008 | `make synth` |
| setup slack at 75 MHz, slow corner, before layout | not negative | +0.76 ns with ideal clocks and wires by fan-out, +2.03 ns by the synthesis estimate | `make synth` |
| probe start to coefficients loaded | at most 33,000 symbols | 32,868 (latency 1) | `make test TEST=probe_init CABLE=c1000 SEED=7` |
| initial ERLE, far end silent, seed 7 (11, 13) | at least 45 dB | c1000 77.2 (77.4, 77.4), c300_stub 83.6 (82.7, 83.7), short 77.3 (77.2, 77.3), c_tail 64.3 (64.2, 64.3), c1000_open 48.0 (48.0, 48.0) dB with the echo tail; 31.8 dB on c1000_open without it | `make test TEST=probe_init CABLE=... SEED=...` |
| ERLE after 50,000 symbols of LMS, far end on, seed 7 (11, 13) | at least 55 dB | c1000 61.19 (61.15, 61.04), c300_stub 61.51 (61.38, 61.19), short 57.06 (57.78, 57.56), c_tail 57.05 (56.64, 56.42) dB with the tail, at most 0.04 dB below the same line without it; c1000_open has no far end, 47.91 (48.19, 47.13) dB with the line silent, listed | `make test TEST=probe_init CABLE=... SEED=...` |
| initial ERLE with a 0.37 LSB offset and an echo 20 dB below full scale | at least 45 dB | 73.3 dB | `make test TEST=dc_fraction CABLE=c1000 SEED=23` |
| slave mode, c1000 +100 ppm | DATA within 60,000 symbols of probe end, SNR 22 dB, no errors in 200,000 symbols | DATA after 7,301, 30.1 dB (29.3 dB over the first 2,000 DATA symbols), 0 errors in 200,061 | `make test TEST=link CABLE=c1000 PPM=+100 SEED=3` |
| slave mode, c1000 -100 ppm | as above | DATA after 7,301, 30.4 dB (28.1 dB over the first 2,000), 0 errors in 200,056 | `make test TEST=link CABLE=c1000 PPM=-100 SEED=3` |
| slave mode, c300_stub +100 ppm | as above | DATA after 6,881, 31.8 dB (28.4 dB over the first 2,000), 0 errors in 200,061 | `make test TEST=link CABLE=c300_stub PPM=+100 SEED=3` |
| two blocks, c300_stub +100 ppm | both in DATA, slave within 60,000 symbols of its probe end, SNR 22 dB, no errors in 200,000 symbols each way | slave DATA after 6,722, SNR 32.1 dB (master 35.5 dB), over the first 2,000 DATA symbols 28.6 dB (master 27.3 dB), 0 errors both ways | `make test TEST=link2 CABLE=c300_stub PPM=+100 SEED=3` |
| two blocks, short -100 ppm | as above | slave DATA after 7,334, SNR 31.1 dB (master 36.7 dB), over the first 2,000 DATA symbols 25.3 dB (master 27.7 dB), 0 errors both ways | `make test TEST=link2 CABLE=short PPM=-100 SEED=3` |
| two blocks, c1000 +100 and -100 ppm | as above | slave DATA after 8,518 and 11,417, SNR 30.3 and 31.7 dB (master 34.4 and 32.1 dB, DATA 51,677 and 70,620 symbols after its own probe), over the first 2,000 DATA symbols 27.1 and 30.0 dB (master 31.2 and 24.0 dB), 0 errors both ways | `make test TEST=link2 CABLE=c1000 PPM=+100 SEED=3`, and `PPM=-100` |
| slave from eight far-end phases over one symbol at its first CONVERGE slot m_c, short, c300_stub and c1000 at +100 and -100 ppm | DATA within 60,000 symbols of probe end, SNR 22 dB, no errors; DATA within 24,576 symbols of m_c (the test's margin, half the CONVERGE timeout) | 48 of 48 points, DATA 4,621 to 9,046 symbols after m_c (the five points that reload their main tap 8,363 to 9,046), at least 25.2 dB over the first 2,000 DATA symbols, 0 errors in 10,000 decisions each | `make test` (lines `slave_phase_0` to `slave_phase_7`) |
| two blocks in the documented start orders on short and c300_stub, delay, slave ppm and converter phase drawn | both in DATA, no link loss for 20,000 symbols, SNR 22 dB | 9 of 9 lines, slave DATA 3,756 to 8,436 symbols after m_c, at least 24.7 dB at the master and 25.0 dB at the slave over the first 2,000 DATA symbols | `make test` (lines `order_drawn_*`) |
| master-mode phase sweep, eight phases over one symbol | DATA with no symbol errors on every cable, SNR 22 dB at both ends over the first 2,000 DATA symbols and over the run | 40 of 40 points at 0 ppm and 16 of 16 on c1000 at +100 and -100 ppm; lowest figure over the first 2,000 DATA symbols 25.0 dB at the master and 25.9 dB at the slave; no gate ran out | `make test` (lines `sweep2_0` to `sweep2_7`) |
| RTL line and branch coverage over both testbenches (every single-instance line, the start orders with the drawn ones, `link2` on c1000 at +100 ppm and `gate_bound_max`) | at least 90% each | 98.1% of lines (1,146 of 1,168), 94.5% of branches (711 of 752), every one of the 64 plan cover points hit | `make coverage` |
| planted test bugs | every one killed, proved equivalent or waived with a reason (at most two) | 28 of 32 killed, 2 proved equivalent, 2 waived | `make mutants` |
| test suite | every line passes | 199 of 199 | `make test` |
| formal proofs | every one passes | 17 of 17 tasks, and the bound properties hold in the simulated run | `make formal` |
| layout of the whole design (37,012 cells from synthesis) | every net routed, no router DRC violation | 0 unrouted, 0 DRC, 47,586 cells, 804,663 um2, 61.6% of a 1,390,650 um2 die | `make pnr` |
| setup slack after layout, 75 MHz | not negative at the slow and fast corners | +2.42 ns slow, +3.49 ns fast | `make pnr` |
| hold slack after layout | not negative at the slow and fast corners | +0.22 ns slow, +0.085 ns fast | `make pnr` |
| APB paths from input to output ports after layout, with a third of the cycle outside the block on each side | not negative at the slow and fast corners | setup +2.42 ns slow and +3.49 ns fast (`paddr_i[7]` to `prdata_o[17]`), hold +0.71 ns and +0.26 ns (`paddr_i[7]` and `pwrite_i` to `prdata_o[22]`) | `make pnr` |
| hold buffers in the layout | no target, reported | 5,965 cells, 44,402 um2 with 0.05 ns of hold uncertainty after clock tree synthesis (7,114 cells, 111,878 um2 on the design before the echo tail when the 0.2 ns of setup also applied to hold) | `make pnr` |
| routed netlist against the RTL | equivalent | equivalent, proved in two steps that meet at the synthesized netlist: that netlist against the RTL (35 s), then the routed netlist against it register by register (2 s) | `make eq` |
| synthesized netlist from X through reset | every output known | 0 errors in 22,019 cycles | `make gls` |
| synthesized netlist, one top-level test | passes | `reset_apb` (c_noecho, seed 1) passed | `make gls` |

The ERLE is measured against the channel's true echo and includes the error of the
DC loop. Its initial figure is taken over the first 256 filter pairs after the load.
The double-precision twin's figures are printed beside each one by the same tests.

## Documents

- `doc/interface.rst`: ports, timing, formats, registers and every computation
- `doc/design_review.rst`: the review cases and the tests that cover them
- `doc/verification_plan.rst`: testbench, models, tests and mutants
- `doc/known_issues.rst`: what fails, what is missing and why
