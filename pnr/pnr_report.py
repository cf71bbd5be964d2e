#!/usr/bin/env python3
"""Layout figures from the reports of the stock flow"""

import argparse
import json
import re
import shlex
import subprocess
import sys
from pathlib import Path


def fail(message):
    print(f"pnr-report: FAIL, {message}")
    sys.exit(1)


def read_json(path):
    if not path.is_file():
        fail(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"cannot parse {path}: {error}")


def number(text):
    """A figure of the sign-off report, or None where it found none"""
    if text == "none":
        return None
    try:
        return float(text)
    except ValueError:
        fail(f"cannot read {text!r} as a number")


def metric(data, key, path):
    if key not in data:
        fail(f"no {key} in {path}")
    return data[key]


def main():
    parser = argparse.ArgumentParser(description="Judge the figures of a layout.")
    parser.add_argument("flow_dir", type=Path)
    parser.add_argument("nickname")
    parser.add_argument("--check", required=True,
                        help="command that checks the connections of a netlist given after it")
    options = parser.parse_args()
    reports = options.flow_dir / "reports" / "asap7" / options.nickname / "base"
    logs = options.flow_dir / "logs" / "asap7" / options.nickname / "base"
    results = options.flow_dir / "results" / "asap7" / options.nickname / "base"
    print(f"pnr-report: reading {reports}")

    # Read slack per corner, reset paths, port terms and unrouted nets
    signoff_path = reports / "6_signoff.rpt"
    if not signoff_path.is_file():
        fail(f"missing {signoff_path}")
    corners = {}
    resets = {}
    loads = {}
    slews = {}
    unrouted = None
    seen = set()
    for line in signoff_path.read_text().splitlines():
        corner = re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line)
        reset = re.fullmatch(r"reset (\S+) setup (\S+) hold (\S+)", line)
        port = re.fullmatch(r"(load|slew) (\S+) (\S+) (\S+)", line)
        count = re.fullmatch(r"unrouted (\d+)", line)
        key = tuple(line.split()[:2 if (corner or reset or port) else 1])
        if key in seen:
            fail(f"repeated line in {signoff_path}: {line!r}")
        seen.add(key)
        if corner:
            corners[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif reset:
            resets[reset.group(1)] = (number(reset.group(2)), number(reset.group(3)))
        elif port:
            table = loads if port.group(1) == "load" else slews
            table[port.group(2)] = (port.group(3), number(port.group(4)))
        elif count:
            unrouted = int(count.group(1))
        else:
            fail(f"unparsed line in {signoff_path}: {line!r}")
    for name in sorted(set(corners) | {"WC", "BC"}):
        if name not in corners:
            fail(f"no corner {name} in {signoff_path}")
        if name not in resets:
            fail(f"no reset paths at {name} in {signoff_path}")
        if name not in loads:
            fail(f"no output port load at {name} in {signoff_path}")
        if name not in slews:
            fail(f"no input port slew at {name} in {signoff_path}")
    if unrouted is None:
        fail(f"no unrouted count in {signoff_path}")

    # Count the router's DRC violations in its last report
    drc_path = reports / "5_route_drc.rpt"
    if not drc_path.is_file():
        fail(f"missing {drc_path}")
    drc_count = sum(1 for line in drc_path.read_text().splitlines()
                    if line.startswith("violation type:"))

    # Read cells, area and utilization of the finished layout
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)
    area = metric(finish, "finish__design__instance__area", finish_path)
    core = metric(finish, "finish__design__core__area", finish_path)
    utilization = metric(finish, "finish__design__instance__utilization", finish_path)

    # Check every connection of the routed netlist
    netlist_path = results / "6_final.v"
    if not netlist_path.is_file():
        fail(f"missing {netlist_path}")
    print(f"pnr-report: checking the connections of {netlist_path}", flush=True)
    try:
        check = subprocess.run(shlex.split(options.check) + [str(netlist_path)])
    except OSError as error:
        fail(f"cannot check {netlist_path}: {error}")

    # Print the figures and judge them
    print(f"{'figure':<28}{'value':>14}")
    for name, (setup, hold) in sorted(corners.items(), reverse=True):
        print(f"{'setup slack ' + name + ' (ps)':<28}{setup:>14.1f}")
        print(f"{'hold slack ' + name + ' (ps)':<28}{hold:>14.1f}")
    for name in sorted(corners, reverse=True):
        for kind, value in zip(("setup", "hold"), resets[name]):
            shown = "none" if value is None else f"{value:.1f}"
            print(f"{'aresetn ' + kind + ' ' + name + ' (ps)':<28}{shown:>14}")
        port, load = loads[name]
        shown = "none" if load is None else f"{load:.2f}"
        print(f"{port + ' load ' + name + ' (fF)':<28}{shown:>14}")
        port, slew = slews[name]
        shown = "none" if slew is None else f"{slew:.1f}"
        print(f"{port + ' slew ' + name + ' (ps)':<28}{shown:>14}")
    print(f"{'router DRC violations':<28}{drc_count:>14}")
    print(f"{'unrouted nets':<28}{unrouted:>14}")
    print(f"{'connection check':<28}{'pass' if check.returncode == 0 else 'FAIL':>14}")
    print(f"{'standard cells':<28}{cells:>14}")
    print(f"{'macros':<28}{macros:>14}")
    print(f"{'cell area (um2)':<28}{area:>14.0f}")
    print(f"{'core area (um2)':<28}{core:>14.0f}")
    print(f"{'utilization (%)':<28}{100 * utilization:>14.1f}")

    problems = []
    for name, (setup, hold) in corners.items():
        if setup < 0:
            problems.append(f"setup slack {setup:.1f} ps at {name}")
        if hold < 0:
            problems.append(f"hold slack {hold:.1f} ps at {name}")
    for name in corners:
        for kind, value in zip(("setup", "hold"), resets[name]):
            if value is None:
                problems.append(f"no timed {kind} path from aresetn at {name}")
            elif value < 0:
                problems.append(f"{kind} slack {value:.1f} ps from aresetn at {name}")
        port, load = loads[name]
        if not load:
            problems.append(f"no load on {port} at {name}")
        port, slew = slews[name]
        if not slew:
            problems.append(f"no input slew on {port} at {name}")
    if drc_count:
        problems.append(f"{drc_count} DRC violations")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if check.returncode != 0:
        problems.append(f"connection check exit {check.returncode}")
    if problems:
        fail(", ".join(problems))
    print("pnr-report: PASS, routed with no DRC violation and no negative slack at WC and BC,"
          " the paths from aresetn timed, the ports loaded and driven,"
          " every net driven and every pin connected")


if __name__ == "__main__":
    main()
