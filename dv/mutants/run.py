#!/usr/bin/env python3
# Mutant runs

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "draw", "status"]
MAX_WAIVERS = 2

# Log lines that give the reason of a failed run, strongest first. Echoed
# commands are skipped, since their flags (-Werror) are no reason.
STRONG_REASON = re.compile(r"%Error|%Fatal|Assertion failed|watchdog|\bMISMATCH\b")
REASON = re.compile(r"%Error|%Fatal|Assertion|watchdog|mismatch|FAIL|error", re.IGNORECASE)
COMMANDS = ("make", "verilator", "cd ", "gcc", "g++", "cc ", "ar ", "rm ", "python")


def log(message):
    print(f"mutants: {message}", flush=True)


def read_rows(path):
    with open(path) as handle:
        return [dict(zip(COLUMNS, text.rstrip("\n").split("\t"))) for text in handle
                if text.strip() and not text.startswith(("#", "id\t"))]


def accepted(row):
    return row["status"].startswith(("equivalent", "waived"))


def apply_row(tree, row):
    """Change the copy of the row's text nearest the recorded line."""
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n") if os.path.exists(path) else []
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    recorded = int(row["line"])
    number = min(matches, key=lambda match: (abs(match - recorded), match))
    notes = [f"line moved from {recorded} to {number}"] if number != recorded else []
    if len(matches) > 1:
        notes.append(f"the nearest of {len(matches)} copies")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number, ", ".join(notes)


def result_path(options, row):
    return os.path.join(options.work, row["id"], "result.json")


