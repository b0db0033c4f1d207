#!/usr/bin/env python3
"""Checks the CI case list against the cases, the design review and the mutant table, and prints its cases.

check: every case is in the CI list or the make-top-only list, every listed name
       is a case, every perf_* case, a preempt_latency* case, a case of every
       design-review row and the case of every instance mutant row are in CI.
paths: the case folders of the CI list, longest recorded time first.
times: the CPU seconds and cycles of every case from the logs of make top.
"""
import argparse
import csv
import os
import re
import sys

CASES = "dv/tests/cases"
CI_LIST = "dv/tests/ci_cases.txt"
TOP_ONLY = "dv/tests/top_only.txt"
REVIEW = "doc/design_review.rst"
MUTANTS = "dv/mutants/table.csv"
REVIEW_ID = re.compile(r"^[RS]\d+$")


def all_cases():
    names = set()
    for entry in os.listdir(CASES):
        path = os.path.join(CASES, entry)
        if entry.endswith(".json"):
            names.add(entry[:-5])
        elif os.path.isfile(os.path.join(path, "script.txt")):
            names.add(entry)
    return names


def read_list(path, problems):
    """Case names with their recorded CPU seconds, and review rows recorded without a case.

    A case line is NAME SECONDS and its reason, or the reason of its group
    in the comment above. A review line is ID REASON."""
    cases, rows = {}, {}
    if not os.path.exists(path):
        problems.append(f"{path}: no such file")
        return cases, rows
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            fields = text.split()
            if not fields or fields[0].startswith("#"):
                continue
            where = f"{path}:{number}"
            if REVIEW_ID.match(fields[0]):
                if len(fields) < 2:
                    problems.append(f"{where}: review row {fields[0]} without a reason")
                rows[fields[0]] = where
                continue
            if fields[0] in cases:
                problems.append(f"{where}: {fields[0]} listed twice")
            # a case added since the last full make top has no time yet (-)
            if len(fields) < 2 or not re.match(r"^(\d+(\.\d+)?|-)$", fields[1]):
                problems.append(f"{where}: expected NAME SECONDS, got: {text.strip()}")
                cases[fields[0]] = None
                continue
            cases[fields[0]] = None if fields[1] == "-" else float(fields[1])
    return cases, rows


def review_rows(problems):
    """Each design-review row id with the backquoted names of its last column."""
    if not os.path.exists(REVIEW):
        problems.append(f"{REVIEW}: no such file")
        return {}
    rows, current, cells = {}, None, []

    def close():
        if current is None:
            return
        if len(cells) != 5:
            problems.append(f"{REVIEW}: row {current} has {len(cells)} columns, expected 5")
            rows[current] = set()
        else:
            rows[current] = set(re.findall(r"``([A-Za-z0-9_*]+)``", cells[-1]))

    with open(REVIEW) as handle:
        for text in handle:
            start = re.match(r"^\s*\* - (\S+)", text)
            cell = re.match(r"^\s*- (.*)", text)
            if start:
                close()
                current = start.group(1) if REVIEW_ID.match(start.group(1)) else None
                cells = [start.group(1)]
            elif cell and current is not None:
                cells.append(cell.group(1))
            elif current is not None and text.strip() and cells:
                cells[-1] += " " + text.strip()
    close()
    if not rows:
        problems.append(f"{REVIEW}: no review rows found")
    return rows


def instance_mutants(problems):
    if not os.path.exists(MUTANTS):
        problems.append(f"{MUTANTS}: no such file")
        return {}
    with open(MUTANTS) as handle:
        return {row["id"]: row["test"][4:] for row in csv.DictReader(handle) if row["test"].startswith("top-")}


