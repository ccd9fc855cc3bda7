#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutant table."""

import os
import re
import sys

CONTROL_WORDS = re.compile(
    r"valid|state|count|pending|busy|_en\b|enable|sel|ready|mark|swap|flag|"
    r"done|err|irq|req|resp|wait|hold|freeze|quiet|reset|clear|start|stop|"
    r"phase|beat|first|last|ptr|index|addr|rate|cadence|ovf|burst")
SKIP_FIRST = {
    "input", "output", "inout", "reg", "integer", "genvar", "localparam",
    "parameter", "module", "endmodule", "function", "endfunction", "task",
    "endtask", "begin", "end", "else", "endcase", "endgenerate", "generate",
    "default:", "always", "initial",
}
IDENT = r"[A-Za-z_][A-Za-z0-9_]*"
TERM = rf"(?:{IDENT}|`{IDENT})(?:\[[^\]]*\])?|\d+'[sS]?[dhb][0-9a-fA-F_]+|\d+"


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def bracket_depths(text):
    """Depth of [] nesting before each character."""
    depths, depth = [], 0
    for char in text:
        if char == "]":
            depth -= 1
        depths.append(depth)
        if char == "[":
            depth += 1
    return depths


def replication_counts(text):
    """Character spans of replication counts such as {(W - 1) {1'b0}}."""
    return [m.span(1) for m in re.finditer(r"\{\s*([^{},\s][^{},]*?)\s*(?=\{)", text)]


def outside_brackets(text, pattern):
    depths = bracket_depths(text)
    counts = replication_counts(text)
    for match in re.finditer(pattern, text):
        if depths[match.start()] != 0:
            continue
        if any(low <= match.start() < high for low, high in counts):
            continue
        yield match


def first_outside(text, pattern):
    return next(outside_brackets(text, pattern), None)


def rhs_start(code):
    match = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    return match.end() if match else 0


# Operators, in the fixed order the draw rotates through

def swap_add_sub(code):
    match = first_outside(code[rhs_start(code):], r" [+-] ")
    if not match:
        return None
    at = rhs_start(code) + match.start()
    new = " - " if match.group() == " + " else " + "
    return code[:at] + new + code[at + 3:]


def invert_condition(code):
    match = re.search(r"\bif \(", code)
    if match and re.match(r"\s*if \(reset\)", code):
        return None
    if match:
        depth = 0
        for at in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[at], 0)
            if depth == 0:
                inner = code[match.end():at]
                return code[:match.end()] + "!(" + inner + ")" + code[at:]
        return None
    match = first_outside(code, r" (==|!=) ")
    if not match:
        return None
    new = " != " if match.group(1) == "==" else " == "
    return code[:match.start()] + new + code[match.end():]


def off_by_one(code):
    start = rhs_start(code)
    pattern = (rf"(\d+)'([dh])([0-9a-fA-F_]+)|`SEC_[A-Za-z0-9_]+|(?<![\w'.])(\d+)(?![\w'])|"
               rf"(?<![\w`'.])[A-Z][A-Z0-9_]*(?![\w'(\[])")
    for match in outside_brackets(code[start:], pattern):
        at, end = start + match.start(), start + match.end()
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3)
            value = int(digits.replace("_", ""), 16 if base == "h" else 10)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = f"{width}'{base}{value:x}" if base == "h" else f"{width}'d{value}"
        elif match.group(4):
            text = str(int(match.group(4)) + 1)
        else:
            text = f"({match.group()} + 1)"
        return code[:at] + text + code[end:]
    return None


def swap_bit_select(code):
    match = re.search(r"\[(\d+)\]", code)
    if not match:
        return None
    index = int(match.group(1)) ^ 1
    return code[:match.start()] + f"[{index}]" + code[match.end():]


def drop_term(code):
    start = rhs_start(code)
    if not start:
        return None
    match = first_outside(code[start:], rf" (?:[-+^|&]) (?:{TERM})(?=[ ;)])")
    if not match:
        return None
    return code[:start + match.start()] + code[start + match.end():]


def flip_reset_value(code):
    match = re.fullmatch(rf"({IDENT}\s*<=\s*)(.+);", code)
    if not match:
        return None
    value = match.group(2).strip()
    flips = {"1'b0": "1'b1", "1'b1": "1'b0", "0": "1", "1": "0"}
    if value in flips:
        new = flips[value]
    elif re.fullmatch(r"\{[^{}]+\{1'b[01]\}\}", value):
        new = value.replace("1'b0", "1'bx").replace("1'b1", "1'b0").replace("1'bx", "1'b1")
    elif re.fullmatch(r"(\d+)'d0", value):
        new = value[:-1] + "1"
    elif re.fullmatch(r"`SEC_ST_IDLE", value):
        new = "`SEC_ST_INIT"
    else:
        return None
    return match.group(1) + new + ";"


def condition_end(code):
    """End of the condition of a line that starts with if (, else 0."""
    match = re.match(r"\s*if \(", code)
    if not match:
        return 0
    depth = 0
    for at in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[at], 0)
        if depth == 0:
            return at + 1
    return 0


