#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them against their tests.

draw: picks lines with shuf, half from control logic, and one fault for each
from the fixed operator list; rows are only ever appended to the table.
run:  applies each row of the given units to a copy of the tree and runs the
row's test there; a failing test is a kill, a build error or time-out is not.
"""
import argparse
import concurrent.futures
import csv
import glob
import os
import random
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/table.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# unit name -> (RTL folders, catching test)
UNITS = {
    "csr": (["rtl/csr"], "unit-csr"),
    "cmd": (["rtl/cmd"], "unit-cmd"),
    "dma": (["rtl/dma"], "unit-dma"),
    "glb": (["rtl/glb"], "unit-glb"),
    "noc": (["rtl/noc"], "unit-noc"),
    "cluster": (["rtl/cluster"], "unit-cluster"),
    "mac": (["rtl/mac"], "unit-mac"),
    "ppu": (["rtl/ppu"], "unit-ppu"),
}

# fixed operator list, tried on a line in this order of preference
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"\(!", "("),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|else|case|state|valid|ready|req|gnt|done|start|abort|stall|full|empty|last|first|count)\b")
SKIP = re.compile(r"^\s*(//|assert|cover|\$|`|import|module|endmodule|input|output|parameter|localparam)")


def candidates(unit):
    folders, _ = UNITS[unit]
    rows = []
    for folder in folders:
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or "checker" in name:
                continue
            path = os.path.join(folder, name)
            with open(path) as handle:
                for number, text in enumerate(handle, start=1):
                    text = text.rstrip("\n")
                    if SKIP.match(text) or "//" in text:
                        continue
                    if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                        kind = "control" if CONTROL.search(text) else "data"
                        rows.append((path, number, text, kind))
    return rows


def shuf(lines, seed):
    """Draws a random order with coreutils shuf on a seeded byte source."""
    source = f"/tmp/cn_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def mutate(text, rng):
    choices = [(p, n) for p, n in OPERATORS if re.search(p, text)]
    pattern, replacement = choices[rng.randrange(len(choices))]
    return re.sub(pattern, replacement, text, count=1)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(handle) if not row["id"].startswith("#")]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    rng = random.Random(args.seed)
    new_rows = []
    for request in args.units:
        unit, count = request.split(":")
        count = int(count)
        pool = {f"{c[0]}:{c[1]}": c for c in candidates(unit) if (c[0], str(c[1])) not in taken}
        order = [pool[key] for key in shuf(sorted(pool), args.seed)]
        control = [c for c in order if c[3] == "control"]
        data = [c for c in order if c[3] == "data"]
        want_control = min(len(control), (count + 1) // 2)
        picked = control[:want_control] + data[: count - want_control]
        picked += control[want_control : want_control + count - len(picked)]
        for path, number, text, kind in picked:
            new_rows.append({"unit": unit, "kind": kind, "file": path, "line": str(number),
                             "old": text.strip(), "new": mutate(text, rng).strip(),
                             "test": UNITS[unit][1]})
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for offset, row in enumerate(new_rows):
        row["id"] = str(next_id + offset)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"appended {len(new_rows)} rows to {TABLE}")
    return 0


def run_one(row, build):
    work = os.path.join(build, "mutants", f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    build_step = subprocess.run(["make", "-s", f"build/unit/{row['test'][5:]}/Vtb", "JOBS=1"], cwd=work,
                                capture_output=True, text=True)
    if build_step.returncode != 0:
        return "no build"
    try:
        test = subprocess.run(["make", "-s", row["test"], "PLUSARGS=+stop_on_fail"], cwd=work,
                              capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return "time-out"
    return "killed" if test.returncode != 0 else "survived"


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if not rows:
        print("no mutant rows for the given units")
        return 1
    waived = set()
    if os.path.exists("dv/mutants/waivers.csv"):
        with open("dv/mutants/waivers.csv") as handle:
            waived = {row["id"] for row in csv.DictReader(handle)}
    equivalent = set()
    if os.path.exists("dv/mutants/equivalent.csv"):
        with open("dv/mutants/equivalent.csv") as handle:
            equivalent = {row["id"] for row in csv.DictReader(handle) if row["result"] == "PASS"}
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.build), rows))
    for row, outcome in zip(rows, outcomes):
        accepted = outcome == "killed" or (outcome == "survived" and row["id"] in waived | equivalent)
        failures += 0 if accepted else 1
        print(f"mutant {row['id']:>3} {row['unit']:<8} {outcome:<9} {row['file']}:{row['line']}")
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


def prove(args):
    row = next(r for r in read_table() if r["id"] == args.id)
    work = os.path.abspath(os.path.join(args.build, "mutants", f"eqy{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    with open(row["file"]) as handle:
        lines = handle.readlines()
    top = re.search(r"^module\s+(\w+)", "".join(lines), re.M).group(1)
    index = int(row["line"]) - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    gold, gate = os.path.join(work, "gold.sv"), os.path.join(work, "gate.sv")
    shutil.copy(row["file"], gold)
    lines[index] = indent + row["new"] + "\n"
    with open(gate, "w") as handle:
        handle.writelines(lines)
    package_files = ["rtl/common/cn_pkg.sv", "rtl/dma/cn_dma_pkg.sv", "rtl/ppu/cn_ppu_pkg.sv"]
    # the other modules of the unit and of rtl/common, unchanged in both designs
    neighbours = sorted(set(glob.glob("rtl/common/*.sv") + glob.glob(os.path.join(os.path.dirname(row["file"]), "*.sv"))))
    neighbours = [f for f in neighbours if f != row["file"] and f not in package_files
                  and not re.search(r"_(checker|bind|if)\.sv$", f)]
    packages = " ".join(os.path.abspath(p) for p in package_files + neighbours)
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        for name, source in (("gold", gold), ("gate", gate)):
            handle.write(f"[{name}]\nread_slang {packages} {source} --top {top}\nprep -top {top}\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, capture_output=True, text=True)
    print(result.stdout.splitlines()[-1] if result.stdout else result.stderr)
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("units", nargs="+", help="UNIT:COUNT")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("units", nargs="+")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--build", default="build")
    prove_parser.add_argument("id")
    args = parser.parse_args()
    sys.exit({"draw": draw, "run": run, "prove": prove}[args.command](args))


if __name__ == "__main__":
    main()
