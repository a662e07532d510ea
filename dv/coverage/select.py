#!/usr/bin/env python3
import argparse
import glob
import os
import sys

import points as cover_points
import summary

HEADER = ("# test                                    configuration     group            seconds  points    only  reason\n"
          "# points: reached by no other chosen test or unit test, only: reached by no other test at all")


def read_table(path, columns):
    rows = {}
    with open(path, encoding="utf-8") as stream:
        for text in stream:
            fields = text.split()
            if fields and not fields[0].startswith("#") and len(fields) >= columns:
                rows[fields[0]] = fields[1:]
    return rows


def reached(path, rules, verdicts, root, texts):
    # RTL points after the exclusions, by source location, and the cover points of the test plan
    found = set()
    rtl, attributes = summary.read_points(path, root)
    for identity, count in rtl.items():
        if count == 0:
            continue
        if identity not in verdicts:
            lines = summary.span_lines(attributes[identity]) or {identity[1]}
            verdicts[identity] = any(summary.excluded(rule, identity[0], lines, texts) for rule in rules)
        if not verdicts[identity]:
            found.add(identity)
    for key, count in cover_points.read_points(path, root).items():
        if count > 0:
            found.add(key)
    return found


def run_name(path):
    # A run outside this checkout is named by its folder under the checkout that made it
    name = os.path.relpath(path)
    if name.startswith(".."):
        name = os.path.join(*os.path.normpath(os.path.abspath(path)).split(os.sep)[-2:])
    return name


def describe(point):
    if len(point) == 4:
        source, line, name, comment = point
        return f"{source}:{line} {comment or name}"
    return f"cover point {point[1]}"


def choose(top, info, seconds, reach, needed):
    chosen = {}

    def cost(target):
        return (reach[target] == set(), seconds[target], target)

    # One test of every group and every configuration, the shortest that wrote coverage
    for column, label in ((2, "group"), (1, "configuration")):
        for value in sorted({info[target][column] for target in top}):
            members = [target for target in top if info[target][column] == value]
            if not any(target in chosen for target in members):
                chosen[min(members, key=cost)] = f"shortest of its {label}"

    # Then the test that reaches most points not yet reached per second, until none is left
    remaining = needed - set().union(*(reach[target] for target in chosen))
    while remaining:
        candidates = [target for target in top if target not in chosen and reach[target] & remaining]
        if not candidates:
            break
        best = max(candidates, key=lambda target: (len(reach[target] & remaining) / max(seconds[target], 1),
                                                   -seconds[target]))
        chosen[best] = None
        remaining -= reach[best]

    # A test taken for its points is dropped again if the later ones reach all of them
    for target in reversed(list(chosen)):
        if chosen[target] is None:
            others = set().union(*(reach[other] for other in chosen if other != target))
            if needed & reach[target] <= others:
                del chosen[target]
    return chosen, remaining


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="output folder of make coverage-full")
    parser.add_argument("--write", help="write the chosen tests to this file")
    parser.add_argument("--check", help="check the chosen tests of this file against the run")
    parser.add_argument("--seconds", help="write the seconds of every test to this file")
    parser.add_argument("--info", help="test, top, configuration and group of each target")
    parser.add_argument("--commit", help="commit of the run, if the run folder does not give it")
    parser.add_argument("--target", default="make coverage-full", help="the make target that made the run")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    options = parser.parse_args()
    if bool(options.write) == bool(options.check):
        parser.error("give one of --write and --check")

    root = os.getcwd()
    info = read_table(options.info or os.path.join(options.run, "tests_info.txt"), 5)
    results = read_table(os.path.join(options.run, "tests.txt"), 3)
    missing = sorted(set(info) - set(results))
    if missing:
        sys.exit(f"select: no result in the run for {', '.join(missing)}")
    seconds = {target: int(results[target][1]) for target in info}
    top = [target for target in sorted(info) if info[target][0] == "tb_top"]
    units = [target for target in sorted(info) if info[target][0] != "tb_top"]

    # POINTS OF EVERY TEST
    rules = summary.read_exclusions(options.exclusions)
    verdicts = {}
    texts = {}
    reach = {}
    for target in info:
        files = glob.glob(os.path.join(options.run, "*", "runs", target, "coverage.dat"))
        reach[target] = set().union(*(reached(path, rules, verdicts, root, texts) for path in files))
    from_units = set().union(*(reach[target] for target in units))
    every = set().union(*reach.values())
    needed = every - from_units
    print(f"select: {len(every)} points reached, {len(needed)} of them by top-level tests only")

    # CHECK
    if options.check:
        if not os.path.isfile(options.check):
            print(f"select: {options.check} not found")
            return 1
        chosen = read_table(options.check, 5)
        status = 0
        for target in sorted(set(chosen) - set(top)):
            print(f"select: {target} is not a top-level test of the run")
            status = 1
        for column, label in ((2, "group"), (1, "configuration")):
            for value in sorted({info[target][column] for target in top}):
                if not any(info[target][column] == value for target in chosen if target in info):
                    print(f"select: no chosen test of {label} {value}")
                    status = 1
        left = needed - set().union(*(reach[target] for target in chosen if target in reach))
        for point in sorted(left, key=str):
            by = [target for target in top if point in reach[target]]
            print(f"select: not reached by the chosen tests: {describe(point)} (reached by {', '.join(by)})")
            status = 1
        total = sum(seconds[target] for target in chosen if target in seconds)
        print(f"select: {len(chosen)} chosen tests, {total} s in this run, "
              + ("every point of the run reached" if not left else f"{len(left)} points missed"))
        if status:
            print(f"select: write the list again with dv/coverage/select.py --write {options.check} "
                  f"--seconds dv/coverage/seconds.txt {run_name(options.run)}")
        return status

    # WRITE
    chosen, left = choose(top, info, seconds, reach, needed)
    only = {target: {point for point in reach[target] & needed
                     if not any(point in reach[other] for other in top if other != target)} for target in top}
    commit = options.commit
    if not commit:
        with open(os.path.join(options.run, "commit.txt"), encoding="utf-8") as stream:
            commit = stream.read().strip()
    source = f"{options.target} on commit {commit}"
    command = f"dv/coverage/select.py --write {options.write}"
    if options.seconds:
        command += f" --seconds {options.seconds}"
    command += f" {run_name(options.run)}"
    with open(options.write, "w", encoding="utf-8") as stream:
        stream.write(f"# Generated from {source} by\n# {command}\n{HEADER}\n")
        for target in sorted(chosen, key=lambda target: (-seconds[target], target)):
            others = set().union(*(reach[other] for other in chosen if other != target))
            own = (needed & reach[target]) - others
            stream.write(f"{target:41} {info[target][1]:17} {info[target][2]:16} {seconds[target]:7} "
                         f"{len(own):7} {len(only[target]):7}  {chosen[target] or 'its points'}\n")
    if options.seconds:
        with open(options.seconds, "w", encoding="utf-8") as stream:
            stream.write(f"# Generated from {source} by\n# {command}\n# Verilator seconds of each test\n")
            for target in sorted(info, key=lambda target: (-seconds[target], target)):
                stream.write(f"{target} {seconds[target]}\n")
    total = sum(seconds[target] for target in chosen)
    print(f"select: {len(chosen)} of {len(top)} top-level tests chosen, {total} of "
          f"{sum(seconds[target] for target in top)} s")
    for point in sorted(left, key=str):
        print(f"select: reached by no top-level test with coverage: {describe(point)}")
    return 1 if left else 0


if __name__ == "__main__":
    sys.exit(main())
