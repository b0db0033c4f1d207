import argparse
import json
import re
import sys
from pathlib import Path

import cn_desc
import cn_hw

REPO_DIR = Path(__file__).resolve().parent.parent.parent
MODES = ("high bandwidth", "broadcast", "grouped multicast", "interleaved multicast")
CHAIN_WORDS = {"one": 1, "two": 2, "three": 3, "four": 4}
TABLE_HEADER = ["case", "layer", "weight", "iact", "psum"]


def known_issues(path):
    names = set()
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def list_tables(text):
    """Rows of every list-table of a reStructuredText file, each row a list of cell texts."""
    tables = []
    rows = None
    for line in text.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        if line and not line.startswith(" "):
            rows = None
        elif line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}".strip()
    return tables


def table_modes(path):
    """(case names, weight, iact, psum) of every row of the documented table of network modes."""
    for rows in list_tables(path.read_text()):
        if rows and rows[0] == TABLE_HEADER:
            entries = []
            for cells in rows[1:]:
                names = re.findall(r"``(\w+)``", cells[0])
                planes = [re.sub(r"\(.*?\)", "", cell).strip() for cell in cells[2:5]]
                entries.append((names, *planes))
            return entries
    raise ValueError(f"{path} has no table headed {', '.join(TABLE_HEADER)}")


def psum_class(psum):
    """'own', or the number of chains of a psum mode ('one chain', '4 chains', 'four chains')."""
    if psum == "own":
        return psum
    count = psum.split()[0]
    return CHAIN_WORDS.get(count) or int(count)


def case_layers(source, case_dir):
    """(layer name, descriptor) of every LAYER entry of a generated case, in script order."""
    spec = json.loads(source.read_text())
    dram = cn_hw.Dram()
    dram.load_hex(case_dir / "dram.hex")
    # the layer_kind lines ahead of the script name each layer for the cover points
    lines = [line for line in (case_dir / "script.txt").read_text().splitlines()[1:]
             if not line.startswith("layer_kind ")]
    if len(lines) != len(spec["script"]):
        raise ValueError(f"{case_dir / 'script.txt'} does not follow {source}")
    for template, line in zip(spec["script"], lines):
        match = re.match(r"entry \d+ layer \{(\w+)\.desc\}", template)
        if match:
            words = cn_desc.bytes_to_words(dram.read(int(line.split()[3], 16), cn_desc.DESC_WORDS * 4))
            yield spec, match.group(1), cn_desc.unpack(words)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True, type=Path)
    parser.add_argument("--source", type=Path, default=REPO_DIR / "dv" / "tests" / "cases")
    parser.add_argument("--known", type=Path, default=REPO_DIR / "dv" / "tests" / "known_issues.txt")
    parser.add_argument("--table", type=Path, default=REPO_DIR / "doc" / "verification.rst")
    args = parser.parse_args()
    known = known_issues(args.known)
    used = {"weight": {}, "iact": {}, "psum": {}}
    counted_layers = {}
    passed = failed = 0

    # MODES OF EVERY LAYER
    for source in sorted(args.source.glob("*.json")):
        case_dir = args.cases / source.stem
        if not (case_dir / "script.txt").exists() and source.stem in known:
            print(f"KNOWN ISSUE {source.stem}: not generated in {args.cases}")
            continue
        if not (case_dir / "script.txt").exists():
            print(f"FAIL {source.stem}: not generated in {args.cases}")
            failed += 1
            continue
        seen = set()
        for spec, name, d in case_layers(source, case_dir):
            if name in seen:
                continue
            seen.add(name)
            weight = {cn_hw.network_mode(d.routes[p]) for p in (cn_desc.PLANE_WEIGHT0, cn_desc.PLANE_WEIGHT1)}
            iact = {cn_hw.network_mode(d.routes[p]) for p in (cn_desc.PLANE_IACT0, cn_desc.PLANE_IACT1)}
            weight.discard(None)
            iact.discard(None)
            psum = cn_hw.psum_mode(d.routes[cn_desc.PLANE_PSUM])
            nodes = bin(d.node_mask).count("1")
            checked = name in spec.get("completes", []) and not spec["layers"][name].get("corrupt")
            counted = checked and nodes > 1 and source.stem not in known
            print(f"{source.stem}/{name}: {nodes} nodes, weight {', '.join(sorted(weight))}, "
                  f"iact {', '.join(sorted(iact))}, psum {psum}" + ("" if counted else ", not counted"))
            if counted:
                key = (tuple(sorted(weight)), tuple(sorted(iact)), psum_class(psum))
                counted_layers.setdefault(source.stem, set()).add(key)
                chains = "own" if psum == "own" else "chains"
                for plane, modes in (("weight", weight), ("iact", iact), ("psum", {chains})):
                    for mode in modes:
                        used[plane].setdefault(mode, []).append(source.stem)

    # COVERAGE OF THE MODES
    for mode in MODES:
        cases = sorted(set(used["weight"].get(mode, []) + used["iact"].get(mode, [])))
        ok = bool(cases)
        passed, failed = passed + ok, failed + (not ok)
        print(f"{'PASS' if ok else 'FAIL'} {mode} used by a checked layer: {', '.join(cases[:4]) or 'none'}")
    for plane in ("weight", "iact"):
        unused = [mode for mode in MODES if mode not in used[plane]]
        ok = not unused
        passed, failed = passed + ok, failed + (not ok)
        print(f"{'PASS' if ok else 'FAIL'} {plane} planes use every mode" + (f", not {', '.join(unused)}" if unused else ""))
    for plane in ("weight", "iact", "psum"):
        ok = len(used[plane]) > 1
        passed, failed = passed + ok, failed + (not ok)
        print(f"{'PASS' if ok else 'FAIL'} {plane} planes use more than one mode: {', '.join(sorted(used[plane]))}")

    # DOCUMENTED TABLE
    listed = set()
    for names, weight, iact, psum in table_modes(args.table):
        key = ((weight,), (iact,), psum_class(psum))
        listed.add(key)
        for name in names:
            ok = key in counted_layers.get(name, set())
            passed, failed = passed + ok, failed + (not ok)
            if not ok:
                print(f"FAIL the table lists {name} with weight {weight}, iact {iact}, psum {psum}, "
                      f"but no counted layer of the case has these modes")
    for name, keys in sorted(counted_layers.items()):
        for key in sorted(keys, key=str):
            ok = key in listed
            passed, failed = passed + ok, failed + (not ok)
            if not ok:
                psum = key[2] if key[2] == "own" else f"{key[2]} chains"
                print(f"FAIL the table has no row for {name} with weight {', '.join(key[0])}, "
                      f"iact {', '.join(key[1])}, psum {psum}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
