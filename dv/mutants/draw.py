#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys

UNITS = ["parse", "slot", "label", "rfc", "ovl", "hash", "ftab", "state",
         "age", "verdict", "ctl"]

# Test expected to catch a fault in each unit
UNIT_TESTS = {
    "parse": "test-parse",
    "slot": "test-slotvd",
    "verdict": "test-slotvd",
    "label": "test-label",
    "rfc": "test-rfc",
    "ovl": "test-ovlctl",
    "ctl": "test-ovlctl",
    "hash": "test-ftab-quick",
    "ftab": "test-ftab-quick",
    "state": "test-ftab-quick",
    "age": "test-ftab_age",
}

# Units that must hold at least one row
REQUIRED_UNITS = ["parse", "rfc", "ftab"]

OPERATORS = ["equality", "relational", "logical", "bitwise", "arithmetic",
             "negation", "ternary", "constant", "index", "drop-term", "stuck"]

# Name parts that make an assignment target control logic
CONTROL_WORDS = {"state", "st", "valid", "vld", "ready", "rdy", "en", "wen",
                 "ren", "we", "re", "enable", "sel", "select", "take",
                 "push", "pop", "grant", "accept"}

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "draw", "status"]

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"[^"]*")
  | (?P<number>(\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|\d[\d_]*)
  | (?P<macro>`\w+)
  | (?P<ident>[A-Za-z_][\w$]*|\$\w+)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*
        |[-+*/%&|^~!<>?:()\[\]{},;=@\#.])
""", re.VERBOSE)

PRECEDENCE = {"||": 1, "&&": 2, "|": 3, "^": 4, "~^": 4, "^~": 4, "&": 5,
              "==": 6, "!=": 6, "===": 6, "!==": 6, "<": 7, "<=": 7, ">": 7,
              ">=": 7, "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "+": 9, "-": 9,
              "*": 10, "/": 10, "%": 10}

PREPROCESSOR = re.compile(
    r"`(include|define|undef|ifdef|ifndef|elsif|else|endif|timescale|"
    r"default_nettype|resetall)\b")

NOT_INSTANCES = {"if", "case", "casez", "casex", "for", "while", "always",
                 "assign", "begin", "end", "else", "wire", "reg", "input",
                 "output", "generate", "initial"}


def log(message):
    print(f"draw: {message}", flush=True)


def tokenize(text, offset):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            position += 1
            continue
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(),
                           offset + match.start(), offset + match.end()))
        position = match.end()
    return tokens


def depth(text):
    return sum((char in "([{") - (char in ")]}") for char in text)


def close_paren(text, start):
    level = 0
    for index in range(start, len(text)):
        level += (text[index] == "(") - (text[index] == ")")
        if level == 0:
            return index
    return None


def find_assignment(text):
    """Position and length of the assignment operator at depth 0."""
    level = 0
    for index, char in enumerate(text):
        level += (char in "([{") - (char in ")]}")
        if level or char not in "=<":
            continue
        if text.startswith("<=", index):
            return index, 2
        if (char == "=" and (index == 0 or text[index - 1] not in "=!<>")
                and not text.startswith("==", index)):
            return index, 1
    return None


def target_words(target):
    macro = re.match(r"\s*`(\w+)\s*\(\s*(\w+)", target)
    name, field = (macro.group(2), macro.group(1)) if macro else (
        re.match(r"\s*\{?\s*(\w*)", target).group(1), "")
    return name, field.lower()


def is_control(target):
    name, field = target_words(target)
    words = set(re.split(r"_+", name.lower()) + re.split(r"_+", field))
    return bool((words - {"reg", "next", "q", "d"}) & CONTROL_WORDS)


def one_bit_names(code):
    names = set()
    declaration = re.compile(
        r"\b(?:input|output|inout|wire|reg)\b(?:\s+(?:wire|reg))?(?:\s+signed)?"
        r"\s*(\[[^\]]*\])?\s*([A-Za-z_][\w\s,]*?)(?=[;=)]|,\s*(?:input|output|inout)\b)")
    for match in declaration.finditer(" ".join(code)):
        if match.group(1) is None:
            names.update(name.strip() for name in match.group(2).split(","))
    return names


