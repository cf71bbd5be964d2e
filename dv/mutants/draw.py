#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys

from run import COLUMNS, read_rows

# Units and the test expected to catch a fault in each
UNIT_TESTS = {
    "parse": "test-parse", "slot": "test-slotvd", "label": "test-label", "rfc": "test-rfc",
    "ovl": "test-ovlctl", "hash": "test-ftab-quick", "ftab": "test-ftab-quick",
    "state": "test-ftab-quick", "age": "test-ftab_age", "verdict": "test-slotvd",
    "ctl": "test-ovlctl", "cookie": "test-cookie", "resp": "test-resp",
}

# Parts filled to their own rows: unit, (file pattern, line pattern or None)
# pairs, rows and test
MERGE_LINES = (r"\b(gen_\w+|meter_\w+|free_one|free_two|open_reg|start_bytes|other_bytes|"
               r"start_step|other_step|start_limit|other_limit|step_next|limit_next|frame_\w+)\b")
PROXY_LINES = r"(?i)proxy|pxy|px_|cookie|resend|p5_|desc_|xlate|lone_syn_tcp"
PARTS = {
    "cookie": ("cookie", [(r"ard_cookie(_\w+)?\.v", None)], 4, "test-cookie"),
    "resp": ("resp", [(r"ard_resp(_\w+)?\.v", None)], 4, "test-resp"),
    "merge": ("verdict", [(r"ard_verdict_gen\.v", None), (r"ard_verdict_port\.v", MERGE_LINES)], 4,
              "test-vdgen"),
    "proxy": ("state", [(r"ard_state\.v", PROXY_LINES)], 4, "test-ftab-quick"),
}

# Units that must hold at least one row
REQUIRED_UNITS = ["parse", "rfc", "ftab"]

OPERATORS = ["equality", "relational", "logical", "bitwise", "arithmetic",
             "negation", "ternary", "constant", "index", "drop-term", "stuck"]
