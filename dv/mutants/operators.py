#!/usr/bin/env python3
# Statement lines and their one-line faults, for draw.sh.
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# LINE SCANNING

DECLARATION = re.compile(
    r"^(module|endmodule|interface|endinterface|package|endpackage|input|output|inout|"
    r"parameter|localparam|typedef|import|logic|wire|reg|bit|byte|int|integer|genvar|"
    r"function|endfunction|task|endtask|struct|enum|union|initial|final|modport|bind)\b"
)
# A line that starts with two names (type and object, or module and instance)
TYPED = re.compile(
    r"^(?!(assign|unique|unique0|priority|case|casez|casex|if|else|for|foreach|return|end|begin|"
    r"always|always_ff|always_comb|always_latch|default|generate)\b)[A-Za-z_]\w*(::\w+)?\s*(#\s*\(|(\[[^\]]*\]\s*)*\s[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=(])"
)
BLOCK = re.compile(
    r"^(end\b|endcase|endgenerate|generate|begin\b|else\s*(begin\b.*)?$|always|case\b|casez\b|"
    r"unique\b|priority\b|for\b|foreach\b|`)"
)
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
LABEL = re.compile(r"^((?:[\w']+\s*,\s*)*[\w']+)\s*:(?!:)\s*")
STATEMENT = re.compile(
    r"^(assign\s+)?(?P<lhs>\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.[A-Za-z_]\w*(\s*\[[^\]]*\])*)*)"
    r"\s*(<=|=)(?!=)\s*"
)
SYSTEM_TASK = re.compile(r"\$(error|fatal|warning|info|display|write|finish|stop)\b")

# Name parts of state updates, enables, handshakes, counters and pointers, and
# name parts that mark a datapath value even next to one of those
CONTROL_PARTS = set(
    "valid ready vld rdy en enable state count cnt counter credit credits ptr pointer head tail "
    "full empty busy grant pend pending stall hold advance push pop fire accept take issue alloc "
    "free owed flight inflight block blocked park parked drain done wait lru plru age hit match "
    "req ack irq clear arm armed start last first kill flush retry open sel select setup load any "
    "index idx next room found starve starved gap eligible candidate candidates watched slot way "
    "entry".split()
)
DATA_PARTS = set(
    "data word words result sum value operand mantissa exp exponent sig fraction sign syndrome "
    "check code key nan magnitude old new payload beat addr".split()
)

OPENERS = "([{"
CLOSERS = ")]}"


def split_comment(line, in_block):
    """Returns the code part of a line and whether a block comment is still open."""
    code = []
    index = 0
    while index < len(line):
        if in_block:
            end = line.find("*/", index)
            if end < 0:
                return "".join(code), True
            index = end + 2
            in_block = False
            continue
        if line.startswith("//", index):
            break
        if line.startswith("/*", index):
            in_block = True
            index += 2
            continue
        code.append(line[index])
        index += 1
    return "".join(code), in_block


def depth_change(text):
    return sum(text.count(c) for c in OPENERS) - sum(text.count(c) for c in CLOSERS)


def ends_statement(text, depth):
    """Depth after the text and whether a semicolon at depth zero was seen."""
    ended = False
    for char in text:
        if char in OPENERS:
            depth += 1
        elif char in CLOSERS:
            depth -= 1
        elif char == ";" and depth == 0:
            ended = True
    return depth, ended


def matching(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] in OPENERS:
            depth += 1
        elif code[index] in CLOSERS:
            depth -= 1
            if depth == 0:
                return index
    return -1