def scan_file(path):
    """Eligible lines of one file, each with the span that may change."""
    with open(path) as handle:
        raw = handle.read()
    lines = raw.split("\n")
    code = re.sub(r"/\*.*?\*/|//[^\n]*",
                  lambda match: re.sub(r"[^\n]", " ", match.group()),
                  raw, flags=re.S).split("\n")
    one_bit = one_bit_names(code)
    eligible = []
    skip = None
    pending = None
    case_depth = 0

    def add(number, kind, target, region, control, single=True):
        name, field = target_words(target)
        eligible.append({
            "number": number, "text": lines[number - 1], "kind": kind,
            "region": region, "control": control, "single": single,
            "one_bit": kind == "assignment" and (
                (not field and name in one_bit)
                or bool(re.fullmatch(r"\w+\s*\[\s*\d+\s*\]", target.strip())))})

    for index, text in enumerate(code):
        number = index + 1
        stripped = text.strip()
        if not stripped or PREPROCESSOR.match(stripped) or re.match(
                r"(function|task)\b|for\s*\(", stripped):
            continue
        start = len(text) - len(text.lstrip())

        # Skip module headers, declarations and instances to their end,
        # keeping only port connections that hold an operator
        if skip is not None:
            skip["depth"] += depth(stripped)
            if skip["params"] and re.match(r"\)\s*\w+\s*\(", stripped):
                skip["params"] = False
            connection = re.match(r"\.(\w+)\s*\((.*)\)\s*,?$", stripped)
            if skip["instance"] and not skip["params"] and connection and any(
                    kind == "op" and value not in ("[", "]", "{", "}", ",", ":", "+:")
                    for kind, value, _, _ in tokenize(connection.group(2), 0)):
                column = text.index("(", text.index("." + connection.group(1)))
                add(number, "connection", "", (column + 1, close_paren(text, column)), False)
            if skip["depth"] <= 0 and stripped.endswith(";"):
                skip = None
            continue
        instance = re.match(r"([A-Za-z_]\w*)\b\s*(#\s*\(|[A-Za-z_]\w*\s*\()", stripped)
        if instance and instance.group(1) in NOT_INSTANCES:
            instance = None
        if instance or re.match(r"(module|input|output|inout|localparam|"
                                r"parameter|genvar|integer)\b", stripped):
            if not (stripped.endswith(";") and depth(stripped) <= 0):
                skip = {"depth": depth(stripped), "instance": bool(instance),
                        "params": bool(instance) and instance.group(2).startswith("#")}
            continue

        # Continuation of a statement or condition
        if pending is not None:
            pending["depth"] += depth(stripped)
            add(number, pending["kind"], pending["target"], (start, len(text)),
                pending["control"], single=False)
            if pending["depth"] <= 0 and (pending["kind"] == "condition"
                                          or stripped.endswith(";")):
                pending = None
            continue

        # Drop block keywords and case labels ahead of the statement
        rest_start = start
        while True:
            rest = text[rest_start:]
            match = re.match(r"(end|else|begin)\b\s*(:\s*\w+\s*)?", rest)
            if not match and case_depth:
                match = re.match(r"(default|[`\w'.,\s{}]+?)\s*:(?!:)\s*", rest)
            if not match or not match.end():
                break
            rest_start += match.end()
        rest = text[rest_start:].strip()
        if re.match(r"endcase\b", rest):
            case_depth = max(0, case_depth - 1)
        if not rest or re.match(r"(endcase|endmodule|endgenerate|generate|endfunction|"
                                r"endtask|always|initial)\b", rest):
            continue

        # Branch conditions and case selectors
        condition = re.match(r"(if|case|casez|casex)\s*\(", rest)
        if condition:
            column = rest_start + condition.end() - 1
            end = close_paren(text, column)
            case_depth += condition.group(1) != "if"
            if end is None:
                pending = {"kind": "condition", "target": "", "control": True,
                           "depth": depth(text[column:])}
                end = len(text)
            add(number, "condition", "", (column + 1, end), True)
            continue

        # Assignments, continuous and procedural
        body_start = rest_start
        head = re.match(r"assign\s+|(wire|reg)\b\s*(signed\s*)?(\[[^\]]*\]\s*)?", rest)
        if head:
            body_start += head.end()
        body = text[body_start:]
        assignment = find_assignment(body)
        if assignment is None:
            if not rest.endswith(";") and depth(rest) > 0:
                skip = {"depth": depth(rest), "instance": False, "params": False}
            continue
        target = body[:assignment[0]]
        single = rest.endswith(";")
        add(number, "assignment", target,
            (body_start + sum(assignment), len(text)), is_control(target), single)
        if not single:
            pending = {"kind": "assignment", "target": target,
                       "control": is_control(target), "depth": depth(rest)}
    return eligible


