#!/usr/bin/env python3
"""Summary of a gatesyn run: area per unit in NAND2 equivalents, clock gates, slack."""
import re
import sys

NAND2_AREA = 7.2576
AREA_LIMIT = 100000


def fail(message):
    sys.exit(f"synthesis report: {message}")


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py RUN_PREFIX REPORT")
    prefix, report_path = sys.argv[1], sys.argv[2]
    try:
        with open(prefix + ".log") as log:
            text = log.read()
        with open(prefix + ".msg") as msg:
            messages = msg.read()
    except OSError as error:
        fail(str(error))

    if not re.search(r"^== end$", text, re.M):
        fail(f"{prefix}.log ends before its last section")
    sections = {}
    for name in ("results", "cell usage", "worst setup slack"):
        match = re.search(rf"^== {name}\n(.*?)(?=^== )", text, re.M | re.S)
        if not match:
            fail(f"section '{name}' missing from {prefix}.log")
        sections[name] = match.group(1)

    modules = re.findall(r"Chip area for module '\\(\S+)': ([0-9.]+)", sections["cell usage"])
    top = re.search(r"Chip area for top module '\\(\S+)': ([0-9.]+)", sections["cell usage"])
    if not modules:
        fail("no module area in the cell usage")
    if top:
        total_name, total = top.group(1), float(top.group(2))
    else:
        total_name, total = modules[0][0], float(modules[0][1])

    usage = sections["cell usage"]
    tail = usage[usage.rfind("=== design hierarchy ==="):] if top else usage
    gates = re.search(r"^\s*(\d+)\s+[0-9.]+\s+sg13g2_lgcp_1$", tail, re.M)
    gate_count = int(gates.group(1)) if gates else 0
    gated_bits = sum(int(b) for b in re.findall(r"\[SEQ-011\] module \S+: \d+ clock gates for (\d+) bits",
                                                messages))

    ideal = re.search(r"^worst slack (-?[0-9.]+)$", sections["worst setup slack"], re.M)
    if not ideal:
        fail("no worst slack in its section")
    estimate = re.search(r"\[FLOW-040\] .* is (met with|missed by) ([0-9.]+) ns", messages)
    if not estimate:
        fail(f"no slack estimate (FLOW-040) in {prefix}.msg")
    worst = float(estimate.group(2)) * (1 if estimate.group(1) == "met with" else -1)

    lines = [f"Synthesis of {total_name}, IHP SG13G2 slow corner (1.08 V, 125 C), 75 MHz", "",
             f"{'unit':<14}{'um2':>12}{'NAND2':>10}"]
    for name, area in modules:
        if top and name == top.group(1) and float(area) == 0.0:
            continue
        lines.append(f"{name:<14}{float(area):>12.1f}{float(area) / NAND2_AREA:>10.0f}")
    equivalents = total / NAND2_AREA
    lines += [f"{'total':<14}{total:>12.1f}{equivalents:>10.0f}", "",
              f"area limit: {AREA_LIMIT} NAND2, used {100 * equivalents / AREA_LIMIT:.1f}%",
              f"clock gates (gated enable groups): {gate_count}, for {gated_bits} register bits",
              f"worst setup slack: {worst:.3f} ns with the layout estimate of wires and clock tree",
              f"  ({float(ideal.group(1)):.3f} ns with ideal clocks and wires by fan-out)"]
    problems = []
    if equivalents > AREA_LIMIT:
        problems.append("area over the limit")
    if worst < 0:
        problems.append("negative setup slack")
    if gate_count == 0:
        problems.append("no enable group was clock-gated")
    for code in sorted(set(re.findall(r"\[(SDC-\d+)\]", messages))):
        problems.append(f"constraint not applied ({code} in {prefix}.msg)")
    lines += [f"FAIL: {p}" for p in problems] or ["PASS"]

    with open(report_path, "w") as report:
        report.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
