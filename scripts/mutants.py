#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them against their tests.

draw:  picks lines with shuf on a fixed seed and one fault for each, taking the
       fault kinds in turn; rows are only ever appended to the table.
run:   applies each row to a copy of the tree and runs the row's test there;
       a failing check or the testbench watchdog is a kill, a build error or
       a time-out is not. The proof of every row accepted as equivalent is
       run again beside the rows.
prove: checks a surviving row for equivalence with eqy.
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
import time

TABLE = "dv/mutants/table.csv"
WAIVERS = "dv/mutants/waivers.csv"
EQUIVALENT = "dv/mutants/equivalent.csv"
OPEN = "dv/mutants/known_issues.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
MAX_WAIVERS = 2
NEAR = 60  # lines either side searched for a row whose line has moved
TIMEOUT = 900
CASE_TIMEOUT = 3600
PROOF_TIMEOUT = 1800
ACCEPTED = ("killed", "proved", "waived", "open")  # row results that pass the run
FULL_RUN = "dv/mutants/full_run.txt"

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
    "common": (["rtl/common"], None),
    "top": (["rtl/top"], None),
}

# Shared modules are caught by the testbench of a unit that instantiates them.
# The package and the interfaces are left out of the draw.
COMMON_TESTS = {
    "cn_fifo.sv": "unit-cmd",
    "cn_fp32_add.sv": "unit-mac",
    "cn_loop_nest.sv": "unit-dma",
    "cn_ram_1r1w.sv": "unit-cluster",
    "cn_ram_sp.sv": "unit-glb",
    "cn_secded_dec.sv": "unit-glb",
    "cn_secded_enc.sv": "unit-glb",
}

# The node glue and the mesh links are reachable only in the instance, so
# their rows name an instance case, by the first pattern the line matches.
TOP_TESTS = [
    (r"abort", "top-abort_done_clear"),
    (r"PERFORMANCE EVENTS", "top-perf_counters"),
    (r"FAULT REPORT", "top-psum_cycle_watchdog"),
    (r"pnoc|psum", "top-conv3x3_chain8"),
    (r"wnoc", "top-conv1x1_m4_row_split"),
    (r"", "top-conv3x3_eight_clusters"),
]

# fault kinds, taken in turn by the draw
KINDS = ["comparison", "logic", "arithmetic", "constant", "dropped", "mux", "index"]

SKIP = re.compile(r"^\s*(//|assert|cover|\$|`|import|module|endmodule|input|output|inout|parameter|localparam|"
                  r"typedef|logic|wire|reg|bit|int|genvar|function|task|cn_\w+\s+#?|\.)")
RESET = re.compile(r"!\s*rst_n\b")


# ==========================================================================
# LINE ANALYSIS
# ==========================================================================
def depth_map(text):
    """Parenthesis and bracket depth at every character."""
    depth, result = 0, []
    for char in text:
        if char in ")]}":
            depth -= 1
        result.append(depth)
        if char in "([{":
            depth += 1
    return result


def target_span(text):
    """Start and end of the target of the line's assignment, which no fault changes.

    The assignment operator is the first one outside parentheses. The target
    begins after an if condition, an else or a case label."""
    depths = depth_map(text)
    for match in re.finditer(r"(?<![=!<>])(<=|=)(?!=)", text):
        if depths[match.start()] != 0:
            continue
        head = text[: match.start()]
        begin = 0
        for index, char in enumerate(head):
            if depths[index] == 0 and char == ")" or (char == ":" and depths[index] == 0 and
                                                       head[index + 1: index + 2] == " "):
                begin = index + 1
        found = re.search(r"\belse\s+", head[begin:])
        if found and not re.search(r"\bif\b", head[begin + found.end():]):
            begin += found.end()
        return begin, match.end(), match.group(1)
    return 0, 0, None


