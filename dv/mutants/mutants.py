#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# mutants.py : draw, check and run one-line RTL mutants
# ----------------------------------------------------------------------------
"""Draw one-line RTL faults into a table and run each against its test.

Usage:
  mutants.py draw      --table T --seed S --control N --datapath M [--target F=TEST ...]
  mutants.py add       --table T --seed S --control N --datapath M [--target F=TEST ...]
  mutants.py candidates [--files ...]
  mutants.py check     --table T
  mutants.py relocate  --table T [--write]
  mutants.py run       --table T [--build DIR] [--jobs N] [--only ID ...] [--eqy EQY]

Every mutant is applied to its own copy of the tree, never to the tree itself.
A row whose test is eqy/<name> is proved equivalent by dv/mutants/eqy/<name>.eqy
instead of being run.
"""

import argparse
import concurrent.futures
import hashlib
import math
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
SCRIPT = pathlib.Path(__file__).resolve().relative_to(ROOT)

COLUMNS = ("id", "file", "line", "class", "operator", "test", "waiver", "old", "new")
CLASSES = ("control", "datapath")
NO_TEST = "-"
NO_WAIVER = "-"
MAX_WAIVERS = 2

# Equivalence proofs and their planted differences
PROOF_PREFIX = "eqy/"
PROOF_FOLDER = "dv/mutants/eqy"
CONTROL_TABLE = f"{PROOF_FOLDER}/controls.tsv"
CONTROL_COLUMNS = ("proof", "file", "line", "old", "new")

# ============================================================================
# Tokens
# ============================================================================

