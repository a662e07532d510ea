"""Picks the fault for one drawn line and prints its table row."""
import sys
import zlib

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from operator_list import sites  # noqa: E402

place, kind, row_id = sys.argv[1], sys.argv[2], sys.argv[3]
test = sys.argv[4] if len(sys.argv) > 4 else ""
path, number = place.rsplit(":", 1)
with open(path) as handle:
    text = handle.read().splitlines()[int(number) - 1]
choices = sites(text)
_, replacement, match = choices[zlib.crc32(place.encode()) % len(choices)]
new = text[: match.start()] + replacement + text[match.end():]
test = test or "test-" + path.split("/")[1]
print(f"M{int(row_id):02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new.strip()}\t{test}\t")
