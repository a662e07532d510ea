#!/usr/bin/env python3
import glob
import re
import sys

sdc_file, top_file = sys.argv[1:3]
units = set(sys.argv[3:])

# Budgets from the constraint file
sdc = open(sdc_file).read()
period = float(re.search(r"^set clock_period (\S+)", sdc, re.M).group(1))
share = float(re.search(r"^set input_delay_max \[expr \{(\S+) \* \$clock_period\}\]", sdc, re.M).group(1))
default = {"input": share * period, "output": period - share * period}
budget = {}
for unit, delay, ports in re.findall(r"^port_budget (\S+) +(\S+) \{([^}]*)\}", sdc, re.M | re.S):
    for port in ports.split():
        budget[unit, port] = float(delay)

# Port directions of the units
direction = {}
for path in glob.glob("rtl/**/*.v", recursive=True):
    text = open(path).read()
    module = re.search(r"^module (\w+)", text, re.M)
    if module is None or module.group(1) not in units:
        continue
    for kind, name in re.findall(r"^\s*(input|output)\s+(?:wire|reg)?\s*(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)", text, re.M):
        direction[module.group(1), name] = kind

# Unit ports on each net of the top
top = re.sub(r"//.*", "", open(top_file).read())
nets = {}
for instance in re.finditer(r"\b(mst_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*u_\w+\s*\(", top):
    unit = instance.group(1)
    depth, end = 1, instance.end()
    while depth:
        depth += {"(": 1, ")": -1}.get(top[end], 0)
        end += 1
    if unit not in units:
        continue
    body = top[instance.end():end - 1]
    for port, expression in re.findall(r"\.(\w+)\s*\(([^()]*)\)", body):
        for net in set(re.findall(r"\b([A-Za-z_]\w*)\b", re.sub(r"\[[^\]]*\]", "", expression))):
            nets.setdefault(net, []).append((unit, port))

# Every net from one unit to another splits the period exactly
errors = 0
for unit, port in budget:
    if unit in units and (unit, port) not in direction:
        print(f"{unit}.{port}: no such port")
        errors += 1
for net, ends in sorted(nets.items()):
    drivers = [end for end in ends if direction.get(end) == "output"]
    readers = [end for end in ends if direction.get(end) == "input"]
    for driver in drivers:
        for reader in readers:
            total = budget.get(driver, default["output"]) + budget.get(reader, default["input"])
            if abs(total - period) > 0.5:
                print(f"{net}: {driver[0]}.{driver[1]} and {reader[0]}.{reader[1]} add up to {total:.0f} ps")
                errors += 1
print(f"{len(budget)} budgeted ports, {errors} errors")
sys.exit(1 if errors else 0)
