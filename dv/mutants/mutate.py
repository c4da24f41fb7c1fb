#!/usr/bin/env python3
"""Apply one fault operator to one RTL line and classify the line."""
import argparse
import re
import sys
from pathlib import Path

# Names whose value steers a handshake, a state machine or a counter
CONTROL_WORDS = {"valid", "ready", "state", "enable", "count", "ptr",
                 "pointer", "credit", "credits"}
CONTROL_LAST_WORDS = {"en", "cnt", "fire", "grant", "full", "empty", "pop",
                      "push", "launch", "hazard", "hit", "stall", "busy",
                      "used", "sent", "done", "accept", "advance",
                      "nonempty", "pending", "outstanding", "ahead",
                      "reserved"}
REGISTER_SUFFIXES = {"q", "d", "n", "next", "reg"}

SKIPPED_LINE = re.compile(
    r"^\s*(`|module\b|endmodule\b|import\b|package\b|endpackage\b|"
    r"for\s*\(|/\*|\*)")

# Generate conditions are elaboration checks, not logic
GENERATE_CONDITION = re.compile(r"\bif\s*\(.*\bbegin\s*:\s*\w+")
CONDITION = re.compile(r"\b(if|case|casez|casex)\s*\(")


# CODE AND COMMENT

def split_comment(text):
    """Return the code part and the trailing comment of a line."""
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position], text[position:]


def masked(code):
    """Blank out inline block comments and strings so no operator is found
    inside them, keeping every offset."""
    def blank(match):
        return " " * len(match.group(0))
    code = re.sub(r"/\*.*?\*/", blank, code)
    return re.sub(r'"[^"]*"', blank, code)


def nonblocking_position(code):
    """Offset of a non-blocking assignment that opens the line, so that it
    is never read as a comparison."""
    match = re.match(r"^(\s*(?:[\w']+(?:\s*,\s*[\w']+)*\s*:\s*)?"
                     r"[A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.\w+)*\s*)<=(?!=)", code)
    return match.end(1) if match else None


# OPERATORS

def swap(code, pattern, table):
    match = re.search(pattern, code)
    if not match:
        return None
    old = match.group(1)
    start, end = match.span(1)
    return code[:start] + table[old] + code[end:]


def mutate_eq(code):
    return swap(code, r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})


def mutate_logical(code):
    return swap(code, r"(&&|\|\|)", {"&&": "||", "||": "&&"})


def mutate_less(code):
    skip = nonblocking_position(code)
    for match in re.finditer(r"(?<![<=!>])(<=|<)(?![<=\->])", code):
        if match.start() == skip:
            continue
        old = match.group(1)
        new = "<=" if old == "<" else "<"
        return code[:match.start()] + new + code[match.end():]
    return None


def mutate_greater(code):
    for match in re.finditer(r"(?<![>=\-<])(>=|>)(?![>=])", code):
        old = match.group(1)
        new = ">=" if old == ">" else ">"
        return code[:match.start()] + new + code[match.end():]
    return None


def mutate_increment(code):
    pattern = (r"(\+)(\s*(?:\d*'[sS]?[bBdDhH]0*1|1|\w+'\(\s*1\s*\)))"
               r"(?![\w'.])")
    match = re.search(pattern, code)
    if not match:
        return None
    return code[:match.start(1)] + "-" + code[match.end(1):]