TOKEN_PATTERN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>")
  | (?P<sized>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<based>'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<fill>'[01xXzZ](?![\w']))
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<system>\$[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<directive>`[A-Za-z_]\w*)
  | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<->|\|->|\|=>|<<<|>>>|<<=|>>=|->|<<|>>
       |<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|\+:|-:|\+\+|--|\+=|-=|\*=|&=|\|=|\^=
       |\*\*|::|[-+*/%<>=!~&|^?:;,.'#@(){}\[\]])
    """,
    re.VERBOSE,
)

KEYWORDS = {
    "always", "always_comb", "always_ff", "always_latch", "and", "assert", "assign",
    "assume", "automatic", "begin", "bind", "bit", "byte", "case", "casex", "casez",
    "class", "cover", "default", "else", "end", "endcase", "endfunction", "endgenerate",
    "endinterface", "endmodule", "endpackage", "endtask", "enum", "export", "final",
    "for", "foreach", "function", "generate", "genvar", "if", "import", "initial",
    "inout", "input", "inside", "int", "integer", "interface", "localparam", "logic",
    "longint", "modport", "module", "negedge", "or", "output", "package", "packed",
    "parameter", "posedge", "priority", "property", "reg", "return", "shortint",
    "signed", "struct", "task", "typedef", "union", "unique", "unique0", "unsigned",
    "void", "while", "wire",
}

# A line starting with one of these declares or frames logic and holds no fault.
FRAME_KEYWORDS = {
    "always", "always_comb", "always_ff", "always_latch", "assert", "assume", "bind",
    "bit", "byte", "class", "cover", "endfunction", "endgenerate", "endinterface",
    "endmodule", "endpackage", "endtask", "enum", "export", "final", "function",
    "generate", "genvar", "import", "initial", "inout", "input", "int", "integer",
    "interface", "localparam", "logic", "longint", "modport", "module", "output",
    "package", "parameter", "property", "reg", "shortint", "struct", "task",
    "typedef", "union", "wire",
}

# Control words, matched against the underscore-separated parts of every name
CONTROL_WORDS = {
    "ack", "busy", "cnt", "count", "counter", "done", "empty", "en", "enable", "fire",
    "flush", "full", "go", "grant", "idle", "last", "pending", "ready", "ren", "req",
    "re", "rst", "stall", "start", "state", "valid", "we", "wen",
}

PREFIX_WORDS = {"end", "else", "begin", "assign", "unique", "unique0", "priority"}
ASSIGN_OPS = {"=", "<=", "+=", "-=", "*=", "&=", "|=", "^=", "<<=", ">>="}


class Token:
    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end

    def __repr__(self):
        return f"{self.kind}:{self.text}"


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN_PATTERN.match(code, position)
        if not match:
            return None
        kind = match.lastgroup
        if kind == "string":
            return None
        if kind != "space":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(text, in_block):
    """Return (code, in_block) with // and /* */ comments removed."""
    code = []
    position = 0
    while position < len(text):
        if in_block:
            close = text.find("*/", position)
            if close < 0:
                return "".join(code), True
            position = close + 2
            in_block = False
            continue
        line_comment = text.find("//", position)
        block_comment = text.find("/*", position)
        if line_comment < 0 and block_comment < 0:
            code.append(text[position:])
            break
        if block_comment < 0 or (0 <= line_comment < block_comment):
            code.append(text[position:line_comment])
            break
        code.append(text[position:block_comment])
        position = block_comment + 2
        in_block = True
    return "".join(code), in_block


def name_words(name):
    return {word for word in name.lower().split("_") if word}


def is_signal_name(token, constants=frozenset()):
    return (token.kind == "ident" and token.text not in KEYWORDS
            and token.text not in constants
            and any(character.islower() for character in token.text))


# ============================================================================
# Line analysis
# ============================================================================


class Line:
    """One source line split into tokens, with its statement structure."""

    def __init__(self, text, code, context=None):
        self.text = text
        self.code = code
        self.context = context or FileContext("")
        self.tokens = tokenize(code)
        self.match = {}
        self.condition = None
        self.assign_op = None
        self.rhs = None
        self.eligible = self.tokens is not None and self._analyse()

    def _analyse(self):
        tokens = self.tokens
        if not tokens or not self._pair_brackets():
            return False
        first = tokens[0]
        if first.text in FRAME_KEYWORDS or first.kind in ("system", "directive"):
            return False
        if first.text in (".", ")", "#", "@"):
            return False
        if first.text in ("for", "foreach"):
            return False
        if not any(self.is_signal(token) for token in tokens):
            return False
        self._parse_statement()
        if self.condition is not None:
            start, end = self.condition
            names = {token.text for token in tokens[start + 1:end] if self.is_signal(token)}
            if not names or names == {"rst_n"}:
                return False
        return True

    def _pair_brackets(self):
        stack = []
        pairs = {")": "(", "]": "[", "}": "{"}
        for index, token in enumerate(self.tokens):
            if token.text in ("(", "[", "{"):
                stack.append(index)
            elif token.text in pairs:
                if stack and self.tokens[stack[-1]].text == pairs[token.text]:
                    opener = stack.pop()
                    self.match[opener] = index
                    self.match[index] = opener
                elif stack:
                    return False
        return True

    def _skip_label(self, index):
        """Index after a case label starting at index, else index."""
        tokens = self.tokens
        depth = 0
        for position in range(index, len(tokens)):
            text = tokens[position].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif depth == 0 and (text in ASSIGN_OPS or text in ("?", ";", "if", "case")):
                return index
            elif depth == 0 and text == ":":
                return position + 1 if position > index else index
        return index

    def _parse_statement(self):
        tokens = self.tokens
        index = 0
        while index < len(tokens):
            text = tokens[index].text
            if text == "begin" and index + 1 < len(tokens) and tokens[index + 1].text == ":":
                index += 3
            elif text in PREFIX_WORDS:
                index += 1
            elif text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
                close = self.match.get(index + 1)
                if close is None:
                    return
                self.condition = (index + 1, close)
                index = close + 1
            else:
                after = self._skip_label(index)
                if after == index:
                    break
                index = after
        if index < len(tokens) and tokens[index].text == "return":
            self.rhs = (index + 1, self._statement_end(index + 1))
            return
        position = index
        while position < len(tokens):
            token = tokens[position]
            if token.text in ("[", "{"):
                position = self.match.get(position, len(tokens)) + 1
            elif token.kind == "ident" or token.text in (".", "::", ","):
                position += 1
            else:
                break
        if position > index and position < len(tokens) and tokens[position].text in ASSIGN_OPS:
            self.assign_op = position
            self.rhs = (position + 1, self._statement_end(position + 1))

    def _statement_end(self, start):
        depth = 0
        for position in range(start, len(self.tokens)):
            text = self.tokens[position].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif depth == 0 and text == ";":
                return position
        return len(self.tokens)

    # Context helpers

    def is_signal(self, token):
        return is_signal_name(token, self.context.constants)

    def in_fixed_select(self, index):
        """True inside a part select or a select by constants only."""
        depth = 0
        for position in range(index - 1, -1, -1):
            text = self.tokens[position].text
            if text in (")", "]", "}"):
                depth += 1
            elif text in ("(", "[", "{"):
                if depth:
                    depth -= 1
                elif text == "[" and self._is_constant_select(position):
                    return True
        return False

    def in_cast_width(self, index):
        """True inside the parenthesized width of a cast such as (W + 1)'(x)."""
        depth = 0
        for position in range(index - 1, -1, -1):
            text = self.tokens[position].text
            if text in (")", "]", "}"):
                depth += 1
            elif text in ("(", "[", "{"):
                if depth:
                    depth -= 1
                    continue
                close = self.match.get(position)
                if text == "(" and close is not None and close + 1 < len(self.tokens) \
                        and self.tokens[close + 1].text == "'":
                    return True
        return False

    def _is_constant_select(self, opener):
        close = self.match.get(opener, len(self.tokens))
        if not any(self.is_signal(token) for token in self.tokens[opener + 1:close]):
            return True
        nested = 0
        for token in self.tokens[opener + 1:close]:
            if token.text in ("(", "[", "{"):
                nested += 1
            elif token.text in (")", "]", "}"):
                nested -= 1
            elif nested == 0 and token.text in (":", "+:", "-:"):
                return True
        return False

    def is_binary(self, index):
        if index == 0:
            return False
        previous = self.tokens[index - 1]
        return (previous.kind in ("ident", "number", "sized", "based", "fill")
                or previous.text in (")", "]", "}"))

    def classify(self):
        for token in self.tokens:
            if token.kind == "ident" and name_words(token.text) & CONTROL_WORDS:
                return "control"
        return "datapath"

    def replace(self, start, end, text):
        return self.code[:start] + text + self.code[end:]


# ============================================================================
# Fault operators
# ============================================================================
# Each operator returns the mutated code of a line, or None when it does not
# apply. The first token that fits is mutated.


def op_equality(line, variant):
    swap = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}
    for token in line.tokens:
        if token.text in swap:
            return line.replace(token.start, token.end, swap[token.text])
    return None


def op_relational(line, variant):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for index, token in enumerate(line.tokens):
        if token.text in swap and index != line.assign_op:
            return line.replace(token.start, token.end, swap[token.text])
    return None


def op_logical(line, variant):
    swap = {"&&": "||", "||": "&&"}
    for token in line.tokens:
        if token.text in swap:
            return line.replace(token.start, token.end, swap[token.text])
    return None


def op_bitwise(line, variant):
    swap = {"&": "|", "|": "&"}
    for token in line.tokens:
        if token.text in swap:
            return line.replace(token.start, token.end, swap[token.text])
    return None


def op_arithmetic(line, variant):
    swap = {"+": "-", "-": "+"}
    for index, token in enumerate(line.tokens):
        if token.text in swap and line.is_binary(index) and not line.in_fixed_select(index) \
                and not line.in_cast_width(index):
            return line.replace(token.start, token.end, swap[token.text])
    return None


def shifted_literal(text):
    """Literal text moved by one, or None when it can't be moved."""
    fill = {"'0": "'1", "'1": "'0"}
    if text in fill:
        return fill[text]
    match = re.fullmatch(r"(\d[\d_]*)?(\s*)'([sS]?)([bBoOdDhH])(\s*)([0-9a-fA-F_]+)", text)
    if match:
        width_text, gap, sign, base, space, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        width = int(width_text.replace("_", "")) if width_text else 32
        moved = value + 1 if value + 1 < (1 << width) else value - 1
        if moved < 0:
            return None
        digits_new = {2: f"{moved:b}", 8: f"{moved:o}", 10: f"{moved:d}",
                      16: f"{moved:x}"}[radix]
        return f"{width_text or ''}{gap}'{sign}{base}{space}{digits_new}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def op_constant(line, variant):
    for index, token in enumerate(line.tokens):
        if token.kind not in ("number", "sized", "based", "fill"):
            continue
        following = line.tokens[index + 1].text if index + 1 < len(line.tokens) else ""
        if following == "'" or line.in_fixed_select(index) or line.in_cast_width(index):
            continue
        if index and line.tokens[index - 1].text == "#":
            continue
        moved = shifted_literal(token.text)
        if moved is not None:
            return line.replace(token.start, token.end, moved)
    return None


def op_invert(line, variant):
    if line.condition is None:
        return None
    start, end = line.condition
    inner = line.code[line.tokens[start].end:line.tokens[end].start]
    return line.replace(line.tokens[start].start, line.tokens[end].end, f"(!({inner.strip()}))")


def op_ternary(line, variant):
    tokens = line.tokens
    for question, token in enumerate(tokens):
        if token.text != "?":
            continue
        depth = 0
        nested = 0
        colon = None
        for position in range(question + 1, len(tokens)):
            text = tokens[position].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and text == "?":
                nested += 1
            elif depth == 0 and text == ":":
                if nested:
                    nested -= 1
                else:
                    colon = position
                    break
        if colon is None:
            return None
        depth = 0
        last = None
        for position in range(colon + 1, len(tokens)):
            text = tokens[position].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
                if depth < 0:
                    last = position
                    break
            elif depth == 0 and text in (";", ","):
                last = position
                break
        if last is None or last == colon + 1 or colon == question + 1:
            return None
        true_text = line.code[tokens[question + 1].start:tokens[colon - 1].end]
        false_text = line.code[tokens[colon + 1].start:tokens[last - 1].end]
        if "?" in true_text:
            true_text = f"({true_text})"
        if "?" in false_text:
            false_text = f"({false_text})"
        swapped = f"{false_text} : {true_text}"
        return line.replace(tokens[question + 1].start, tokens[last - 1].end, swapped)
    return None


def op_stuck(line, variant):
    if line.rhs is None:
        return None
    start, end = line.rhs
    tokens = line.tokens[start:end]
    if not tokens or not line.is_signal(tokens[0]):
        return None
    if line.assign_op is not None and line.tokens[0].text in line.context.enums:
        return None
    position = 1
    while position < len(tokens):
        text = tokens[position].text
        if text == "[":
            position = line.match.get(start + position, end) - start + 1
        elif text == "." and position + 1 < len(tokens) and tokens[position + 1].kind == "ident":
            position += 2
        else:
            return None
    value = "'1" if variant % 2 else "'0"
    return line.replace(tokens[0].start, tokens[-1].end, value)


def op_drop_not(line, variant):
    for index, token in enumerate(line.tokens):
        if token.text in ("~", "!") and not line.is_binary(index):
            return line.replace(token.start, token.end, "")
    return None


OPERATORS = (
    ("equality", op_equality),
    ("relational", op_relational),
    ("logical", op_logical),
    ("bitwise", op_bitwise),
    ("arithmetic", op_arithmetic),
    ("constant", op_constant),
    ("invert", op_invert),
    ("ternary", op_ternary),
    ("stuck", op_stuck),
    ("drop_not", op_drop_not),
)
OPERATOR_NAMES = tuple(name for name, _ in OPERATORS)


def pick_fault(line, number):
    """Fault of row number: the first operator that applies, starting at number."""
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(number - 1 + step) % len(OPERATORS)]
        code = operator(line, number)
        if code is not None and code.strip() != line.code.strip():
            mutated = line.text.replace(line.code, code, 1) if line.code in line.text else None
            if mutated is not None and mutated.strip() != line.text.strip():
                return name, mutated.strip()
    return None


def applicable(line):
    return [name for name, operator in OPERATORS if operator(line, 0) is not None]


# ============================================================================
# Source files
# ============================================================================


def unit_files(patterns):
    """RTL of the units: rtl/*.sv without packages, interfaces and generated tables."""
    files = []
    for pattern in patterns:
        for path in sorted(ROOT.glob(pattern)):
            name = path.name
            if name.endswith("_pkg.sv") or name.endswith("_if.sv"):
                continue
            head = path.read_text().splitlines()[:10]
            if any("Generated by" in text for text in head):
                continue
            files.append(path.relative_to(ROOT).as_posix())
    return sorted(set(files))


class FileContext:
    """Names of a file that the line rules need: genvars and enum variables."""

    def __init__(self, text, package_text=""):
        self.constants = set(re.findall(r"\bgenvar\s+(\w+)", text))
        types = set(re.findall(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;",
                               package_text + "\n" + text))
        self.enums = set()
        for declared_type, names in re.findall(
                r"^\s*(?:input|output)?\s*(?:\w+::)?(\w+)\s+(\w+(?:\s*,\s*\w+)*)\s*[;,)]",
                text, re.MULTILINE):
            if declared_type in types:
                self.enums.update(name.strip() for name in names.split(","))


def read_lines(file, root=ROOT):
    """Line objects of a file, index 0 = line 1."""
    text_all = (root / file).read_text()
    package_text = "\n".join(path.read_text() for path in sorted((root / "rtl").glob("*_pkg.sv")))
    context = FileContext(text_all, package_text)
    result = []
    in_block = False
    for text in text_all.splitlines():
        code, in_block_after = strip_comments(text, in_block)
        result.append(Line(text, code, context))
        in_block = in_block_after
    return result


# ============================================================================
# Table
# ============================================================================


class Table:
    def __init__(self, path):
        self.path = pathlib.Path(path)
        self.header = []
        self.rows = []

    def load(self):
        errors = []
        for number, text in enumerate(self.path.read_text().splitlines(), 1):
            if text.startswith("#") or not text.strip():
                if not self.rows:
                    self.header.append(text)
                continue
            fields = text.split("\t")
            if tuple(fields) == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                errors.append(f"{self.path}:{number}: {len(fields)} fields, "
                              f"{len(COLUMNS)} expected")
                continue
            row = dict(zip(COLUMNS, fields))
            if not row["line"].isdigit():
                errors.append(f"{self.path}:{number}: line {row['line']!r} is not a number")
                continue
            row["line"] = int(row["line"])
            self.rows.append(row)
        return errors

    def save(self):
        lines = list(self.header)
        lines.append("\t".join(COLUMNS))
        for row in self.rows:
            lines.append("\t".join(str(row[column]) for column in COLUMNS))
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.path.write_text("\n".join(lines) + "\n")

    def next_number(self):
        # Removed rows keep their ids, so the draw lines count as well.
        numbers = [int(row["id"][1:]) for row in self.rows if re.fullmatch(r"m\d+", row["id"])]
        for text in self.header:
            numbers += [int(number) for number in re.findall(r"\bto m(\d+)", text)]
        return max(numbers, default=0) + 1


TABLE_BANNER = [
    "# ----------------------------------------------------------------------------",
    "# {name} : one-line RTL mutants and the tests meant to kill them",
    "# ----------------------------------------------------------------------------",
    "# Every row is a deliberate bug in a test copy of the tree. The runner applies",
    "# it to build/mutants/<id>/ only and never to the design sources.",
    "# Columns are separated by tabs. old and new are the whole line without its",
    "# indentation, and a waiver of - means none. A test of eqy/<id> names the",
    "# proof in dv/mutants/eqy that shows the mutant equivalent.",
]


def is_proof(test):
    return test.startswith(PROOF_PREFIX)


def proof_name(test):
    return test[len(PROOF_PREFIX):]


def load_controls(root=ROOT):
    """Planted differences by proof name, and the format errors of their table."""
    path = root / CONTROL_TABLE
    controls = {}
    errors = []
    if not path.is_file():
        return controls, errors
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if tuple(fields) == CONTROL_COLUMNS:
            continue
        if len(fields) != len(CONTROL_COLUMNS) or not fields[2].isdigit():
            errors.append(f"{CONTROL_TABLE}:{number}: {len(CONTROL_COLUMNS)} fields expected "
                          f"with a line number")
            continue
        control = dict(zip(CONTROL_COLUMNS, fields))
        control["line"] = int(control["line"])
        controls.setdefault(control["proof"], []).append(control)
    return controls, errors


def line_problem(change, root=ROOT):
    """Why a change of file, line and old text no longer applies, or None."""
    path = root / change["file"]
    if not path.is_file():
        return f"{change['file']} is missing"
    lines = path.read_text().splitlines()
    if change["line"] < 1 or change["line"] > len(lines) or \
            lines[change["line"] - 1].strip() != change["old"]:
        return f"{change['file']}:{change['line']} no longer reads {change['old']!r}"
    return None


def check_rows(table, root=ROOT):
    """Format and staleness errors of a loaded table as (id, text) pairs."""
    errors = []
    seen = set()
    waivers = 0
    controls, control_errors = load_controls(root)
    errors += [(None, text) for text in control_errors]
    for row in table.rows:
        where = row["id"]
        if not re.fullmatch(r"m\d+", row["id"]):
            errors.append((where, "id must be m<number>"))
        if row["id"] in seen:
            errors.append((where, "id used twice"))
        seen.add(row["id"])
        if row["class"] not in CLASSES:
            errors.append((where, f"class {row['class']!r}"))
        if row["operator"] not in OPERATOR_NAMES:
            errors.append((where, f"operator {row['operator']!r}"))
        if row["old"] == row["new"]:
            errors.append((where, "new text equals old text"))
        if not row["test"].strip():
            errors.append((where, f"empty test, use {NO_TEST} for none yet"))
        if not row["waiver"].strip():
            errors.append((where, f"empty waiver, use {NO_WAIVER} for none"))
        if row["waiver"] != NO_WAIVER:
            waivers += 1
        if is_proof(row["test"]):
            name = proof_name(row["test"])
            if not (root / PROOF_FOLDER / f"{name}.eqy").is_file():
                errors.append((where, f"{PROOF_FOLDER}/{name}.eqy is missing"))
            if not controls.get(name):
                errors.append((where, f"proof {name} has no row in {CONTROL_TABLE}"))
            for control in controls.get(name, []):
                problem = line_problem(control, root)
                if problem:
                    errors.append((where, f"control: {problem}"))
                elif (control["file"], control["line"]) == (row["file"], row["line"]):
                    errors.append((where, "control is on the mutant's own line"))
        path = root / row["file"]
        if not path.is_file():
            errors.append((where, f"{row['file']} is missing"))
            continue
        lines = path.read_text().splitlines()
        if row["line"] < 1 or row["line"] > len(lines) or \
                lines[row["line"] - 1].strip() != row["old"]:
            errors.append((where, f"{row['file']}:{row['line']} no longer reads "
                                  f"{row['old']!r} (see relocate)"))
    if waivers > MAX_WAIVERS:
        errors.append((None, f"{waivers} waivers, at most {MAX_WAIVERS} allowed"))
    return errors


# ============================================================================
# Draw
# ============================================================================


def random_source(seed, size, folder):
    """Fixed byte stream for shuf, expanded from the seed text."""
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"random_source.{hashlib.sha256(seed.encode()).hexdigest()[:12]}"
    path.write_bytes(hashlib.shake_256(seed.encode()).digest(size))
    return path


def shuffled_lines(files, seed, folder):
    entries = []
    for file in files:
        count = len((ROOT / file).read_text().splitlines())
        entries.extend(f"{file}:{number}" for number in range(1, count + 1))
    source = random_source(seed, 64 * len(entries) + (1 << 20), folder)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(entries) + "\n",
                            capture_output=True, text=True, check=True)
    return [entry.rsplit(":", 1) for entry in result.stdout.split()]


def parse_targets(items):
    targets = {}
    for item in items:
        file, separator, test = item.partition("=")
        if not separator or not file or not test:
            sys.exit(f"mutants: --target {item!r} is not FILE=TEST")
        targets[file] = test
    return targets


def draw_rows(table, files, seed, quotas, targets, folder):
    """Append rows to table from the shuffled order of seed."""
    taken = {(row["file"], row["line"]) for row in table.rows}
    taken_text = {(row["file"], row["old"]) for row in table.rows}
    wanted = dict(quotas)
    number = table.next_number()
    cache = {}
    added = []
    for file, line_text in shuffled_lines(files, seed, folder):
        if not any(wanted.values()):
            break
        line_number = int(line_text)
        if file not in cache:
            cache[file] = read_lines(file)
        line = cache[file][line_number - 1]
        if (file, line_number) in taken or (file, line.text.strip()) in taken_text:
            continue
        if not line.eligible:
            continue
        kind = line.classify()
        if wanted[kind] == 0:
            continue
        fault = pick_fault(line, number)
        if fault is None:
            continue
        operator, new_text = fault
        row = {
            "id": f"m{number:02d}",
            "file": file,
            "line": line_number,
            "class": kind,
            "operator": operator,
            "test": targets.get(file, NO_TEST),
            "waiver": NO_WAIVER,
            "old": line.text.strip(),
            "new": new_text,
        }
        if "\t" in row["old"]:
            continue
        table.rows.append(row)
        added.append(row)
        taken.add((file, line_number))
        taken_text.add((file, row["old"]))
        wanted[kind] -= 1
        number += 1
    return added, wanted


def command_draw(arguments, adding):
    table = Table(arguments.table)
    if adding:
        if not table.path.is_file():
            sys.exit(f"mutants: {table.path} does not exist, use draw")
        errors = table.load()
        if errors:
            sys.exit("\n".join(errors))
    else:
        if table.path.exists():
            sys.exit(f"mutants: {table.path} exists, use add to append rows")
        table.header = [text.format(name=table.path.name) for text in TABLE_BANNER]
    files = arguments.files or unit_files(["rtl/*.sv"])
    targets = parse_targets(arguments.target)
    unknown = sorted(set(targets) - set(files))
    if unknown:
        sys.exit(f"mutants: --target names files outside the draw: {' '.join(unknown)}")
    quotas = {"control": arguments.control, "datapath": arguments.datapath}
    added, missing = draw_rows(table, files, arguments.seed, quotas, targets,
                               pathlib.Path(arguments.work))
    if any(missing.values()):
        sys.exit(f"mutants: the files hold too few eligible lines, "
                 f"{missing['control']} control and {missing['datapath']} datapath short")
    draws = sum(1 for text in table.header if text.startswith("# draw "))
    command = ["python3", SCRIPT.as_posix(), "add" if adding else "draw",
               "--table", arguments.table, "--seed", arguments.seed,
               "--control", str(arguments.control), "--datapath", str(arguments.datapath)]
    for file, test in targets.items():
        command += ["--target", f"{file}={test}"]
    if arguments.files:
        command += ["--files", *arguments.files]
    table.header.append(f"# draw {draws + 1}: rows {added[0]['id']} to {added[-1]['id']}, "
                        f"{len(files)} files")
    table.header.append(f"#   {shlex.join(command)}")
    table.save()
    for row in added:
        print(f"{row['id']}  {row['class']:8}  {row['operator']:10}  {row['file']}:{row['line']}")
    print(f"mutants: {len(added)} rows written to {table.path}")


def command_candidates(arguments):
    files = arguments.files or unit_files(["rtl/*.sv"])
    totals = {kind: 0 for kind in CLASSES}
    for file in files:
        for number, line in enumerate(read_lines(file), 1):
            if not line.eligible:
                continue
            names = applicable(line)
            if not names:
                continue
            kind = line.classify()
            totals[kind] += 1
            print(f"{file}:{number}\t{kind}\t{','.join(names)}\t{line.text.strip()}")
    print(f"# {totals['control']} control and {totals['datapath']} datapath lines "
          f"in {len(files)} files", file=sys.stderr)


def command_check(arguments):
    table = Table(arguments.table)
    errors = table.load() if table.path.is_file() else [f"{table.path} does not exist"]
    if not errors:
        errors = [f"{where}: {text}" if where else text for where, text in check_rows(table)]
    for error in errors:
        print(f"mutants: {error}")
    if errors:
        sys.exit(1)
    print(f"mutants: {len(table.rows)} rows, table is consistent")


def command_relocate(arguments):
    table = Table(arguments.table)
    errors = table.load()
    if errors:
        sys.exit("\n".join(errors))
    moved = 0
    for row in table.rows:
        path = ROOT / row["file"]
        if not path.is_file():
            print(f"{row['id']}: {row['file']} is gone")
            continue
        lines = [text.strip() for text in path.read_text().splitlines()]
        if 1 <= row["line"] <= len(lines) and lines[row["line"] - 1] == row["old"]:
            continue
        hits = [number for number, text in enumerate(lines, 1) if text == row["old"]]
        if len(hits) == 1:
            print(f"{row['id']}: line {row['line']} moved to {hits[0]}")
            row["line"] = hits[0]
            moved += 1
        elif hits:
            print(f"{row['id']}: text found on lines {hits}, fix the line by hand")
        else:
            print(f"{row['id']}: line is gone, the row may be removed")
    if moved and arguments.write:
        table.save()
        print(f"mutants: {moved} rows updated")
    elif moved:
        print("mutants: nothing written, add --write to update the table")


# ============================================================================
# Run
# ============================================================================


def clean_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKEFILES"):
        environment.pop(name, None)
    environment["TMPDIR"] = "/tmp"
    return environment


def run_limited(command, folder, limit, log):
    """Run command in folder, killing its process group after limit seconds."""
    started = time.monotonic()
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=folder, stdout=output, stderr=subprocess.STDOUT,
                                   env=clean_environment(), start_new_session=True)
        try:
            process.wait(timeout=limit)
            expired = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            expired = True
    return expired, time.monotonic() - started, process.returncode


# Causes of a failed build, most telling first. A full disk or a killed
# compiler sets off a cascade of later errors, so a system error anywhere in
# the logs is named ahead of the first compiler error.
CAUSE_PATTERNS = (
    re.compile(r"No space left on device|Disk quota exceeded|Read-only file system"
               r"|Cannot allocate memory|out of memory|Too many open files|\bKilled\b"),
    re.compile(r"^%(Error|Fatal)|\b(fatal )?error:|^\w*Error\b"),
    re.compile(r"^make(\[\d+\])?: \*\*\*"),
)


def failure_cause(logs, status=None):
    """First system, compiler or make error in the logs, else their last line."""
    lines = []
    for log in map(pathlib.Path, logs):
        if log.is_file():
            lines += [line.strip() for line in log.read_text(errors="replace").splitlines()
                      if line.strip()]
    for pattern in CAUSE_PATTERNS:
        found = next((line for line in lines if pattern.search(line)), None)
        if found is not None:
            break
    else:
        found = lines[-1] if lines else "no output"
    # A system error tends to end a long line of paths, so the end is kept.
    if len(found) > 160:
        found = found[:60] + " ... " + found[-95:]
    if status:
        found += f" (make exited with {status})"
    return found


def make_variable(folder, name):
    """Value of a variable after the Makefile in folder has been read."""
    result = subprocess.run(
        ["make", "--no-print-directory", "-s", "--eval",
         f"mutants-print-variable: ; @echo $({name})", "mutants-print-variable"],
        cwd=folder, capture_output=True, text=True, env=clean_environment())
    if result.returncode != 0:
        sys.exit(f"mutants: cannot read {name} from the Makefile\n{result.stderr}")
    return result.stdout.strip()


def tree_files():
    """Files of the tree as the repository sees them, build products excluded."""
    try:
        top = subprocess.run(["git", "rev-parse", "--show-toplevel"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.strip()
        if pathlib.Path(top).resolve() != ROOT:
            raise OSError("not the top of a work tree")
        result = subprocess.run(["git", "ls-files", "-z", "--cached", "--others",
                                 "--exclude-standard"], cwd=ROOT, capture_output=True,
                                check=True)
        names = [name for name in result.stdout.decode().split("\0") if name]
    except (OSError, subprocess.CalledProcessError):
        names = [path.relative_to(ROOT).as_posix() for path in ROOT.rglob("*")
                 if path.is_file() and path.relative_to(ROOT).parts[0] not in ("build", ".git")]
    return [name for name in names
            if (ROOT / name).is_file() and not name.startswith("build/")]


def copy_tree(source, target, names, link=False):
    """Copy the named files of source into target, or hard-link them."""
    if target.exists():
        shutil.rmtree(target)
    for name in names:
        destination = target / name
        destination.parent.mkdir(parents=True, exist_ok=True)
        if link:
            try:
                os.link(source / name, destination)
                continue
            except OSError:
                pass
        shutil.copy2(source / name, destination)


def prune(folder, keep):
    """Delete every file under folder except those in keep, then empty folders."""
    keep = {folder / name for name in keep}
    for path in sorted(folder.rglob("*"), key=lambda path: len(path.parts), reverse=True):
        if path.is_symlink() or path.is_file():
            if path not in keep:
                path.unlink()
        elif path.is_dir() and not any(path.iterdir()):
            path.rmdir()


class Slots:
    """CPU slots shared by builds and runs, granted to the costliest waiter first."""

    def __init__(self, count):
        # No slot is free before open(), so the first waiters are ranked too.
        self.free = 0
        self.count = count
        self.waiting = []
        self.order = 0
        self.lock = threading.Lock()

    def acquire(self, weight, priority):
        weight = min(weight, self.count)
        event = threading.Event()
        with self.lock:
            self.order += 1
            self.waiting.append((-priority, self.order, weight, event))
            self.waiting.sort()
            self._grant()
        event.wait()
        return weight

    def open(self):
        with self.lock:
            self.free = self.count
            self._grant()

    def release(self, weight):
        with self.lock:
            self.free += weight
            self._grant()

    def _grant(self):
        # A waiter that does not fit lets a smaller one behind it go first.
        for entry in list(self.waiting):
            weight, event = entry[2], entry[3]
            if weight <= self.free:
                self.free -= weight
                self.waiting.remove(entry)
                event.set()


class Runner:
    # A Verilator build compiles two files at a time (-j 2 in the flags).
    BUILD_WEIGHT = 2
    RUN_PRIORITY = 1e6
    PROOF_JOBS = 2
    PROOF_LIMIT = 900

    def __init__(self, arguments, table):
        self.table = table
        self.build = pathlib.Path(arguments.build).resolve()
        self.jobs = max(1, arguments.jobs)
        self.slots = Slots(self.jobs)
        self.run_limit = arguments.run_timeout
        self.tree = self.build / "tree"
        self.names = []
        self.flags = ""
        self.build_folder = "build"
        self.baseline = {}
        self.eqy = arguments.eqy
        self.controls = {}

    # Snapshot and baseline

    def snapshot(self):
        # Other work goes on in the tree during a run, so every copy is taken
        # from one snapshot.
        self.names = tree_files()
        copy_tree(ROOT, self.tree, self.names)
        self.controls = load_controls(self.tree)[0]
        self.flags = make_variable(self.tree, "VERILATOR_FLAGS")
        self.build_folder = make_variable(self.tree, "BUILD") or "build"
        return set(make_variable(self.tree, "TESTS").split())

    def make_options(self):
        # Mutants build without coverage and run no script checks, so a
        # make call builds one bench or runs one test and nothing else.
        return ["--no-print-directory", "TEST_COVERAGE=", "SCRIPT_TESTS=",
                f"VERILATOR_FLAGS={self.flags} -Wno-lint -Wno-style"]

    def simulator(self, folder, bench):
        return folder / self.build_folder / bench / "sim"

    def make_build(self, folder, bench, log, limit, priority):
        target = f"{self.build_folder}/{bench}/sim"
        command = ["make", *self.make_options(), target]
        weight = self.slots.acquire(self.BUILD_WEIGHT, priority)
        try:
            expired, seconds, status = run_limited(command, folder, limit, log)
        finally:
            self.slots.release(weight)
        return expired, seconds, status

    def make_test(self, folder, test, run_limit, log, limit, priority):
        command = ["make", *self.make_options(), f"TESTS={test}",
                   f"TEST_TIMEOUT={run_limit}", "test"]
        # Runs go ahead of builds, because they are short and end a row.
        weight = self.slots.acquire(1, self.RUN_PRIORITY + priority)
        try:
            expired, seconds, status = run_limited(command, folder, limit, log)
        finally:
            self.slots.release(weight)
        return expired, seconds, status, pathlib.Path(log).read_text(errors="replace")

    def build_cause(self, folder, bench, log, status):
        return failure_cause([folder / self.build_folder / bench / "build.log", log], status)

    def test_lines(self, folder, test):
        log = folder / self.build_folder / f"{test}.log"
        if not log.is_file():
            return None
        return [line for line in log.read_text(errors="replace").splitlines()
                if not line.startswith("- ")]

    def drop_objects(self, folder, bench):
        # The simulator is all that a run needs, and the dependency files
        # have been read by then.
        shutil.rmtree(folder / self.build_folder / bench / "obj", ignore_errors=True)

    def bench_baseline(self, folder, bench, tests, priority):
        """Build one bench of the unmutated copy, then time each of its tests."""
        log = folder / f"make.{bench}.build.log"
        expired, build_seconds, status = self.make_build(folder, bench, log, 10800, priority)
        built = not expired and self.simulator(folder, bench).is_file()
        if expired:
            cause = "build stopped after 10800 s"
        elif not built:
            cause = self.build_cause(folder, bench, log, status)
        self.drop_objects(folder, bench)
        results = {}
        for test in tests:
            if not built:
                results[test] = (False, build_seconds, 0.0, cause)
                continue
            log = folder / f"make.{test.replace('/', '_')}.log"
            expired_run, run_seconds, status, text = self.make_test(folder, test, 7200, log,
                                                                    10800, priority)
            passed = not expired_run and f"PASS {test}" in text.splitlines()
            note = ""
            if expired_run:
                note = "make stopped after 10800 s"
            elif not passed:
                lines = self.test_lines(folder, test)
                note = failing_line(lines) if lines else failure_cause([log], status)
            results[test] = (passed, build_seconds, run_seconds, note)
        self.simulator(folder, bench).unlink(missing_ok=True)
        return results

    # One mutant

    def apply(self, row, folder, extra=()):
        """Write the row's line, and any further changes, into the copy."""
        changes = [row, *extra]
        for change in changes:
            path = folder / change["file"]
            lines = path.read_text().splitlines(keepends=True)
            index = change["line"] - 1
            original = lines[index]
            if original.strip() != change["old"]:
                return f"line reads {original.strip()!r}"
            indent = original[:len(original) - len(original.lstrip())]
            ending = original[len(original.rstrip("\r\n")):]
            lines[index] = indent + change["new"] + ending

            # The copy's files are links to the snapshot, so the link is broken
            # before the write, or the fault would land in every copy.
            path.unlink()
            path.write_text("".join(lines))

        # The copy must differ from the snapshot in exactly these lines.
        expected = {}
        for change in changes:
            expected.setdefault(change["file"], set()).add(change["line"])
        diffs = []
        for file, numbers in sorted(expected.items()):
            changed = {number for number, (before, after) in enumerate(
                zip((self.tree / file).read_text().splitlines(),
                    (folder / file).read_text().splitlines()), 1) if before != after}
            if changed != numbers:
                return f"copy differs on lines {sorted(changed)}"
            diffs.append(subprocess.run(["diff", "-u", str(self.tree / file), str(folder / file)],
                                        capture_output=True, text=True).stdout)
        (folder / "mutant.diff").write_text("".join(diffs))
        return None

    def compiled(self, folder, row):
        bench = row["test"].split("/")[0]
        for depend in (folder / self.build_folder / bench).rglob("*__ver.d"):
            if row["file"] in depend.read_text().split():
                return True
        return False

    def run_row(self, row):
        # Only the logs that explain the verdict outlive the row. The copy and
        # its bench take up to a few hundred megabytes each.
        folder = self.build / row["id"]
        test = row["test"]
        bench = test.split("/")[0]
        logs = ("mutant.diff", "make-build.log", "make.log",
                f"{self.build_folder}/{bench}/build.log", f"{self.build_folder}/{test}.log")
        copy_tree(self.tree, folder, self.names, link=True)
        try:
            return self.judge_row(row, folder, test, bench)
        finally:
            prune(folder, logs)

    def judge_row(self, row, folder, test, bench):
        problem = self.apply(row, folder)
        if problem:
            return "stale", problem
        passed, build_seconds, run_seconds, _ = self.baseline[test]
        run_limit = self.run_limit or max(60, math.ceil(10 * run_seconds))
        build_limit = max(900, math.ceil(4 * build_seconds))

        # Build once, then run the one test of the row
        build_log = folder / "make-build.log"
        expired, _, status = self.make_build(folder, bench, build_log, build_limit,
                                             build_seconds)
        if expired:
            return "timeout", f"build stopped after {build_limit} s"
        if not self.simulator(folder, bench).is_file():
            return "build error", self.build_cause(folder, bench, build_log, status)
        compiled = self.compiled(folder, row)
        self.drop_objects(folder, bench)

        limit = run_limit + 120
        expired, _, status, text = self.make_test(folder, test, run_limit, folder / "make.log",
                                                  limit, run_seconds)
        if expired:
            return "timeout", f"make stopped after {limit} s"
        verdicts = [line for line in text.splitlines()
                    if line.startswith(f"PASS {test}") or line.startswith(f"FAIL {test}")]
        if not verdicts:
            return "error", "no verdict from make: " + failure_cause([folder / "make.log"],
                                                                      status)
        if verdicts[-1] == f"PASS {test}":
            if not compiled:
                return "not compiled", f"{row['file']} is not a source of the bench"
            return "survived", ""
        if "no binary" in verdicts[-1]:
            return "build error", self.build_cause(folder, bench, build_log, status)
        lines = self.test_lines(folder, test)
        if lines is None:
            return "error", "no test log"
        last = lines[-1] if lines else ""
        status = re.fullmatch(r"exit status (\d+)", last)
        if status and int(status.group(1)) == 124:
            return "timeout", f"test stopped after {run_limit} s"
        if status and int(status.group(1)) > 128:
            return "crashed", last
        return "killed", failing_line(lines)

    # Equivalence proofs

    def run_proof(self, row):
        """Prove the mutant equivalent, then show that every control fails."""
        name = proof_name(row["test"])
        folder = self.build / row["id"]
        verdict = self.prove_copy(row, folder, name, ())
        if verdict[0] != "PASS":
            status, _, note = verdict
            return {"STALE": "stale", "FAIL": "not proved"}.get(status, "undecided"), note
        notes = [f"eqy {verdict[1]:.0f} s, {verdict[2]}"]
        if not self.controls.get(name):
            return "control missed", f"proof {name} has no row in {CONTROL_TABLE}"
        for number, control in enumerate(self.controls[name], 1):
            folder = self.build / f"{row['id']}_control{number}"
            status, seconds, note = self.prove_copy(row, folder, name, [control])
            where = f"control {control['file']}:{control['line']}"
            if status == "STALE":
                return "stale", f"{where}: {note}"
            if status != "FAIL":
                return "control missed", f"{where} gave {status}: {note}"
            notes.append(f"{where} fails in {seconds:.0f} s")
        return "equivalent", ", ".join(notes)

    def prove_copy(self, row, folder, name, extra):
        """Status, seconds and note of the proof on a mutated copy."""
        copy_tree(self.tree, folder, self.names, link=True)
        work = folder / "eqy"
        keep = ["mutant.diff", "eqy.log", "eqy/run/logfile.txt"]
        try:
            problem = self.apply(row, folder, extra)
            if problem:
                return "STALE", 0.0, problem

            # eqy reads gold and gate by these names, see the .eqy files.
            work.mkdir()
            (work / "gold").symlink_to(self.tree)
            (work / "gate").symlink_to(folder)
            command = [self.eqy, "-f", "-j", str(self.PROOF_JOBS), "-d", "run",
                       f"gold/{PROOF_FOLDER}/{name}.eqy"]
            weight = self.slots.acquire(self.PROOF_JOBS, self.RUN_PRIORITY)
            try:
                expired, seconds, code = run_limited(command, work, self.PROOF_LIMIT,
                                                     folder / "eqy.log")
            finally:
                self.slots.release(weight)
            if expired:
                return "TIMEOUT", seconds, f"eqy stopped after {self.PROOF_LIMIT} s"
            status, note = proof_result(work / "run", code, folder / "eqy.log")

            # The trace of a counterexample outlives the copy.
            for path in (work / "run" / "strategies").glob("*/*/status"):
                if path.read_text().split()[:1] == ["FAIL"]:
                    keep += [found.relative_to(folder) for found in path.parent.rglob("*")
                             if found.is_file() and (found.name == "logfile.txt"
                                                     or found.suffix in (".vcd", ".v"))]
            return status, seconds, note
        finally:
            for link in ("gold", "gate"):
                if (work / link).is_symlink():
                    (work / link).unlink()
            prune(folder, keep)


def proof_result(run, code, log):
    """PASS, FAIL or UNKNOWN for an eqy run, with a note on its partitions.

    PASS needs eqy's own PASS and a PASS for every listed partition. FAIL
    needs a counterexample in some partition. Anything else is UNKNOWN.
    """
    listed = []
    if (run / "partition.list").is_file():
        listed = [line.split()[1] for line in (run / "partition.list").read_text().splitlines()
                  if line.strip()]
    statuses = {}
    for path in run.glob("strategies/*/*/status"):
        words = path.read_text().split()
        statuses[path.parent.parent.name] = words[0] if words else "ERROR"
    failed = sorted(name for name, status in statuses.items() if status == "FAIL")
    proved = [name for name in listed if statuses.get(name) == "PASS"]
    if code == 0 and (run / "PASS").is_file() and listed and len(proved) == len(listed):
        return "PASS", f"{len(listed)} partitions proved"
    if failed:
        return "FAIL", f"counterexample in {' '.join(failed)}"
    if not listed:
        return "UNKNOWN", failure_cause([log, run / "logfile.txt"], code or None)
    open_partitions = [name for name in listed if statuses.get(name) != "PASS"]
    return "UNKNOWN", (f"{len(open_partitions)} of {len(listed)} partitions not proved: "
                       f"{' '.join(open_partitions[:3])}")


def failing_line(lines):
    """The line of a test log that tells why the test failed."""
    last = lines[-1] if lines else ""
    reason = next((line for line in lines if re.search(
        r"TEST FAILED|%Error|%Fatal|Assertion failed|watchdog|ERROR", line)), last)
    return reason.strip()[:100]


def start_mutants(runner, pool, future, bench, rows, mutants, results):
    """Record the baseline of one bench and submit the mutants it allows."""
    try:
        runner.baseline.update(future.result())
    except Exception as error:
        failure = f"{type(error).__name__}: {error}"
        print(f"mutants: baseline of {bench} failed: {failure}")
        for row in rows:
            runner.baseline.setdefault(row["test"], (False, 0, 0, failure))
    for test in sorted({row["test"] for row in rows}):
        passed, build_seconds, run_seconds, note = runner.baseline[test]
        state = "passes" if passed else "FAILS"
        print(f"mutants: baseline {test} {state} (build {build_seconds:.0f} s, "
              f"run {run_seconds:.0f} s)" + ("" if passed else f": {note}"), flush=True)
    started = set()
    for row in rows:
        passed, _, _, note = runner.baseline[row["test"]]
        if passed:
            submitted = pool.submit(runner.run_row, row)
            mutants[submitted] = row
            started.add(submitted)
        else:
            results[row["id"]] = ("baseline fails", note)
    return started


def command_run(arguments):
    table = Table(arguments.table)
    if not table.path.is_file():
        sys.exit(f"mutants: {table.path} does not exist")
    errors = table.load()
    if errors:
        sys.exit("\n".join(errors))
    rows = [row for row in table.rows if not arguments.only or row["id"] in arguments.only]
    if arguments.only and len(rows) != len(set(arguments.only)):
        sys.exit("mutants: --only names ids outside the table")

    runner = Runner(arguments, table)
    known_tests = runner.snapshot()
    selected = {row["id"] for row in rows}
    problems = [f"{where}: {text}" if where else text
                for where, text in check_rows(table, runner.tree)
                if where is None or where in selected]
    for row in rows:
        if row["test"] != NO_TEST and not is_proof(row["test"]) \
                and row["test"] not in known_tests:
            problems.append(f"{row['id']}: test {row['test']} is not in the Makefile's TESTS")
    for problem in problems:
        print(f"mutants: {problem}")

    results = {}
    pending = [row for row in rows if row["test"] == NO_TEST]
    for row in pending:
        results[row["id"]] = ("pending", "no test yet")
    proofs = [row for row in rows if is_proof(row["test"])]
    runnable = [row for row in rows if row["test"] != NO_TEST and row["test"] in known_tests]
    for row in rows:
        if row["test"] != NO_TEST and not is_proof(row["test"]) \
                and row["test"] not in known_tests:
            results[row["id"]] = ("error", "unknown test")

    # Each bench is built once unmutated and its tests timed. The mutants of a
    # bench start as soon as its baseline is known, costliest build first.
    benches = {}
    for row in runnable:
        benches.setdefault(row["test"].split("/")[0], []).append(row)
    base = runner.build / "base"
    copy_tree(runner.tree, base, runner.names, link=True)
    print(f"mutants: baseline of {len(benches)} benches in {base}, "
          f"{runner.jobs} slots", flush=True)
    threads = len(benches) + len(runnable) + len(proofs)
    with concurrent.futures.ThreadPoolExecutor(max(1, threads)) as pool:
        baselines = {
            pool.submit(runner.bench_baseline, base, bench,
                        sorted({row["test"] for row in bench_rows}), len(bench_rows)): bench
            for bench, bench_rows in benches.items()}
        while len(runner.slots.waiting) + sum(future.done() for future in baselines) \
                < len(baselines):
            time.sleep(0.1)
        runner.slots.open()
        mutants = {}
        waiting = set(baselines)
        for row in proofs:
            future = pool.submit(runner.run_proof, row)
            mutants[future] = row
            waiting.add(future)
        while waiting:
            done, waiting = concurrent.futures.wait(
                waiting, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future in baselines:
                    waiting |= start_mutants(runner, pool, future, baselines[future],
                                             benches[baselines[future]], mutants, results)
                    continue
                row = mutants[future]
                try:
                    results[row["id"]] = future.result()
                except Exception as error:
                    results[row["id"]] = ("error", f"{type(error).__name__}: {error}")
                result, note = results[row["id"]]
                print(f"mutants: {row['id']} {result}" + (f": {note}" if note else ""),
                      flush=True)

    prune(base, [path.relative_to(base) for path in base.rglob("*.log")])
    report(rows, results, runner.build, problems)


def report(rows, results, build, problems):
    print()
    header = ("id", "class", "operator", "line", "test", "result", "note")
    table = []
    for row in rows:
        result, note = results[row["id"]]
        if result == "survived" and row["waiver"] != NO_WAIVER:
            result, note = "waived", row["waiver"]
        table.append((row["id"], row["class"], row["operator"], f"{row['file']}:{row['line']}",
                      row["test"], result, note))
    widths = [max(len(str(item[column])) for item in [header] + table)
              for column in range(len(header) - 1)]
    for item in [header] + table:
        print("  ".join(str(value).ljust(width) for value, width in zip(item, widths))
              + "  " + item[-1])
    with open(build / "results.tsv", "w") as output:
        for item in [header] + table:
            output.write("\t".join(str(value) for value in item) + "\n")

    counts = {}
    for item in table:
        counts.setdefault(item[5], []).append(item[0])
    killed = len(counts.get("killed", []))
    survived = len(counts.get("survived", [])) + len(counts.get("waived", []))
    print()
    for result in ("equivalent", "waived", "not proved", "undecided", "control missed",
                   "build error", "timeout", "crashed", "not compiled", "stale",
                   "baseline fails", "error", "pending"):
        if result in counts:
            print(f"{result}: {' '.join(counts[result])}")
    equivalent = len(counts.get("equivalent", []))
    print(f"{killed} killed, {equivalent} proved equivalent, {survived} survived")

    # Every row that ran must be killed, proved equivalent or a waived survivor.
    failing = [item[0] for item in table
               if item[5] not in ("killed", "equivalent", "waived", "pending")]
    ran = [item for item in table if item[5] != "pending"]
    if problems or failing or not ran:
        reason = "no mutant ran" if not ran else \
            f"{len(failing)} rows neither killed, proved equivalent nor waived"
        if problems:
            reason += f", {len(problems)} table problems"
        print(f"mutants: FAILED ({reason})")
        sys.exit(1)
    print("mutants: PASSED")


# ============================================================================
# Command line
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)

    for name in ("draw", "add"):
        command = commands.add_parser(name)
        command.add_argument("--table", required=True)
        command.add_argument("--seed", required=True)
        command.add_argument("--control", type=int, required=True)
        command.add_argument("--datapath", type=int, required=True)
        command.add_argument("--target", action="append", default=[],
                             help="FILE=TEST, the test of every row drawn in FILE")
        command.add_argument("--files", nargs="+")
        command.add_argument("--work", default=str(ROOT / "build" / "mutants"))

    command = commands.add_parser("candidates")
    command.add_argument("--files", nargs="+")

    command = commands.add_parser("check")
    command.add_argument("--table", required=True)

    command = commands.add_parser("relocate")
    command.add_argument("--table", required=True)
    command.add_argument("--write", action="store_true")

    command = commands.add_parser("run")
    command.add_argument("--table", required=True)
    command.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    command.add_argument("--jobs", type=int, default=2)
    command.add_argument("--run-timeout", type=float, default=0,
                         help="seconds per test run, default ten times the baseline")
    command.add_argument("--only", nargs="+")
    command.add_argument("--eqy", default="eqy", help="eqy command for the proof rows")

    arguments = parser.parse_args()
    os.chdir(ROOT)
    if arguments.command in ("draw", "add"):
        command_draw(arguments, arguments.command == "add")
    elif arguments.command == "candidates":
        command_candidates(arguments)
    elif arguments.command == "check":
        command_check(arguments)
    elif arguments.command == "relocate":
        command_relocate(arguments)
    else:
        command_run(arguments)


if __name__ == "__main__":
    main()