def comparisons(text, free):
    out = []
    loop = re.match(r"\s*for\s*\(", text)
    for match in re.finditer(r" (==|!=|<=|>=|<|>) ", text):
        if not free(match.start() + 1):
            continue
        # One pass too many only touches an element that does not exist, and
        # a clamp gives the same value at the bound either way.
        if loop and match.group(1) in ("<", ">"):
            continue
        if "?" in text and match.group(1) in ("<", "<=", ">", ">="):
            continue
        swap = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        out.append(text[: match.start()] + f" {swap} " + text[match.end():])
    return out


def logic(text, free):
    out = []
    for pattern, swap in ((r" && ", " || "), (r" \|\| ", " && "), (r" & ", " | "), (r" \| ", " & ")):
        for match in re.finditer(pattern, text):
            if free(match.start() + 1) and not RESET.search(text[: match.start()].rstrip()[-7:]):
                out.append(text[: match.start()] + swap + text[match.end():])
    for match in re.finditer(r"!(?!=)", text):
        if free(match.start()) and not RESET.match(text, match.start()):
            out.append(text[: match.start()] + text[match.end():])
    return out


def arithmetic(text, free):
    out = []
    for pattern, swap in ((r" \+ ", " - "), (r" - ", " + ")):
        for match in re.finditer(pattern, text):
            if free(match.start() + 1):
                out.append(text[: match.start()] + swap + text[match.end():])
    return out


def bracket_map(text):
    """True inside square brackets, where a literal is an index or a width."""
    inside, result = 0, []
    for char in text:
        if char == "]":
            inside -= 1
        result.append(inside > 0)
        if char == "[":
            inside += 1
    return result


def constants(text, free):
    """Off-by-one constants: sized and plain decimal literals outside selects."""
    brackets = bracket_map(text)
    out = []
    for match in re.finditer(r"(?<![\w'.$])(\d+)'([bdh])([0-9a-fA-F]+)\b|(?<![\w'.$])(\d+)\b(?!')", text):
        if not free(match.start()) or brackets[match.start()]:
            continue
        if match.group(1):
            width, base, value = int(match.group(1)), match.group(2), match.group(3)
            number = int(value, {"b": 2, "d": 10, "h": 16}[base])
            other = number - 1 if number else number + 1
            if other >= 1 << width:
                continue
            digits = {"b": f"{other:0{len(value)}b}", "d": str(other), "h": f"{other:0{len(value)}x}"}[base]
            if value.isupper() or value.isdigit():
                digits = digits.upper()
            new = f"{width}'{base}{digits}"
        else:
            number = int(match.group(4))
            new = str(number + 1 if number == 0 else number - 1)
        out.append(text[: match.start()] + new + text[match.end():])
    return out


def dropped(text, span):
    """A nonblocking assignment left out, keeping its condition or label."""
    begin, end, operator = span
    if re.match(r"\s*default\b", text):
        return []
    if operator != "<=" or not text.rstrip().endswith(";") or text.count(";") != 1:
        return []
    if re.search(r"\bbegin\b|\bend\b", text[begin:]):
        return []
    return [text[:begin].rstrip() + (" ;" if text[:begin].strip() else ";")]


def mux(text, free):
    """Swaps the arms of a single conditional operator."""
    if text.count("?") != 1:
        return []
    depths = depth_map(text)
    question = text.index("?")
    if not free(question):
        return []
    level = depths[question]
    colon = None
    for index in range(question + 1, len(text)):
        if text[index] == ":" and depths[index] == level and text[index - 1] != ":" and \
                (index + 1 >= len(text) or text[index + 1] != ":"):
            colon = index
            break
    if colon is None:
        return []
    end = colon + 1
    while end < len(text) and not (depths[end] < level or (depths[end] == level and text[end] in ";,")):
        end += 1
    first, second = text[question + 1: colon].strip(), text[colon + 1: end].strip()
    if not first or not second or first == second:
        return []
    return [text[: question + 1] + f" {second} : {first}" + text[end:]]


