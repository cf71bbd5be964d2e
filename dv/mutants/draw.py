#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import textwrap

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
    "hash": "test-ftab-unit",
    "ftab": "test-ftab-unit",
    "state": "test-ftab-unit",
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

HEADER = (
    "Mutation table of deliberate test bugs. Each row is a one-line fault "
    "that the mutation flow applies to a copy of the RTL in the build "
    "folder, never to the shipped files, and runs against the named test.",
    "Rows are drawn by dv/mutants/draw.py with shuf over the eligible lines "
    "of the units' RTL, half in control logic and half in the datapath. A "
    "line is eligible when it holds logic that one of the operators can "
    "change. Comments, blank lines, preprocessor lines, declarations "
    "without an assignment, parameters, loop headers and plain port "
    "connections are not eligible. A line is control when it is, or "
    "continues, an if condition or a case selector, or when it drives a "
    "signal whose name has one of these parts: {words}. Every other line "
    "is datapath.",
    "The random source of shuf is a fixed function of the seed {seed}, and "
    "each line's operator and place are picked by a hash of the seed and "
    "the line. The test column names the make target expected to catch "
    "the fault.",
    "Operators: {operators}.",
    "Status is open (not judged yet), killed, equivalent (proved, with the "
    "method) or waived (with the reason). The draw column says whether the "
    "row came from the main draw or from a second draw restricted to one "
    "unit. Rows are only ever added, and a row is removed only when it "
    "does not build or its line is gone.",
)