def scan(path):
    """Yields (line number, raw line, code, region start, region end, lhs, condition)."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    in_block = False
    pending = None  # ("skip" | "condition" | "statement", lhs, depth)
    for number, raw in enumerate(lines, start=1):
        code, in_block = split_comment(raw, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        lead = len(code) - len(code.lstrip())
        if pending is not None:
            kind, lhs, depth = pending
            depth, ended = ends_statement(stripped, depth)
            if kind == "condition":
                ended = depth <= 0
            pending = None if ended or depth < 0 else (kind, lhs, depth)
            if kind == "statement" and not SYSTEM_TASK.search(code):
                yield number, raw, code, lead, len(code.rstrip()), lhs, False
            continue
        if SYSTEM_TASK.search(code):
            continue
        match = CONDITION.match(stripped)
        if match:
            open_index = lead + match.end() - 1
            close_index = matching(code, open_index)
            if close_index < 0:
                pending = ("condition", "", depth_change(stripped))
                continue
            condition = code[open_index + 1:close_index]
            generate = re.search(r"begin\s*:", code[close_index + 1:])
            # Inverting a bare reset branch only shows that the unit can be reset
            if not generate and not re.fullmatch(r"\s*!\s*rst_ni\s*", condition):
                yield number, raw, code, open_index + 1, close_index, "", True
            continue
        if DECLARATION.match(stripped) or TYPED.match(stripped):
            depth, ended = ends_statement(stripped, 0)
            if not ended:
                pending = ("skip", "", depth)
            continue
        if BLOCK.match(stripped):
            continue
        body = stripped
        offset = lead
        label = LABEL.match(body)
        if label and not body.startswith("assign"):
            offset += label.end()
            body = body[label.end():]
            if not body or body.startswith("begin"):
                continue
        returned = re.match(r"^return\s+", body)
        statement = STATEMENT.match(body)
        if returned:
            start, lhs = offset + returned.end(), ""
        elif statement:
            start, lhs = offset + statement.end(), statement.group("lhs")
        else:
            continue
        depth, ended = ends_statement(body, 0)
        if not ended:
            pending = ("statement", lhs, depth)
        yield number, raw, code, start, len(code.rstrip()), lhs, False


def kind_of(lhs, condition):
    if condition:
        return "control"
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs))
    parts = {part for name in names for part in name.lower().split("_")}
    if parts & DATA_PARTS or not parts & CONTROL_PARTS:
        return "datapath"
    return "control"


def logic_lines(path):
    count = 0
    in_block = False
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            code, in_block = split_comment(raw, in_block)
            if code.strip():
                count += 1
    return count


# OPERATORS
# Each takes the code of a line, the region it may change (the right-hand side
# or the condition) and whether the region is the condition of an if. It
# returns the changed code or None.


def protected_mask(code):
    """Marks selects and cast widths, where a change would alter a width."""
    mask = [False] * len(code)
    stack = []
    for index, char in enumerate(code):
        if char in OPENERS:
            stack.append((char, index))
        elif char in CLOSERS and stack:
            opener, open_index = stack.pop()
            following = code[index + 1:].lstrip()
            if opener == "[" or (opener == "(" and following.startswith("'")) or (
                opener == "{" and following.startswith("{")
            ):
                for inner in range(open_index, index + 1):
                    mask[inner] = True
    return mask


def first_free(pattern, code, start, end, mask):
    for match in re.finditer(pattern, code[start:end]):
        position = start + match.start()
        if not mask[position]:
            return position, match.group(0)
    return None


def previous_char(code, position):
    text = code[:position].rstrip()
    return text[-1] if text else ""


def replace(code, position, old, new):
    return code[:position] + new + code[position + len(old):]


def swap_equality(code, start, end, mask, condition):
    found = first_free(r"(?<![=!<>])(==|!=)(?!=)", code, start, end, mask)
    if not found:
        return None
    position, text = found
    return replace(code, position, text, "!=" if text == "==" else "==")


def swap_and_or(code, start, end, mask, condition):
    found = first_free(r"&&|\|\||(?<![&|])&(?![&=])|(?<![&|])\|(?![|=\-])", code, start, end, mask)
    if not found:
        return None
    position, text = found
    return replace(code, position, text, {"&&": "||", "||": "&&", "&": "|", "|": "&"}[text])


def swap_add_sub(code, start, end, mask, condition):
    for match in re.finditer(r"(?<![+\-])[+\-](?![+\-:>=])", code[start:end]):
        position = start + match.start()
        if mask[position] or not re.match(r"[\w)\]}]", previous_char(code, position)):
            continue
        return replace(code, position, match.group(0), "-" if match.group(0) == "+" else "+")
    return None


def swap_less(code, start, end, mask, condition):
    found = first_free(r"(?<![<>=!\-|])(<=|>=|<|>)(?![<>=])", code, start, end, mask)
    if not found:
        return None
    position, text = found
    return replace(code, position, text, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text])


def invert_condition(code, start, end, mask, condition):
    if not condition:
        return None
    return code[:start] + "!(" + code[start:end] + ")" + code[end:]


def constant_one(code, start, end, mask, condition):
    patterns = [
        (r"\b\d+'[sS]?[bBdDhHoO]0*1\b", lambda text: re.sub(r"0*1$", "0", text)),
        (r"(?<![\w)\]])'1\b", lambda text: "'0"),
        (r"(?<![\w'.$])1(?![\w'.])", lambda text: "0"),
    ]
    best = None
    for pattern, change in patterns:
        found = first_free(pattern, code, start, end, mask)
        if found and (best is None or found[0] < best[0]):
            best = (found[0], found[1], change(found[1]))
    if best is None:
        return None
    return replace(code, best[0], best[1], best[2])


def operand_end(code, position, end, operator):
    """End of the operand that follows a binary OR, by operator precedence."""
    depth = 0
    index = position
    stops = ["||", "?", ":", ",", ";"] + (["|", "&&"] if operator == "|" else [])
    while index < end:
        char = code[index]
        if char in OPENERS:
            depth += 1
        elif char in CLOSERS:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and any(code.startswith(stop, index) for stop in stops):
            if not (char == "|" and index > position and code[index - 1] in "(~"):
                break
        index += 1
    while index > position and code[index - 1] == " ":
        index -= 1
    return index


def drop_or_term(code, start, end, mask, condition):
    for match in re.finditer(r"\|\||(?<![|~(])\|(?![|=\-])", code[start:end]):
        position = start + match.start()
        if mask[position] or not re.match(r"[\w)\]}']", previous_char(code, position)):
            continue
        operand_start = position + len(match.group(0))
        while operand_start < end and code[operand_start] == " ":
            operand_start += 1
        stop = operand_end(code, operand_start, end, match.group(0))
        if stop <= operand_start:
            return None
        cut = position
        while cut > start and code[cut - 1] == " ":
            cut -= 1
        return code[:cut] + code[stop:]
    return None


def swap_mux(code, start, end, mask, condition):
    question = first_free(r"\?", code, start, end, mask)
    if not question:
        return None
    true_start = question[0] + 1
    depth = 0
    nested = 0
    colon = -1
    for index in range(true_start, end):
        char = code[index]
        if char in OPENERS:
            depth += 1
        elif char in CLOSERS:
            depth -= 1
            if depth < 0:
                return None
        elif depth == 0 and char == "?":
            nested += 1
        elif depth == 0 and char == ":":
            if nested == 0:
                colon = index
                break
            nested -= 1
    if colon < 0:
        return None
    depth = 0
    false_end = end
    for index in range(colon + 1, end):
        char = code[index]
        if char in OPENERS:
            depth += 1
        elif char in CLOSERS:
            if depth == 0:
                false_end = index
                break
            depth -= 1
        elif depth == 0 and char in ";,":
            false_end = index
            break
    true_arm = code[true_start:colon].strip()
    false_arm = code[colon + 1:false_end].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return None
    return code[:true_start] + " " + false_arm + " : " + true_arm + code[false_end:]


def off_by_one(code, start, end, mask, condition):
    index = code.find("[", start)
    while 0 <= index < end:
        close = matching(code, index)
        if close < 0 or close > end:
            return None
        inner = code[index + 1:close]
        if ":" not in inner and re.search(r"[A-Za-z_]", inner):
            return code[:close] + " + 1" + code[close:]
        index = code.find("[", close)
    return None


OPERATORS = [
    ("swap_equality", swap_equality),
    ("swap_and_or", swap_and_or),
    ("swap_add_sub", swap_add_sub),
    ("swap_less", swap_less),
    ("invert_condition", invert_condition),
    ("constant_one", constant_one),
    ("drop_or_term", drop_or_term),
    ("swap_mux", swap_mux),
    ("off_by_one", off_by_one),
]


def mutations(raw, code, start, end, condition):
    """Faults of one line, in the order fixed by the hash of its text."""
    text = raw.strip()
    order = sorted(OPERATORS, key=lambda entry: hashlib.sha1((text + entry[0]).encode()).digest())
    mask = protected_mask(code)
    comment = raw[len(code):]
    for name, operator in order:
        changed = operator(code, start, end, mask, condition)
        if changed is not None and changed.strip() != code.strip():
            yield name, (changed + comment).strip()


# BUILD CHECK
# The same check as the runner's: the module of the changed file elaborates
# with Verilator's default warnings, its submodules found by file name.


def builds(root, path, number, new_text):
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new_text
    with tempfile.TemporaryDirectory() as scratch:
        copy = os.path.join(scratch, os.path.basename(path))
        with open(copy, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        module = os.path.splitext(os.path.basename(path))[0]
        command = ["verilator", "--lint-only", "--top-module", module, "--Mdir", scratch,
                   "-y", scratch, "-y", os.path.join(root, "rtl"),
                   "-y", os.path.join(root, "rtl/lib"), "-y", os.path.join(root, "dv/models"),
                   "+libext+.sv", os.path.join(root, "rtl/zam_pkg.sv"),
                   os.path.join(root, "rtl/lib/zam_secded_pkg.sv"), copy]
        result = subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                check=False)
        return result.returncode == 0


# COMMANDS


# Kind, file and line of every statement line
def command_list(paths):
    for path in paths:
        for number, raw, code, start, end, lhs, condition in scan(path):
            if "\t" in raw:
                continue
            print(f"{kind_of(lhs, condition)}\t{path}\t{number}")


# Reads shuffled list rows and prints table rows for the first lines that
# take a fault that builds
def command_pick(unit, test, wanted):
    root = os.getcwd()
    scanned = {}
    picked = 0
    for row in sys.stdin:
        if picked == wanted:
            break
        kind, path, number = row.rstrip("\n").split("\t")
        number = int(number)
        if path not in scanned:
            scanned[path] = {entry[0]: entry for entry in scan(path)}
        _, raw, code, start, end, _, condition = scanned[path][number]
        for _, new_text in mutations(raw, code, start, end, condition):
            if builds(root, path, number, new_text):
                print("\t".join([unit, path, str(number), kind, raw.strip(), new_text, test]))
                picked += 1
                break
    if picked < wanted:
        sys.exit(f"{unit}: only {picked} of {wanted} lines take a fault")


def main():
    command = sys.argv[1]
    if command == "count":
        print(sum(logic_lines(path) for path in sys.argv[2:]))
    elif command == "list":
        command_list(sys.argv[2:])
    elif command == "pick":
        command_pick(sys.argv[2], sys.argv[3], int(sys.argv[4]))
    else:
        sys.exit(f"unknown command {command}")


if __name__ == "__main__":
    main()
