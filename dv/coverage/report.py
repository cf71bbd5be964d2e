#!/usr/bin/env python3
"""Line, branch and cover point figures of the shipped RTL."""

import argparse
import glob
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
KNOWN_TYPES = {"line", "branch", "user", "toggle", "expr", "fsm_state", "fsm_arc"}
REQUIRED_FIELDS = ("f", "l", "t", "o")
PLAN_POINT = re.compile(r"``(cp_[a-z0-9_]+)``")
SOURCE_POINT = re.compile(r"^\s*(cp_[a-z0-9_]+)\s*:", re.MULTILINE)
TOOL_SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")


class ReportError(Exception):
    """A fault that stops the check: bad input, not a low figure."""


def parse_dat(path):
    """Return a list of (fields, count) for every point of a .dat file."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if number == 1:
                if text != HEADER:
                    raise ReportError(f"{path}:1: not a coverage file (header {text!r})")
                continue
            if text.startswith("#"):
                continue
            match = POINT_LINE.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise ReportError(f"{path}:{number}: field without value {item!r}")
                fields[name] = value
            missing = [name for name in REQUIRED_FIELDS if name not in fields]
            if missing:
                raise ReportError(f"{path}:{number}: point without {', '.join(missing)}")
            if fields["t"] not in KNOWN_TYPES:
                raise ReportError(f"{path}:{number}: unknown point type {fields['t']!r}")
            if not fields["l"].isdigit():
                raise ReportError(f"{path}:{number}: bad line number {fields['l']!r}")
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: holds no coverage points")
    return points


def relative(root, path):
    full = os.path.normpath(os.path.join(root, path))
    return os.path.relpath(full, root)


def function_lines(text, function, path, number):
    """Lines from the header of a Verilog function to its endfunction."""
    header = re.compile(r"\bfunction\b.*\b" + re.escape(function) + r"\s*;")
    for index, line in enumerate(text):
        if header.search(line):
            for end in range(index, len(text)):
                if re.search(r"\bendfunction\b", text[end]):
                    return set(range(index + 1, end + 2))
    raise ReportError(f"{path}:{number}: no function {function}")


def read_exclusions(path, sources, root):
    """Parse 'file | lines or /pattern/ | kinds | reason' rows."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|", 3)]
            if len(parts) != 4:
                raise ReportError(f"{path}:{number}: expected four columns separated by '|'")
            name, selector, kinds, reason = parts
            if name not in sources:
                raise ReportError(f"{path}:{number}: {name} is not a measured RTL file")
            if len(reason.split()) < 3:
                raise ReportError(f"{path}:{number}: the reason must be a sentence")
            if selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
                try:
                    pattern = re.compile(selector[1:-1])
                except re.error as error:
                    raise ReportError(f"{path}:{number}: bad pattern: {error}") from error
                lines = {index + 1 for index, line in enumerate(sources[name])
                         if pattern.search(line)}
            elif selector == "*":
                lines = None
            elif selector.startswith("function "):
                lines = set()
                for function in selector.split(None, 1)[1].split(","):
                    lines |= function_lines(sources[name], function.strip(), path, number)
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
                if not match:
                    raise ReportError(f"{path}:{number}: bad selector {selector!r}")
                first = int(match.group(1))
                last = int(match.group(2) or first)
                lines = set(range(first, last + 1))
            kind_set = None if kinds == "*" else {kind.strip() for kind in kinds.split(",")}
            rows.append({"where": f"{os.path.relpath(path, root)}:{number}", "file": name,
                         "selector": selector, "lines": lines, "kinds": kind_set,
                         "reason": reason, "matched": 0, "hit": 0})
    return rows


def excluded_by(rows, key):
    name, line, _, kind, comment = key
    for row in rows:
        if row["file"] != name:
            continue
        if row["lines"] is not None and line not in row["lines"]:
            continue
        if row["kinds"] is not None and kind not in row["kinds"] and comment not in row["kinds"]:
            continue
        return row
    return None


