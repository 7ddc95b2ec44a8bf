#!/usr/bin/env python3
"""Mutant draw."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status")
NEW_STATUS = "new"

# Modules that every unit shares and that are mutated only as units of their own
WRAPPERS = {"blm_ram_sp", "blm_sync", "blm_clock_gate"}

OPERATORS = (
    "invert-condition",
    "enable-tie",
    "reset-flip",
    "eq-ne",
    "lt-le",
    "add-sub",
    "and-or",
    "xor-or",
    "shift-swap",
    "drop-term",
    "drop-inversion",
    "const-off-by-one",
)

CONTROL_WORDS = {
    "valid", "ready", "pop", "push", "grant", "busy", "state", "next", "en", "enable", "ena",
    "gate", "ptr", "pointer", "idx", "index", "addr", "count", "cnt", "counter", "full",
    "empty", "last", "first", "head", "tail", "start", "done", "req", "ack", "nak", "sel",
    "select", "hit", "match", "aligned", "lock", "locked", "pending", "wait", "stall", "pause",
    "flush", "overflow", "window", "stage", "we", "ce", "phase", "seq", "expected", "held",
    "free", "slot", "credit", "tag", "age", "tick", "timeout", "armed", "fire", "trigger",
    "irq", "snapshot", "wr", "rd", "write", "read", "drop", "keep", "skip", "new", "dup",
    "gap", "fault", "error", "bad", "good", "ok", "lost", "rst", "reset", "clk", "gclk", "dir",
    "open", "status", "verdict", "check", "mine", "result", "active", "mode", "offset", "load",
    "clear", "clr", "set", "hold", "release", "commit", "accept", "reject", "overrun", "pend",
}
DATA_WORDS = {
    "data", "payload", "wdata", "rdata", "syndrome", "parity", "weighted", "crc", "signature",
    "ts", "timestamp", "value", "product", "symbol", "word", "bytes", "byte", "residue",
    "table", "power", "log", "sum", "mask", "field", "header", "record", "prdata",
}

DECLARATION_START = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|real|localparam|parameter|typedef|"
    r"input|output|inout|genvar|module|endmodule|import|export|package|endpackage|function|"
    r"endfunction|task|endtask|struct|enum|union|interface|modport|automatic|static|const|"
    r"unique|priority|case|casez|casex|endcase|default|for|foreach|while|repeat|always_ff|"
    r"always_comb|always_latch|always|initial|final|begin|end|else|generate|endgenerate|"
    r"assert|assume|cover|property|sequence|bind)\b")
SYSTEM_TASK = re.compile(r"\$(error|fatal|warning|info|display|write|finish|stop)\b")

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<sized>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+)
  | (?P<based>'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+)
  | (?P<fill>'[01xXzZ](?![\w']))
  | (?P<number>\d[\d_]*(\.\d+)?)
  | (?P<name>[$`]?[A-Za-z_][\w$]*(::[A-Za-z_][\w$]*)*)
  | (?P<string>"(\\.|[^"\\])*")
  | (?P<op><<<=|>>>=|===|!==|<<<|>>>|<->|->|\+:|-:|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|
            \*\*|\+\+|--|[-+*/%<>&|^~!?:=(){}\[\],.;\#@'])
""", re.VERBOSE)

PRECEDENCE = {
    "||": 1, "&&": 2, "|": 3, "^": 4, "~^": 4, "^~": 4, "&": 5,
    "==": 6, "!=": 6, "===": 6, "!==": 6, "<": 7, "<=": 7, ">": 7, ">=": 7,
    "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "+": 9, "-": 9, "*": 10, "/": 10, "%": 10, "**": 11,
}
OPERAND_END = {")", "]", "}"}
SWAPS = {
    "eq-ne": {"==": "!=", "!=": "==", "===": "!==", "!==": "==="},
    "lt-le": {"<": "<=", "<=": "<", ">": ">=", ">=": ">"},
    "add-sub": {"+": "-", "-": "+"},
    "and-or": {"&&": "||", "||": "&&", "&": "|", "|": "&"},
    "xor-or": {"^": "|"},
    "shift-swap": {"<<": ">>", ">>": "<<", "<<<": ">>>", ">>>": "<<<"},
}
DROP_TERM_OPS = {"||", "&&", "|", "&", "^"}
STEERING = {"==", "!=", "===", "!==", "<", "<=", ">", ">=", "&&", "||"}


