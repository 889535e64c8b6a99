#!/usr/bin/env python3
"""Line, branch and cover point report of a merged Verilator coverage file."""

import argparse
import collections
import os
import re
import sys

RTL_PREFIX = "rtl/"
PLAN_COVER_FILE = "dv/cov/hek_cover.sv"


def parse_points(path):
    """Sum the counts of each source point over the instances that share it."""
    points = collections.defaultdict(int)
    details = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            raw = raw.rstrip("\n")
            if raw.startswith("#") or not raw:
                continue
            match = pattern.match(raw)
            if not match:
                raise SystemExit(f"cov_report: unparsed line in {path}: {raw[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            points[key] += int(match.group(2))
            details[key] = fields
    return points, details


def span_lines(fields):
    """Source lines of a line point, from its S field (such as 12-14,17)."""
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Rows of FILE:LINE KIND REASON or cover NAME REASON; a row without a reason is refused."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise SystemExit(f"cov_report: {path}:{number}: an exclusion needs a reason")
            if parts[0] == "cover":
                rows.append(("cover", parts[1], None, parts[2], number))
                continue
            location, kind, reason = parts
            if kind not in ("line", "branch") or ":" not in location:
                raise SystemExit(f"cov_report: {path}:{number}: unparsed row {text!r}")
            file_name, line = location.rsplit(":", 1)
            rows.append((kind, file_name, int(line), reason, number))
    return rows


def ranges(numbers):
    """12, 13, 14, 20 as 12-14, 20."""
    out = []
    numbers = sorted(numbers)
    start = previous = None
    for number in numbers:
        if start is None:
            start = previous = number
        elif number == previous + 1:
            previous = number
        else:
            out.append(f"{start}" if start == previous else f"{start}-{previous}")
            start = previous = number
    if start is not None:
        out.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ", ".join(out)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("report")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    points, details = parse_points(args.merged)
    exclusions = read_exclusions(args.exclusions)
    used = set()

    # line coverage: a line is hit when every line point that lists it was hit
    line_counts = {}
    for key, count in points.items():
        file_name, _, _, kind, _ = key
        if kind != "line" or not file_name.startswith(RTL_PREFIX):
            continue
        for line in span_lines(details[key]):
            where = (file_name, line)
            line_counts[where] = min(line_counts.get(where, count), count)

    branch_counts = {}
    for key, count in points.items():
        file_name, line, column, kind, comment = key
        if kind == "branch" and file_name.startswith(RTL_PREFIX):
            branch_counts[(file_name, line, column, comment)] = count

    # exclusions, each of which must still match a point
    for kind, file_name, line, _, number in exclusions:
        if kind == "line" and (file_name, line) in line_counts:
            del line_counts[(file_name, line)]
            used.add(number)
        elif kind == "branch":
            matched = [where for where in branch_counts if where[:2] == (file_name, line)]
            for where in matched:
                del branch_counts[where]
            if matched:
                used.add(number)

    covers = {}
    for key, count in points.items():
        file_name, line, _, kind, comment = key
        if kind == "user":
            covers[(file_name, comment)] = covers.get((file_name, comment), 0) + count
    plan_covers = {name: count for (file_name, name), count in covers.items()
                   if file_name == PLAN_COVER_FILE}
    waived_covers = {}
    # a listed cover point that has been hit no longer matches, so its row must go
    for kind, name, _, reason, number in exclusions:
        if kind == "cover" and plan_covers.get(name) == 0:
            waived_covers[name] = reason
            used.add(number)

    stale = [row for row in exclusions if row[4] not in used]

    # per-unit figures
    units = sorted({file_name for file_name, _ in line_counts}
                   | {where[0] for where in branch_counts})
    table = []
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit in units:
        lines = [count for (file_name, _), count in line_counts.items() if file_name == unit]
        branches = [count for where, count in branch_counts.items() if where[0] == unit]
        line_hit = sum(1 for count in lines if count)
        branch_hit = sum(1 for count in branches if count)
        total_lines[0] += line_hit
        total_lines[1] += len(lines)
        total_branches[0] += branch_hit
        total_branches[1] += len(branches)
        table.append((os.path.basename(unit), line_hit, len(lines), branch_hit, len(branches)))

    out = []
    out.append(f"{'unit':<16} {'lines':>15} {'branches':>15}")
    for name, line_hit, line_total, branch_hit, branch_total in table:
        out.append(f"{name:<16} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                   f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(*total_lines)
    branch_percent = percent(*total_branches)
    out.append(f"{'total':<16} {total_lines[0]:>5}/{total_lines[1]:<5} {line_percent:5.1f}%"
               f" {total_branches[0]:>5}/{total_branches[1]:<5} {branch_percent:5.1f}%")
    out.append("")

    out.append("Uncovered lines by unit")
    for unit in units:
        missed = [line for (file_name, line), count in line_counts.items()
                  if file_name == unit and not count]
        if missed:
            out.append(f"  {unit}: {ranges(missed)}")
    out.append("")
    out.append("Uncovered branches by unit (line:arm)")
    for unit in units:
        missed = sorted((line, comment) for (file_name, line, _, comment), count
                        in branch_counts.items() if file_name == unit and not count)
        if missed:
            out.append(f"  {unit}: " + ", ".join(f"{line}:{comment}" for line, comment in missed))
    out.append("")

    out.append("Plan cover points")
    for name in sorted(plan_covers):
        count = plan_covers[name]
        note = "" if count else ("  waived: " + waived_covers[name] if name in waived_covers
                                 else "  NOT HIT")
        out.append(f"  {name:<28} {count:>10}{note}")
    out.append("")
    out.append("Unit cover points")
    for (file_name, name), count in sorted(covers.items()):
        if file_name.startswith(RTL_PREFIX):
            out.append(f"  {os.path.basename(file_name) + ':' + name:<44} {count:>10}")
    out.append("")

    failures = []
    if not total_lines[1] or not total_branches[1]:
        failures.append("no RTL coverage points in the merged file")
    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum:.0f}%")
    if not plan_covers:
        failures.append("no plan cover points in the merged file")
    unhit = [name for name, count in plan_covers.items() if not count and name not in waived_covers]
    if unhit:
        failures.append("plan cover points not hit: " + ", ".join(sorted(unhit)))
    for kind, name, line, _, number in stale:
        where = name if kind == "cover" else f"{name}:{line}"
        failures.append(f"exclusion on line {number} of {args.exclusions} matches nothing ({where})")

    out.extend(f"FAIL {failure}" for failure in failures)
    if not failures:
        out.append(f"PASS lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    text = "\n".join(out) + "\n"
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
