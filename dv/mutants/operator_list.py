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

# the target of an assignment, with its operator, is never mutated
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w\.]+(\s*\[[^\]]*\])*\s*(<=|=)(?!=)")
# selects and ranges hold constants that mutate into build errors
SELECT = re.compile(r"\[[^\[\]]*\]")


def mutable_region(line):
    """Returns (start, code) where code is the part of the line open to faults."""
    code = line.split("//", 1)[0]
    match = ASSIGNMENT.match(code)
    start = match.end() if match else 0
    return start, code


def sites(line):
    """Every (pattern, replacement, match) that may be applied to the line."""
    start, code = mutable_region(line)
    blocked = [(m.start(), m.end()) for m in SELECT.finditer(code)]
    found = []
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if match.start() < start:
                continue
            if any(a <= match.start() < b for a, b in blocked):
                continue
            found.append((pattern, replacement, match))
    return found
