#!/usr/bin/env python3
"""Build the cable tables of the line channel from an RLGC model of the pair."""

import argparse
import pathlib
import sys

import numpy as np
from scipy import signal

# Symbol timing
SYMBOL_RATE = 7.5e6
SYMBOL_TIME = 1.0 / SYMBOL_RATE
STEPS_PER_SYMBOL = 64
STEP_TIME = SYMBOL_TIME / STEPS_PER_SYMBOL

# The responses are computed over 1024 symbols so that the circular
# convolution of the FFT has decayed long before it wraps. Each table is cut
# where what it leaves out falls below CUT_DB of its energy, and never runs
# past MAX_TABLE_SYMBOLS, which the channel's launch ring of 512 symbols holds.
FFT_SYMBOLS = 1024
MAX_TABLE_SYMBOLS = 500
CUT_DB = -80.0
WRAP_SYMBOLS = 8
EC_SPAN_SYMBOLS = 96
NUM_TAPS = 192

# Pair per metre, a 0.6 mm-class PE-insulated twisted pair.
# R_DC is the loop resistance of two 0.6 mm copper conductors. The skin effect
# is sqrt(1 + j f / SKIN_CORNER), which keeps the series impedance causal and
# splits equally into resistance and internal reactance at high frequency.
R_DC = 0.122  # ohm/m
SKIN_CORNER = 100e3  # Hz
L_EXT = 0.525e-6  # H/m
C_PAIR = 48.5e-12  # F/m
LOSS_TANGENT = 1e-3

# Line interface
SOURCE_OHM = 100.0  # driver output and far-end receiver termination
TERM_OHM = 100.0  # far-end transceiver
# The hybrid is kept weak on purpose (a 3 kOhm balance arm against the 100 Ohm
# driver), so nearly the whole line voltage leaks to the ADC and the echo
# canceller does the work.
BALANCE_OHM = 3000.0
LONG_REACH_VOLT = 2.4  # EMF per unit symbol, 2.4 V p-p mode
SHORT_REACH_VOLT = 1.0  # EMF per unit symbol, 1.0 V p-p mode
TX_ORDER, TX_CORNER = 2, 5.0e6  # line driver, Butterworth
AA_ORDER, AA_CORNER = 3, 6.5e6  # anti-alias filter, Butterworth
# 12-bit ADC whose range referred to the line is +/-4 V, which leaves room for
# the echo of a stubbed or open line plus the far end of a short one.
LSB_PER_VOLT = 2048 / 4.0

# Tap 191 at converter latency 1 is echo table index 32 * 191.
SPAN_INDEX = EC_SPAN_SYMBOLS * STEPS_PER_SYMBOL
HALF_SYMBOL = STEPS_PER_SYMBOL // 2


def frequencies():
    count = FFT_SYMBOLS * STEPS_PER_SYMBOL
    freq = np.fft.rfftfreq(count, STEP_TIME)
    # Only the first bin sits at DC, where the line model divides by zero.
    freq[0] = freq[1] * 1e-6
    return count, freq


def propagation(freq):
    omega = 2 * np.pi * freq
    series = R_DC * np.sqrt(1 + 1j * freq / SKIN_CORNER) + 1j * omega * L_EXT
    shunt = omega * C_PAIR * LOSS_TANGENT + 1j * omega * C_PAIR
    gamma = np.sqrt(series * shunt)
    impedance = np.sqrt(series / shunt)
    return gamma, impedance


def line_abcd(freq, length):
    gamma, impedance = propagation(freq)
    cosh = np.cosh(gamma * length)
    sinh = np.sinh(gamma * length)
    return np.array([[cosh, impedance * sinh], [sinh / impedance, cosh]])


def shunt_abcd(admittance):
    one = np.ones_like(admittance)
    return np.array([[one, 0 * one], [admittance, one]])


def cascade(*stages):
    total = stages[0]
    for stage in stages[1:]:
        total = np.einsum("ijf,jkf->ikf", total, stage)
    return total


def open_stub_admittance(freq, length):
    gamma, impedance = propagation(freq)
    return np.tanh(gamma * length) / impedance


def input_impedance(abcd, load):
    """Impedance at port 1 with load at port 2 (np.inf for an open end)."""
    a, b, c, d = abcd[0, 0], abcd[0, 1], abcd[1, 0], abcd[1, 1]
    if np.isinf(load):
        return a / c
    return (a * load + b) / (c * load + d)


def transfer(abcd, load):
    """Voltage at the port 2 load per volt of source EMF at port 1."""
    a, b, c, d = abcd[0, 0], abcd[0, 1], abcd[1, 0], abcd[1, 1]
    return 1.0 / (a + b / load + SOURCE_OHM * c + SOURCE_OHM * d / load)