def register_to_next(code, nexts, targets):
    # The condition and the right-hand side are read, the target never is
    end = condition_end(code)
    spans = [(0, end)] if end else []
    spans.append((end + rhs_start(code[end:]), len(code)))
    for start, stop in spans:
        for match in re.finditer(rf"\b({IDENT})_reg\b", code[start:stop]):
            # x_next = f(x_reg) would become a loop through x_next itself
            if match.group(1) in targets:
                continue
            if match.group(1) + "_next" in nexts:
                at = start + match.start()
                return code[:at] + match.group(1) + "_next" + code[start + match.end():]
    return None


def swap_and_or(code):
    match = first_outside(code, r" (&&|\|\||&|\|) ")
    if not match:
        return None
    new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(1)]
    return code[:match.start()] + f" {new} " + code[match.end():]


OPERATORS = [
    ("swap_add_sub", swap_add_sub),
    ("invert_condition", invert_condition),
    ("off_by_one", off_by_one),
    ("swap_bit_select", swap_bit_select),
    ("drop_term", drop_term),
    ("flip_reset_value", flip_reset_value),
    ("register_to_next", register_to_next),
    ("swap_and_or", swap_and_or),
]


def apply_operator(function, code, nexts, targets):
    if function is register_to_next:
        return function(code, nexts, targets)
    return function(code)


def statement_targets(lines, number):
    """Names whose _next the statement around a line assigns."""
    first = number - 1
    while first > 0:
        previous = strip_comment(lines[first - 1]).strip()
        if not previous or previous.endswith((";", "begin", "end", "else", ":")):
            break
        first -= 1
    text = " ".join(strip_comment(line) for line in lines[first:number])
    return set(re.findall(rf"\b({IDENT})_next\s*(?:\[[^\]]*\]\s*)*(?:<=|=)(?!=)", text))


def next_names(lines):
    names = set()
    for line in lines:
        names.update(re.findall(rf"\b{IDENT}_next\b", strip_comment(line)))
    return names


def usable(code):
    if not code.strip():
        return False
    words = code.split()
    first = words[0]
    if first in SKIP_FIRST or first.startswith(("`", ".", "for(")):
        return False
    if first == "wire" and "=" not in code:
        return False
    if first.startswith("end") or first in ("case", "for") or first.endswith(":"):
        return False
    # Generate conditions pick the build, not the behaviour
    if re.search(r"begin\s*:", code):
        return False
    return True


def is_control(code):
    if re.search(r"\bif \(|\bcase\b| \? |==|!=|&&|\|\|", code):
        return True
    lhs = code.split("=", 1)[0]
    return bool(CONTROL_WORDS.search(lhs)) or flip_reset_value(code) is not None


def candidates(paths):
    for path in paths:
        with open(path) as handle:
            lines = handle.read().split("\n")
        nexts = next_names(lines)
        in_block_comment = False
        for number, line in enumerate(lines, 1):
            if in_block_comment:
                in_block_comment = "*/" not in line
                continue
            if "/*" in line:
                in_block_comment = "*/" not in line
                continue
            code = strip_comment(line).strip()
            if not usable(code):
                continue
            targets = statement_targets(lines, number)
            if any(apply_operator(f, code, nexts, targets) for _, f in OPERATORS):
                kind = "control" if is_control(code) else "data"
                print(f"{path}\t{number}\t{kind}")


def mutate(path, number, start):
    with open(path) as handle:
        lines = handle.read().split("\n")
    code = strip_comment(lines[number - 1]).strip()
    nexts = next_names(lines)
    targets = statement_targets(lines, number)
    for offset in range(len(OPERATORS)):
        name, function = OPERATORS[(start + offset) % len(OPERATORS)]
        new = apply_operator(function, code, nexts, targets)
        if new and new != code:
            print(f"{code}\t{new}\t{name}")
            return 0
    print(f"{path}:{number}: no operator applies", file=sys.stderr)
    return 1


def apply(path, number, old, new):
    if not os.path.isfile(path):
        print(f"{path}: file is gone", file=sys.stderr)
        return 1
    with open(path) as handle:
        lines = handle.read().split("\n")
    if number < 1 or number > len(lines):
        number = len(lines)
    line = lines[number - 1]
    if strip_comment(line).strip() != old:
        # Edits above the line move it, so look for it once elsewhere
        matches = [n for n, text in enumerate(lines, 1) if strip_comment(text).strip() == old]
        if len(matches) != 1:
            print(f"{path}:{number}: line is gone", file=sys.stderr)
            return 1
        number = matches[0]
        line = lines[number - 1]
        print(f"{path}: line {number} now holds the mutated text")
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + new + line[len(indent) + len(old):]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


def main(argv):
    if len(argv) >= 2 and argv[0] == "candidates":
        candidates(argv[1:])
        return 0
    if len(argv) == 4 and argv[0] == "mutate":
        return mutate(argv[1], int(argv[2]), int(argv[3]))
    if len(argv) == 5 and argv[0] == "apply":
        return apply(argv[1], int(argv[2]), argv[3], argv[4])
    print("usage: faults.py candidates FILE... | mutate FILE LINE START | "
          "apply FILE LINE OLD NEW", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