def mutate_invert(code):
    match = re.search(r"(~|!(?!=))\s*", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def mutate_constant(code):
    return swap(code, r"\b(1'[bB][01])\b",
                {"1'b1": "1'b0", "1'b0": "1'b1", "1'B1": "1'B0",
                 "1'B0": "1'B1"})


def mutate_bitwise(code):
    return swap(code, r"(?<![&|~])(&|\|)(?![&|=\-])",
                {"&": "|", "|": "&"})


def mutate_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_at = match.end() - 1
    level = 0
    for index in range(open_at, len(code)):
        if code[index] == "(":
            level += 1
        elif code[index] == ")":
            level -= 1
            if level == 0:
                condition = code[open_at + 1:index]
                return (code[:open_at + 1] + "!(" + condition + ")"
                        + code[index:])
    return None


MUTATORS = {
    "eq": mutate_eq,
    "logical": mutate_logical,
    "less": mutate_less,
    "greater": mutate_greater,
    "increment": mutate_increment,
    "invert": mutate_invert,
    "constant": mutate_constant,
    "bitwise": mutate_bitwise,
    "if": mutate_if,
}


def apply_operator(text, operator):
    """Return the mutated line, or None when the operator does not apply."""
    code, comment = split_comment(text)
    view = masked(code)
    changed = MUTATORS[operator](view)
    if changed is None or changed == view:
        return None
    result = merge_masked(code, view, changed)
    return result + comment


def merge_masked(code, view, changed):
    """Carry the edit made on the masked view over to the real code."""
    start = 0
    while start < min(len(view), len(changed)) and view[start] == changed[start]:
        start += 1
    tail = 0
    while (tail < min(len(view), len(changed)) - start
           and view[-1 - tail] == changed[-1 - tail]):
        tail += 1
    return code[:start] + changed[start:len(changed) - tail] + \
        code[len(code) - tail:]


# CLASSIFICATION

def name_words(name):
    name = re.sub(r"\[[^\]]*\]", "", name)
    words = [word for word in re.split(r"[_.]", name.lower()) if word]
    while len(words) > 1 and words[-1] in REGISTER_SUFFIXES:
        words.pop()
    return words


def is_control_name(name):
    words = name_words(name)
    if not words:
        return False
    return bool(CONTROL_WORDS & set(words)) or words[-1] in CONTROL_LAST_WORDS


def target_of(code):
    """Signal driven by a statement or port connection on this line."""
    port = re.match(r"^\s*\.(\w+)\s*\(", code)
    if port:
        return port.group(1)
    assign = re.match(r"^\s*assign\s+([\w.\[\]:'\s]+?)\s*=", code)
    if assign:
        return assign.group(1)
    statement = re.match(
        r"^\s*(?:[\w']+(?:\s*,\s*[\w']+)*\s*:\s*)?"
        r"([A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.\w+)*)\s*(?:<=|=)(?!=)", code)
    if statement:
        return statement.group(1)
    return None


def classify(lines, index):
    """Control or data, from the line and the statement it belongs to."""
    code = masked(split_comment(lines[index])[0])
    if CONDITION.search(code):
        return "control"
    target = target_of(code)
    back = index
    # A continuation line takes the target of the statement it belongs to
    while target is None and back > 0:
        back -= 1
        previous = masked(split_comment(lines[back])[0]).rstrip()
        if not previous:
            continue
        if previous.endswith((";", "begin", "end", ",")) or \
                CONDITION.search(previous):
            break
        target = target_of(previous)
    if target is None:
        return "data"
    if is_control_name(target):
        return "control"
    # A register that adds to or takes from itself is a counter
    base = re.escape(re.sub(r"\s*\[.*", "", target))
    if re.search(r"\b" + base + r"(\s*\[[^\]]*\])?\s*[-+]|[-+]\s*" + base
                 + r"\b", code.split("=", 1)[-1]):
        return "control"
    return "data"


# COMMANDS

def command_candidates(arguments):
    """Print file:line for every line that a fault can be put on."""
    for path in arguments.files:
        lines = Path(path).read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            code = masked(split_comment(text)[0])
            if not code.strip() or SKIPPED_LINE.match(code) or "\t" in text \
                    or GENERATE_CONDITION.search(code):
                continue
            if any(apply_operator(text, operator) for operator in MUTATORS):
                print(f"{path}:{number}")
    return 0


def command_apply(arguments):
    """Print class, operator and new text for the first operator that
    applies, in the order given."""
    lines = Path(arguments.file).read_text().splitlines()
    index = arguments.line - 1
    text = lines[index]
    for operator in arguments.operators.split(","):
        if operator not in MUTATORS:
            print(f"mutate: unknown operator {operator}", file=sys.stderr)
            return 2
        new = apply_operator(text, operator)
        if new is not None:
            print(f"{classify(lines, index)}\t{operator}\t{new}")
            return 0
    return 3


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    candidates = commands.add_parser("candidates")
    candidates.add_argument("files", nargs="+")
    apply = commands.add_parser("apply")
    apply.add_argument("file")
    apply.add_argument("line", type=int)
    apply.add_argument("operators")
    arguments = parser.parse_args()
    if arguments.command == "candidates":
        return command_candidates(arguments)
    return command_apply(arguments)


if __name__ == "__main__":
    sys.exit(main())
