#!/usr/bin/env python3
"""List the RTL lines a fault fits, or apply one operator and classify the line."""
import re
import sys
from pathlib import Path

# First match of the pattern, group 1 replaced through the table. A
# non-blocking assignment that opens a line is never read as a comparison.
NAME = r"[A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.\w+)*"
NONBLOCKING = rf"^\s*(?:[\w']+\s*:\s*)?{NAME}\s*(?=<=(?!=))"
OPERATORS = {
    "eq": (r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "logical": (r"(&&|\|\|)", {"&&": "||", "||": "&&"}),
    "less": (r"(?<![<=!>])(<=|<)(?![<=\->])", {"<": "<=", "<=": "<"}),
    "greater": (r"(?<![>=\-<])(>=|>)(?![>=])", {">": ">=", ">=": ">"}),
    "increment": (r"(\+)\s*(?:\d*'[sS]?[bBdDhH]0*1|1|\w+'\(\s*1\s*\))(?![\w'.])", {"+": "-"}),
    "invert": (r"(~\s*|!(?!=)\s*)", None),
    "constant": (r"\b(1'[bB][01])\b", {"1'b1": "1'b0", "1'b0": "1'b1", "1'B1": "1'B0",
                                       "1'B0": "1'B1"}),
    "bitwise": (r"(?<![&|~])(&|\|)(?![&|=\-])", {"&": "|", "|": "&"}),
}

# Names that steer a handshake, a state machine or a counter
CONTROL_WORDS = {"valid", "ready", "state", "enable", "count", "ptr", "pointer", "credit",
                 "credits"}
CONTROL_LAST = {"en", "cnt", "fire", "grant", "full", "empty", "pop", "push", "launch",
                "hazard", "hit", "stall", "busy", "used", "sent", "done", "accept", "advance",
                "nonempty", "pending", "outstanding", "ahead", "reserved"}
SKIPPED = re.compile(r"^\s*(`|module\b|endmodule\b|import\b|package\b|endpackage\b|for\s*\(|"
                     r"/\*|\*)|\bif\s*\(.*\bbegin\s*:\s*\w+")
CONDITION = re.compile(r"\b(if|case|casez|casex)\s*\(")
TARGET = re.compile(r"^\s*(?:\.(\w+)\s*\(|assign\s+([\w.]+)|(?:[\w']+\s*:\s*)?"
                    rf"({NAME})\s*<?=(?!=))")


def code_of(text):
    """The line without its comment, inline comments and strings blanked."""
    code = text.split("//", 1)[0]
    return re.sub(r"/\*.*?\*/|\"[^\"]*\"", lambda match: " " * len(match.group(0)), code)


def apply(text, operator):
    code = code_of(text)
    if operator == "if":
        match = re.search(r"\bif\s*\(", code)
        if not match:
            return None
        level = 0
        for index in range(match.end() - 1, len(code)):
            level += {"(": 1, ")": -1}.get(code[index], 0)
            if level == 0:
                return (text[:match.end()] + "!(" + text[match.end():index] + ")"
                        + text[index:])
        return None
    pattern, table = OPERATORS[operator]
    skip = re.match(NONBLOCKING, code)
    for match in re.finditer(pattern, code):
        if operator == "less" and skip and match.start() == skip.end():
            continue
        new = "" if table is None else table[match.group(1)]
        return text[:match.start(1)] + new + text[match.end(1):]
    return None


def classify(lines, index):
    code = code_of(lines[index])
    if CONDITION.search(code):
        return "control"

    # A continuation line takes the target of the statement it belongs to
    back = index
    match = TARGET.match(code)
    while match is None and back > 0:
        back -= 1
        previous = code_of(lines[back]).rstrip()
        if previous.endswith((";", "begin", "end", ",")) or CONDITION.search(previous):
            break
        match = TARGET.match(previous) if previous else None
    if match is None:
        return "data"
    target = re.sub(r"\s*\[[^\]]*\]", "", next(group for group in match.groups() if group))
    words = [word for word in re.split(r"[_.]", target.lower()) if word]
    while len(words) > 1 and words[-1] in ("q", "d", "n", "next", "reg"):
        words.pop()
    if CONTROL_WORDS & set(words) or words[-1] in CONTROL_LAST:
        return "control"

    # A register that adds to or takes from itself is a counter
    base = re.escape(target)
    if re.search(rf"\b{base}\b\s*(\[[^\]]*\])?\s*[-+]|[-+]\s*{base}\b", code.split("=", 1)[-1]):
        return "control"
    return "data"


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "candidates":
        for path in sys.argv[2:]:
            for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
                code = code_of(text)
                if code.strip() and "\t" not in text and not SKIPPED.search(code) and any(
                        apply(text, operator) for operator in [*OPERATORS, "if"]):
                    print(f"{path}:{number}")
        return 0
    if len(sys.argv) == 5 and sys.argv[1] == "apply":
        lines = Path(sys.argv[2]).read_text().splitlines()
        index = int(sys.argv[3]) - 1
        for operator in sys.argv[4].split(","):
            new = apply(lines[index], operator)
            if new is not None and new != lines[index]:
                print(f"{classify(lines, index)}\t{operator}\t{new}")
                return 0
        return 3
    print("usage: mutate.py candidates FILE... | apply FILE LINE OPERATORS", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