class DrawError(Exception):
    pass


@dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int
    binary: bool = False


@dataclass
class Candidate:
    file: str
    line: int
    text: str
    kind: str
    expr_start: int
    expr_end: int
    in_ff: bool
    in_reset: bool
    line_class: str = ""
    sites: dict = field(default_factory=dict)


@dataclass
class Allocation:
    unit: str
    budget: int
    share: int
    control: int
    modules: list


@dataclass
class Table:
    path: Path
    header: list
    rows: list
    removed: list
    seed: str
    total: int
    allocations: list


# Table reading and writing

def parse_row(text, path, number):
    fields = text.rstrip("\n").split("\t")
    if len(fields) != len(COLUMNS):
        raise DrawError(f"{path}:{number}: expected {len(COLUMNS)} columns, found {len(fields)}")
    row = dict(zip(COLUMNS, fields))
    if not row["line"].isdigit():
        raise DrawError(f"{path}:{number}: line '{row['line']}' is not a number")
    row["line"] = int(row["line"])
    return row


def format_row(row):
    return "\t".join(str(row[column]) for column in COLUMNS)


def read_table(path):
    path = Path(path)
    header = []
    rows = []
    removed = []
    seed = ""
    total = 0
    allocations = []
    seen_columns = False
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            text = raw.rstrip("\n")
            if text.startswith("#"):
                fields = text[1:].strip().split("\t")
                if fields[0] == "seed" and len(fields) == 2:
                    seed = fields[1]
                elif fields[0] == "total" and len(fields) == 2:
                    total = int(fields[1])
                elif fields[0] == "share" and len(fields) == 6 and fields[2].isdigit():
                    allocations.append(Allocation(fields[1], int(fields[2]), int(fields[3]),
                                                  int(fields[4]), fields[5].split()))
                elif fields[0] == "removed" and len(fields) == 1 + len(COLUMNS) + 1:
                    row = parse_row("\t".join(fields[1:1 + len(COLUMNS)]), path, number)
                    row["reason"] = fields[-1]
                    removed.append(row)
                    continue
                if not seen_columns:
                    header.append(text)
                continue
            if not text.strip():
                continue
            if not seen_columns:
                if tuple(text.split("\t")) != COLUMNS:
                    raise DrawError(f"{path}:{number}: expected the column line")
                header.append(text)
                seen_columns = True
                continue
            rows.append(parse_row(text, path, number))
    if not seen_columns:
        raise DrawError(f"{path}: no column line")
    if not seed:
        raise DrawError(f"{path}: the header names no seed")
    return Table(path, header, rows, removed, seed, total, allocations)


def write_table(table):
    lines = list(table.header)
    lines += [format_row(row) for row in table.rows]
    lines += ["#\tremoved\t" + format_row(row) + "\t" + row["reason"] for row in table.removed]
    temporary = table.path.with_suffix(".tmp")
    temporary.write_text("\n".join(lines) + "\n", encoding="utf-8")
    os.replace(temporary, table.path)


def append_rows(path, rows):
    with open(path, "a", encoding="utf-8") as handle:
        for row in rows:
            handle.write(format_row(row) + "\n")


def row_number(identifier):
    match = re.fullmatch(r"M(\d+)", identifier)
    return int(match.group(1)) if match else 0


# Allocation

