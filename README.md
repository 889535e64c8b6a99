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
              schedule,      24 lanes x 8 words         Gardner, 2nd order
              sums, TDR      correlate/filter/LMS
                 ▲
   pcs_tx_*  ──► hek_probe ──► dac_*_o        hek_regs ◄──► APB3, irq_o
                 slots, PN15, phases
```

## Features

- One coefficient store of 24 rotating banks of 8 words serves correlation,
  correction, filtering, TDR readout and partial-update LMS.
- Echo taps loaded in one PN15 period (x^15 + x^14 + 1), with the DC offset taken
  from the period itself.
- TDR result: lag in half symbols and signed amplitude of the largest tap beyond a
  programmable start lag.
- Startup phase machine with quiet-window energy detect, residual check, timeouts,
  LFSR backoff and retries, START, STOP and retrain.
- Slave-mode timing recovery with a Gardner detector on the equalizer input and a
  second-order loop, 64 phase steps per symbol.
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
| `make coverage` | the suite on a coverage build, at least 90% of RTL lines and branches, and the plan's cover points |
| `make formal` | the SymbiYosys proofs of `dv/formal`, then their properties in one simulated test |

The tools behind each step and their versions are listed in `tools/README.rst`.
The cable tables in `dv/tests/cases` are written by `dv/scripts/gen_cables.py`
(NumPy and SciPy), so a test run does not need Python packages.

## Measured results

Each figure was measured in this tree by the make target beside it, with the
register defaults unless the test sets a field. The cable models are those of
`dv/tests/cases`. Failing items are in `doc/known_issues.rst`.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cell area | at most 100,000 NAND2 | 96,016 NAND2 (96.0%) | `make synth` |
| setup slack at 75 MHz, slow corner | not negative | +0.05 ns by the synthesis estimate, -2.2 ns with ideal clocks | `make synth` |
| probe start to coefficients loaded | at most 33,000 symbols | 32,868 (latency 1) | `make test TEST=probe_init CABLE=c1000 SEED=7` |
| initial ERLE, far end silent | at least 45 dB | c1000 72.5, c300_stub 77.7, short 69.3, c_tail 64.5, c1000_open 23.3 dB | `make test TEST=probe_init CABLE=... SEED=7` |
| ERLE after 50,000 symbols of LMS, far end on | at least 55 dB | c1000 61.1, c300_stub 60.7, short 56.6, c_tail 55.5 dB, c1000_open not reached | `make test TEST=probe_init CABLE=... SEED=7` |
| slave mode, c1000 +100 ppm | DATA within 60,000 symbols of probe end, SNR 22 dB, no errors in 200,000 symbols | DATA after 7,360, 30.0 dB, 0 errors in 200,077 | `make test TEST=link CABLE=c1000 PPM=+100 SEED=3` |
| slave mode, c1000 -100 ppm | as above | DATA after 8,410, 29.7 dB, 0 errors in 200,058 | `make test TEST=link CABLE=c1000 PPM=-100 SEED=3` |
| slave mode, c300_stub +100 ppm | as above | DATA after 5,700, 34.0 dB, 0 errors in 200,057 | `make test TEST=link CABLE=c300_stub PPM=+100 SEED=3` |
| RTL line coverage over the suite | at least 90% | 97.1% (869 of 895) | `make coverage` |
| RTL branch coverage over the suite | at least 90% | 91.2% (498 of 546) | `make coverage` |
| formal proofs | every one passes | 8 of 8 tasks, and the bound properties hold in the simulated run | `make formal` |

The ERLE is measured against the channel's true echo and includes the error of the
DC loop. Its initial figure is taken over the first 256 filter pairs after the load.
The double-precision twin's figures are printed beside each one by the same tests.

## Documents

- `doc/interface.rst`: ports, timing, formats, registers and every computation
- `doc/design_review.rst`: the review cases and the tests that cover them
- `doc/verification_plan.rst`: testbench, models, tests and mutants
- `doc/known_issues.rst`: what fails, what is missing and why