def indexes(text, free, families):
    """A constant index one off, or a named index swapped for another of its family."""
    out = []
    for match in re.finditer(r"(?<=[\w\]])\[(\d+|[A-Z][A-Z0-9_]*)\]", text):
        if not free(match.start()):
            continue
        value = match.group(1)
        if value.isdigit():
            number = int(value)
            news = [str(number + 1 if number == 0 else number - 1)]
        else:
            news = sorted(families.get(value.rsplit("_", 1)[0], set()) - {value})
        for new in news:
            out.append(text[: match.start()] + f"[{new}]" + text[match.end():])
    return out


def index_families(lines):
    families = {}
    for text in lines:
        for name in re.findall(r"(?<=[\w\]])\[([A-Z][A-Z0-9]*_[A-Z0-9_]+)\]", text):
            families.setdefault(name.rsplit("_", 1)[0], set()).add(name)
    return families


def faults(text, families):
    """Every fault of each kind that the line admits."""
    span = target_span(text)

    def free(position):
        return not span[0] <= position < span[1]

    return {
        "comparison": comparisons(text, free),
        "logic": logic(text, free),
        "arithmetic": arithmetic(text, free),
        "constant": constants(text, free),
        "dropped": dropped(text, span),
        "mux": mux(text, free),
        "index": indexes(text, free, families),
    }


# ==========================================================================
# DRAW
# ==========================================================================
def unit_files(unit, only=None):
    folders, test = UNITS[unit]
    files = []
    for folder in folders:
        for name in sorted(os.listdir(folder)):
            path = os.path.join(folder, name)
            if not name.endswith(".sv") or re.search(r"_(checker|bind|if|pkg)\.sv$", name):
                continue
            if unit == "common" and name not in COMMON_TESTS:
                continue
            if only and path != only:
                continue
            files.append(path)
    return files


def sections(lines):
    """The capitalised heading above every line."""
    heading = re.compile(r"^\s*// ([A-Z][A-Z0-9 ,/-]+)$")
    current, names = "", []
    for text in lines:
        found = heading.match(text)
        if found:
            current = found.group(1).strip()
        names.append(current)
    return names


def test_for(unit, path, text, section):
    if unit == "common":
        return COMMON_TESTS[os.path.basename(path)]
    if unit == "top":
        return next(test for pattern, test in TOP_TESTS if re.search(pattern, f"{section} {text}"))
    return UNITS[unit][1]


def candidates(unit, only=None, section=None):
    rows = []
    for path in unit_files(unit, only):
        with open(path) as handle:
            lines = handle.read().splitlines()
        families = index_families(lines)
        headings = sections(lines)
        if section and section not in headings:
            raise SystemExit(f"no section {section} in {path}")
        # reset branches are left out, so the draw adds no reset-value rows
        in_reset, depth = False, 0
        for number, text in enumerate(lines, start=1):
            if in_reset:
                for token in re.findall(r"\b(begin|end)\b", text):
                    depth += 1 if token == "begin" else -1
                    if depth == 0:
                        in_reset = False
                        break
                if in_reset or not re.match(r"\s*end\s+else\b", text):
                    continue
            elif RESET.search(text) and re.search(r"\bbegin\s*$", text):
                in_reset, depth = True, 1
            elif RESET.search(text):
                continue
            if SKIP.match(text) or "//" in text or not text.strip():
                continue
            # a generate condition picks an implementation, not a behaviour
            if re.search(r"\bif\b.*\bbegin\s*:\s*g_", text):
                continue
            if section and headings[number - 1] != section:
                continue
            for kind, news in faults(text, families).items():
                news = [new for new in news if new.strip() != text.strip()]
                if news:
                    rows.append((path, number, text, kind, news, headings[number - 1]))
    return rows


