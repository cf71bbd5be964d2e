#!/usr/bin/env python3
# Synthesis report summary

import argparse
import re
import sys
from collections import OrderedDict

SECTIONS = ["worst slack", "total negative slack", "paths", "endpoints", "cells", "area", "end"]

PATH_ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
PATH_STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_STEP = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+[v^]?\s*\d+\s+[\d.]+\s+[\d.]+\s+\S+.*$")
PATH_START_DELAY = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+(input delay and latency|clock latency)$")
PATH_ARRIVAL = re.compile(r"^\s+-?[\d.]+\s+arrival at (\S+) \((\S+)\)$")
PATH_REQUIRED = re.compile(r"^\s+-?[\d.]+\s+required$")
PATH_SLACK = re.compile(r"^\s+-?[\d.]+\s+slack \((met|violated)\)$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
CELL_TITLE = re.compile(r"^=== (\S+) ===$")
CELL_PORTS = re.compile(r"^\s+\d+\s+- (ports|port bits)$")
CELL_TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL_ROW = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
CELL_AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$")
CELL_SEQ = re.compile(r"^\s+of which used for sequential elements: ([\d.]+) \(([\d.]+)%\)$")
AREA_LINE = re.compile(r"^area ([\d.]+)$")
WNS_LINE = re.compile(r"^worst slack (-?[\d.]+)$")
TNS_LINE = re.compile(r"^tns (-?[\d.]+)$")
TOOL_MESSAGE = re.compile(r"^(Note|Warning): \[")
# Printed in place of the endpoint list when no endpoint is within 200 ps
NO_PATH = "no path is found"


class ReportError(Exception):
    pass


def unit_of(pin):
    """Name the unit of a start or end point: its instance under the top, or a port."""
    match = re.match(r"^\\?(u_\w+?)[./]", pin)
    if match:
        return match.group(1)
    return "top" if "/" in pin else "port"


def read_sections(lines):
    sections = OrderedDict()
    current = None
    messages = []
    for number, line in enumerate(lines, 1):
        line = line.rstrip("\n")
        match = re.match(r"^=== (.+)$", line)
        if match and match.group(1) in SECTIONS:
            current = match.group(1)
            if current in sections:
                raise ReportError(f"line {number}: section '{current}' appears twice")
            sections[current] = []
            continue
        if current is None or current == "end":
            continue
        if TOOL_MESSAGE.match(line):
            messages.append(line)
            continue
        sections[current].append((number, line))
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"missing report section '{name}'")
    return sections, messages


def parse_single(section, pattern, name):
    values = []
    for number, line in section:
        match = pattern.match(line)
        if not match:
            raise ReportError(f"line {number}: unparsed line in '{name}': {line}")
        values.append(float(match.group(1)))
    if len(values) != 1:
        raise ReportError(f"section '{name}' holds {len(values)} values, expected one")
    return values[0]


def parse_paths(section):
    paths = []
    path = None
    for number, line in section:
        if not line.strip():
            continue
        match = PATH_ENDPOINT.match(line)
        if match:
            path = {"end": match.group(1), "slack": float(match.group(2)), "start": None}
            paths.append(path)
            continue
        if path is None:
            raise ReportError(f"line {number}: path line before any endpoint: {line}")
        match = PATH_STARTPOINT.match(line)
        if match:
            path["start"] = match.group(1)
            continue
        if (PATH_HEADER.match(line) or PATH_START_DELAY.match(line) or PATH_STEP.match(line)
                or PATH_ARRIVAL.match(line) or PATH_REQUIRED.match(line) or PATH_SLACK.match(line)):
            continue
        raise ReportError(f"line {number}: unparsed line in 'paths': {line}")
    for path in paths:
        if path["start"] is None:
            raise ReportError(f"path to {path['end']} has no startpoint")
    return paths


def parse_endpoints(section):
    endpoints = []
    for number, line in section:
        if not line.strip() or line.strip() == NO_PATH:
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"line {number}: unparsed line in 'endpoints': {line}")
        endpoints.append({"end": match.group(1), "slack": float(match.group(2)),
                          "start": match.group(3)})
    return endpoints


