#!/usr/bin/env python3
# Mutant runs

import argparse
import fcntl
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import UNITS  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "draw", "status"]

# Source folders copied into every run folder; build output stays out
SKIP_ENTRIES = {"build", ".git", "__pycache__"}

MAX_WAIVERS = 2
LOG_TAIL = 30

# Lines of a failed run that say why it failed, the clearest kind first
FAILURE_LINES = [
    re.compile(r"(%Error|%Fatal|Assertion failed|watchdog)", re.IGNORECASE),
    re.compile(r"(mismatch|FAIL)", re.IGNORECASE),
    re.compile(r"(error|expected|time-?out)", re.IGNORECASE),
]


def log(message):
    print(f"mutants: {message}", flush=True)


def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"mutants: {path}: row '{fields[0]}' has "
                                 f"{len(fields)} fields, not {len(COLUMNS)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_status(path, statuses):
    """Rewrite only the status column of the rows named in statuses."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    for index, text in enumerate(lines):
        fields = text.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in statuses:
            fields[-1] = statuses[fields[0]]
            lines[index] = "\t".join(fields)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def accepted(row):
    return row["status"].startswith(("equivalent", "waived"))


def selected_rows(options):
    rows = read_table(options.table)
    units = options.units.split()
    if not units:
        return []
    if units == ["all"]:
        return rows
    unknown = set(units) - set(UNITS)
    if unknown:
        raise SystemExit(f"mutants: unknown unit {' '.join(sorted(unknown))}")
    return [row for row in rows if row["unit"] in units]


def copy_tree(root, destination):
    shutil.rmtree(destination, ignore_errors=True)
    os.makedirs(destination)
    for entry in sorted(os.listdir(root)):
        if entry in SKIP_ENTRIES:
            continue
        source = os.path.join(root, entry)
        target = os.path.join(destination, entry)
        if os.path.isdir(source):
            shutil.copytree(source, target, symlinks=True,
                            ignore=shutil.ignore_patterns(*SKIP_ENTRIES))
        else:
            shutil.copy2(source, target)


def apply_row(tree, row):
    """Apply the row's change to the copy. Returns (line, note) or None."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    note = ""
    if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines)
                   if text.strip() == row["old"]]
        if not matches:
            return None
        nearest = min(matches, key=lambda match: (abs(match - number), match))
        note = f"line moved from {number} to {nearest}"
        if len(matches) > 1:
            note += f", the nearest of {len(matches)} copies"
        number = nearest
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number, note


def built_simulators(build):
    """Simulator executables that the run built."""
    found = []
    for folder, _, files in os.walk(build):
        for name in files:
            path = os.path.join(folder, name)
            if (name.startswith("V") and "." not in name
                    and os.access(path, os.X_OK)):
                found.append(path)
    return found


class Slot:
    """One of a fixed number of run slots, shared by parallel make jobs."""

    def __init__(self, work, count):
        self.work = work
        self.count = max(1, count)
        self.handle = None

    def __enter__(self):
        os.makedirs(self.work, exist_ok=True)
        while True:
            for index in range(self.count):
                handle = open(os.path.join(self.work, f".slot{index}"), "w")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                    self.handle = handle
                    return self
                except OSError:
                    handle.close()
            time.sleep(2)

    def __exit__(self, *exc):
        fcntl.flock(self.handle, fcntl.LOCK_UN)
        self.handle.close()


