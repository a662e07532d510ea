"""Lists RTL lines that a fault operator can change, as FILE:LINE<TAB>CLASS."""
import re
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

for path in sys.argv[1:]:
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if SKIP.match(text) or not text.split("//")[0].strip():
                continue
            if not sites(text):
                continue
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            print(f"{path}:{number}\t{kind}")