PREPROCESSOR = re.compile(
    r"^`(include|define|undef|ifdef|ifndef|elsif|else|endif|timescale|"
    r"default_nettype|resetall)\b")

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"[^"]*")
  | (?P<number>(\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|\d[\d_]*)
  | (?P<macro>`\w+)
  | (?P<ident>[A-Za-z_][\w$]*|\$\w+)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*
        |[-+*/%&|^~!<>?:()\[\]{},;=@\#.])
""", re.VERBOSE)

OPERAND_END = {"ident", "number", "macro"}


def log(message):
    print(f"draw: {message}", flush=True)


def tokenize(text, offset=0):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            tokens.append(("other", text[position], offset + position,
                           offset + position + 1))
            position += 1
            continue
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), offset + match.start(),
                           offset + match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Blank out comments, keeping every column in place."""
    code = []
    in_block = False
    for line in lines:
        out = []
        index = 0
        in_string = False
        while index < len(line):
            pair = line[index:index + 2]
            char = line[index]
            if in_block:
                if pair == "*/":
                    in_block = False
                    out.append("  ")
                    index += 2
                else:
                    out.append(" ")
                    index += 1
            elif in_string:
                out.append(char)
                in_string = char != '"'
                index += 1
            elif pair == "//":
                out.append(" " * (len(line) - index))
                break
            elif pair == "/*":
                in_block = True
                out.append("  ")
                index += 2
            else:
                in_string = char == '"'
                out.append(char)
                index += 1
        code.append("".join(out).rstrip())
    return code


def depth_change(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    return depth


def find_assignment(text):
    """Position and length of the assignment operator at depth 0."""
    depth = 0
    index = 0
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and text.startswith("<=", index):
            return index, 2
        elif depth == 0 and char == "=":
            before = text[index - 1] if index else ""
            after = text[index + 1] if index + 1 < len(text) else ""
            if before not in "=!<>" and after != "=":
                return index, 1
        index += 1
    return None


def close_paren(text, start):
    """Index of the parenthesis that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def base_name(target):
    target = target.strip()
    macro = re.match(r"`(\w+)\s*\(\s*(\w+)", target)
    if macro:
        return macro.group(2), macro.group(1).lower()
    name = re.match(r"\{?\s*(\w+)", target)
    return (name.group(1), "") if name else ("", "")


def is_control_name(target):
    name, field = base_name(target)
    words = set(re.split(r"_+", name.lower())) | set(re.split(r"_+", field))
    words -= {"reg", "next", "q", "d"}
    return bool(words & CONTROL_WORDS)


def declared_widths(code):
    """Map of declared names to True when the name is one bit wide."""
    widths = {}
    text = " ".join(code)
    pattern = re.compile(
        r"\b(?:input|output|inout|wire|reg)\b(?:\s+(?:wire|reg))?"
        r"(?:\s+signed)?\s*(\[[^\]]*\])?\s*([A-Za-z_][\w\s,]*?)(?=[;=)]|,\s*(?:input|output|inout)\b)")
    for match in pattern.finditer(text):
        one_bit = match.group(1) is None
        for name in match.group(2).split(","):
            name = name.strip()
            if re.fullmatch(r"[A-Za-z_]\w*", name):
                widths[name] = one_bit
    return widths


class Line:
    def __init__(self, path, number, text, kind, target, region, control):
        self.path = path
        self.number = number
        self.text = text
        self.kind = kind
        self.target = target
        self.region = region
        self.control = control


def scan_file(path):
    """Eligible lines of one file, each with the span that may change."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    code = strip_comments(lines)
    widths = declared_widths(code)
    eligible = []
    in_header = False
    in_params = False
    in_instance = False
    instance_depth = 0
    pending = None
    case_depth = 0

    for index, text in enumerate(code):
        number = index + 1
        stripped = text.strip()
        if not stripped:
            continue
        start = len(text) - len(text.lstrip())

        # Module header up to the end of its port list
        if in_header:
            if re.search(r"\)\s*;", stripped):
                in_header = False
            continue
        if re.match(r"module\b", stripped):
            in_header = not re.search(r"\)\s*;$", stripped)
            continue
        if re.match(r"(function|task)\b", stripped):
            continue
        if PREPROCESSOR.match(stripped):
            continue

        # Instances: only a connection with an operator in it is logic
        if in_instance:
            instance_depth += depth_change(stripped)
            if in_params:
                if re.match(r"\)\s*\w+\s*\(", stripped):
                    in_params = False
                if instance_depth <= 0 and stripped.endswith(";"):
                    in_instance = in_params = False
                continue
            connection = re.match(r"\.(\w+)\s*\((.*)\)\s*,?$", stripped)
            if connection:
                expression = connection.group(2)
                if any(kind == "op" and value not in "[]{},:" and value != "+:"
                       for kind, value, _, _ in tokenize(expression)):
                    column = text.index("(", text.index("." + connection.group(1)))
                    end = close_paren(text, column)
                    eligible.append(Line(path, number, lines[index], "connection",
                                         connection.group(1),
                                         (column + 1, end), False))
            if instance_depth <= 0 and stripped.endswith(";"):
                in_instance = False
            continue
        instance = re.match(r"([A-Za-z_]\w*)\s*(#\s*\(|[A-Za-z_]\w*\s*\()", stripped)
        if (instance and instance.group(1) not in
                {"if", "case", "casez", "casex", "for", "while", "always",
                 "assign", "begin", "end", "else", "wire", "reg", "input",
                 "output", "generate", "initial"}):
            in_instance = True
            in_params = instance.group(2).startswith("#")
            instance_depth = depth_change(stripped)
            if instance_depth <= 0 and stripped.endswith(";"):
                in_instance = False
            continue

        # Continuation of a statement or condition
        if pending is not None:
            pending["depth"] += depth_change(stripped)
            if pending["kind"] != "skip":
                eligible.append(Line(path, number, lines[index], pending["kind"],
                                     pending["target"], (start, len(text)),
                                     pending["control"]))
            if pending["kind"] == "condition":
                if pending["depth"] <= 0:
                    pending = None
            elif stripped.endswith(";") and pending["depth"] <= 0:
                pending = None
            continue

        # Drop block keywords and case labels ahead of the statement
        rest = stripped
        rest_start = start
        while True:
            keyword = re.match(r"(end|else|begin)\b\s*(:\s*\w+\s*)?", rest)
            label = None
            if case_depth and not keyword:
                label = re.match(r"(default|[`\w'.,\s{}]+?)\s*:(?!:)\s*", rest)
            match = keyword or label
            if not match or match.end() == 0:
                break
            rest_start += match.end()
            rest = rest[match.end():]
        if not rest:
            continue
        if re.match(r"endcase\b", rest):
            case_depth = max(0, case_depth - 1)
            continue
        if re.match(r"(endmodule|endgenerate|generate|endfunction|endtask)\b", rest):
            continue
        if re.match(r"(always|initial)\b", rest):
            continue

        # Declarations, parameters and loop headers carry no logic
        if re.match(r"(input|output|inout|localparam|parameter|genvar|integer)\b", rest):
            if not rest.endswith(";"):
                pending = {"kind": "skip", "depth": depth_change(rest),
                           "target": "", "control": False}
            continue
        if re.match(r"for\s*\(", rest):
            continue

        # Branch conditions and case selectors
        condition = re.match(r"(if|case|casez|casex)\s*\(", rest)
        if condition:
            column = rest_start + condition.end() - 1
            end = close_paren(text, column)
            if condition.group(1) != "if":
                case_depth += 1
            if end is None:
                pending = {"kind": "condition", "depth": depth_change(text[column:]),
                           "target": "", "control": True}
                end = len(text)
            eligible.append(Line(path, number, lines[index], "condition", "",
                                 (column + 1, end), True))
            continue

        # Assignments, continuous and procedural
        declaration = re.match(r"(wire|reg)\b", rest)
        body = rest
        body_start = rest_start
        if re.match(r"assign\b", rest):
            skip = re.match(r"assign\s+", rest).end()
            body = rest[skip:]
            body_start += skip
        elif declaration:
            if "=" not in rest or find_assignment(rest) is None:
                if not rest.endswith(";"):
                    pending = {"kind": "skip", "depth": depth_change(rest),
                               "target": "", "control": False}
                continue
            names = re.match(r"(wire|reg)\s*(signed\s*)?(\[[^\]]*\]\s*)?", rest)
            body = rest[names.end():]
            body_start += names.end()
        assignment = find_assignment(body)
        if assignment is None:
            if not rest.endswith(";") and depth_change(rest) > 0:
                pending = {"kind": "skip", "depth": depth_change(rest),
                           "target": "", "control": False}
            continue
        target = body[:assignment[0]].strip()
        region_start = body_start + assignment[0] + assignment[1]
        control = is_control_name(target)
        line = Line(path, number, lines[index], "assignment", target,
                    (region_start, len(text)), control)
        name, field = base_name(target)
        line.one_bit = (not field and widths.get(name, False)) or bool(
            re.match(r"\w+\s*\[\s*\d+\s*\]$", target))
        line.single = text.rstrip().endswith(";")
        eligible.append(line)
        if not line.single:
            pending = {"kind": "assignment", "depth": depth_change(rest),
                       "target": target, "control": control}
    return eligible


PRECEDENCE = {"||": 1, "&&": 2, "|": 3, "^": 4, "~^": 4, "^~": 4, "&": 5,
              "==": 6, "!=": 6, "===": 6, "!==": 6, "<": 7, "<=": 7, ">": 7,
              ">=": 7, "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "+": 9, "-": 9,
              "*": 10, "/": 10, "%": 10}


def right_operand_end(tokens, position):
    """Index after the right operand of the binary operator at position.

    The operand ends at the first operator of the same or a lower
    precedence, or at the end of the enclosing group. None when it runs
    past the end of the line.
    """
    operator = tokens[position][1]
    depth = 0
    for index in range(position + 1, len(tokens)):
        value = tokens[index][1]
        previous = tokens[index - 1]
        if value in ("(", "[", "{"):
            depth += 1
        elif value in (")", "]", "}"):
            if depth == 0:
                return index if index > position + 1 else None
            depth -= 1
        elif depth == 0 and value in ("?", ":", ",", ";"):
            return index if index > position + 1 else None
        elif (depth == 0 and value in PRECEDENCE
              and (previous[0] in OPERAND_END or previous[1] in (")", "]", "}"))
              and PRECEDENCE[value] <= PRECEDENCE[operator]):
            return index if index > position + 1 else None
    return None


def bump_number(value):
    sized = re.match(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", value)
    if sized:
        width = int(sized.group(1).replace("_", "")) if sized.group(1) else 32
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[sized.group(3).lower()]
        number = (int(sized.group(4).replace("_", ""), base) + 1) % (1 << width)
        digits = {2: "b", 8: "o", 10: "d", 16: "h"}
        text = {2: format(number, "b"), 8: format(number, "o"),
                10: str(number), 16: format(number, "x")}[base]
        prefix = sized.group(1) or ""
        return f"{prefix}'{sized.group(2)}{digits[base]}{text}"
    if re.fullmatch(r"\d[\d_]*", value):
        return str(int(value.replace("_", "")) + 1)
    return None


def candidates(line):
    """Every mutation of the line, as (operator, new line) pairs."""
    text = line.text
    start, end = line.region
    tokens = tokenize(text[start:end], start)
    found = []

    def replace(begin, finish, new):
        return text[:begin] + new + text[finish:]

    # Leave replication counts alone, since they set widths
    replication = set()
    for position, token in enumerate(tokens):
        if token[1] != "{" or position == 0:
            continue
        previous = tokens[position - 1]
        if previous[0] in ("number", "ident", "macro"):
            replication.add(position - 1)
        elif previous[1] == ")":
            depth = 0
            for index in range(position - 1, -1, -1):
                if tokens[index][1] == ")":
                    depth += 1
                elif tokens[index][1] == "(":
                    depth -= 1
                    if depth == 0:
                        replication.update(range(index, position))
                        break

    bracket = 0
    for position, (kind, value, begin, finish) in enumerate(tokens):
        previous = tokens[position - 1] if position else None
        following = tokens[position + 1] if position + 1 < len(tokens) else None
        binary = previous is not None and (
            previous[0] in OPERAND_END or previous[1] in (")", "]", "}"))
        if value == "[":
            bracket += 1
            inner = tokens[position + 1:position + 3]
            if (len(inner) == 2 and inner[0][0] == "number" and inner[1][1] == "]"
                    and re.fullmatch(r"\d+", inner[0][1])):
                index = int(inner[0][1])
                new = str(index - 1 if index > 0 else index + 1)
                found.append(("index", replace(inner[0][2], inner[0][3], new)))
            continue
        if value == "]":
            bracket -= 1
            continue
        if bracket:
            continue
        if position in replication:
            continue
        if value in ("==", "!="):
            found.append(("equality", replace(begin, finish,
                                              "!=" if value == "==" else "==")))
        elif value in ("<", "<=", ">", ">=") and binary:
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[value]
            found.append(("relational", replace(begin, finish, swap)))
        elif value in ("&&", "||"):
            found.append(("logical", replace(begin, finish,
                                             "||" if value == "&&" else "&&")))
        elif value in ("&", "|", "^") and binary:
            swap = {"&": "|", "|": "&", "^": "|"}[value]
            found.append(("bitwise", replace(begin, finish, swap)))
        elif value in ("+", "-") and binary:
            found.append(("arithmetic", replace(begin, finish,
                                                "-" if value == "+" else "+")))
        elif value in ("!", "~") and not binary:
            found.append(("negation", replace(begin, finish, "")))
        elif kind == "number":
            new = bump_number(value)
            if new is not None and new != value:
                found.append(("constant", replace(begin, finish, new)))

        # Drop the right operand of a binary logic operator
        if value in ("&&", "||", "&", "|") and binary:
            after = right_operand_end(tokens, position)
            if after is not None:
                stop = tokens[after - 1][3]
                found.append(("drop-term", replace(previous[3], stop, "")))

    # Swap the arms of a ternary that lies wholly on the line
    for position, token in enumerate(tokens):
        if token[1] != "?":
            continue
        depth = 0
        colon = None
        finish = None
        for index in range(position + 1, len(tokens)):
            value = tokens[index][1]
            if value in "([{" and value != "":
                depth += 1
            elif value in ")]}":
                if depth == 0:
                    finish = index
                    break
                depth -= 1
            elif value == "?" and depth == 0:
                colon = None
                break
            elif value == ":" and depth == 0 and colon is None:
                colon = index
            elif value in (";", ",") and depth == 0:
                finish = index
                break
        if colon is None or finish is None or colon + 1 >= finish:
            continue
        first = text[tokens[position + 1][2]:tokens[colon - 1][3]]
        second = text[tokens[colon + 1][2]:tokens[finish - 1][3]]
        new = (text[:tokens[position + 1][2]] + second + " : " + first
               + text[tokens[finish - 1][3]:])
        found.append(("ternary", new))

    # Invert a branch condition written on one line
    if line.kind == "condition" and end < len(text) and text[end] == ")":
        condition = text[start:end]
        found.append(("negation", replace(start, end, "!(" + condition + ")")))

    # Hold a one-bit signal at a constant
    if line.kind == "assignment" and getattr(line, "one_bit", False) and line.single:
        rhs = text[start:end].rstrip()
        body = rhs[:-1].strip()
        for constant in ("1'b0", "1'b1"):
            if body != constant:
                found.append(("stuck", replace(start, end, " " + constant + ";")))
    return [(operator, new) for operator, new in found if new != text]


def stable_hash(*parts):
    digest = hashlib.sha256("\x1f".join(str(part) for part in parts).encode())
    return int(digest.hexdigest(), 16)


def random_source(seed, path):
    """Bytes for shuf, a fixed function of the seed."""
    with open(path, "wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuffle(keys, source):
    text = "".join(key + "\n" for key in keys)
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


class Checker:
    """Parses a mutated file and lints the design in a scratch copy.

    A fault passes when the file still parses and the lint of its module
    reports nothing that the unchanged module did not report.
    """

    def __init__(self, root, scratch, verilator, file_list):
        self.root = root
        self.scratch = scratch
        self.verilator = verilator
        self.file_list = file_list
        shutil.copytree(os.path.join(root, "rtl"), os.path.join(scratch, "rtl"))
        self.baseline = {}

    def lint(self, relative):
        module = os.path.splitext(os.path.basename(relative))[0]
        command = [self.verilator, "--lint-only", "-Wno-fatal", "-Irtl",
                   "--top-module", module, "rtl/lint_waivers.vlt", "-f",
                   self.file_list]
        result = subprocess.run(command, cwd=self.scratch, capture_output=True,
                                text=True)
        messages = {text for text in result.stderr.splitlines()
                    if re.match(r"%(Warning|Error)", text)
                    and "Exiting due to" not in text}
        if result.returncode != 0 and not messages:
            messages.add(f"exit status {result.returncode}")
        return messages

    def check(self, relative, number, new_text):
        source = os.path.join(self.root, relative)
        copy = os.path.join(self.scratch, relative)
        with open(source) as handle:
            lines = handle.read().split("\n")
        if relative not in self.baseline:
            self.baseline[relative] = self.lint(relative)
            if self.baseline[relative]:
                log(f"{relative} lints with {len(self.baseline[relative])} "
                    "messages as it stands, so a fault may add none")
        lines[number - 1] = new_text
        try:
            with open(copy, "w") as handle:
                handle.write("\n".join(lines))
            parsed = subprocess.run(["verible-verilog-syntax", copy],
                                    capture_output=True).returncode == 0
            clean = parsed and self.lint(relative) <= self.baseline[relative]
        finally:
            shutil.copy(source, copy)
        return clean


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows, seed):
    words = ", ".join(sorted(CONTROL_WORDS))
    with open(path, "w") as handle:
        for paragraph_index, paragraph in enumerate(HEADER):
            if paragraph_index:
                handle.write("#\n")
            text = paragraph.format(words=words, operators=", ".join(OPERATORS),
                                    seed=seed)
            for wrapped in textwrap.wrap(text, 76):
                handle.write(f"# {wrapped}\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def unit_files(root, unit):
    rtl = os.path.join(root, "rtl")
    names = sorted(name for name in os.listdir(rtl) if name.endswith(".v") and (
        name == f"ard_{unit}.v" or name.startswith(f"ard_{unit}_")))
    return [f"rtl/{name}" for name in names]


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
    parser.add_argument("--list", action="store_true",
                        help="print the eligible lines and stop")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    table = os.path.join(root, options.table)
    rows = read_table(table)
    log(f"{len(rows)} rows in {options.table}")

    # Collect eligible lines per unit
    pool = {}
    for unit in UNITS:
        for relative in unit_files(root, unit):
            for line in scan_file(os.path.join(root, relative)):
                line.unit = unit
                line.relative = relative
                line.key = f"{relative}:{line.number}"
                line.options = candidates(line)
                if line.options:
                    pool[line.key] = line
    control = [key for key, line in pool.items() if line.control]
    data = [key for key, line in pool.items() if not line.control]
    log(f"{len(pool)} eligible lines, {len(control)} control and {len(data)} datapath")
    if options.list:
        for key, line in pool.items():
            kind = "control" if line.control else "data"
            print(f"{key}\t{kind}\t{line.kind}\t{line.text.strip()}")
        return 0

    scratch = os.path.join(root, options.scratch)
    shutil.rmtree(scratch, ignore_errors=True)
    os.makedirs(scratch)
    source = os.path.join(scratch, "random_source")
    random_source(options.seed, source)
    checker = Checker(root, os.path.join(scratch, "tree"), options.verilator,
                      options.file_list)

    used = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    def pick(line):
        """The line's fault: an operator, then one of its places."""
        by_operator = {}
        for operator, new in line.options:
            by_operator.setdefault(operator, []).append(new)
        order = [operator for operator in OPERATORS if operator in by_operator]
        first = stable_hash(options.seed, line.key, line.text.strip()) % len(order)
        for step in range(len(order)):
            operator = order[(first + step) % len(order)]
            places = by_operator[operator]
            second = stable_hash(options.seed, line.key, operator) % len(places)
            for turn in range(len(places)):
                new = places[(second + turn) % len(places)]
                if checker.check(line.relative, line.number, new):
                    return operator, new
                log(f"{line.key}: {operator} fault does not build, next one")
        return None

    def add(line, draw):
        nonlocal next_id
        chosen = pick(line)
        if chosen is None:
            log(f"{line.key}: no fault builds, line skipped")
            return False
        operator, new = chosen
        row = {
            "id": f"m{next_id:02d}",
            "unit": line.unit,
            "file": line.relative,
            "line": str(line.number),
            "class": "control" if line.control else "data",
            "operator": operator,
            "old": line.text.strip().replace("\t", " "),
            "new": new.strip().replace("\t", " "),
            "test": UNIT_TESTS[line.unit],
            "draw": draw,
            "status": "open",
        }
        rows.append(row)
        used.add((row["file"], row["old"]))
        next_id += 1
        log(f"{row['id']} {row['class']:7} {row['unit']:7} {line.key} {operator}")
        return True

    # Draw the missing rows, keeping the two classes level
    wanted = max(0, options.count - len(rows))
    have_control = sum(row["class"] == "control" for row in rows)
    have_data = len(rows) - have_control
    total = len(rows) + wanted
    want_control = max(0, total // 2 - have_control)
    want_data = max(0, wanted - want_control)
    for keys, want, name in ((control, want_control, "control"),
                             (data, want_data, "datapath")):
        if not want:
            continue
        log(f"drawing {want} {name} lines")
        taken = 0
        for key in shuffle(keys, source):
            line = pool[key]
            if (line.relative, line.text.strip()) in used:
                continue
            if add(line, "main"):
                taken += 1
            if taken == want:
                break
        if taken < want:
            log(f"only {taken} of {want} {name} lines could be drawn")
            return 1

    # Second draw for a required unit that the main draw missed
    for unit in REQUIRED_UNITS:
        if any(row["unit"] == unit for row in rows):
            continue
        log(f"no row in {unit}, drawing one line of it alone")
        keys = [key for key, line in pool.items() if line.unit == unit]
        for key in shuffle(keys, source):
            line = pool[key]
            if (line.relative, line.text.strip()) not in used and add(line, f"unit {unit}"):
                break
        else:
            log(f"no line of {unit} could be drawn")
            return 1

    write_table(table, rows, options.seed)
    log(f"wrote {len(rows)} rows to {options.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