def analog_butter(order, corner, freq):
    num, den = signal.butter(order, 2 * np.pi * corner, analog=True)
    _, response = signal.freqs(num, den, worN=2 * np.pi * freq)
    return response


def pulse_spectrum(freq):
    """One symbol from the DAC through the line driver, per volt of EMF."""
    nrz = SYMBOL_TIME * np.sinc(freq * SYMBOL_TIME) * np.exp(-1j * np.pi * freq * SYMBOL_TIME)
    return nrz * analog_butter(TX_ORDER, TX_CORNER, freq)


def to_time(spectrum, emf):
    """Impulse response in LSB on the T/64 grid, index 0 at the launch."""
    receive = analog_butter(AA_ORDER, AA_CORNER, FREQ)
    wave = np.fft.irfft(spectrum * receive, COUNT) / STEP_TIME
    return wave * emf * LSB_PER_VOLT


COUNT, FREQ = frequencies()


def hybrid_echo(z_line, emf):
    """Echo at the ADC for the line impedance seen by the driver."""
    leak = z_line / (z_line + SOURCE_OHM) - BALANCE_OHM / (BALANCE_OHM + SOURCE_OHM)
    return to_time(pulse_spectrum(FREQ) * leak, emf)


def far_response(abcd, emf):
    """Far-end pulse at the ADC, by reciprocity the same as near to far."""
    return to_time(pulse_spectrum(FREQ) * transfer(abcd, SOURCE_OHM), emf)


def plain_cable(length, emf):
    abcd = line_abcd(FREQ, length)
    return hybrid_echo(input_impedance(abcd, TERM_OHM), emf), far_response(abcd, emf)


def stub_cable(before, stub, after, emf):
    abcd = cascade(
        line_abcd(FREQ, before),
        shunt_abcd(open_stub_admittance(FREQ, stub)),
        line_abcd(FREQ, after),
    )
    return hybrid_echo(input_impedance(abcd, TERM_OHM), emf), far_response(abcd, emf)


def open_cable(length, emf):
    abcd = line_abcd(FREQ, length)
    return hybrid_echo(input_impedance(abcd, np.inf), emf), np.zeros(COUNT)


def no_echo(length, emf):
    _, far = plain_cable(length, emf)
    return np.zeros(COUNT), far


def tail_reflection(length, emf, tap, amplitude):
    """Short cable plus one reflection with the bare pulse shape at a chosen tap.

    A twisted pair long enough to put a reflection at tap 190 would smear it
    over many symbols, so this channel is synthetic: a scaled and delayed copy
    of the driver and anti-alias pulse whose largest sample on the T/2 grid
    falls on the tap."""
    echo, far = plain_cable(length, emf)
    pulse = to_time(pulse_spectrum(FREQ), emf)
    grid = pulse[::HALF_SYMBOL]
    largest = int(np.argmax(grid))
    reflection = np.roll(pulse, (tap - largest) * HALF_SYMBOL) * amplitude / grid[largest]
    return echo + reflection, far


# Cables up to 100 m use the 1.0 V p-p mode, so the far end of a short cable
# cannot clip the ADC on top of the echo.
CABLES = {
    "c_noecho": (
        "echo-free, far end over 100 m, 1.0 V p-p",
        lambda: no_echo(100.0, SHORT_REACH_VOLT),
    ),
    "short": ("10 m, terminated, 1.0 V p-p", lambda: plain_cable(10.0, SHORT_REACH_VOLT)),
    "c300_stub": (
        "300 m, open 40 m stub bridged at 150 m, 2.4 V p-p",
        lambda: stub_cable(150.0, 40.0, 150.0, LONG_REACH_VOLT),
    ),
    "c1000": ("1000 m, terminated, 2.4 V p-p", lambda: plain_cable(1000.0, LONG_REACH_VOLT)),
    "c1000_open": ("1000 m, open far end, 2.4 V p-p", lambda: open_cable(1000.0, LONG_REACH_VOLT)),
    "c_tail": (
        "10 m, 1.0 V p-p, plus a synthetic reflection peaking on tap 188",
        lambda: tail_reflection(10.0, SHORT_REACH_VOLT, 188, -50.0),
    ),
}


def grid_power(wave, start, stop):
    """Sum of squares on the T/2 grid over table indices start to stop."""
    return float(np.sum(wave[start:stop:HALF_SYMBOL] ** 2)) / 2


def worst_sum(wave, stride):
    """Largest sum of abs over one sampling phase, the worst-case sample."""
    return max(
        float(np.sum(np.abs(wave[phase::STEPS_PER_SYMBOL])))
        for phase in range(0, STEPS_PER_SYMBOL, stride)
    )