def run_row(options, row):
    """Run the row's test in a fresh copy of the sources with the row applied."""
    folder = os.path.join(options.work, row["id"])
    tree = os.path.join(folder, "tree")
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.getcwd(), tree, symlinks=True,
                    ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    applied = apply_row(tree, row)
    if applied is None:
        return {"outcome": "line gone", "detail": f"the old text is not in {row['file']}",
                "note": "", "seconds": 0}
    log(f"{row['id']}: {row['file']}:{applied[0]} {row['operator']}, running {row['test']}")

    # Run make without the parent's job server, so that each copy takes one job
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    if options.cxxflags and row["test"] not in options.optimized:
        environment["CXXFLAGS"] = options.cxxflags
    command = ["make", "--no-print-directory", row["test"], "BUILD=build", f"SEED={options.seed}",
               f"JOBS={options.make_jobs}", f"BUILD_JOBS={options.make_jobs}"]
    start = time.monotonic()
    with open(os.path.join(tree, "run.log"), "w") as output:
        process = subprocess.Popen(command, cwd=tree, stdout=output, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            status = process.wait(timeout=options.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    result = {"outcome": "survived", "detail": "", "note": applied[1],
              "seconds": round(time.monotonic() - start)}

    # Tell a failed build from a failed run by the simulator executable, then
    # remove the build to bound the disk use
    build = os.path.join(tree, "build")
    built = any(name.startswith("V") and "." not in name
                and os.access(os.path.join(place, name), os.X_OK)
                for place, _, names in os.walk(build) for name in names)
    shutil.rmtree(build, ignore_errors=True)
    if status is None:
        return dict(result, outcome="time-out", detail=f"no result after {options.timeout} s")
    if status == 0:
        return result
    with open(os.path.join(tree, "run.log"), errors="replace") as handle:
        text = [line.strip() for line in handle if line.strip()]
    reasons = sorted((line for line in text if REASON.search(line)
                      and not line.startswith(COMMANDS) and "grep " not in line),
                     key=lambda line: not STRONG_REASON.search(line))
    detail = (reasons or text[-1:] or [f"make exited with {status}"])[0][:160]
    return dict(result, outcome="killed" if built else "build error", detail=detail)


def command_list(options, rows):
    for row in rows:
        if not accepted(row):
            print(f"{row['id']}:{row['test']}")
    return 0


def command_one(options, rows):
    row = next((row for row in rows if row["id"] == options.name), None)
    if row is None:
        raise SystemExit(f"mutants: no row {options.name} in {options.table}")
    result = run_row(options, row)
    os.makedirs(os.path.dirname(result_path(options, row)), exist_ok=True)
    with open(result_path(options, row), "w") as handle:
        json.dump(result, handle, indent=1)
    log(f"{row['id']}: {result['outcome']} in {result['seconds']} s {result['detail']}")
    return 0


def command_summary(options, rows):
    chosen = f", rows: {options.rows}" if options.rows.split() else ""
    print(f"\nMutant summary ({len(rows)} rows of units: {options.units}{chosen})")
    lines = []
    counts = {}
    for row in rows:
        path = result_path(options, row)
        result = json.load(open(path)) if os.path.exists(path) else {
            "outcome": "not run", "detail": "", "note": "", "seconds": 0}
        status = os.path.join(options.results, row["test"].removeprefix("test-") + ".status")
        if accepted(row):
            result = {"outcome": "not run", "detail": row["status"], "note": "", "seconds": 0}
        elif not os.path.exists(status) or open(status).read().strip() != "pass":
            result = dict(result, outcome="no baseline",
                          detail=f"{row['test']} does not pass on the unchanged RTL")
        outcome = result["outcome"]
        counts[outcome] = counts.get(outcome, 0) + 1
        verdict = ("ok" if outcome == "killed" else
                   "ok, " + row["status"].split(" ")[0] if accepted(row) else "FAIL")
        detail = "; ".join(part for part in (result["note"], result["detail"]) if part)
        lines.append((row["id"], row["unit"], row["class"], row["operator"], row["test"],
                      outcome, str(result["seconds"]), verdict, detail))
        print("  {:4} {:8} {:8} {:10} {:21} {:12} {:>4} s  {:9} {}".format(*lines[-1]))
    print("  " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    os.makedirs(options.work, exist_ok=True)
    with open(os.path.join(options.work, "summary.tsv"), "w") as handle:
        handle.write("id\tunit\tclass\toperator\ttest\toutcome\tseconds\tverdict\tdetail\n")
        handle.writelines("\t".join(line) + "\n" for line in lines)
    failures = sum(line[7] == "FAIL" for line in lines)
    waived = [row["id"] for row in read_rows(options.table) if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVERS:
        print(f"  {len(waived)} rows are waived ({' '.join(waived)}), more than {MAX_WAIVERS}")
        failures += 1
    if not rows:
        print("  no unit selected, so no row was run")
        return 1
    print(f"  {len(rows) - failures} of {len(rows)} rows killed or accepted")
    return 1 if failures else 0


def command_prove(options, rows):
    """Prove a row equivalent with its eqy configuration."""
    row = next((row for row in rows if row["id"] == options.name), None)
    config = os.path.join("dv", "mutants", "equiv", f"{options.name}.eqy")
    if row is None or not os.path.exists(config):
        log(f"{options.name}: no row or no proof configuration")
        return 1
    folder = os.path.join(options.work, row["id"], "proof")
    shutil.rmtree(folder, ignore_errors=True)
    for tree in ("gold", "gate"):
        shutil.copytree("rtl", os.path.join(folder, tree, "rtl"))
    if apply_row(os.path.join(folder, "gate"), row) is None:
        log(f"{row['id']}: line gone, nothing to prove")
        return 1
    text = open(config).read().replace("@GOLD@", os.path.join(folder, "gold"))
    with open(os.path.join(folder, "job.eqy"), "w") as handle:
        handle.write(text.replace("@GATE@", os.path.join(folder, "gate")))
    log(f"{row['id']}: proving the fault equivalent")
    start = time.monotonic()
    with open(os.path.join(folder, "eqy.log"), "w") as output:
        status = subprocess.call(["eqy", "-f", "-j", str(options.make_jobs), "-d",
                                  os.path.join(folder, "work"), "job.eqy"],
                                 cwd=folder, stdout=output, stderr=subprocess.STDOUT)
    log(f"{row['id']}: {'proved' if status == 0 else f'not proved (exit status {status})'} "
        f"in {time.monotonic() - start:.0f} s, log in {os.path.join(folder, 'eqy.log')}")
    return 0 if status == 0 else 1


def main():
    commands = {"list": command_list, "one": command_one, "summary": command_summary,
                "prove": command_prove}
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("command", choices=list(commands))
    parser.add_argument("name", nargs="?", help="id of a row")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--results", default="build/results", help="status files of make test")
    parser.add_argument("--units", default="all")
    parser.add_argument("--rows", default="", help="ids of the rows to run, all when empty")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--make-jobs", type=int, default=1, help="jobs of each copy's make")
    parser.add_argument("--cxxflags", default="", help="C++ flags of the copies' builds")
    parser.add_argument("--optimized", action="append", default=[],
                        help="test whose builds keep their own C++ flags")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for one run")
    options = parser.parse_args()
    options.work = os.path.abspath(options.work)
    if options.command in ("one", "prove") and not options.name:
        parser.error(f"{options.command} needs a name")
    rows = read_rows(options.table)
    if options.units.split() != ["all"]:
        rows = [row for row in rows if row["unit"] in options.units.split()]
    if options.rows.split():
        unknown = set(options.rows.split()) - {row["id"] for row in read_rows(options.table)}
        if unknown:
            parser.error(f"no rows {' '.join(sorted(unknown))} in {options.table}")
        rows = [row for row in rows if row["id"] in options.rows.split()]
    return commands[options.command](options, rows)


if __name__ == "__main__":
    sys.exit(main())
