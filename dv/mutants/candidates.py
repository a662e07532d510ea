"""Lists RTL lines that a fault operator can change, as FILE:LINE<TAB>CLASS."""
import argparse
import re
import subprocess
import sys

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from operator_list import sites  # noqa: E402

CONTROL = re.compile(
    r"\b(if|case|state\w*|\w*_valid\w*|\w*_ready\w*|\w*start\w*|\w*abort\w*|\w*commit\w*|"
    r"\w*busy\w*|\w*req\w*|\w*ack\w*|\w*grant\w*|\w*full\w*|\w*empty\w*|\w*last\w*|\w*first\w*|"
    r"\w*_en\w*)\b"
)
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|localparam|parameter|input|output|wire|reg|integer|genvar|module|"
    r"endmodule|for\s*\(|\.\w+\s*\()"
)
HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(path, revision):
    """Line numbers of the working file that were added or changed since the revision."""
    diff = subprocess.run(
        ["git", "diff", "-U0", "--no-color", revision, "--", path],
        check=True,
        capture_output=True,
        text=True,
    ).stdout
    numbers = set()
    for text in diff.splitlines():
        match = HUNK.match(text)
        if match:
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            numbers.update(range(start, start + count))
    return numbers


parser = argparse.ArgumentParser()
parser.add_argument("--since", metavar="REVISION")
parser.add_argument("files", nargs="+")
options = parser.parse_args()

for path in options.files:
    wanted = changed_lines(path, options.since) if options.since else None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if wanted is not None and number not in wanted:
                continue
            if SKIP.match(text) or not text.split("//")[0].strip():
                continue
            if not sites(text):
                continue
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            print(f"{path}:{number}\t{kind}")