def allocate(budgets, total):
    budget_sum = sum(budget for _, budget, _ in budgets)
    exact = [total * budget / budget_sum for _, budget, _ in budgets]
    shares = [int(value) for value in exact]

    # Give the remaining mutants to the largest remainders, earlier units first on a tie
    order = sorted(range(len(exact)), key=lambda index: (-(exact[index] - shares[index]), index))
    for index in order[:total - sum(shares)]:
        shares[index] += 1

    # Odd shares round their control half up and down in turn
    controls = []
    round_up = True
    for share in shares:
        if share % 2:
            controls.append(share // 2 + (1 if round_up else 0))
            round_up = not round_up
        else:
            controls.append(share // 2)
    return [Allocation(unit, budget, share, control, modules)
            for (unit, budget, modules), share, control in zip(budgets, shares, controls)]


def write_new_table(path, seed, total, allocations):
    lines = [
        "# Basinet-LMON mutant table",
        "#",
        "# Every row below is a deliberate test bug. The mutation run applies one row at a time",
        "# to its own copy of rtl/ under build/mutants/<id>/ and runs the row's test on that copy.",
        "# No row is ever applied to rtl/ or built into the product.",
        "#",
        "# Rows are appended by dv/mutants/draw.py and are never redrawn. A row leaves the table",
        "# only when its mutant does not build or its line is gone, and it is then kept below as a",
        "# removed line. The status column holds new (not yet run), killed, survived, timeout,",
        "# no-build, or waived: followed by the reason the survivor is equivalent.",
        "#",
        "# Each unit's share is in proportion to its cell budget, rounded to sum to the total.",
        "# Odd shares round their control half up and down in turn, in the order below.",
        "#",
        f"#\tseed\t{seed}",
        f"#\ttotal\t{total}",
        "#\tshare\tunit\tbudget\tmutants\tcontrol\tmodules",
    ]
    for allocation in allocations:
        lines.append(f"#\tshare\t{allocation.unit}\t{allocation.budget}\t{allocation.share}\t"
                     f"{allocation.control}\t{' '.join(allocation.modules)}")
    lines += ["#", "\t".join(COLUMNS)]
    Path(path).write_text("\n".join(lines) + "\n", encoding="utf-8")


# Random draws with shuf

def random_source(key, directory):
    directory.mkdir(parents=True, exist_ok=True)
    path = directory / (hashlib.sha256(key.encode()).hexdigest()[:20] + ".bin")
    if not path.exists():
        blocks = [hashlib.sha256(f"{key}:{counter}".encode()).digest() for counter in range(8192)]
        path.write_bytes(b"".join(blocks))
    return path


def shuffle(items, key, directory):
    if not items:
        return []
    source = random_source(key, directory)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise DrawError(f"shuf failed: {result.stderr.strip()}")
    shuffled = result.stdout.splitlines()
    if sorted(shuffled) != sorted(items):
        raise DrawError("shuf returned a different set of lines")
    return shuffled


# Source scanning

def strip_comments(lines):
    stripped = []
    in_block = False
    for raw in lines:
        text = raw.rstrip("\n")
        out = ""
        index = 0
        while index < len(text):
            if in_block:
                close = text.find("*/", index)
                if close < 0:
                    index = len(text)
                else:
                    in_block = False
                    index = close + 2
                continue
            if text.startswith("//", index):
                break
            if text.startswith("/*", index):
                in_block = True
                index += 2
                continue
            if text[index] == '"':
                close = index + 1
                while close < len(text) and text[close] != '"':
                    close += 2 if text[close] == "\\" else 1
                out += text[index:close + 1]
                index = close + 1
                continue
            out += text[index]
            index += 1
        stripped.append(out.rstrip())
    return stripped


def tokenize(text, offset=0):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise DrawError(f"cannot read '{text[position:]}'")
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), offset + match.start(),
                                offset + match.end()))
        position = match.end()

    # Mark operators that sit between two operands
    previous = None
    for token in tokens:
        if token.kind == "op" and token.text in PRECEDENCE and previous is not None:
            token.binary = (previous.kind in ("name", "number", "sized", "based", "fill")
                            or previous.text in OPERAND_END)
        previous = token
    return tokens


def balanced(text):
    depth = 0
    for character in text:
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def module_files(rtl_dir):
    files = {}
    for path in sorted(Path(rtl_dir).glob("*.sv")):
        for name in re.findall(r"^\s*module\s+(\w+)", path.read_text(encoding="utf-8"), re.M):
            files[name] = path
    return files


def unit_files(modules, rtl_dir):
    known = module_files(rtl_dir)
    files = []
    pending = list(modules)
    seen = set()
    while pending:
        module = pending.pop(0)
        if module in seen:
            continue
        seen.add(module)
        if module not in known:
            raise DrawError(f"no file in {rtl_dir} defines module {module}")
        path = known[module]
        if path not in files:
            files.append(path)
        text = "\n".join(strip_comments(path.read_text(encoding="utf-8").splitlines()))
        for name in re.findall(r"^\s*(\w+)\s*(?:#\s*\(|[A-Za-z_]\w*\s*\()", text, re.M):
            if name in known and name not in WRAPPERS and name not in seen:
                pending.append(name)
    return files