CONTROL_WORDS = {"state", "st", "valid", "vld", "ready", "rdy", "en", "wen",
                 "ren", "we", "re", "enable", "sel", "select", "take",
                 "push", "pop", "grant", "accept"}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"[^"]*")
  | (?P<number>(\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|\d[\d_]*)
  | (?P<macro>`\w+)
  | (?P<ident>[A-Za-z_][\w$]*|\$\w+)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|[^\w\s])
""", re.VERBOSE)
SKIPPED = re.compile(r"(`(include|define|undef|ifdef|ifndef|elsif|else|endif|timescale|"
                     r"default_nettype|resetall)|function|task|for|always|initial|generate|"
                     r"end(case|module|generate|function|task))\b|default\s*:\s*$")
DECLARATION = re.compile(r"(module|input|output|inout|localparam|parameter|genvar|integer)\b")
INSTANCE = re.compile(r"(?!(if|case|casez|casex|assign|wire|reg|else|end|begin)\b)"
                      r"[A-Za-z_]\w*\s*(#\s*\(|\s[A-Za-z_]\w*\s*\()")
SWAPS = {"==": ("equality", "!="), "!=": ("equality", "=="),
         "&&": ("logical", "||"), "||": ("logical", "&&")}
BINARY_SWAPS = {"<": ("relational", "<="), "<=": ("relational", "<"),
                ">": ("relational", ">="), ">=": ("relational", ">"),
                "&": ("bitwise", "|"), "|": ("bitwise", "&"), "^": ("bitwise", "|"),
                "+": ("arithmetic", "-"), "-": ("arithmetic", "+")}


def log(message):
    print(f"draw: {message}", flush=True)


def depth(text):
    return sum((char in "([{") - (char in ")]}") for char in text)


def assignment_at(text):
    level = 0
    for index, char in enumerate(text):
        level += (char in "([{") - (char in ")]}")
        if level or char not in "=<":
            continue
        if text.startswith("<=", index):
            return index, 2
        if char == "=" and text[index - 1:index] not in ("=", "!", "<", ">") \
                and not text.startswith("==", index):
            return index, 1
    return None


def one_bit_names(code):
    names = set()
    for match in re.finditer(r"\b(input|output|inout|wire|reg)\b([^;=)]*)", " ".join(code)):
        ranged = False
        for index, piece in enumerate(match.group(2).split(",")):
            if index == 0 or re.search(r"\b(input|output|inout|wire|reg)\b", piece):
                ranged = "[" in piece
            name = re.search(r"([A-Za-z_]\w*)\s*$", piece)
            if name and not ranged:
                names.add(name.group(1))
    return names


def scan_file(path):
    """Eligible lines of one file, each with the span of text that may change."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    code = [re.sub(r"//.*", "", text) for text in lines]
    eligible = []
    skip = False
    pending = None
    for number, text in enumerate(code, 1):
        stripped = text.strip()
        start = len(text) - len(text.lstrip())

        # Skip headers, declarations and instances to their semicolon
        if skip or DECLARATION.match(stripped) or INSTANCE.match(stripped):
            skip = not stripped.endswith(";")
            continue

        # Continue a statement or condition from the line above
        if pending is not None:
            pending["depth"] += depth(stripped)
            eligible.append(dict(pending, number=number, region=(start, len(text)), single=False))
            if pending["depth"] <= 0 and (pending["kind"] == "condition" or stripped.endswith(";")):
                pending = None
            continue

        # Drop case labels and block keywords ahead of the statement
        rest_start = start + len(re.match(
            r"((end|else|begin)\b\s*(:\s*\w+\s*)?|[`\w'.,\s{}]+?:(?!:)\s*)*", stripped).group())
        rest = text[rest_start:].rstrip()
        if not rest or SKIPPED.match(rest):
            continue

        # Take branch conditions and case selectors
        condition = re.match(r"(if|case|casez|casex)\s*\(", rest)
        if condition:
            column = rest_start + condition.end()
            level = depth(text[column - 1:])
            close = len(text) if level > 0 else column - 1 + max(
                index for index, char in enumerate(text[column - 1:]) if char == ")")
            line = {"kind": "condition", "control": True, "target": ""}
            eligible.append(dict(line, number=number, region=(column, close), single=True))
            if level > 0:
                pending = dict(line, depth=level)
            continue

        # Take assignments, continuous and procedural
        head = re.match(r"(assign\s+|(wire|reg)\b\s*(signed\s*)?(\[[^\]]*\]\s*)?)?", rest)
        body_start = rest_start + head.end()
        found = assignment_at(text[body_start:])
        if found is None:
            continue
        target = text[body_start:body_start + found[0]].strip()
        words = set(re.split(r"[^a-z0-9]+|_+", target.lower())) - {"reg", "next", "q", "d"}
        line = {"number": number, "kind": "assignment", "control": bool(words & CONTROL_WORDS),
                "target": target, "region": (body_start + sum(found), len(text)),
                "single": rest.endswith(";")}
        eligible.append(line)
        if not line["single"]:
            pending = dict(line, depth=depth(rest))

    # Mark the one-bit targets, which may be held at a constant
    one_bit = one_bit_names(code)
    for line in eligible:
        line["text"] = lines[line["number"] - 1]
        line["one_bit"] = line["kind"] == "assignment" and (
            line["target"] in one_bit or bool(re.fullmatch(r"\w+\s*\[\s*\d+\s*\]", line["target"])))
    return eligible


def bump_number(value):
    sized = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", value)
    if not sized:
        return str(int(value.replace("_", "")) + 1) if re.fullmatch(r"\d[\d_]*", value) else None
    width = int(sized.group(1).replace("_", "")) if sized.group(1) else 32
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[sized.group(3).lower()]
    number = (int(sized.group(4).replace("_", ""), base) + 1) % (1 << width)
    digits = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
    return f"{sized.group(1) or ''}'{sized.group(2)}{sized.group(3).lower()}{number:{digits}}"


def candidates(line):
    """Every fault that the operators can make on a line, as (operator, text)."""
    text = line["text"]
    start, end = line["region"]
    tokens = [(match.lastgroup, match.group(), start + match.start(), start + match.end())
              for match in TOKEN.finditer(text[start:end]) if match.lastgroup != "space"]
    found = []

    def replace(begin, finish, new):
        return text[:begin] + new + text[finish:]

    # Change operators and constants outside bit selects and replication counts
    bracket = 0
    for position, (kind, value, begin, finish) in enumerate(tokens):
        previous = tokens[position - 1] if position else ("", "", 0, 0)
        following = tokens[position + 1:position + 3]
        binary = previous[0] in ("ident", "number", "macro") or previous[1] in (")", "]", "}")
        if value == "[" and len(following) == 2 and following[1][1] == "]" \
                and following[0][1].isdigit():
            index = int(following[0][1])
            found.append(("index", replace(following[0][2], following[0][3],
                                           str(index - 1 if index else 1))))
        bracket += (value == "[") - (value == "]")
        count = kind in ("number", "ident", "macro") and following and following[0][1] == "{"
        if bracket or value == "]" or count:
            continue
        if value in SWAPS or (binary and value in BINARY_SWAPS):
            operator, new = SWAPS.get(value) or BINARY_SWAPS[value]
            found.append((operator, replace(begin, finish, new)))
        elif value in ("!", "~") and not binary:
            found.append(("negation", replace(begin, finish, "")))
        elif kind == "number" and bump_number(value) not in (None, value):
            found.append(("constant", replace(begin, finish, bump_number(value))))

        # Drop a right operand that is one name, with or without a bit select
        if value in ("&&", "||", "&", "|") and binary and following \
                and following[0][0] == "ident":
            last = following[0]
            if len(following) == 2 and following[1][1] == "[":
                last = next((token for token in tokens[position + 2:] if token[1] == "]"), last)
            after = tokens[tokens.index(last) + 1:tokens.index(last) + 2]
            if not after or after[0][1] in ");,}?:":
                found.append(("drop-term", replace(previous[3], last[3], "")))

    # Swap the arms of a ternary that lies wholly on the line
    for position, token in enumerate(tokens):
        if token[1] != "?":
            continue
        level = 0
        colon = finish = None
        for index in range(position + 1, len(tokens)):
            value = tokens[index][1]
            if value in ("(", "[", "{"):
                level += 1
            elif value in (")", "]", "}") and level:
                level -= 1
            elif value in (")", "]", "}", ";", ",", "?") and not level:
                finish = None if value == "?" else index
                break
            elif value == ":" and not level and colon is None:
                colon = index
        if colon is not None and finish is not None and colon + 1 < finish:
            first = text[tokens[position + 1][2]:tokens[colon - 1][3]]
            second = text[tokens[colon + 1][2]:tokens[finish - 1][3]]
            found.append(("ternary", text[:tokens[position + 1][2]] + second + " : " + first
                          + text[tokens[finish - 1][3]:]))

    # Invert a branch condition written on one line
    if line["kind"] == "condition" and end < len(text) and text[end] == ")":
        found.append(("negation", replace(start, end, f"!({text[start:end]})")))

    # Hold a one-bit signal at a constant
    if line["one_bit"] and line["single"]:
        body = text[start:end].strip().rstrip(";").strip()
        found += [("stuck", replace(start, end, f" {constant};"))
                  for constant in ("1'b0", "1'b1") if body != constant]
    return [(operator, new) for operator, new in found if new != text]


def stable_hash(*parts):
    return int(hashlib.sha256("\x1f".join(map(str, parts)).encode()).hexdigest(), 16)


def shuffle(keys, seed, scratch):
    """Keys in the order of shuf, whose random source is fixed by the seed."""
    source = os.path.join(scratch, "random_source")
    if not os.path.exists(source):
        with open(source, "wb") as handle:
            for counter in range(1 << 15):
                handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                          capture_output=True, text=True, check=True).stdout.split()


def linter(options):
    """A check that a one-line change adds no lint message to its unchanged module."""
    tree = os.path.join(options.scratch, "tree")
    shutil.copytree("rtl", os.path.join(tree, "rtl"))
    baseline = {}

    def messages(relative):
        result = subprocess.run(
            [options.verilator, "--lint-only", "-Wno-fatal", "-Irtl", "--top-module",
             os.path.splitext(os.path.basename(relative))[0], "rtl/lint_waivers.vlt",
             "-f", "rtl/ard_top.f"], cwd=tree, capture_output=True, text=True)
        found = {text for text in result.stderr.splitlines()
                 if text.startswith(("%Warning", "%Error")) and "Exiting due to" not in text}
        return found or ({f"exit status {result.returncode}"} if result.returncode else set())

    def clean(line, new):
        relative = line["file"]
        if relative not in baseline:
            baseline[relative] = messages(relative)
            errors = [text for text in baseline[relative] if not text.startswith("%Warning")]
            if errors:
                raise SystemExit(f"draw: the unchanged {relative} does not lint: {errors[0]}")
        copy = os.path.join(tree, relative)
        with open(copy) as handle:
            original = handle.read()
        lines = original.split("\n")
        lines[line["number"] - 1] = new
        with open(copy, "w") as handle:
            handle.write("\n".join(lines))
        try:
            return messages(relative) <= baseline[relative]
        finally:
            with open(copy, "w") as handle:
                handle.write(original)
    return clean


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30, help="rows of the main draw")
    parser.add_argument("--seed", default="ardabil-mutants-1")
    parser.add_argument("--scratch", default="build/mutants/draw")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--parts", nargs="*", default=list(PARTS), choices=list(PARTS))
    options = parser.parse_args()
    rows = read_rows(options.table)
    log(f"{len(rows)} rows in {options.table}")

    # List the eligible lines of every unit
    pool = {}
    for unit in UNIT_TESTS:
        for name in sorted(os.listdir("rtl")):
            if name == f"ard_{unit}.v" or (name.startswith(f"ard_{unit}_") and name.endswith(".v")):
                for line in scan_file(f"rtl/{name}"):
                    line.update(unit=unit, file=f"rtl/{name}", key=f"rtl/{name}:{line['number']}",
                                options=candidates(line))
                    if line["options"]:
                        pool[line["key"]] = line
    log(f"{len(pool)} eligible lines, {sum(line['control'] for line in pool.values())} control "
        f"and {sum(not line['control'] for line in pool.values())} datapath")
    shutil.rmtree(options.scratch, ignore_errors=True)
    lints_clean = linter(options)
    used = {(row["file"], row["old"]) for row in rows}
    added = []

    # Pick the operator, then the place, by a hash of the seed and the line
    def add(line, draw, test):
        by_operator = {}
        for operator, new in line["options"]:
            by_operator.setdefault(operator, []).append(new)
        order = [operator for operator in OPERATORS if operator in by_operator]
        first = stable_hash(options.seed, line["key"], line["text"].strip())
        for step in range(len(order)):
            operator = order[(first + step) % len(order)]
            places = by_operator[operator]
            second = stable_hash(options.seed, line["key"], operator)
            for turn in range(len(places)):
                new = places[(second + turn) % len(places)]
                if not lints_clean(line, new):
                    log(f"{line['key']}: {operator} fault does not lint clean, next one")
                    continue
                number = 1 + max([int(row["id"][1:]) for row in rows + added] or [0])
                row = {"id": f"m{number:02d}", "unit": line["unit"], "file": line["file"],
                       "line": str(line["number"]),
                       "class": "control" if line["control"] else "data",
                       "operator": operator, "old": line["text"].strip().replace("\t", " "),
                       "new": new.strip().replace("\t", " "), "test": test,
                       "draw": draw, "status": "open"}
                added.append(row)
                used.add((row["file"], row["old"]))
                log(f"{row['id']} {row['class']:7} {row['unit']:7} {line['key']} {operator}")
                return True
        log(f"{line['key']}: no fault lints clean, line skipped")
        return False

    # Take lines in the order of shuf, skipping those whose text a row holds
    def take(keys, wanted, kind, draw, test=None):
        if not wanted:
            return True
        log(f"{draw}: drawing {wanted} {kind} lines")
        taken = 0
        for key in shuffle(keys, options.seed, options.scratch):
            if taken == wanted:
                break
            if (pool[key]["file"], pool[key]["text"].strip()) not in used:
                taken += add(pool[key], draw, test or UNIT_TESTS[pool[key]["unit"]])
        if taken < wanted:
            log(f"{draw}: fewer than {wanted} {kind} lines could be drawn")
        return taken == wanted

    # Fill a draw to its count, half of it control lines
    def fill(keys, held, count, draw, test=None):
        want = max(0, count - len(held))
        control = min(want, max(0, count // 2 - sum(row["class"] == "control" for row in held)))
        return (take([key for key in keys if pool[key]["control"]], control, "control", draw, test)
                and take([key for key in keys if not pool[key]["control"]], want - control,
                         "datapath", draw, test))

    # Fill the main draw
    if not fill(list(pool), [row for row in rows if not row["draw"].startswith("part ")],
                options.count, "main"):
        return 1

    # Draw one line alone for a required unit that holds no row
    for unit in REQUIRED_UNITS:
        if not any(row["unit"] == unit for row in rows + added):
            log(f"no row in {unit}, drawing one line of it alone")
            if not take([key for key in pool if pool[key]["unit"] == unit], 1, "any",
                        f"unit {unit}"):
                return 1

    # Fill each part from its own lines
    for name in options.parts:
        unit, places, count, test = PARTS[name]
        keys = [key for key, line in pool.items() if line["unit"] == unit and any(
            re.fullmatch(files, os.path.basename(line["file"]))
            and (pattern is None or re.search(pattern, line["text"])) for files, pattern in places)]
        held = [row for row in rows + added if row["draw"] == f"part {name}"]
        log(f"part {name}: {len(keys)} eligible lines, {len(held)} rows held, "
            f"drawing {max(0, count - len(held))}")
        if not keys or not fill(keys, held, count, f"part {name}", test):
            return 1

    # Append the new rows
    with open(options.table, "a") as handle:
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    log(f"added {len(added)} rows, {len(rows) + len(added)} in {options.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