def unit_of(name):
    stem = os.path.splitext(os.path.basename(name))[0]
    parts = stem.split("_")
    return parts[1] if len(parts) > 1 else stem


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:5d}/{total:<5d} {percent(hit, total):6.1f} %"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, help="repository folder")
    parser.add_argument("--rtl", required=True, nargs="+", help="measured RTL files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan naming the cover points")
    parser.add_argument("--cover-sources", required=True, nargs="+")
    parser.add_argument("--runs", required=True, nargs="+", help="run names")
    parser.add_argument("--run-dir", required=True, help="folder of NAME.status and NAME/*.dat")
    parser.add_argument("--merged", required=True, help="merged .dat file")
    parser.add_argument("--tool-summary", required=True, help="verilator_coverage output")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    out = []
    failures = []

    def say(text=""):
        out.append(text)

    # Runs and their outcome
    say("Coverage runs")
    for name in args.runs:
        status_file = os.path.join(args.run_dir, name + ".status")
        status = "missing"
        if os.path.exists(status_file):
            with open(status_file, encoding="utf-8") as handle:
                status = handle.read().strip() or "missing"
        data = sorted(glob.glob(os.path.join(args.run_dir, name, "*.dat")))
        if status == "pass" and not data:
            status = "pass, but no coverage data"
        if status != "pass":
            failures.append(f"run {name}: {status}")
        say(f"  {name:<24} {status:<8} {len(data)} data files")
    say()

    # Shipped sources
    sources = {}
    for path in args.rtl:
        name = relative(root, path)
        with open(os.path.join(root, name), encoding="utf-8") as handle:
            sources[name] = handle.read().split("\n")
    exclusions = read_exclusions(args.exclusions, sources, root)

    # Merge points by source position across instances, parameters and runs
    points = parse_dat(args.merged)
    counts = {}
    users = {}
    other_users = {}
    per_key = {"line": [0, 0], "branch": [0, 0]}
    for fields, count in points:
        kind = fields["t"]
        if kind in per_key:
            per_key[kind][1] += 1
            per_key[kind][0] += count > 0
        name = relative(root, fields["f"])
        if kind == "user":
            label = fields["o"]
            if label.startswith("cp_") and name.startswith("dv/coverage/"):
                users[label] = users.get(label, 0) + count
            else:
                where = f"{name}:{fields['l']}"
                other_users[where] = other_users.get(where, 0) + count
            continue
        if kind not in ("line", "branch") or name not in sources:
            continue
        key = (name, int(fields["l"]), fields.get("n", ""), kind, fields["o"])
        counts[key] = counts.get(key, 0) + count

    # Cross-check the point counts with the tool's own summary
    tool = {}
    with open(args.tool_summary, encoding="utf-8") as handle:
        for text in handle:
            match = TOOL_SUMMARY.match(text)
            if match:
                tool[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in tool:
            raise ReportError(f"{args.tool_summary}: no {kind} figure in the tool summary")
        if tool[kind] != tuple(per_key[kind]):
            raise ReportError(f"{kind} points: read {per_key[kind][0]}/{per_key[kind][1]}, "
                              f"the tool reports {tool[kind][0]}/{tool[kind][1]}")

    # Apply the exclusions
    table = {name: {"line": [0, 0], "branch": [0, 0], "excluded": 0} for name in sources}
    missed = {name: [] for name in sources}
    excluded_hit = []
    for key in sorted(counts):
        name, line, _, kind, comment = key
        row = excluded_by(exclusions, key)
        if row:
            row["matched"] += 1
            table[name]["excluded"] += 1
            if counts[key]:
                row["hit"] += 1
                excluded_hit.append(f"{name}:{line} {kind} {comment} ({row['where']})")
            continue
        table[name][kind][1] += 1
        if counts[key]:
            table[name][kind][0] += 1
        else:
            missed[name].append(f"{line} {kind} {comment}")
    measured_files = {key[0] for key in counts}
    structural = set()
    for row in exclusions:
        if row["matched"]:
            continue
        if row["file"] not in measured_files:
            if row["lines"] is None and row["kinds"] is None:
                structural.add(row["file"])
            continue
        raise ReportError(f"{row['where']}: exclusion matches no coverage point")

    # Per file and per unit
    say("Line and branch coverage of the shipped RTL")
    say(f"  {'file':<28} {'line points':>22}  {'branch points':>22}  excluded")
    units = {}
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for name in sorted(table):
        entry = table[name]
        measured = entry["line"][1] + entry["branch"][1] + entry["excluded"]
        if not measured and name in structural:
            say(f"  {name:<28} {'no points, excluded':>22}")
            continue
        if not measured:
            failures.append(f"{name}: no coverage points in any run")
            say(f"  {name:<28} {'not measured':>22}")
            continue
        say(f"  {name:<28} {figure(*entry['line']):>22}  {figure(*entry['branch']):>22}  "
            f"{entry['excluded']:5d}")
        unit = units.setdefault(unit_of(name), {"line": [0, 0], "branch": [0, 0], "excluded": 0})
        for kind in ("line", "branch"):
            for index in (0, 1):
                unit[kind][index] += entry[kind][index]
                total[kind][index] += entry[kind][index]
        unit["excluded"] += entry["excluded"]
        total["excluded"] += entry["excluded"]
    say()
    say("Per unit")
    for unit in sorted(units):
        entry = units[unit]
        say(f"  {unit:<28} {figure(*entry['line']):>22}  {figure(*entry['branch']):>22}  "
            f"{entry['excluded']:5d}")
    say(f"  {'total':<28} {figure(*total['line']):>22}  {figure(*total['branch']):>22}  "
        f"{total['excluded']:5d}")
    say()
    for kind in ("line", "branch"):
        value = percent(*total[kind])
        if value < args.minimum:
            failures.append(f"{kind} coverage {value:.1f} % is below {args.minimum:.0f} %")

    # Cover points of the test plan
    with open(args.plan, encoding="utf-8") as handle:
        planned = list(dict.fromkeys(PLAN_POINT.findall(handle.read())))
    if not planned:
        raise ReportError(f"{args.plan}: names no cover points")
    declared = []
    for path in args.cover_sources:
        with open(path, encoding="utf-8") as handle:
            declared.extend(SOURCE_POINT.findall(handle.read()))
    for label in declared:
        if label not in planned:
            failures.append(f"cover point {label} is not in the test plan")
    say("Test plan cover points")
    hit_count = 0
    for label in planned:
        if label not in declared:
            state = "not declared"
            failures.append(f"cover point {label}: not declared in the cover modules")
        elif label not in users:
            state = "not built"
            failures.append(f"cover point {label}: in no coverage build")
        elif users[label] == 0:
            state = "NOT HIT"
            failures.append(f"cover point {label}: not hit")
        else:
            state = f"hit {users[label]}"
            hit_count += 1
        say(f"  {label:<36} {state}")
    say(f"  {hit_count} of {len(planned)} hit")
    other_hit = sum(1 for value in other_users.values() if value)
    say(f"  Other cover statements (unit checkers): {other_hit} of {len(other_users)} hit, "
        "not required")
    say()

    # Exclusions
    say("Exclusions")
    for row in exclusions:
        kinds = "*" if row["kinds"] is None else ",".join(sorted(row["kinds"]))
        if row["file"] in measured_files:
            matched = f"{row['matched']} point{'s' if row['matched'] != 1 else ''}"
        else:
            matched = "no points in these runs"
        say(f"  {row['file']} | {row['selector']} | {kinds}: {matched}. {row['reason']}")
    for text in excluded_hit:
        failures.append(f"excluded point reached by a test, so its reason does not hold: {text}")
    say()

    say("Result")
    if failures:
        for text in failures:
            say(f"  FAIL {text}")
    else:
        say("  PASS")
    say()

    # Points not reached, for the test writers
    say("Points not reached")
    for name in sorted(missed):
        if missed[name]:
            say(f"  {name}: " + ", ".join(missed[name]))

    text = "\n".join(out) + "\n"
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(text)
    summary = text.split("\nPoints not reached\n")[0]
    print(summary, end="")
    print(f"coverage: report written to {args.out}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: error: {error}", file=sys.stderr)
        sys.exit(2)