def shuf(lines, seed):
    """Draws a random order with coreutils shuf on a seeded byte source."""
    source = f"/tmp/cn_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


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
    turn = 0
    for request in args.requests:
        # UNIT:COUNT, optionally :FILE and #SECTION of that file
        unit, count, *where = request.split(":", 2)
        only, section = (where[0].split("#", 1) + [None])[:2] if where else (None, None)
        pool = {f"{c[0]}:{c[1]}:{c[3]}": c for c in candidates(unit, only, section)
                if (c[0], str(c[1])) not in taken}
        if not pool:
            raise SystemExit(f"nothing to draw for {request}")
        order = [pool[key] for key in shuf(sorted(pool), args.seed)]
        queues = {kind: [c for c in order if c[3] == kind] for kind in KINDS}
        # the turn of kinds carries over from one request to the next
        picked = []
        while len(picked) < int(count) and any(queues.values()):
            queue = queues[KINDS[turn % len(KINDS)]]
            turn += 1
            while queue and (queue[0][0], str(queue[0][1])) in taken:
                queue.pop(0)
            if queue:
                choice = queue.pop(0)
                picked.append(choice)
                taken.add((choice[0], str(choice[1])))
        for path, number, text, kind, news, heading in picked:
            new_rows.append({"unit": unit, "kind": kind, "file": path, "line": str(number),
                             "old": text.strip(), "new": news[rng.randrange(len(news))].strip(),
                             "test": test_for(unit, path, text, heading)})
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for offset, row in enumerate(new_rows):
        row["id"] = str(next_id + offset)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"appended {len(new_rows)} rows to {TABLE}")
    return 0


# ==========================================================================
# RUN
# ==========================================================================
def locate(lines, row):
    """Index of the row's line: at its recorded number, or the one match near it.

    Returns the index, or a reason when the text is gone or is not unique."""
    recorded = int(row["line"]) - 1
    old = row["old"].strip()
    if 0 <= recorded < len(lines) and lines[recorded].strip() == old:
        return recorded, None
    near = [i for i in range(max(0, recorded - NEAR), min(len(lines), recorded + NEAR + 1))
            if lines[i].strip() == old]
    if len(near) == 1:
        return near[0], None
    if near:
        return None, "line ambiguous"
    anywhere = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(anywhere) == 1:
        return anywhere[0], None
    return None, "line ambiguous" if anywhere else "line gone"


def apply(row, root, target):
    """Writes the mutated file under target; returns the line number or a reason."""
    with open(os.path.join(root, row["file"])) as handle:
        lines = handle.readlines()
    index, reason = locate(lines, row)
    if index is None:
        return None, reason
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(os.path.join(target, row["file"]), "w") as handle:
        handle.writelines(lines)
    return index + 1, None


def verdict(log):
    """killed, survived or crashed, from a testbench log."""
    if not os.path.exists(log):
        return "crashed"
    with open(log, errors="replace") as handle:
        text = handle.read()
    results = re.findall(r"^(\d+) passed, (\d+) failed$", text, re.M)
    if results:
        passed, failed = map(int, results[-1])
        if failed:
            return "killed"
        return "survived" if passed else "crashed"
    # a bound assertion checker stops the simulation before the result line
    if re.search(r"%Error: .*Assertion failed", text):
        return "killed"
    return "crashed"


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        if not os.path.isfile(name):
            continue
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)