def statement(code):
    body_start = 0
    label = re.match(r"\s*(?:default|[\w']+(?:\s*,\s*[\w']+)*)\s*:(?!:)\s*", code)
    if label and not re.match(r"\s*(end|begin)\b", code):
        candidate = code[label.end():]
        if re.match(r"[A-Za-z_{]", candidate):
            body_start = label.end()

    body = code[body_start:]
    stripped = body.strip()
    indent = body_start + len(body) - len(body.lstrip())

    # Conditions of if statements
    condition = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\(", stripped)
    if condition:
        open_index = condition.end() - 1
        depth = 0
        for index in range(open_index, len(stripped)):
            if stripped[index] == "(":
                depth += 1
            elif stripped[index] == ")":
                depth -= 1
                if depth == 0:
                    rest = stripped[index + 1:].strip()
                    if rest and not re.fullmatch(r"begin(\s*:\s*\w+)?", rest):
                        return None
                    return ("if", indent + open_index + 1, indent + index)
        return None

    if not stripped.endswith(";") or not balanced(stripped):
        return None

    # Return statements of functions
    returned = re.match(r"return\b\s*", stripped)
    if returned:
        return ("return", indent + returned.end(), indent + len(stripped) - 1)

    # Continuous and procedural assignments to one lvalue
    continuous = re.match(r"assign\s+", stripped)
    lhs_start = continuous.end() if continuous else 0
    if not continuous and DECLARATION_START.match(stripped):
        return None
    try:
        tokens = tokenize(stripped)
    except DrawError:
        return None
    depth = 0
    for token in tokens:
        if token.text in "([{":
            depth += 1
        elif token.text in ")]}":
            depth -= 1
        elif depth == 0 and token.text in ("=", "<="):
            lhs = stripped[lhs_start:token.start].strip()
            lvalue = r"[A-Za-z_]\w*(\s*(\[[^\]]*\]|\.\w+))*"
            if not (re.fullmatch(lvalue, lhs) or (lhs.startswith("{") and lhs.endswith("}"))):
                return None
            kind = "assign" if continuous else "procedural"
            return (kind, indent + token.end, indent + len(stripped) - 1)
    return None


def scan_file(path, display_path):
    raw_lines = Path(path).read_text(encoding="utf-8").splitlines()
    code_lines = strip_comments(raw_lines)
    candidates = []
    depth = 0
    procedure_depth = None
    procedure_kind = ""
    reset_depth = None
    in_function = False

    for number, code in enumerate(code_lines, start=1):
        stripped = code.strip()
        if not stripped:
            continue

        # Track functions and always blocks
        if re.match(r"(virtual\s+)?function\b", stripped):
            in_function = True
        starts_always = re.match(r"(always_ff|always_comb|always_latch|always)\b", stripped)
        if starts_always and procedure_depth is None:
            procedure_kind = starts_always.group(1)
            procedure_depth = depth + 1

        procedural = in_function or (procedure_depth is not None)
        found = None
        if not SYSTEM_TASK.search(stripped) and not re.match(r"for(each)?\b", stripped):
            found = statement(code)
        if found:
            kind, start, end = found
            is_reset_condition = kind == "if" and re.fullmatch(
                r"\s*[!~]\s*rst\w*_n\s*", code[start:end])
            keep = not is_reset_condition and raw_lines[number - 1].startswith(code)
            if kind == "if" and not procedural:
                keep = False
            if kind in ("procedural", "return") and not procedural:
                keep = False
            in_reset = reset_depth is not None and depth >= reset_depth
            if keep:
                candidates.append(Candidate(display_path, number, raw_lines[number - 1], kind,
                                            start, end, procedure_kind == "always_ff"
                                            and procedure_depth is not None and not in_function,
                                            in_reset))

        # Count begin and end in order, closing reset branches and always blocks
        for word in re.findall(r"\b(begin|end)\b", code):
            if word == "begin":
                depth += 1
            else:
                depth -= 1
                if reset_depth is not None and depth < reset_depth:
                    reset_depth = None
                if procedure_depth is not None and depth < procedure_depth:
                    procedure_depth = None
                    procedure_kind = ""
        if (found and procedure_kind == "always_ff" and found[0] == "if"
                and re.fullmatch(r"\s*[!~]\s*rst\w*_n\s*", code[found[1]:found[2]])):
            reset_depth = depth
        if starts_always and procedure_depth is not None and not re.search(r"\bbegin\b", code):
            procedure_depth = None
            procedure_kind = ""
        if re.match(r"endfunction\b", stripped):
            in_function = False
    return candidates


# Classification

def words_of(text):
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", text):
        words.update(part.lower() for part in name.split("_") if part)
    return words


def outer_tokens(tokens):
    while (len(tokens) >= 2 and tokens[0].text == "(" and tokens[-1].text == ")"
           and len(level_tokens(tokens, 0, len(tokens))) == 1):
        tokens = tokens[1:-1]
    return [tokens[index] for index in level_tokens(tokens, 0, len(tokens))]


def classify(candidate):
    if candidate.kind == "if":
        return "control"
    code = candidate.text

    # Single-bit results of comparisons, logic and reductions steer
    outer = outer_tokens(tokenize(code[candidate.expr_start:candidate.expr_end]))
    if outer and (outer[0].text in ("!", "|", "&", "~|", "~&")
                  or any(token.binary and token.text in STEERING for token in outer)):
        return "control"

    # Otherwise the name of the result decides
    lhs = re.sub(r"\[[^\]]*\]", "", re.sub(r"\bassign\b", "", code[:candidate.expr_start]))
    lhs_words = words_of(lhs)
    if lhs_words & DATA_WORDS:
        return "data"
    if lhs_words & CONTROL_WORDS:
        return "control"
    return "data"


# Operators

def groups(tokens):
    found = [(0, len(tokens))]
    stack = []
    for index, token in enumerate(tokens):
        if token.text in "([{":
            stack.append((token.text, index))
        elif token.text in ")]}" and stack:
            opener, start = stack.pop()
            if opener == "(" and token.text == ")":
                found.append((start + 1, index))
    return found


def level_tokens(tokens, start, end):
    indices = []
    depth = 0
    for index in range(start, end):
        text = tokens[index].text
        if text in "([{":
            if depth == 0:
                indices.append(index)
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0:
            indices.append(index)
    return indices


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def number_plus_one(text):
    sized = re.fullmatch(r"(\d+)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if sized:
        width = int(sized.group(1))
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[sized.group(3).lower()]
        digits = sized.group(4).replace("_", "")
        value = int(digits, base)
        changed = value + 1 if value + 1 < (1 << width) else value - 1
        if changed < 0:
            return None
        formats = {2: "b", 8: "o", 10: "d", 16: "x"}
        body = format(changed, formats[base])
        if base != 10:
            body = body.zfill(len(digits))
        return f"{width}'{sized.group(2)}{sized.group(3)}{body}"
    based = re.fullmatch(r"'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if based:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[based.group(2).lower()]
        value = int(based.group(3).replace("_", ""), base)
        formats = {2: "b", 8: "o", 10: "d", 16: "x"}
        return f"'{based.group(1)}{based.group(2)}{format(value + 1, formats[base])}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def flipped_reset(text):
    if text == "'0":
        return "'1"
    if text == "'1":
        return "'0"
    one_bit = re.fullmatch(r"1'([bB])([01])", text)
    if one_bit:
        return f"1'{one_bit.group(1)}{1 - int(one_bit.group(2))}"
    if re.fullmatch(r"\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_]+", text):
        return f"~({text})"
    return None


def find_sites(candidate):
    code = candidate.text
    start, end = candidate.expr_start, candidate.expr_end
    expression = code[start:end]
    tokens = tokenize(expression, start)
    sites = {}

    def add(operator, new_text):
        if new_text != code:
            sites.setdefault(operator, [])
            if new_text not in sites[operator]:
                sites[operator].append(new_text)

    # Conditions: invert, tie the enable
    level = level_tokens(tokens, 0, len(tokens))
    if candidate.kind == "if":
        add("invert-condition", replace(code, start, end, f"!({expression.strip()})"))
        if candidate.in_ff:
            add("enable-tie", replace(code, start, end, "1'b1"))
    else:
        questions = [index for index in level if tokens[index].text == "?"]
        if questions and questions[0] > 0:
            condition_start = tokens[0].start
            condition_end = tokens[questions[0] - 1].end
            condition = code[condition_start:condition_end]
            add("invert-condition", replace(code, condition_start, condition_end,
                                            f"!({condition})"))

    # Reset values
    if candidate.in_reset and candidate.kind == "procedural" and len(tokens) == 1:
        flipped = flipped_reset(tokens[0].text)
        if flipped:
            add("reset-flip", replace(code, tokens[0].start, tokens[0].end, flipped))

    # Operator swaps
    for operator, table in SWAPS.items():
        for token in tokens:
            if token.binary and token.text in table:
                add(operator, replace(code, token.start, token.end, table[token.text]))

    # Drop one term of an OR, AND or XOR chain
    for group_start, group_end in groups(tokens):
        indices = level_tokens(tokens, group_start, group_end)
        texts = [tokens[index].text for index in indices]
        if "?" in texts or "," in texts:
            continue
        binaries = [index for index in indices if tokens[index].binary]
        if not binaries:
            continue
        lowest = min(PRECEDENCE[tokens[index].text] for index in binaries)
        splitters = [index for index in binaries if PRECEDENCE[tokens[index].text] == lowest]
        if tokens[splitters[0]].text not in DROP_TERM_OPS:
            continue
        # Term k runs from just after splitter k-1 to just before splitter k
        edges = [group_start - 1] + splitters + [group_end]
        for term in range(len(splitters) + 1):
            first = edges[term] + 1
            last = edges[term + 1] - 1
            if first > last:
                continue
            if term == 0:
                cut_start = tokens[first].start
                cut_end = tokens[edges[1] + 1].start
            else:
                cut_start = tokens[edges[term] - 1].end
                cut_end = tokens[last].end
            add("drop-term", code[:cut_start] + code[cut_end:])

    # Drop an inversion
    for token in tokens:
        if token.kind == "op" and token.text in ("!", "~"):
            add("drop-inversion", replace(code, token.start, token.end, ""))

    # Constants off by one, leaving cast widths alone
    for index, token in enumerate(tokens):
        if token.kind not in ("number", "sized", "based"):
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if token.kind == "number" and following == "'":
            continue
        changed = number_plus_one(token.text)
        if changed is not None and not (candidate.in_reset and candidate.kind == "procedural"
                                        and len(tokens) == 1 and "reset-flip" in sites):
            add("const-off-by-one", replace(code, token.start, token.end, changed))

    return {operator: sites[operator] for operator in OPERATORS if operator in sites}


def unit_candidates(files, repo_root):
    candidates = []
    for path in files:
        display = str(Path(path).resolve().relative_to(repo_root))
        for candidate in scan_file(path, display):
            try:
                candidate.sites = find_sites(candidate)
            except DrawError:
                continue
            if candidate.sites:
                candidate.line_class = classify(candidate)
                candidates.append(candidate)
    return candidates


# Drawing

def pick(items, key, directory):
    return shuffle(items, key, directory)[0]


def draw_unit(table, allocation, test, repo_root, random_dir):
    files = unit_files(allocation.modules, repo_root / "rtl")
    owner = {}
    for module in allocation.modules:
        for path in unit_files([module], repo_root / "rtl"):
            owner.setdefault(str(path.resolve().relative_to(repo_root)), module)
    candidates = unit_candidates(files, repo_root)

    # Count what the table already holds for the unit
    taken = {(row["file"], row["old"]) for row in table.rows + table.removed}
    have = {"control": 0, "data": 0}
    for row in table.rows:
        if row["unit"] in allocation.modules:
            have[row["class"]] += 1
    want = {"control": allocation.control - have["control"],
            "data": allocation.share - allocation.control - have["data"]}

    print(f"draw: {allocation.unit} from {len(files)} files: "
          + ", ".join(str(Path(path).relative_to(repo_root)) for path in files))
    for line_class in ("control", "data"):
        count = sum(1 for candidate in candidates if candidate.line_class == line_class)
        print(f"draw: {count} {line_class} lines can take an operator, "
              f"{have[line_class]} in the table, {max(want[line_class], 0)} to draw")

    next_id = max([row_number(row["id"]) for row in table.rows + table.removed] + [0]) + 1
    new_rows = []
    for line_class in ("control", "data"):
        if want[line_class] <= 0:
            continue
        by_key = {f"{candidate.file}:{candidate.line}": candidate
                  for candidate in candidates if candidate.line_class == line_class}
        order = shuffle(sorted(by_key, key=lambda key: (key.split(":")[0],
                                                          int(key.split(":")[1]))),
                        f"{table.seed}/{allocation.unit}/{line_class}", random_dir)
        for key in order:
            if want[line_class] == 0:
                break
            candidate = by_key[key]
            old = candidate.text.strip()
            if (candidate.file, old) in taken:
                continue
            operator = pick(list(candidate.sites), f"{table.seed}/{key}/{old}/operator",
                            random_dir)
            new_line = pick(candidate.sites[operator],
                            f"{table.seed}/{key}/{old}/{operator}/site", random_dir)
            row = {
                "id": f"M{next_id:03d}",
                "unit": owner.get(candidate.file, allocation.modules[0]),
                "file": candidate.file,
                "line": candidate.line,
                "class": line_class,
                "operator": operator,
                "old": old,
                "new": new_line.strip(),
                "test": test,
                "status": NEW_STATUS,
            }
            next_id += 1
            taken.add((candidate.file, old))
            want[line_class] -= 1
            new_rows.append(row)
            print(f"draw: {row['id']} {line_class:<7} {row['file']}:{row['line']} {operator}")
            print(f"        - {row['old']}")
            print(f"        + {row['new']}")
        if want[line_class] > 0:
            raise DrawError(f"{allocation.unit} has too few {line_class} lines: "
                            f"{want[line_class]} more wanted")
    return new_rows


def listed_tests(list_path):
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
    from run_tests import parse_list
    return {test.name: test for test in parse_list(list_path)}


def main():
    parser = argparse.ArgumentParser(
        description="Draw a unit's mutants and append them to the table.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", help="module of the unit to draw (any module of its share)")
    parser.add_argument("--test", help="test of the test list that is to catch the mutants")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/mutants", help="folder for the random sources")
    parser.add_argument("--candidates", action="store_true",
                        help="print the unit's candidate lines and their operators, draw nothing")
    parser.add_argument("--allocate", nargs="+", metavar="UNIT=BUDGET[:MODULE+MODULE]",
                        help="start a new table with these units and cell budgets")
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--seed", help="seed string of a new table")
    args = parser.parse_args()
    repo_root = Path.cwd().resolve()
    random_dir = Path(args.out) / "random"

    try:
        # Start a new table
        if args.allocate:
            if Path(args.table).exists():
                raise DrawError(f"{args.table} exists; a table is allocated once")
            if not args.seed:
                raise DrawError("a new table needs --seed")
            budgets = []
            for entry in args.allocate:
                match = re.fullmatch(r"(\w+)=(\d+)(?::([\w+]+))?", entry)
                if not match:
                    raise DrawError(f"cannot read allocation '{entry}'")
                modules = match.group(3).split("+") if match.group(3) else [match.group(1)]
                budgets.append((match.group(1), int(match.group(2)), modules))
            allocations = allocate(budgets, args.total)
            write_new_table(args.table, args.seed, args.total, allocations)
            for allocation in allocations:
                print(f"allocate: {allocation.unit:<20} budget {allocation.budget:>6}  "
                      f"{allocation.share} mutants, {allocation.control} control")
            print(f"allocate: wrote {args.table}")
            return 0

        table = read_table(args.table)
        if not args.unit:
            raise DrawError("name a unit with --unit")
        matching = [allocation for allocation in table.allocations
                    if args.unit in allocation.modules or args.unit == allocation.unit]
        if not matching:
            raise DrawError(f"the table allocates nothing to {args.unit}")
        allocation = matching[0]

        if args.candidates:
            files = unit_files(allocation.modules, repo_root / "rtl")
            for candidate in unit_candidates(files, repo_root):
                print(f"{candidate.line_class:<7} {candidate.file}:{candidate.line}  "
                      f"{' '.join(candidate.sites)}")
                print(f"        {candidate.text.strip()}")
            return 0

        if not args.test:
            raise DrawError("name the catching test with --test")
        tests = listed_tests(args.list)
        if args.test not in tests:
            raise DrawError(f"{args.test} is not in {args.list}")

        rows = draw_unit(table, allocation, args.test, repo_root, random_dir)
        append_rows(args.table, rows)
        print(f"draw: appended {len(rows)} rows for {allocation.unit} to {args.table}")
        return 0
    except (DrawError, OSError) as error:
        print(f"draw: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
