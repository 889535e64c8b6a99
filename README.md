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
              schedule,      24 lanes x 8 words         Mueller-Muller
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

The tools behind each step and their versions are listed in `tools/README.rst`.
The cable tables in `dv/tests/cases` are written by `dv/scripts/gen_cables.py`
(NumPy and SciPy), so a test run does not need Python packages.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cell area | at most 100,000 NAND2 | see below | `make synth` |

## Documents

- `doc/interface.rst`: ports, timing, formats, registers and every computation
- `doc/design_review.rst`: the review cases and the tests that cover them
- `doc/verification_plan.rst`: testbench, models, tests and mutants
- `doc/known_issues.rst`: what fails, what is missing and why
