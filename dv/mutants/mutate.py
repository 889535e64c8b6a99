#!/usr/bin/env python3
"""One-line RTL faults: list candidate lines, pick a fault per drawn line, apply one to a copy."""
import argparse
import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNITS = ["hek_probe", "hek_rxfront", "hek_lanes", "hek_ecctl", "hek_ectail", "hek_ffe", "hek_dfe", "hek_timing",
         "hek_regs"]
CONTROL_WORDS = re.compile(r"(\bif\b|\bcase\b|state|phase|valid|start|stop|enable|_en\b|count|timer|armed|pending|ready|busy|req|strobe|slot|hold|retries|cause|done|first|last|active|run|pulse|sel)", re.I)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|function|endfunction|typedef|localparam|parameter|input|output|logic|hek_\w+_[te]\s|end\b|begin\b|else\s*begin\s*$|default:|assert|cover|\)|\(|always|initial)")


def operators():
    ops = []
    for line in (ROOT / "dv/mutants/operators.txt").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        ops.append((fields[0], fields[1], fields[2] if len(fields) > 2 else ""))
    return ops


def expression_span(text):
    """Where a fault may go: the condition of an if, or the right side of an assignment."""
    cond = re.search(r"\bif\s*\((.*)\)", text)
    if cond:
        return cond.start(1), cond.end(1)
    assign = re.search(r"(<=|(?<![<>=!])=(?!=))", text)
    if assign:
        return assign.end(), len(text.rstrip().rstrip(";"))
    return None


def find_op(text, span, token):
    depth = 0
    start, end = span
    i = start
    while i < end:
        c = text[i]
        if c in "[{":
            depth += 1
        elif c in "]}":
            depth -= 1
        elif depth == 0 and text.startswith(token, i):
            before = text[i - 1] if i > 0 else " "
            after = text[i + len(token)] if i + len(token) < len(text) else " "
            bad = False
            if token in ("<", ">") and (after in "<>=" or before in "<>="):
                bad = True
            if token in ("&", "|") and (after == token or before == token or after == "="):
                bad = True
            if token in ("+", "-") and (after in "+-:=" or before in "+-:"):
                bad = True
            if token == "!" and after == "=":
                bad = True
            if token in ("<<", ">>") and (after == token[0] or before == token[0]):
                bad = True
            if token == "^" and before == "~":
                bad = True
            if not bad:
                return i
        i += 1
    return -1


def fault_for(text):
    span = expression_span(text)
    if span is None:
        return None
    for name, old, new in operators():
        pos = find_op(text, span, old)
        if pos >= 0:
            return name, text[:pos] + new + text[pos + len(old):]
    return None


def candidates():
    for unit in UNITS:
        path = ROOT / "rtl" / f"{unit}.sv"
        if not path.exists():
            print(f"missing {path}", file=sys.stderr)
            sys.exit(1)
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if (SKIP.match(text) or not text.strip() or "rst_ni" in text or "|->" in text
                    or "|=>" in text or "`HEK_" in text or fault_for(text) is None):
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            print(f"{unit}\t{number}\t{kind}")


def apply(row, dest):
    unit, number, old, new = row
    shutil.copytree(ROOT / "rtl", dest, dirs_exist_ok=True)
    path = Path(dest) / f"{unit}.sv"
    lines = path.read_text().splitlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old.strip():
        # the line may have moved; it is gone unless its text is found exactly once
        matches = [i for i, text in enumerate(lines) if text.strip() == old.strip()]
        if len(matches) != 1:
            print(f"line {unit}:{number} is gone", file=sys.stderr)
            sys.exit(3)
        index = matches[0]
    lines[index] = new
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    sub.add_parser("candidates")
    fault = sub.add_parser("fault")
    fault.add_argument("unit")
    fault.add_argument("line", type=int)
    app = sub.add_parser("apply")
    app.add_argument("id")
    app.add_argument("dest")
    args = parser.parse_args()
    if args.cmd == "candidates":
        candidates()
    elif args.cmd == "fault":
        text = (ROOT / "rtl" / f"{args.unit}.sv").read_text().splitlines()[args.line - 1]
        name, new = fault_for(text)
        print(f"{name}\t{text.strip()}\t{new.strip()}")
    else:
        for line in (ROOT / "dv/mutants/mutants.tsv").read_text().splitlines()[1:]:
            fields = line.split("\t")
            if fields[0] == args.id:
                apply((fields[1], fields[2], fields[5], fields[6]), args.dest)
                return
        print(f"no mutant {args.id}", file=sys.stderr)
        sys.exit(2)


if __name__ == "__main__":
    main()