def run_test(tree, test, options, timeout):
    """Run one make target in the copy. Returns (outcome, detail, seconds)."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL",
                                  "MAKEOVERRIDES", "GNUMAKEFLAGS")}
    command = ["make", "--no-print-directory"]
    with open(os.path.join(tree, "Makefile")) as handle:
        named = handle.read()
    extras = [extra for extra in options.makefile if extra not in named]
    if extras:
        command += ["-f", "Makefile"]
        for extra in extras:
            command += ["-f", extra]
    command += [test, "BUILD=build", f"SEED={options.seed}",
                f"JOBS={options.make_jobs}"] + options.var
    log_path = os.path.join(tree, "run.log")
    start = time.monotonic()
    with open(log_path, "w") as output:
        output.write(" ".join(command) + "\n")
        output.flush()
        process = subprocess.Popen(command, cwd=tree, stdout=output,
                                   stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", f"no result after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    with open(log_path, errors="replace") as handle:
        text = handle.read().splitlines()
    if status == 0:
        return "pass", "", seconds
    if not built_simulators(os.path.join(tree, "build")):
        errors = [line for line in text if re.match(r"\s*(%Error|%Warning|.*error:)", line)]
        tail = errors or [line for line in text if line.strip()][-1:] or ["no output"]
        return "build error", tail[0].strip()[:160], seconds
    detail = f"make exited with {status}"
    for pattern in FAILURE_LINES:
        reasons = [line.strip() for line in text if pattern.search(line)
                   and not line.startswith(("make", "verilator", "cd "))]
        if reasons:
            detail = reasons[0]
            break
    return "fail", detail[:160], seconds


def write_result(folder, result):
    with open(os.path.join(folder, "result.json"), "w") as handle:
        json.dump(result, handle, indent=1)


def clear_result(folder):
    path = os.path.join(folder, "result.json")
    if os.path.exists(path):
        os.remove(path)


def read_result(folder):
    path = os.path.join(folder, "result.json")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return json.load(handle)


def command_list(options):
    for row in selected_rows(options):
        print(f"{row['id']}:{row['test']}")
    return 0


def command_baseline(options):
    folder = os.path.join(options.work, "base", options.name)
    tree = os.path.join(folder, "tree")
    clear_result(folder)
    with Slot(options.work, options.jobs):
        log(f"baseline {options.name}: copying the sources")
        copy_tree(options.root, tree)
        log(f"baseline {options.name}: running the test on the unchanged RTL")
        outcome, detail, seconds = run_test(tree, options.name, options,
                                            options.timeout)
    write_result(folder, {"test": options.name, "outcome": outcome,
                          "detail": detail, "seconds": round(seconds)})
    log(f"baseline {options.name}: {outcome} in {seconds:.0f} s {detail}")
    return 0 if outcome == "pass" else 1


def command_one(options):
    rows = {row["id"]: row for row in read_table(options.table)}
    if options.name not in rows:
        raise SystemExit(f"mutants: no row {options.name} in {options.table}")
    row = rows[options.name]
    folder = os.path.join(options.work, row["id"])
    tree = os.path.join(folder, "tree")
    result = {"id": row["id"], "test": row["test"], "note": ""}
    clear_result(folder)

    baseline = read_result(os.path.join(options.work, "base", row["test"]))
    if baseline is None or baseline["outcome"] != "pass":
        result.update(outcome="no baseline",
                      detail=f"{row['test']} does not pass on the unchanged RTL")
        os.makedirs(folder, exist_ok=True)
        write_result(folder, result)
        log(f"{row['id']}: not run, {result['detail']}")
        return 0
    timeout = options.timeout or 4 * baseline["seconds"] + 300

    with Slot(options.work, options.jobs):
        log(f"{row['id']}: copying the sources")
        copy_tree(options.root, tree)
        applied = apply_row(tree, row)
        if applied is None:
            result.update(outcome="line gone",
                          detail=f"'{row['old']}' is not in {row['file']}")
            write_result(folder, result)
            log(f"{row['id']}: line gone")
            return 0
        number, note = applied
        result["note"] = note
        log(f"{row['id']}: {row['file']}:{number} {row['operator']}, running {row['test']}")
        outcome, detail, seconds = run_test(tree, row["test"], options, timeout)
    outcome = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
    result.update(outcome=outcome, detail=detail, seconds=round(seconds))
    write_result(folder, result)
    log(f"{row['id']}: {outcome} in {seconds:.0f} s {detail}")
    return 0


def command_prove(options):
    """Prove a row equivalent with its eqy configuration."""
    rows = {row["id"]: row for row in read_table(options.table)}
    if options.name not in rows:
        raise SystemExit(f"mutants: no row {options.name} in {options.table}")
    row = rows[options.name]
    config = os.path.join(options.root, "dv", "mutants", "equiv", f"{row['id']}.eqy")
    if not os.path.exists(config):
        log(f"{row['id']}: no proof, {os.path.relpath(config, options.root)} is missing")
        return 1
    folder = os.path.join(options.work, row["id"], "proof")
    shutil.rmtree(folder, ignore_errors=True)
    gold = os.path.join(folder, "gold")
    gate = os.path.join(folder, "gate")
    for tree in (gold, gate):
        shutil.copytree(os.path.join(options.root, "rtl"), os.path.join(tree, "rtl"))
    if apply_row(gate, row) is None:
        log(f"{row['id']}: line gone, nothing to prove")
        return 1
    with open(config) as handle:
        text = handle.read().replace("@GOLD@", gold).replace("@GATE@", gate)
    job = os.path.join(folder, f"{row['id']}.eqy")
    with open(job, "w") as handle:
        handle.write(text)
    log(f"{row['id']}: proving the fault equivalent with eqy")
    start = time.monotonic()
    with open(os.path.join(folder, "eqy.log"), "w") as output:
        status = subprocess.call(["eqy", "-f", "-j", str(options.make_jobs), "-d",
                                  os.path.join(folder, "work"), job],
                                 cwd=folder, stdout=output, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    outcome = "proved" if status == 0 else f"not proved (eqy exit {status})"
    log(f"{row['id']}: {outcome} in {seconds:.0f} s, log in "
        f"{os.path.relpath(os.path.join(folder, 'eqy.log'), options.root)}")
    return 0 if status == 0 else 1


def command_summary(options):
    rows = selected_rows(options)
    table = read_table(options.table)
    waivers = [row["id"] for row in table if row["status"].startswith("waived")]
    lines = []
    failures = 0
    counts = {}
    for row in rows:
        result = read_result(os.path.join(options.work, row["id"])) or {
            "outcome": "not run", "detail": ""}
        outcome = result["outcome"]
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome == "killed":
            verdict = "ok"
        elif accepted(row):
            verdict = "ok, " + row["status"].split(" ")[0]
        else:
            verdict = "FAIL"
            failures += 1
        detail = result.get("note") or ""
        detail = (detail + "; " if detail else "") + result.get("detail", "")
        lines.append((row["id"], row["unit"], row["class"], row["operator"],
                      row["test"], outcome, verdict, detail))

    print()
    print(f"Mutant summary ({len(rows)} rows of units: {options.units})")
    for line in lines:
        print("  {:4} {:8} {:8} {:10} {:21} {:12} {:10} {}".format(*line))
    print("  " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    with open(os.path.join(options.work, "summary.tsv"), "w") as handle:
        handle.write("id\tunit\tclass\toperator\ttest\toutcome\tverdict\tdetail\n")
        for line in lines:
            handle.write("\t".join(line) + "\n")
    if len(waivers) > MAX_WAIVERS:
        print(f"  {len(waivers)} rows are waived ({' '.join(waivers)}), "
              f"more than {MAX_WAIVERS}")
        failures += 1
    if not rows:
        print("  no unit selected, so no row was run")
        return 1
    print(f"  {len(rows) - failures} of {len(rows)} rows killed or accepted")
    return 1 if failures else 0


def command_record(options):
    """Mark rows that the last runs killed in the table's status column."""
    statuses = {}
    for row in selected_rows(options):
        result = read_result(os.path.join(options.work, row["id"]))
        if result and result["outcome"] == "killed" and row["status"] == "open":
            statuses[row["id"]] = "killed"
    write_status(options.table, statuses)
    log(f"marked {len(statuses)} rows killed in {options.table}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("command", choices=["list", "baseline", "one", "prove",
                                            "summary", "record"])
    parser.add_argument("name", nargs="?", help="test of a baseline or id of a row")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--units", default="")
    parser.add_argument("--makefile", action="append", default=[],
                        help="test makefile to read after the Makefile")
    parser.add_argument("--var", action="append", default=[],
                        help="NAME=VALUE passed to every test run")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=2,
                        help="copies that may run at once")
    parser.add_argument("--make-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=0,
                        help="seconds for a run; by default four times the "
                             "baseline plus five minutes")
    options = parser.parse_args()
    options.root = os.path.abspath(options.root)
    options.table = os.path.join(options.root, options.table)
    options.work = os.path.abspath(options.work)
    if options.command in ("baseline", "one", "prove") and not options.name:
        parser.error(f"{options.command} needs a name")
    if options.command == "baseline" and not options.timeout:
        options.timeout = 1200
    return {"list": command_list, "baseline": command_baseline,
            "one": command_one, "prove": command_prove, "summary": command_summary,
            "record": command_record}[options.command](options)


if __name__ == "__main__":
    sys.exit(main())