def parse_cells(section, top, macro_pattern):
    cells = None
    cell_types = {}
    area = None
    in_top = False
    for number, line in section:
        if not line.strip():
            continue
        match = CELL_TITLE.match(line)
        if match:
            in_top = match.group(1) == top
            continue
        if CELL_PORTS.match(line) or CELL_SEQ.match(line):
            continue
        match = CELL_TOTAL.match(line)
        if match:
            if in_top:
                cells = int(match.group(1))
            continue
        match = CELL_AREA.match(line)
        if match:
            if in_top:
                area = float(match.group(2))
            continue
        match = CELL_ROW.match(line)
        if match:
            if in_top:
                cell_types[match.group(3)] = int(match.group(1))
            continue
        raise ReportError(f"line {number}: unparsed line in 'cells': {line}")
    if cells is None or area is None:
        raise ReportError(f"no cell count or area for {top} in 'cells'")
    macros = OrderedDict((name, count) for name, count in sorted(cell_types.items())
                         if re.match(macro_pattern, name))
    return cells, area, macros


def main():
    parser = argparse.ArgumentParser(description="Summarize a synthesis log")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", default=r"^fake(ram|regfile)", help="pattern of macro cells")
    parser.add_argument("--near", type=float, default=200.0,
                        help="slack below which the log lists every endpoint, in ps")
    parser.add_argument("--margin", type=float, default=0.0,
                        help="setup uncertainty added in synthesis beyond the SDC's, in ps; "
                             "it is given back to every slack, so that the figures are the SDC's")
    parser.add_argument("log")
    args = parser.parse_args()

    print(f"synth report: reading {args.log}")
    try:
        with open(args.log) as handle:
            sections, messages = read_sections(handle.readlines())
        wns = parse_single(sections["worst slack"], WNS_LINE, "worst slack")
        tns = parse_single(sections["total negative slack"], TNS_LINE, "total negative slack")
        paths = parse_paths(sections["paths"])
        endpoints = parse_endpoints(sections["endpoints"])
        cells, area, macros = parse_cells(sections["cells"], args.top, args.macros)
        reported_area = parse_single(sections["area"], AREA_LINE, "area")
        if not endpoints and wns < args.near:
            raise ReportError("no endpoint in 'endpoints' although the worst slack is below "
                              f"{args.near:.0f} ps")
    except (OSError, ReportError) as error:
        print(f"synth report: FAILED, {error}")
        return 1

    # Give back the margin that synthesis aimed inside the clock
    if args.margin:
        wns += args.margin
        for endpoint in endpoints:
            endpoint["slack"] += args.margin
        tns = sum(min(0.0, item["slack"]) for item in endpoints)
        endpoints = [item for item in endpoints if item["slack"] < args.near]
        print(f"synth report: synthesis aimed {args.margin:.0f} ps inside the clock, "
              "slacks below are against the SDC")

    # Group failing endpoints by start and end unit
    groups = OrderedDict()
    for endpoint in sorted(endpoints, key=lambda item: item["slack"]):
        key = (unit_of(endpoint["start"]), unit_of(endpoint["end"]))
        group = groups.setdefault(key, {"worst": endpoint, "count": 0, "failing": 0, "tns": 0.0})
        group["count"] += 1
        if endpoint["slack"] < 0:
            group["failing"] += 1
            group["tns"] += endpoint["slack"]

    print(f"synth report: {args.top}")
    print(f"  worst setup slack   {wns:.1f} ps")
    print(f"  total negative slack {tns:.1f} ps")
    print(f"  failing endpoints   {sum(1 for item in endpoints if item['slack'] < 0)} "
          f"({len(endpoints)} below {args.near:.0f} ps)")
    print(f"  cells               {cells}")
    print(f"  area                {area:.1f} um2 (design area {reported_area:.1f})")
    print(f"  macros              {sum(macros.values())}"
          + "".join(f"\n    {count:6d} {name}" for name, count in macros.items()))
    print()
    print(f"  Path groups below {args.near:.0f} ps, worst first "
          "(start unit -> end unit: worst slack, failing endpoints of those listed, TNS)")
    for (start_unit, end_unit), group in groups.items():
        worst = group["worst"]
        print(f"  {start_unit} -> {end_unit}: {worst['slack']:.1f} ps, "
              f"{group['failing']} of {group['count']}, {group['tns']:.1f} ps")
        print(f"      from {worst['start']}")
        print(f"      to   {worst['end']}")
    for message in messages:
        if message.startswith("Warning"):
            print(f"  tool warning: {message}")
    print()
    if wns < 0:
        print(f"synth report: timing NOT met, worst slack {wns:.1f} ps")
        return 1
    print(f"synth report: timing met, worst slack {wns:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