def check(args):
    problems = []
    cases = all_cases()
    ci, recorded = read_list(CI_LIST, problems)
    top_only, top_only_rows = read_list(TOP_ONLY, problems)
    if top_only_rows:
        problems.append(f"{TOP_ONLY}: review rows belong in {CI_LIST}")

    # both lists against the cases
    for path, names in ((CI_LIST, ci), (TOP_ONLY, top_only)):
        for name in sorted(set(names) - cases):
            problems.append(f"{path}: {name} is not a case of {CASES}")
    for name in sorted(set(ci) & set(top_only)):
        problems.append(f"{name} is in both {CI_LIST} and {TOP_ONLY}")
    for name in sorted(cases - set(ci) - set(top_only)):
        problems.append(f"{name} is in neither {CI_LIST} nor {TOP_ONLY}")

    # performance targets
    for name in sorted(cases):
        if name.startswith("perf_") and name not in ci:
            problems.append(f"performance case {name} is not in {CI_LIST}")
    latency = sorted(name for name in cases if name.startswith("preempt_latency"))
    if not latency or not set(latency) & set(ci):
        problems.append(f"no preempt_latency* case in {CI_LIST}")

    # design review
    for row, names in review_rows(problems).items():
        named = set()
        for name in names:
            pattern = re.compile("^" + re.escape(name).replace(r"\*", ".*") + "$")
            named |= {case for case in cases if pattern.match(case)}
        if named:
            if not named & set(ci):
                problems.append(f"design review {row}: none of {', '.join(sorted(named))} is in {CI_LIST}")
            if row in recorded:
                problems.append(f"{recorded[row]}: design review {row} names cases, list one of them instead")
        elif row not in recorded:
            problems.append(f"design review {row} names no instance case and is not recorded in {CI_LIST}")

    # instance mutant rows
    for row, name in sorted(instance_mutants(problems).items(), key=lambda item: int(item[0])):
        if name not in ci:
            problems.append(f"mutant {row} is killed by {name}, which is not in {CI_LIST}")

    for problem in problems:
        print(f"FAIL {problem}")
    timed = [seconds for seconds in ci.values() if seconds is not None]
    print(f"ci cases: {len(ci)} in CI ({sum(timed) / 60:.1f} CPU-min recorded, {len(ci) - len(timed)} without a time), "
          f"{len(top_only)} make top only, {len(cases)} cases, {len(problems)} problems")
    return 1 if problems else 0


def paths(args):
    problems = []
    ci, _ = read_list(CI_LIST, problems)
    cases = all_cases()
    for name in sorted(set(ci) - cases):
        problems.append(f"{CI_LIST}: {name} is not a case of {CASES}")
    if not ci:
        problems.append(f"{CI_LIST}: no cases")
    if problems:
        for problem in problems:
            print(f"FAIL {problem}", file=sys.stderr)
        return 1
    # longest first, so that no long case starts last, then the cases without a time
    for name in sorted(ci, key=lambda name: (ci[name] is None, -(ci[name] or 0), name)):
        folder = os.path.join(CASES, name)
        print(folder + "/" if os.path.isdir(folder) else os.path.join(args.build, "cases", name))
    return 0


def times(args):
    """CPU seconds and cycles of each case, from the report Verilator prints at the end of its log."""
    status = 0
    for name in sorted(all_cases()):
        log = os.path.join(args.logs, f"{name}.log")
        text = open(log, errors="replace").read() if os.path.exists(log) else ""
        cpu = re.search(r"^- Verilator: cpu ([0-9.]+) s", text, re.M)
        end = re.search(r"^- Verilator: \$finish at ([0-9.]+)([munp]?s);", text, re.M)
        if not cpu or not end:
            print(f"{name:<48} no report in {log}")
            status = 1
            continue
        # one cycle is 10 ps of simulated time
        scale = {"s": 1e12, "ms": 1e9, "us": 1e6, "ns": 1e3, "ps": 1}[end.group(2)]
        cycles = round(float(end.group(1)) * scale / 10)
        print(f"{name:<48} {float(cpu.group(1)):8.1f} s {cycles:>9} cycles")
    return status


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("check")
    paths_parser = sub.add_parser("paths")
    paths_parser.add_argument("--build", default="build")
    times_parser = sub.add_parser("times")
    times_parser.add_argument("--logs", default="build/tb/logs")
    args = parser.parse_args()
    sys.exit({"check": check, "paths": paths, "times": times}[args.command](args))


if __name__ == "__main__":
    main()
