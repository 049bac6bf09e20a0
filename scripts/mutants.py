#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv and run each against its test on a copy."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import time

from run_tests import read_known

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "dv/mutants/mutants.tsv"
MAX_WAIVED = 2
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\(!", "("),
    (r" \^ ", " | "),
    (r"'0", "'1"),
]
CONTROL_WORDS = ("if (", "valid", "ready", "state", "count", "cnt", "ptr", "credit", "seq", "ack",
                 "nak", "take", "_en", "flush", "replay", "last", "first", "som", "eom")


def candidate_lines(path):
    lines = []
    in_asserts = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if "ASSERTIONS" in stripped or stripped.startswith("`ifndef SYNTHESIS"):
                in_asserts = True
            if in_asserts and stripped.startswith("endmodule"):
                in_asserts = False
            if in_asserts or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(input|output|logic|typedef|localparam|parameter|module|import|`)", stripped):
                continue
            code = stripped.split("//", 1)[0]
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if any(word in code for word in CONTROL_WORDS) else "data"
                    mutated = text.rstrip("\n").replace(
                        re.search(pattern, text).group(0), replacement, 1)
                    lines.append((number, kind, text.rstrip("\n"), mutated))
                    break
    return lines


def shuf_pick(items, count, seed):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write(random.Random(seed).randbytes(1 << 16))
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    os.unlink(source.name)
    return [items[int(x)] for x in out.split()]


def read_table():
    path = os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def write_table(rows):
    path = os.path.join(ROOT, TABLE)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree "
                     "and run against its test. Drawn by scripts/mutants.py draw; rows are only added.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    candidates = []
    for path in args.files:
        candidates += [(path, *c) for c in candidate_lines(path) if (path, str(c[0])) not in taken]
    control = [c for c in candidates if c[2] == "control"]
    data = [c for c in candidates if c[2] == "data"]
    n_control = (args.count + 1) // 2
    picked = shuf_pick(control, n_control, args.seed)
    picked += shuf_pick(data, args.count - len(picked), args.seed + 1)
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for path, number, kind, old, new in picked:
        rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number, "kind": kind,
                     "old": old.strip(), "new": new.strip(), "test": args.test, "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} rows for {args.unit}")


def apply_and_run(row, build_jobs):
    work = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return row, "GONE", "line no longer in the file: the row leaves the table and a new one is drawn"
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    result = subprocess.run(
        [sys.executable, os.path.join(work, "scripts", "run_tests.py"), "--root", work,
         "--test", row["test"], "--jobs", "1", "--build-jobs", str(build_jobs), "--known", "/dev/null"],
        capture_output=True, text=True)
    output = result.stdout
    if "build failed" in output:
        return row, "NOBUILD", "mutant does not build"
    if "wall-clock time-out" in output:
        return row, "TIMEOUT", "wall-clock time-out is no kill"
    if result.returncode != 0:
        return row, "KILLED", ""
    return row, "SURVIVED", ""


def run(args):
    enabled_path = os.path.join(ROOT, "dv/mutants/enabled.list")
    enabled = set()
    if os.path.exists(enabled_path):
        with open(enabled_path) as handle:
            enabled = {l.split("#", 1)[0].strip() for l in handle if l.split("#", 1)[0].strip()}
    rows = [r for r in read_table() if r["unit"] in enabled and (not args.unit or r["unit"] == args.unit)]
    if not rows:
        print("no mutant rows enabled")
        print("0 passed, 1 failed")
        return 1
    if not args.unit:
        left_out = [r["id"] for r in read_table() if r["unit"] not in enabled]
        if left_out:
            print(f"NOT RUN  mutants {' '.join(left_out)}: their units are not in dv/mutants/enabled.list")
    # A survivor listed in dv/known_failures.list as mutant_<id> is reported but does not fail the run;
    # each such line has its reason in doc/known_issues.rst
    known = read_known(os.path.join(ROOT, "dv/known_failures.list"))
    passed = failed = 0
    listed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, note, seconds in pool.map(lambda r: timed(apply_and_run, r, args.build_jobs), rows):
            # A survivor whose waiver is an equivalence proof passes only when the proof runs again
            if status == "SURVIVED" and is_proof(row["waiver"]):
                proved, note = run_proof(row)
                status = "PROVED" if proved else "UNPROVED"
            ok = status in ("KILLED", "PROVED") or (status == "SURVIVED" and bool(row["waiver"])
                                                    and not is_proof(row["waiver"]))
            if not ok and status == "SURVIVED" and f"mutant_{row['id']}" in known:
                listed.append(row["id"])
                status = "KNOWN"
            else:
                passed += int(ok)
                failed += int(not ok)
            print(f"{status:8s} mutant {row['id']:>3} {row['unit']} {row['file']}:{row['line']} "
                  f"by {row['test']} ({seconds:.0f} s) {note}"
                  f"{' waived: ' + row['waiver'] if row['waiver'] else ''}", flush=True)
    if listed:
        print(f"surviving mutants listed in doc/known_issues.rst: {' '.join(sorted(listed, key=int))}")

    # A waiver that is not an equivalence proof counts against the limit of two
    waived = [r["id"] for r in read_table() if r["waiver"] and not is_proof(r["waiver"])]
    print(f"waived mutants: {' '.join(waived) or 'none'} ({len(waived)} of at most {MAX_WAIVED})")
    if len(waived) > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} mutants are waived")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def is_proof(text):
    return text.startswith("equivalent") and "proved by" in text


def proof_command(text):
    match = re.search(r"proved by scripts/mutants\.py ((equiv|prove) [^()]*?)\s*\((eqy|sby)\)", text)
    if not match or {"equiv": "eqy", "prove": "sby"}[match.group(2)] != match.group(3):
        return None
    return shlex.split(match.group(1))


def run_proof(row):
    """Run the eqy or SymbiYosys proof named in a row's waiver; a proof that does not close fails the row."""
    command = proof_command(row["waiver"])
    if not command:
        return False, "no proof command in the waiver"
    tool = "eqy" if command[0] == "equiv" else "sby"
    result = subprocess.run([sys.executable, os.path.abspath(__file__)] + command, cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        return False, f"{tool} did not prove it: " + " ".join(command)
    return True, "proved equivalent again: " + " ".join(command)


def timed(function, *args):
    start = time.time()
    return (*function(*args), time.time() - start)


def equiv(args):
    row = next(r for r in read_table() if r["id"] == str(args.id))
    work = os.path.join(ROOT, "build", "mutants", f"eqy{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    with open(os.path.join(ROOT, row["file"])) as handle:
        gold = handle.read().split("\n")
    gate = mutated_text(row)
    if gate is None:
        print("line no longer in the file")
        return 1
    for name, text in (("gold.sv", gold), ("gate.sv", gate)):
        with open(os.path.join(work, name), "w") as handle:
            handle.write("\n".join(text))
    others = " ".join(os.path.join(ROOT, f) for f in args.files)
    script = ""
    for side in ("gold", "gate"):
        script += (f"[{side}]\nread_slang -D SYNTHESIS --ignore-assertions {others} {side}.sv --top {args.top}\n"
                   f"prep -top {args.top}\n")
        # Registers loaded alike in several submodules become one, so that a fault masked by a
        # mode register of the enclosing module can be proved at its boundary
        if args.merge:
            script += "flatten\nopt_merge -share_all\nopt_clean\n"
        script += "\n"
    if args.nomatch:
        script += f"[match {args.top}]\n"
        for pattern in args.nomatch:
            script += f"gold-nomatch {pattern}\ngate-nomatch {pattern}\n"
        script += "\n"
    # Yosys sat settles most partitions at once; the rest go to SymbiYosys
    script += f"[strategy sat]\nuse sat\ndepth {args.depth}\ntimeout 60\n\n"
    script += f"[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc bitwuzla\n"
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        handle.write(script)
    # Yosys abc can hang under a long TMPDIR
    result = subprocess.run(["eqy", "-j", str(args.jobs), "-f", "mutant.eqy"], cwd=work, capture_output=True,
                            text=True, env=dict(os.environ, TMPDIR="/tmp"))
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"mutant {row['id']}: {'proved equivalent' if proved else 'not proved equivalent'} by eqy")
    return 0 if proved else 1


def mutated_text(row):
    """The row's file with the row applied, or None when its old text is gone."""
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[index] = lines[index][: len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    return lines


def sby_passed(workdir):
    """True when an SBY task ended in PASS, and a prove task also by a full proof."""
    log_path = os.path.join(workdir, "logfile.txt")
    config_path = os.path.join(workdir, "config.sby")
    if not os.path.exists(log_path) or not os.path.exists(config_path):
        return False
    with open(log_path) as handle:
        log = handle.read()
    with open(config_path) as handle:
        modes = re.findall(r"^mode\s+(\w+)", handle.read(), re.M)
    if not re.search(r"DONE \(PASS, rc=0\)", log):
        return False
    if modes and modes[-1] == "prove":
        return bool(re.search(r"successful proof by k-induction|\(abc pdr\) returned PASS", log))
    return True


def sby_tasks(path):
    """Task names of an .sby file, or [""] when it has none."""
    tasks = []
    section = ""
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text.startswith("["):
                section = text
            elif section == "[tasks]" and text:
                tasks += text.split(":", 1)[0].split() if ":" in text else text.split()[:1]
    return tasks or [""]


def prove(args):
    """Prove a survivor equivalent with SymbiYosys harnesses that compare the module and its mutated copy.

    The copy is the row's file with the row applied and the module renamed to <module>_mutant, written
    next to the original in a copy of rtl/. Every task of every named .sby file must pass.
    """
    row = next((r for r in read_table() if r["id"] == str(args.id)), None)
    if row is None:
        print(f"no mutant {args.id} in the table")
        return 1
    if not shutil.which("sby"):
        print("sby not found on PATH")
        return 1
    work = os.path.join(ROOT, "build", "mutants", f"sby{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    lines = mutated_text(row)
    if lines is None:
        print("line no longer in the file")
        return 1
    modules = [i for i, text in enumerate(lines) if re.match(r"module\s+\w+", text)]
    if len(modules) != 1:
        print(f"{row['file']} must hold exactly one module")
        return 1
    name = re.match(r"module\s+(\w+)", lines[modules[0]]).group(1)
    lines[modules[0]] = lines[modules[0]].replace(name, name + "_mutant", 1)
    stem, ext = os.path.splitext(row["file"])
    with open(os.path.join(work, stem + "_mutant" + ext), "w") as handle:
        handle.write("\n".join(lines))

    # Every task of every file runs as its own sby process, at most --jobs at once
    failed = 0
    runs = []
    for sby in args.sby:
        folder = os.path.dirname(sby)
        if not os.path.exists(os.path.join(ROOT, sby)):
            print(f"{sby}: missing")
            failed += 1
            continue
        if not os.path.exists(os.path.join(work, folder)):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
        runs += [(sby, task) for task in sby_tasks(os.path.join(ROOT, sby))]

    def run_task(entry):
        sby, task = entry
        base = os.path.splitext(os.path.basename(sby))[0]
        prefix = os.path.join(work, "sby", f"{base}.{task or 'all'}", base)
        os.makedirs(os.path.dirname(prefix), exist_ok=True)
        command = ["sby", "-f", "-j", "1", os.path.basename(sby)] + ([task] if task else []) + ["--prefix", prefix]
        # Yosys abc can hang under a long TMPDIR. A task still running at the limit is stopped with its
        # solvers and fails.
        process = subprocess.Popen(command, cwd=os.path.join(work, os.path.dirname(sby)),
                                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                   env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
        try:
            process.wait(timeout=args.limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return entry, False, f"still running after {args.limit} s"
        return entry, sby_passed(f"{prefix}_{task}" if task else prefix), ""

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for (sby, task), ok, note in pool.map(run_task, runs):
            print(f"{sby}: {task or 'all'} {'PASS' if ok else 'FAIL'} {note}".rstrip())
            failed += int(not ok)
    proved = failed == 0
    print(f"mutant {row['id']}: {'proved equivalent' if proved else 'not proved equivalent'} by sby")
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--unit", required=True)
    p_draw.add_argument("--test", required=True)
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--seed", type=int, default=7)
    p_draw.add_argument("files", nargs="+")
    p_run = sub.add_parser("run")
    p_run.add_argument("--unit", default="")
    p_run.add_argument("--jobs", type=int, default=4, help="mutant copies built and run side by side")
    p_run.add_argument("--build-jobs", type=int, default=2, help="C++ build jobs of each copy")
    p_equiv = sub.add_parser("equiv", help="prove a survivor equivalent with eqy")
    p_equiv.add_argument("id", type=int)
    p_equiv.add_argument("--top", required=True)
    p_equiv.add_argument("--depth", type=int, default=4)
    p_equiv.add_argument("--jobs", type=int, default=2)
    p_equiv.add_argument("--files", nargs="*", default=[], help="other sources the module needs, packages first")
    p_equiv.add_argument("--merge", action="store_true", help="flatten and merge identical registers")
    p_equiv.add_argument("--nomatch", nargs="*", default=[], help="nets eqy must not match between the designs")
    p_prove = sub.add_parser("prove", help="prove a survivor equivalent with SymbiYosys")
    p_prove.add_argument("id", type=int)
    p_prove.add_argument("sby", nargs="+", help=".sby files of the proof, each run in a copy of its folder")
    p_prove.add_argument("--jobs", type=int, default=2, help="SBY tasks run side by side")
    p_prove.add_argument("--limit", type=int, default=1800, help="seconds before a task fails")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv, "prove": prove}[args.cmd](args)


if __name__ == "__main__":
    sys.exit(main())