def cut_symbols(wave):
    """Shortest table, in whole symbols, that leaves out less than CUT_DB.

    The last WRAP_SYMBOLS of the FFT window hold what arrives ahead of the
    origin, so they count neither as kept nor as left out."""
    end = len(wave) - WRAP_SYMBOLS * STEPS_PER_SYMBOL
    total = grid_power(wave, 0, end)
    if total <= 0:
        return 1
    limit = total * 10 ** (CUT_DB / 10)
    for symbols in range(1, MAX_TABLE_SYMBOLS + 1):
        if grid_power(wave, symbols * STEPS_PER_SYMBOL, end) < limit:
            return symbols
    return MAX_TABLE_SYMBOLS


def left_out_db(wave, symbols):
    end = len(wave) - WRAP_SYMBOLS * STEPS_PER_SYMBOL
    total = grid_power(wave, 0, end)
    if total <= 0:
        return float("-inf")
    return 10 * np.log10(max(grid_power(wave, symbols * STEPS_PER_SYMBOL, end), 1e-30) / total)


def summary(echo, far, echo_symbols, far_symbols):
    total = grid_power(echo, 0, len(echo))
    inside = grid_power(echo, 0, SPAN_INDEX)
    far_power = grid_power(far, 0, len(far))
    facts = {
        "echo_peak": float(np.max(np.abs(echo))),
        "echo_peak_tap": int(np.argmax(np.abs(echo[:SPAN_INDEX:HALF_SYMBOL]))),
        "echo_worst": worst_sum(echo[:SPAN_INDEX], HALF_SYMBOL),
        "far_peak": float(np.max(np.abs(far))),
        "far_worst": worst_sum(far, 1),
        "echo_power": total,
        "far_power": far_power,
    }
    taps = echo[:SPAN_INDEX:HALF_SYMBOL]
    if total > 0:
        # largest tap from the TDR scan's default start, tap 8
        beyond = int(np.argmax(np.abs(taps[8:]))) + 8
        facts["tdr_tap"] = beyond
        facts["tdr_value"] = float(taps[beyond])
        facts["tail_db"] = 10 * np.log10(max(total - inside, 1e-30) / total)
        facts["echo_symbols"] = echo_symbols
        facts["cut_db"] = left_out_db(echo, echo_symbols)
        # energy ahead of the table origin, which wraps to the end of the FFT window
        facts["lead_db"] = 10 * np.log10(max(grid_power(echo, len(echo) - 64 * 8, len(echo)), 1e-30) / total)
    if far_power > 0:
        facts["far_symbols"] = far_symbols
        facts["far_cut_db"] = left_out_db(far, far_symbols)
    if total > 0 and far_power > 0:
        facts["far_below_echo_db"] = 10 * np.log10(total / far_power)
    return facts


def write_table(path, name, description, echo, far, command):
    echo_symbols = cut_symbols(echo)
    far_symbols = cut_symbols(far)
    echo_length = echo_symbols * STEPS_PER_SYMBOL
    far_length = far_symbols * STEPS_PER_SYMBOL
    facts = summary(echo, far, echo_symbols, far_symbols)
    reference = facts["echo_power"] if facts["echo_power"] > 0 else facts["far_power"]
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# Generated by dv/scripts/gen_cables.py ({command}), do not edit\n")
        out.write(f"# {name}: {description}\n")
        out.write("# ADC LSB per unit symbol on a T/64 grid. Echo index 0 is the DAC launch\n")
        out.write("# before the converter latency, far index 0 is the far-end launch.\n")
        for key, value in facts.items():
            out.write(f"# {key} {value:.6g}\n")
        out.write(f"name {name}\n")
        out.write(f"steps_per_symbol {STEPS_PER_SYMBOL}\n")
        out.write(f"ref_power {reference:.6f}\n")
        out.write(f"echo_length {echo_length}\n")
        out.write(f"far_length {far_length}\n")
        out.write("echo\n")
        out.write("".join(f"{value:.5f}\n" for value in echo[:echo_length]))
        out.write("far\n")
        out.write("".join(f"{value:.5f}\n" for value in far[:far_length]))
    return facts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    args = parser.parse_args()
    command = f"python3 dv/scripts/gen_cables.py --out {args.out}"
    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)

    for name, (description, build) in CABLES.items():
        echo, far = build()
        facts = write_table(folder / f"{name}.tab", name, description, echo, far, command)
        shown = " ".join(f"{key}={value:.4g}" for key, value in facts.items())
        print(f"{name}: {shown}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