def run_one(row, build, python, build_jobs=1):
    work = os.path.join(build, "mutants", f"m{row['id']}")
    copy_tree(work)
    line, reason = apply(row, ".", work)
    if line is None:
        return reason, None, None
    # A make that calls this script puts its command-line variables, BUILD
    # among them, into the environment, so the copy's build folder is named.
    environment = dict(os.environ, MAKEFLAGS="", BUILD="build")
    if row["test"].startswith("unit-"):
        unit = row["test"][5:]
        model, log = f"build/unit/{unit}/Vtb", os.path.join(work, "build", "unit", unit, "run.log")
        command = ["make", "-s", f"unit-run-{unit}", "PLUSARGS=+stop_on_fail", f"PYTHON={python}"]
    else:
        case = row["test"][4:]
        source = os.path.join("dv/tests/cases", case)
        folder = os.path.abspath(source if os.path.isdir(source) else os.path.join(build, "cases", case))
        if not os.path.isdir(folder):
            return "no case", line, None
        model, log = "build/tb/Vtb", os.path.join(work, "build", "tb", f"{case}.log")
        command = ["bash", "-c", f"build/tb/Vtb +verilator+rand+reset+2 +verilator+seed+1 +seed=1 "
                                 f"+case={folder} > build/tb/{case}.log 2>&1"]
    # Verilator writes the same text for every generated file that does not
    # hold the mutated line, so the copy is built with the options of the
    # unmutated model and ccache supplies every object but those few.
    start = time.monotonic()
    built = subprocess.run(["make", "-s", model, f"JOBS={build_jobs}"], cwd=work,
                           capture_output=True, text=True, env=environment)
    built_at = time.monotonic()
    try:
        if built.returncode != 0:
            with open(os.path.join(work, "build_error.log"), "w") as handle:
                handle.write(built.stdout + built.stderr)
            return "no build", line, (built_at - start, 0)
        subprocess.run(command, cwd=work, capture_output=True, text=True, env=environment,
                       timeout=TIMEOUT if row["test"].startswith("unit-") else CASE_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "time-out", line, (built_at - start, time.monotonic() - built_at)
    finally:
        # the generated C++, objects and model of every copy together fill a small disk
        shutil.rmtree(os.path.join(work, os.path.dirname(model), "obj"), ignore_errors=True)
        if os.path.exists(os.path.join(work, model)):
            os.remove(os.path.join(work, model))
    return verdict(log), line, (built_at - start, time.monotonic() - built_at)


def read_ids(path, accept=lambda row: True):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {row["id"] for row in csv.DictReader(handle) if accept(row)}


def read_proofs():
    """Rows accepted as equivalent, with their proof and the killed rows it must fail on."""
    if not os.path.exists(EQUIVALENT):
        return {}
    with open(EQUIVALENT) as handle:
        return {row["id"]: row for row in csv.DictReader(handle) if row["result"] == "PASS"}


def proof_command(proof, row_id, build, python):
    options = proof["options"].split()
    if proof["tool"] == "miter":
        return [python, "dv/mutants/prove_miter.py", row_id, *options, "--build", build]
    if proof["tool"] == "eqy":
        return [python, "scripts/mutants.py", "prove", row_id, *options, "--build", build]
    return None


def run_proof(proof, row_id, build, python):
    """PASS, FAIL or a reason why the proof gave no answer, and its wall time.

    Both provers print a last line that starts with PASS or FAIL and names
    the row. Anything else, or no line in time, is no answer."""
    command = proof_command(proof, row_id, build, python)
    if command is None:
        return f"unknown tool {proof['tool']}", 0
    start = time.monotonic()
    # The prover's own solver processes are stopped with it.
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                               start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        process.communicate()
        return "no answer in time", time.monotonic() - start
    spent = time.monotonic() - start
    lines = stdout.strip().splitlines()
    last = lines[-1] if lines else ""
    if last.startswith(f"PASS mutant {row_id}:") and process.returncode == 0:
        return "PASS", spent
    if re.match(rf"FAIL mutant {row_id}: FAIL\b", last) and process.returncode != 0:
        return "FAIL", spent
    return f"no answer ({last or stderr.strip()[-200:]})", spent


def check_proofs(proofs, build, python):
    """Each row's proof must pass and the same proof of each of its controls must fail.

    Controls shared by several rows are proved once."""
    answers = {}
    results = {}
    for row_id, proof in proofs.items():
        notes = []
        good = True
        for target in [row_id] + proof["controls"].split():
            key = (proof["tool"], proof["options"], target)
            if key not in answers:
                answers[key] = run_proof(proof, target, build, python)
            outcome, spent = answers[key]
            expected = "PASS" if target == row_id else "FAIL"
            good = good and outcome == expected
            notes.append(f"{'proof' if target == row_id else 'control ' + target} {outcome} {spent:.0f} s")
        results[row_id] = (good, ", ".join(notes))
    return results


def reach(row):
    """The folders and files whose change puts the row in the CI selection.

    They are the RTL folder of the row's unit and its test: the unit's
    testbench folder with the shared files of dv/unit, or the instance
    testbench with the row's case."""
    paths = list(UNITS[row["unit"]][0])
    if row["test"].startswith("unit-"):
        paths.append(f"dv/unit/{row['test'][5:]}")
        paths += [path for path in glob.glob("dv/unit/*") if os.path.isfile(path)]
    else:
        case = row["test"][4:]
        paths += ["dv/tb", f"dv/tests/cases/{case}", f"dv/tests/cases/{case}.json"]
    return paths


def changed_rows(rows):
    """The CI selection: every row whose unit RTL or test changed since the last full run, and the sample.

    The sample is the first row of every unit testbench and the first
    instance row, so that each kind of model is built and run every time.
    Returns None when the commit of the last full run cannot be read or
    compared."""
    try:
        with open(FULL_RUN) as handle:
            fields = handle.readline().split()
    except OSError as error:
        print(f"FAIL {FULL_RUN}: {error.strerror}")
        return None
    if not fields or not re.fullmatch(r"[0-9a-f]{7,40}", fields[0]):
        print(f"FAIL {FULL_RUN}: the first line must start with the commit of the last full run")
        return None
    commit = fields[0]
    result = subprocess.run(["git", "diff", "--name-only", commit, "--"], capture_output=True, text=True)
    if result.returncode != 0:
        print(f"FAIL git diff against {commit}: {result.stderr.strip()}")
        return None
    changed = result.stdout.split()
    sample, seen = set(), set()
    for row in read_table():
        kind = row["test"] if row["test"].startswith("unit-") else "top"
        if kind not in seen:
            seen.add(kind)
            sample.add(row["id"])
    picked, reasons = [], {}
    for row in rows:
        touched = sorted({path for path in changed for prefix in reach(row)
                          if path == prefix or path.startswith(prefix.rstrip("/") + "/")})
        if touched:
            reasons[row["id"]] = f"changed: {' '.join(touched[:3])}{' ...' if len(touched) > 3 else ''}"
        elif row["id"] in sample:
            reasons[row["id"]] = "sample"
        else:
            continue
        picked.append(row)
    left = sorted((row["id"] for row in rows if row["id"] not in reasons), key=int)
    print(f"CI selection against the last full run at {commit}: {len(picked)} of {len(rows)} rows")
    for row in picked:
        print(f"  row {row['id']:>3} {row['test']:<28} {reasons[row['id']]}")
    print(f"  not run here, only by make mutants: rows {', '.join(left) if left else 'none'}", flush=True)
    return picked


def worker_counts(jobs, instance_rows, unit_rows):
    """Concurrent instance rows, compile jobs of each, and concurrent unit rows.

    An instance model takes several GB while it compiles, so at most three
    are built at once. Each takes two compile jobs and the unit rows share
    the cores that are left."""
    instance_workers = min(3, max(1, jobs // 4), instance_rows) if instance_rows else 0
    build_jobs = 2 if jobs >= 2 else 1
    unit_workers = max(1, jobs - 2 * instance_workers) if unit_rows else 0
    return instance_workers, build_jobs, unit_workers


def run(args):
    table = read_table()
    if args.all:
        rows = [row for row in table if not args.units or row["unit"] in args.units]
    else:
        rows = [row for row in table
                if row["test"].startswith("top-") == args.instance and (not args.units or row["unit"] in args.units)]
    if args.ids:
        order = args.ids.split(",")
        rows = sorted((row for row in rows if row["id"] in order), key=lambda row: order.index(row["id"]))
    if args.changed:
        rows = changed_rows(rows)
        if rows is None:
            return 1
    if not rows:
        print("no mutant rows for the given units")
        return 1
    waived = read_ids(WAIVERS)
    proofs = read_proofs()
    equivalent = set(proofs)
    listed = read_ids(OPEN)
    failures = 0
    checks = 0
    if len(waived) > MAX_WAIVERS:
        print(f"FAIL {WAIVERS}: {len(waived)} waivers, at most {MAX_WAIVERS}")
        failures += 1
        checks += 1
    stale = sorted((listed | waived | equivalent) - {row["id"] for row in table}, key=int)
    if stale:
        print(f"FAIL rows {', '.join(stale)} are listed as open, waived or equivalent but are not in the table")
        failures += 1
        checks += 1
    python = args.python or sys.executable
    instance_rows = [row for row in rows if row["test"].startswith("top-")]
    unit_rows = [row for row in rows if not row["test"].startswith("top-")]
    instance_workers, build_jobs, unit_workers = worker_counts(args.jobs, len(instance_rows), len(unit_rows))
    instance_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, instance_workers))
    unit_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, unit_workers))
    # instance rows first, because their builds and cases take longest
    selected = {row["id"] for row in rows}
    proof_future = unit_pool.submit(check_proofs, {i: p for i, p in proofs.items() if i in selected}, args.build,
                                    python)
    futures = {instance_pool.submit(run_one, row, args.build, python, build_jobs): row for row in instance_rows}
    futures.update({unit_pool.submit(run_one, row, args.build, python): row for row in unit_rows})
    counts = {}
    # each result is printed as it comes, so a stopped run still shows its rows
    for future in concurrent.futures.as_completed(futures):
        row = futures[future]
        outcome, line, times = future.result()
        if outcome == "survived" and row["id"] in equivalent:
            proved, proof_note = proof_future.result()[row["id"]]
            status = "proved" if proved else "proof failed"
            note = f" ({proof_note})"
        elif outcome == "survived" and row["id"] in waived:
            status, note = "waived", ""
        elif outcome == "survived" and row["id"] in listed:
            status, note = "open", f" (listed in {OPEN})"
        elif outcome == "killed" and row["id"] in listed:
            status, note = "killed", f" (listed as open, remove it from {OPEN})"
        elif outcome == "killed" and row["id"] in waived | equivalent:
            status, note = "contradicted", " (killed, so its waiver or proof is wrong)"
        elif outcome in ("line gone", "line ambiguous"):
            status, note = outcome, f": {row['old']}"
        else:
            status, note = outcome, ""
        failures += 0 if status in ACCEPTED else 1
        where = f"{row['file']}:{line or row['line']}"
        spent = f" (build {times[0] / 60:.1f} min, test {times[1] / 60:.1f} min)" if times else ""
        print(f"mutant {row['id']:>3} {row['unit']:<8} {status:<14} {where}{spent}{note}", flush=True)
        group = status if status in ACCEPTED else "other"
        counts.setdefault(row["unit"], {}).setdefault(group, 0)
        counts[row["unit"]][group] += 1
    for pool in (instance_pool, unit_pool):
        pool.shutdown()
    groups = [*ACCEPTED, "other"]
    total = {group: sum(unit.get(group, 0) for unit in counts.values()) for group in groups}
    print(f"{'unit':<8} {'rows':>5} " + " ".join(f"{group:>7}" for group in groups))
    for unit in sorted(counts):
        print(f"{unit:<8} {sum(counts[unit].values()):>5} " + " ".join(f"{counts[unit].get(g, 0):>7}" for g in groups))
    print(f"{'table':<8} {len(rows):>5} " + " ".join(f"{total[g]:>7}" for g in groups))
    print(f"{len(rows) + checks - failures} passed, {failures} failed")
    return 1 if failures else 0


