#!/usr/bin/env python3
"""Line, branch and cover-point figures of the shipped RTL."""

import argparse
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch")
PLAN_POINT = re.compile(r"``(cp_[a-z0-9_]+)``")
SOURCE_POINT = re.compile(r"^\s*(cp_[a-z0-9_]+)\s*:", re.MULTILINE)


class ReportError(Exception):
    pass


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, encoding="utf-8") as handle:
        if handle.readline().rstrip("\n") != HEADER:
            raise ReportError(f"{path}:1: not a coverage data file")
        for number, text in enumerate(handle, start=2):
            if text.startswith("#"):
                continue
            match = POINT.match(text.rstrip("\n"))
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line {text[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if "\x02" in item)
            if not {"f", "l", "t", "o"} <= fields.keys() or not fields["l"].isdigit():
                raise ReportError(f"{path}:{number}: point without file, line, type or name")
            yield fields, int(match.group(2))


def selected_lines(selector, text, where):
    """Line numbers that an exclusion selects, or None for every line."""
    if selector == "*":
        return None
    if len(selector) > 2 and selector[0] == selector[-1] == "/":
        pattern = re.compile(selector[1:-1])
        return {number for number, line in enumerate(text, start=1) if pattern.search(line)}
    if selector.startswith("function "):
        lines = set()
        for name in selector.split(None, 1)[1].split(","):
            header = re.compile(r"\bfunction\b.*\b" + re.escape(name.strip()) + r"\s*;")
            start = next((n for n, line in enumerate(text) if header.search(line)), None)
            if start is None:
                raise ReportError(f"{where}: no function {name.strip()}")
            end = next((n for n in range(start, len(text)) if "endfunction" in text[n]), None)
            if end is None:
                raise ReportError(f"{where}: function {name.strip()} has no end")
            lines |= set(range(start + 1, end + 2))
        return lines
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
    if not match:
        raise ReportError(f"{where}: bad line selector {selector!r}")
    return set(range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1))


def read_exclusions(path, sources):
    """Rows of 'file | lines | kinds | reason'."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            parts = [part.strip() for part in text.split("|", 3)]
            if len(parts) != 4 or len(parts[3].split()) < 3:
                raise ReportError(f"{where}: expected file | lines | kinds | reason")
            name, selector, kinds, reason = parts
            if name not in sources:
                raise ReportError(f"{where}: {name} is not a measured RTL file")
            rows.append({"where": where, "file": name, "selector": selector,
                         "lines": selected_lines(selector, sources[name], where),
                         "kinds": None if kinds == "*" else {k.strip() for k in kinds.split(",")},
                         "reason": reason, "matched": 0})
    return rows


def excluded_by(rows, name, line, kind, comment):
    for row in rows:
        if (row["file"] == name and (row["lines"] is None or line in row["lines"])
                and (row["kinds"] is None or kind in row["kinds"] or comment in row["kinds"])):
            return row
    return None


def figure(hit, total):
    value = 100.0 * hit / total if total else 100.0
    return f"{hit:6d} of {total:<6d} {value:5.1f} %"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--merged", required=True, help="merged coverage data")
    parser.add_argument("--rtl", required=True, nargs="+", help="measured RTL files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan naming the cover points")
    parser.add_argument("--cover-sources", required=True, nargs="+")
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    root = os.getcwd()
    sources = {}
    for path in args.rtl:
        with open(path, encoding="utf-8") as handle:
            sources[os.path.relpath(path, root)] = handle.read().split("\n")
    exclusions = read_exclusions(args.exclusions, sources)

    # Sum the counts of each source position over instances and runs
    counts = {}
    cover = {}
    for fields, count in read_points(args.merged):
        name = os.path.relpath(os.path.join(root, fields["f"]), root)
        if fields["t"] == "user" and name.startswith("dv/coverage/"):
            cover[fields["o"]] = cover.get(fields["o"], 0) + count
        elif fields["t"] in KINDS and name in sources:
            key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
            counts[key] = counts.get(key, 0) + count

    # Apply the exclusions
    failures = []
    table = {name: {kind: [0, 0] for kind in KINDS} for name in sources}
    missed = []
    for key in sorted(counts):
        name, line, _, kind, comment = key
        row = excluded_by(exclusions, name, line, kind, comment)
        if row:
            row["matched"] += 1
            if counts[key]:
                failures.append(f"excluded point {name}:{line} {comment} was reached "
                                f"({row['where']})")
            continue
        table[name][kind][1] += 1
        table[name][kind][0] += counts[key] > 0
        if not counts[key]:
            missed.append(f"  {name}:{line} {kind} {comment}")
    measured = {key[0] for key in counts}
    for row in exclusions:
        if row["file"] in measured and not row["matched"]:
            raise ReportError(f"{row['where']}: exclusion matches no coverage point")

    out = ["Line and branch points of the shipped RTL",
           f"  {'file':<28} {'line':>22}  {'branch':>22}"]
    total = {kind: [0, 0] for kind in KINDS}
    for name in sorted(table):
        if name not in measured:
            if not any(row["file"] == name and row["lines"] is None for row in exclusions):
                failures.append(f"{name}: no coverage points in any test")
            out.append(f"  {name:<28} {'no points':>22}")
            continue
        out.append(f"  {name:<28} {figure(*table[name]['line']):>22}  "
                   f"{figure(*table[name]['branch']):>22}")
        for kind in KINDS:
            total[kind][0] += table[name][kind][0]
            total[kind][1] += table[name][kind][1]
    out.append(f"  {'total':<28} {figure(*total['line']):>22}  {figure(*total['branch']):>22}")
    for kind in KINDS:
        hit, points = total[kind]
        if 100.0 * hit < args.minimum * points:
            failures.append(f"{kind} coverage {100.0 * hit / points:.1f} % is below "
                            f"{args.minimum:g} %")

    # Cover points of the test plan against those declared and counted
    with open(args.plan, encoding="utf-8") as handle:
        planned = list(dict.fromkeys(PLAN_POINT.findall(handle.read())))
    if not planned:
        raise ReportError(f"{args.plan}: names no cover points")
    declared = set()
    for path in args.cover_sources:
        with open(path, encoding="utf-8") as handle:
            declared |= set(SOURCE_POINT.findall(handle.read()))
    failures += [f"cover point {label} is not in the test plan"
                 for label in sorted(declared - set(planned))]
    out += ["", "Cover points of the test plan"]
    for label in planned:
        if label not in declared:
            state = "NOT DECLARED"
        elif label not in cover:
            state = "NOT BUILT"
        elif cover[label] == 0:
            state = "NOT HIT"
        else:
            state = f"hit {cover[label]}"
        if not state.startswith("hit"):
            failures.append(f"cover point {label}: {state.lower()}")
        out.append(f"  {label:<36} {state}")
    hit = sum(1 for label in planned if cover.get(label, 0) and label in declared)
    out.append(f"  {hit} of {len(planned)} hit")

    out += ["", "Exclusions"]
    out += [f"  {row['file']} | {row['selector']}: {row['matched']} points. {row['reason']}"
            for row in exclusions]
    out += ["", "Result"] + ([f"  FAIL {text}" for text in failures] or ["  PASS"])
    summary = "\n".join(out) + "\n"
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(summary + "\nPoints not reached\n" + "\n".join(missed) + "\n")
    print(summary + f"coverage: report written to {args.out}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, UnicodeDecodeError, re.error) as error:
        print(f"coverage: error: {error}", file=sys.stderr)
        sys.exit(2)
