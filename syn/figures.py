#!/usr/bin/env python3
import json
import pathlib
import re
import sys

# Instances that hold repair inserts are named hold<N>, and keep that name when they are resized.
HOLD_BUFFER = re.compile(r"^\s*\S+\s+hold\d+\s*\(", re.M)

build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
columns = ["block", "cells", "hold bufs", "hold %", "macros", "die um2", "setup WC", "setup BC",
           "hold WC", "hold BC", "unrouted", "drc", "lat early", "lat late", "port early", "port late"]


def print_row(values):
    print("  ".join(f"{value:>20}" if index == 0 else f"{value:>9}" for index, value in enumerate(values)))


print_row(columns)
status = 0

# A layout of another build lies one folder deeper (nospec/mst_patcher).
block_dirs = sorted(path.parent for path in build.glob("*/flow")) + \
    sorted(path.parent for path in build.glob("*/*/flow"))
for block_dir in block_dirs:
    block = block_dir.name
    label = str(block_dir.relative_to(build))
    base = block_dir / "flow"
    report = base / "logs" / "asap7" / block / "base" / "6_report.json"
    signoff = base / "reports" / "asap7" / block / "base" / "signoff.txt"
    netlist = base / "results" / "asap7" / block / "base" / "6_final.v"
    if not report.is_file() or not signoff.is_file() or not netlist.is_file():
        print(f"{label:>20}  no finished layout")
        status = 1
        continue
    metrics = json.loads(report.read_text())
    figures = {}
    for line in signoff.read_text().splitlines():
        words = line.split()
        key = "_".join(words[:-1])
        figures[key] = float(words[-1])
    cells = (metrics["finish__design__instance__count__stdcell"]
             - metrics["finish__design__instance__count__class:tap_cell"])
    hold_buffers = len(HOLD_BUFFER.findall(netlist.read_text()))
    row = [label, f"{cells:,}", f"{hold_buffers:,}", f"{100 * hold_buffers / cells:.1f}",
           str(metrics["finish__design__instance__count__macros"]),
           f"{metrics['finish__design__die__area']:,.0f}"]
    for key in ["setup_slack_WC", "setup_slack_BC", "hold_slack_WC", "hold_slack_BC"]:
        row.append(f"{figures[key]:.1f}")
    row += [str(int(figures["unrouted"])), str(int(figures["drc"]))]

    # Layouts made before signoff.tcl measured the clock latency have no such lines.
    for key in ["latency_early", "latency_late", "port_latency_early", "port_latency_late"]:
        row.append(f"{figures[key]:.1f}" if key in figures else "-")
    print_row(row)
sys.exit(status)