def right_operand_end(tokens, position):
    """Token index after the right operand of a binary operator, or None."""
    operator = tokens[position][1]
    level = 0
    for index in range(position + 1, len(tokens)):
        value = tokens[index][1]
        previous = tokens[index - 1]
        if value in "([{":
            level += 1
            continue
        if value in ")]}" and level:
            level -= 1
            continue
        ends = value in ")]}?:,;" or (
            value in PRECEDENCE and PRECEDENCE[value] <= PRECEDENCE[operator]
            and (previous[0] in ("ident", "number", "macro")
                 or previous[1] in ")]}"))
        if not level and ends:
            return index if index > position + 1 else None
    return None


def bump_number(value):
    sized = re.match(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", value)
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
    tokens = tokenize(text[start:end], start)
    found = []

    def replace(begin, finish, new):
        return text[:begin] + new + text[finish:]

    # Leave replication counts alone, since they set widths
    replication = set()
    for position, token in enumerate(tokens[1:], 1):
        previous = tokens[position - 1]
        if token[1] == "{" and previous[0] in ("number", "ident", "macro"):
            replication.add(position - 1)
        elif token[1] == "{" and previous[1] == ")":
            level = 0
            for index in range(position - 1, -1, -1):
                level += (tokens[index][1] == ")") - (tokens[index][1] == "(")
                if level == 0:
                    replication.update(range(index, position))
                    break

    # Operators and constants outside bit selects
    bracket = 0
    for position, (kind, value, begin, finish) in enumerate(tokens):
        previous = tokens[position - 1] if position else None
        binary = previous is not None and (
            previous[0] in ("ident", "number", "macro") or previous[1] in ")]}")
        if value == "[":
            bracket += 1
            inner = tokens[position + 1:position + 3]
            if (len(inner) == 2 and inner[1][1] == "]"
                    and re.fullmatch(r"\d+", inner[0][1])):
                index = int(inner[0][1])
                found.append(("index", replace(inner[0][2], inner[0][3],
                                               str(index - 1 if index else 1))))
            continue
        if value == "]":
            bracket -= 1
            continue
        if bracket or position in replication:
            continue
        swap = {"==": ("equality", "!="), "!=": ("equality", "=="),
                "&&": ("logical", "||"), "||": ("logical", "&&")}
        binary_swap = {"<": ("relational", "<="), "<=": ("relational", "<"),
                       ">": ("relational", ">="), ">=": ("relational", ">"),
                       "&": ("bitwise", "|"), "|": ("bitwise", "&"),
                       "^": ("bitwise", "|"), "+": ("arithmetic", "-"),
                       "-": ("arithmetic", "+")}
        if value in swap or (binary and value in binary_swap):
            operator, new = swap.get(value) or binary_swap[value]
            found.append((operator, replace(begin, finish, new)))
        elif value in ("!", "~") and not binary:
            found.append(("negation", replace(begin, finish, "")))
        elif kind == "number":
            new = bump_number(value)
            if new not in (None, value):
                found.append(("constant", replace(begin, finish, new)))
        if value in ("&&", "||", "&", "|") and binary:
            after = right_operand_end(tokens, position)
            if after is not None:
                found.append(("drop-term", replace(previous[3], tokens[after - 1][3], "")))

    # Swap the arms of a ternary that lies wholly on the line
    for position, token in enumerate(tokens):
        if token[1] != "?":
            continue
        level = 0
        colon = finish = None
        for index in range(position + 1, len(tokens)):
            value = tokens[index][1]
            if value in "([{":
                level += 1
            elif value in ")]}" and level:
                level -= 1
            elif value in ")]}" or (not level and value in ";,"):
                finish = index
                break
            elif not level and value == "?":
                break
            elif not level and value == ":" and colon is None:
                colon = index
        if colon is None or finish is None or colon + 1 >= finish:
            continue
        first = text[tokens[position + 1][2]:tokens[colon - 1][3]]
        second = text[tokens[colon + 1][2]:tokens[finish - 1][3]]
        found.append(("ternary", text[:tokens[position + 1][2]] + second + " : "
                      + first + text[tokens[finish - 1][3]:]))

    # Invert a branch condition written on one line
    if line["kind"] == "condition" and end < len(text) and text[end] == ")":
        found.append(("negation", replace(start, end, f"!({text[start:end]})")))

    # Hold a one-bit signal at a constant
    if line["one_bit"] and line["single"]:
        body = text[start:end].strip().rstrip(";").strip()
        for constant in ("1'b0", "1'b1"):
            if body != constant:
                found.append(("stuck", replace(start, end, f" {constant};")))
    return [(operator, new) for operator, new in found if new != text]


def stable_hash(*parts):
    digest = hashlib.sha256("\x1f".join(str(part) for part in parts).encode())
    return int(digest.hexdigest(), 16)


def shuffle(keys, seed, scratch):
    """Keys in the order of shuf, whose random source is fixed by the seed."""
    source = os.path.join(scratch, "random_source")
    if not os.path.exists(source):
        with open(source, "wb") as handle:
            for counter in range(1 << 15):
                handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="".join(key + "\n" for key in keys),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


class Checker:
    """Lints a changed file in a scratch copy of the RTL.

    A fault is kept when the module's lint reports nothing that the
    unchanged module does not.
    """

    def __init__(self, root, scratch, verilator, file_list):
        self.root = root
        self.tree = os.path.join(scratch, "tree")
        self.verilator = verilator
        self.file_list = file_list
        shutil.rmtree(self.tree, ignore_errors=True)
        shutil.copytree(os.path.join(root, "rtl"), os.path.join(self.tree, "rtl"))
        self.baseline = {}

    def lint(self, relative):
        module = os.path.splitext(os.path.basename(relative))[0]
        result = subprocess.run(
            [self.verilator, "--lint-only", "-Wno-fatal", "-Irtl", "--top-module",
             module, "rtl/lint_waivers.vlt", "-f", self.file_list],
            cwd=self.tree, capture_output=True, text=True)
        messages = {text for text in result.stderr.splitlines()
                    if text.startswith(("%Warning", "%Error"))
                    and "Exiting due to" not in text}
        if result.returncode and not messages:
            messages.add(f"exit status {result.returncode}")
        return messages

    def builds(self, relative, number, new_text):
        if relative not in self.baseline:
            self.baseline[relative] = self.lint(relative)
        copy = os.path.join(self.tree, relative)
        with open(copy) as handle:
            lines = handle.read().split("\n")
        original = lines[number - 1]
        lines[number - 1] = new_text
        try:
            with open(copy, "w") as handle:
                handle.write("\n".join(lines))
            return self.lint(relative) <= self.baseline[relative]
        finally:
            lines[number - 1] = original
            with open(copy, "w") as handle:
                handle.write("\n".join(lines))


def read_rows(path):
    with open(path) as handle:
        return [dict(zip(COLUMNS, text.rstrip("\n").split("\t"))) for text in handle
                if text.strip() and not text.startswith(("#", "id\t"))]


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30,
                        help="rows the table should hold after the draw")
    parser.add_argument("--seed", default="ardabil-mutants-1")
    parser.add_argument("--scratch", default="build/mutants/draw")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--file-list", default="rtl/ard_top.f")
    options = parser.parse_args()
    root = os.path.abspath(options.root)
    table = os.path.join(root, options.table)
    rows = read_rows(table)
    log(f"{len(rows)} rows in {options.table}")

    # List the eligible lines of every unit
    pool = {}
    for unit in UNITS:
        for name in sorted(os.listdir(os.path.join(root, "rtl"))):
            if not (name == f"ard_{unit}.v" or
                    (name.startswith(f"ard_{unit}_") and name.endswith(".v"))):
                continue
            relative = f"rtl/{name}"
            for line in scan_file(os.path.join(root, relative)):
                line.update(unit=unit, file=relative,
                            key=f"{relative}:{line['number']}")
                line["options"] = candidates(line)
                if line["options"]:
                    pool[line["key"]] = line
    control = [key for key, line in pool.items() if line["control"]]
    data = [key for key, line in pool.items() if not line["control"]]
    log(f"{len(pool)} eligible lines, {len(control)} control and {len(data)} datapath")

    scratch = os.path.join(root, options.scratch)
    shutil.rmtree(scratch, ignore_errors=True)
    os.makedirs(scratch)
    checker = Checker(root, scratch, options.verilator, options.file_list)
    used = {(row["file"], row["old"]) for row in rows}
    added = []

    def pick(line):
        """Choose the operator, then the place, by a hash of the seed and line."""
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
                if checker.builds(line["file"], line["number"], new):
                    return operator, new
                log(f"{line['key']}: {operator} fault does not lint clean, next one")
        return None

    def add(line, draw):
        chosen = pick(line)
        if chosen is None:
            log(f"{line['key']}: no fault lints clean, line skipped")
            return False
        number = 1 + max(int(row["id"][1:]) for row in rows + added) if rows or added else 1
        row = {"id": f"m{number:02d}", "unit": line["unit"], "file": line["file"],
               "line": str(line["number"]),
               "class": "control" if line["control"] else "data",
               "operator": chosen[0], "old": line["text"].strip().replace("\t", " "),
               "new": chosen[1].strip().replace("\t", " "),
               "test": UNIT_TESTS[line["unit"]], "draw": draw, "status": "open"}
        added.append(row)
        used.add((row["file"], row["old"]))
        log(f"{row['id']} {row['class']:7} {row['unit']:7} {line['key']} {chosen[0]}")
        return True

    def draw_from(keys, want, draw):
        taken = 0
        for key in shuffle(keys, options.seed, scratch):
            if taken == want:
                break
            line = pool[key]
            if (line["file"], line["text"].strip()) not in used:
                taken += add(line, draw)
        return taken

    # Draw the missing rows, keeping the two classes level
    wanted = max(0, options.count - len(rows))
    have_control = sum(row["class"] == "control" for row in rows)
    want_control = max(0, (len(rows) + wanted) // 2 - have_control)
    for keys, want, name in ((control, want_control, "control"),
                             (data, max(0, wanted - want_control), "datapath")):
        if want:
            log(f"drawing {want} {name} lines")
            if draw_from(keys, want, "main") < want:
                log(f"fewer than {want} {name} lines could be drawn")
                return 1

    # Draw one line alone for a required unit that holds no row
    for unit in REQUIRED_UNITS:
        if not any(row["unit"] == unit for row in rows + added):
            log(f"no row in {unit}, drawing one line of it alone")
            keys = [key for key, line in pool.items() if line["unit"] == unit]
            if not draw_from(keys, 1, f"unit {unit}"):
                log(f"no line of {unit} could be drawn")
                return 1

    # Append the new rows, leaving the existing ones as they are
    with open(table, "a") as handle:
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    log(f"added {len(added)} rows, {len(rows) + len(added)} in {options.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