# ==========================================================================
# PROVE
# ==========================================================================
def prove(args):
    row = next(r for r in read_table() if r["id"] == args.id)
    work = os.path.abspath(os.path.join(args.build, "mutants", f"eqy{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, os.path.dirname(row["file"])))
    line, reason = apply(row, ".", work)
    if line is None:
        print(f"mutant {row['id']}: {reason}")
        return 1
    with open(row["file"]) as handle:
        top = re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
    gold, gate = os.path.join(work, "gold.sv"), os.path.join(work, "gate.sv")
    shutil.copy(row["file"], gold)
    shutil.move(os.path.join(work, row["file"]), gate)
    package_files = ["rtl/common/cn_pkg.sv", "rtl/dma/cn_dma_pkg.sv", "rtl/ppu/cn_ppu_pkg.sv"]
    # the other modules of the unit and of rtl/common, unchanged in both designs
    neighbours = sorted(set(glob.glob("rtl/common/*.sv") + glob.glob(os.path.join(os.path.dirname(row["file"]), "*.sv"))))
    neighbours = [f for f in neighbours if f != row["file"] and f not in package_files
                  and not re.search(r"_(checker|bind|if)\.sv$", f)]
    packages = " ".join(os.path.abspath(p) for p in package_files + neighbours)
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        for name, source in (("gold", gold), ("gate", gate)):
            handle.write(f"[{name}]\nread_slang {packages} {source} --top {top}\nprep -top {top}\n\n")
        # A fault that changes an internal net but never the outputs is proved
        # on the ports alone, with every net of the module left unmatched.
        if args.ports_only:
            with open(row["file"]) as source:
                nets = sorted(set(re.findall(r"^\s*logic\s*(?:\[[^]]*\]\s*)*(\w+)", source.read(), re.M)))
            handle.write("[match *]\n" + "".join(f"gold-nomatch {n}\ngate-nomatch {n}\n" for n in nets) + "\n")
        handle.write("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, capture_output=True, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = re.findall(r"DONE \((\w+), rc=\d+\)", result.stdout)
    verdict = status[-1] if status else "ERROR"
    if verdict == "PASS" and result.returncode == 0:
        print(f"PASS mutant {row['id']}: equivalent on the ports of {top}")
        return 0
    print(f"FAIL mutant {row['id']}: {verdict} on the ports of {top}, see {work}/eqy.log")
    return 1


def check(args):
    """Every row's recorded line holds its text, so a moved line fails here and not after the builds."""
    failures = 0
    rows = read_table()
    sources = {}
    for row in rows:
        if row["file"] not in sources:
            with open(row["file"]) as handle:
                sources[row["file"]] = handle.readlines()
        index, reason = locate(sources[row["file"]], row)
        if index is None:
            print(f"FAIL mutant {row['id']}: {reason} in {row['file']}: {row['old']}")
            failures += 1
        elif index + 1 != int(row["line"]):
            print(f"FAIL mutant {row['id']}: recorded at {row['file']}:{row['line']}, found at line {index + 1}")
            failures += 1
    print(f"mutant table: {len(rows) - failures} rows at their lines, {failures} moved or gone")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("requests", nargs="+", help="UNIT:COUNT[:FILE[#SECTION]]")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--python", help="interpreter passed to make as PYTHON")
    run_parser.add_argument("--instance", action="store_true", help="the rows caught by instance cases")
    run_parser.add_argument("--all", action="store_true", help="every row, instance and unit rows together")
    run_parser.add_argument("--ids", help="comma-separated row ids")
    run_parser.add_argument("--changed", action="store_true",
                            help="only the rows whose unit RTL or test changed since the last full run, and the sample")
    run_parser.add_argument("units", nargs="*")
    sub.add_parser("check", help="every row's recorded line holds its text")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--build", default="build")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--ports-only", action="store_true", help="match the ports only, for a pipelined module")
    args = parser.parse_args()
    sys.exit({"draw": draw, "run": run, "check": check, "prove": prove}[args.command](args))


if __name__ == "__main__":
    main()
