#!/usr/bin/env python3
"""Layout sign-off check on the reports of one flow run."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


def fail(message):
    sys.exit(f"layout check: {message}")


def read(path):
    try:
        return Path(path).read_text()
    except OSError as error:
        fail(str(error))


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")


def metric(table, key, path):
    if key not in table:
        fail(f"{key} missing from {path}")
    return table[key]


def section(text, name, path):
    match = re.search(rf"^== {name}\n(.*?)(?=^== )", text, re.M | re.S)
    if not match:
        fail(f"section '{name}' missing from {path}")
    return match.group(1).splitlines()


def main():
    if len(sys.argv) != 4:
        fail("usage: check_layout.py REPORTS_DIR LOGS_DIR SUMMARY")
    reports, logs, summary_path = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    problems = []

    # Final metrics
    finish_path = logs / "6_report.json"
    finish = metrics(finish_path)
    cells = int(metric(finish, "finish__design__instance__count__stdcell", finish_path))
    area = float(metric(finish, "finish__design__instance__area__stdcell", finish_path))
    utilization = float(metric(finish, "finish__design__instance__utilization", finish_path))
    die = float(metric(finish, "finish__design__die__area", finish_path))
    design_rules = {}
    for kind in ("max_slew", "max_cap", "max_fanout"):
        design_rules[kind] = int(metric(finish, f"finish__timing__drv__{kind}", finish_path))
        if design_rules[kind]:
            problems.append(f"{design_rules[kind]} {kind} violations")

    # Router DRC, from its metrics and its own report
    route_path = logs / "5_2_route.json"
    drc = int(metric(metrics(route_path), "detailedroute__route__drc_errors", route_path))
    drc_report = read(reports / "5_route_drc.rpt")
    drc_listed = len(re.findall(r"^\s*violation type:", drc_report, re.M | re.I))
    if drc_report.strip() and not drc_listed:
        fail(f"no violation parsed from the non-empty {reports / '5_route_drc.rpt'}")
    if drc or drc_listed:
        problems.append(f"{max(drc, drc_listed)} router DRC violations")

    # Hold buffers placed by the repair after clock tree synthesis and after
    # global routing, from the stage metrics
    inserted = 0
    for stage, key in (("4_1_cts", "cts"), ("5_1_grt", "globalroute")):
        stage_path = logs / f"{stage}.json"
        inserted += int(metric(metrics(stage_path), f"{key}__design__instance__count__hold_buffer",
                               stage_path))

    # Slack per corner, wiring and port budgets
    signoff_path = reports / "6_signoff.rpt"
    signoff = read(signoff_path)
    if not re.search(r"^== end$", signoff, re.M):
        fail(f"{signoff_path} ends before its last section")
    clocks = []
    for line in section(signoff, "clocks", signoff_path):
        match = re.fullmatch(r"(\S+) period ([0-9.]+)", line)
        if not match:
            fail(f"unparsed line in {signoff_path}: {line}")
        clocks.append(f"{match.group(1)} {1000 / float(match.group(2)):.1f} MHz")
    if not clocks:
        fail(f"no clock in {signoff_path}")

    slack = {}
    for line in section(signoff, "corners", signoff_path):
        match = re.fullmatch(r"(\w+) setup (\S+) hold (\S+)", line)
        if not match:
            fail(f"unparsed line in {signoff_path}: {line}")
        slack[match.group(1)] = (match.group(2), match.group(3))
    for corner in CORNERS:
        if corner not in slack:
            fail(f"no slack for corner {corner} in {signoff_path}")
        for check, value in zip(("setup", "hold"), slack[corner]):
            if value == "none":
                problems.append(f"no {check} path timed at the {corner} corner")
            elif float(value) < 0:
                problems.append(f"negative {check} slack at the {corner} corner")

    unrouted = None
    for line in section(signoff, "wiring", signoff_path):
        match = re.fullmatch(r"signal nets (\d+) unrouted (\d+)", line)
        if match:
            unrouted = int(match.group(2))
        elif not line.startswith("unrouted "):
            fail(f"unparsed line in {signoff_path}: {line}")
    if unrouted is None:
        fail(f"no net count in {signoff_path}")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")

    ports = {"input": [], "output": []}
    unread = []
    for line in section(signoff, "ports", signoff_path):
        match = re.fullmatch(r"(input|output) (\S+) (?:unread|min (\S+) max (\S+))", line)
        if not match:
            fail(f"unparsed line in {signoff_path}: {line}")
        direction, name, early, late = match.groups()
        if early is None:
            unread.append(name)
            continue
        if "none" in (early, late):
            problems.append(f"{direction} {name} lacks a timed min or max delay")
            continue
        if float(early) >= float(late):
            problems.append(f"{direction} {name} has the same min and max delay")
        ports[direction].append((float(early), float(late)))
    if not ports["input"] or not ports["output"]:
        fail(f"no port budgets in {signoff_path}")

    # Paths from an input to an output through logic alone
    port_paths = {}
    reach = []
    for line in section(signoff, "port paths", signoff_path):
        match = re.fullmatch(r"(\w+) (setup|hold) (?:none|(-?[0-9.]+) from (\S+) to (\S+))", line)
        if match:
            corner, check, value, start, end = match.groups()
            port_paths[corner, check] = (value, start, end)
            continue
        match = re.fullmatch(r"from (\S+) to (\S+(?: \S+)*)", line)
        if not match:
            fail(f"unparsed line in {signoff_path}: {line}")
        reach.append(f"{match.group(1)} to {', '.join(match.group(2).split())}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in port_paths:
                fail(f"no input to output {check} slack for corner {corner} in {signoff_path}")
            value = port_paths[corner, check][0]
            if value is None:
                problems.append(f"no input to output path timed for {check} at the {corner} corner")
            elif float(value) < 0:
                problems.append(f"negative input to output {check} slack at the {corner} corner")

    # Hold buffers left in the final layout, and the register groups they delay
    hold_lines = section(signoff, "hold buffers", signoff_path)
    if not hold_lines:
        fail(f"no hold buffer count in {signoff_path}")
    match = re.fullmatch(r"count (\d+) area ([0-9.]+)", hold_lines[0])
    if not match:
        fail(f"unparsed line in {signoff_path}: {hold_lines[0]}")
    hold_count, hold_area = int(match.group(1)), float(match.group(2))
    hold_groups = []
    for line in hold_lines[1:]:
        match = re.fullmatch(r"group (.+) buffers (\d+)", line)
        if not match:
            fail(f"unparsed line in {signoff_path}: {line}")
        hold_groups.append((match.group(1), int(match.group(2))))
    if sum(count for _, count in hold_groups) != hold_count:
        fail(f"the hold buffer groups in {signoff_path} do not add up to its count")
    if hold_count > inserted:
        fail(f"{hold_count} hold buffers in the layout, but the repair placed {inserted}")
    if inserted and not hold_count:
        fail(f"the repair placed {inserted} hold buffers, and none was found by name in the layout")

    def span(values):
        return f"{min(values):.3f} to {max(values):.3f} ns"

    lines = [
        f"Layout of hek_top, IHP SG13G2, {', '.join(clocks)}",
        "",
        f"{'standard cells (no fillers)':<34}{cells:>12}",
        f"{'cell area (um2)':<34}{area:>12.0f}",
        f"{'die area (um2)':<34}{die:>12.0f}",
        f"{'utilization':<34}{100 * utilization:>11.1f}%",
    ]
    for corner in CORNERS:
        lines.append(f"{f'worst setup slack, {corner} (ns)':<34}{slack[corner][0]:>12}")
        lines.append(f"{f'worst hold slack, {corner} (ns)':<34}{slack[corner][1]:>12}")
    lines += [
        f"{'router DRC violations':<34}{max(drc, drc_listed):>12}",
        f"{'unrouted nets':<34}{unrouted:>12}",
        f"{'slew, capacitance, fanout faults':<34}{sum(design_rules.values()):>12}",
        f"{'hold buffers placed by repair':<34}{inserted:>12}",
        f"{'hold buffers in the layout':<34}{hold_count:>12}",
        f"{'hold buffer area (um2)':<34}{hold_area:>12.0f}",
        "",
        f"input arrival, early check: {span([p[0] for p in ports['input']])}",
        f"input arrival, late check: {span([p[1] for p in ports['input']])}",
        f"output required, early check: {span([p[0] for p in ports['output']])}",
        f"output required, late check: {span([p[1] for p in ports['output']])}",
        f"inputs that nothing reads: {', '.join(unread) or 'none'}",
        "",
        "worst paths from an input to an output (ns):",
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value, start, end = port_paths[corner, check]
            path = f"{float(value):>8.3f}  {start} to {end}" if value is not None else "    none"
            lines.append(f"  {f'{check}, {corner}':<14}{path}")
    lines += ["", "inputs that reach an output through logic alone:"]
    lines += [f"  {path}" for path in reach] or ["  none"]
    lines += ["", "hold buffers by the register they delay (largest groups):"]
    lines += [f"  {group:<32}{count:>8}" for group, count in hold_groups[:12]]
    rest = sum(count for _, count in hold_groups[12:])
    if rest:
        lines.append(f"  {f'{len(hold_groups) - 12} other groups':<32}{rest:>8}")
    lines += [f"FAIL: {p}" for p in problems] or ["PASS"]
    text = "\n".join(lines) + "\n"
    summary_path.write_text(text)
    print(text, end="")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
