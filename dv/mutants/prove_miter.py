#!/usr/bin/env python3
"""Proves a surviving mutant row equivalent on the ports of an enclosing module with a miter."""
import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import mutants  # noqa: E402

PACKAGES = ["rtl/common/cn_pkg.sv", "rtl/dma/cn_dma_pkg.sv", "rtl/ppu/cn_ppu_pkg.sv"]
TIMEOUT = 3600


def sources(row, top):
    """Packages, then every module of rtl/common and of the folders of the row and the top."""
    top_files = glob.glob(f"rtl/*/{top}.sv")
    if not top_files:
        return None
    folders = {"rtl/common", os.path.dirname(row["file"]), os.path.dirname(top_files[0])}
    modules = sorted(f for folder in folders for f in glob.glob(os.path.join(folder, "*.sv"))
                     if f not in PACKAGES and not re.search(r"_(checker|bind|if|pkg)\.sv$", f))
    return PACKAGES + modules


def design_script(name, files, top):
    return (f"read_slang {' '.join(files)} --top {top}\n"
            f"hierarchy -top {top}\nproc\nflatten\nrename {top} {name}\ndesign -stash {name}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--top", required=True, help="module on whose ports the row is compared")
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    row = next((r for r in mutants.read_table() if r["id"] == args.id), None)
    if row is None:
        print(f"FAIL mutant {args.id}: not in {mutants.TABLE}")
        return 1
    work = os.path.abspath(os.path.join(args.build, "mutants", f"miter{row['id']}"))
    subprocess.run(["rm", "-rf", work], check=True)
    os.makedirs(os.path.join(work, "gate", os.path.dirname(row["file"])))
    line, reason = mutants.apply(row, ".", os.path.join(work, "gate"))
    if line is None:
        print(f"FAIL mutant {row['id']}: {reason}")
        return 1

    files = sources(row, args.top)
    if files is None:
        print(f"FAIL mutant {row['id']}: no file rtl/*/{args.top}.sv")
        return 1
    gold = [os.path.abspath(f) for f in files]
    gate = [os.path.join(work, "gate", row["file"]) if f == os.path.abspath(row["file"]) else f for f in gold]

    # MITER
    # Logic that is the same in both copies is merged before the proof, so
    # only the cone of the fault is left twice. Every register of both copies
    # starts at zero, so the two start from the same state.
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write(design_script("gold", gold, args.top))
        handle.write(design_script("gate", gate, args.top))
        handle.write("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
                     "miter -equiv -flatten -make_assert gold gate miter\nhierarchy -top miter\n"
                     "opt -full\nopt_merge -share_all\nopt_clean\nsetundef -zero -init\n"
                     "write_rtlil miter.il\n")
    built = subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work, capture_output=True, text=True)
    if built.returncode != 0:
        print(f"FAIL mutant {row['id']}: the miter did not build, see {work}/miter.log")
        return 1

    # PROOF
    # The registers of the fault's cone differ between the copies, so
    # induction on matched state cannot close the proof. PDR finds the
    # invariant that relates them.
    with open(os.path.join(work, "miter.sby"), "w") as handle:
        handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n"
                     "[script]\nread_rtlil miter.il\nprep -top miter\n\n[files]\nmiter.il\n")
    try:
        result = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        print(f"FAIL mutant {row['id']}: no decision on {args.top} within {TIMEOUT} s")
        return 1
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = re.findall(r"DONE \((\w+), rc=\d+\)", result.stdout)
    verdict = status[-1] if status else "ERROR"
    if verdict == "PASS":
        print(f"PASS mutant {row['id']}: equivalent on the ports of {args.top}")
        return 0
    print(f"FAIL mutant {row['id']}: {verdict} on the ports of {args.top}, see {work}/sby.log")
    return 1


if __name__ == "__main__":
    sys.exit(main())
