"""The fixed list of fault operators and the part of a line they may touch."""
import re

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"<=", "<"),
    (r">=", ">"),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![->:])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
]

# selects and ranges hold constants that mutate into build errors
SELECT = re.compile(r"\[[^\[\]]*\]")


def condition_end(code):
    """Index just past a leading if condition or else, or 0."""
    match = re.match(r"\s*((end\s+)?else\b\s*)?", code)
    index = match.end()
    has_else = match.group(1) is not None
    match = re.match(r"if\s*\(", code[index:])
    if not match:
        return index if has_else else 0
    depth = 0
    index += match.end() - 1
    while index < len(code):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
        index += 1
    return 0


def assignment_end(code, begin=0):
    """Index just past the operator of an assignment target that starts at begin, or 0."""
    match = re.match(r"\s*(assign\s+)?[\w\.]+", code[begin:])
    if not match:
        return 0
    depth = 0
    index = begin + match.end()
    while index < len(code):
        char = code[index]
        if char in "[{(":
            depth += 1
        elif char in "]})":
            depth -= 1
        elif depth == 0:
            if code.startswith("<=", index):
                return index + 2
            if char == "=" and not code.startswith("==", index):
                return index + 1
            if not char.isspace():
                return 0
        index += 1
    return 0


def mutable_region(line):
    """Returns (start, code) where code is the part of the line open to faults."""
    code = line.split("//", 1)[0]
    return assignment_end(code), code


def sites(line):
    """Every (pattern, replacement, match) that may be applied to the line."""
    start, code = mutable_region(line)
    blocked = [(m.start(), m.end()) for m in SELECT.finditer(code)]
    # the target and operator of an assignment behind a one-line if or else
    condition = condition_end(code)
    if condition:
        blocked.append((condition, assignment_end(code, condition)))
    found = []
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if match.start() < start:
                continue
            if any(a <= match.start() < b for a, b in blocked):
                continue
            found.append((pattern, replacement, match))
    return found
