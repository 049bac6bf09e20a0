#!/usr/bin/env python3
"""Build and run the self-checking simulations listed in dv/tests.list."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O3",
    # Hot code at -O1; rarely run code (constructors, coverage tables) stays at the -O0 default, because
    # -O1 on the top-level testbench's largest constructor takes longer than the rest of the build
    "-MAKEFLAGS", "OPT_FAST=-O1", "rtl/lint.vlt",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
FAIL_MARKS = ("TEST FAILED", "Assertion failed", "%Error", "%Fatal")

_build_locks = {}
_build_locks_guard = threading.Lock()


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            fixed = {k: int(v) for k, v in (f.split("=", 1) for f in fields[3:] if re.match(r"(seed|phy_dly)=\d+$", f))}
            gen = [f for f in fields[3:] if not re.match(r"(seed|phy_dly)=\d+$", f) and not f.startswith("+")]
            plusargs = [f for f in fields[3:] if f.startswith("+")]
            # An entry named test.tag runs test with the seed and channel delay fixed in its line
            tests.append({"name": fields[0], "plusarg": fields[0].split(".", 1)[0], "top": fields[1],
                          "flist": fields[2], "gen": gen, "plusargs": plusargs, "seed": fixed.get("seed"),
                          "phy_dly": fixed.get("phy_dly")})
    return tests


def read_known(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()}


def source_files(root, flist):
    files = []
    with open(os.path.join(root, flist)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].split("#", 1)[0].strip()
            if line.startswith("-f "):
                files += source_files(root, line[3:].strip())
            elif line and not line.startswith(("-", "+")):
                files.append(line)
    return [flist, *files]


def build_flags(coverage):
    return VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])


def build(test, root, build_root, jobs, coverage=False):
    flags = build_flags(coverage)
    key = hashlib.sha1(f"{test['top']}:{test['flist']}:{int(coverage)}".encode()).hexdigest()[:8]
    digest = hashlib.sha1(" ".join(flags).encode())
    listed = source_files(root, test["flist"])
    folders = sorted({os.path.dirname(path) for path in listed})
    included = [os.path.join(folder, name) for folder in folders
                for name in sorted(os.listdir(os.path.join(root, folder))) if name.endswith(".svh")]
    for path in listed + included + ["rtl/lint.vlt"]:
        with open(os.path.join(root, path), "rb") as handle:
            digest.update(handle.read())
    mdir = os.path.join(build_root, "obj", f"{test['top']}_{key}")
    with _build_locks_guard:
        lock = _build_locks.setdefault(mdir, threading.Lock())
    with lock:
        binary = os.path.join(mdir, "sim")
        stamp = os.path.join(mdir, "ok")
        if os.path.exists(stamp) and open(stamp).read() == digest.hexdigest():
            return binary, None
        os.makedirs(mdir, exist_ok=True)
        cmd = ["verilator", *flags, "-f", test["flist"], "--top-module", test["top"],
               "-Mdir", mdir, "-o", "sim", "-j", str(jobs)]
        log = os.path.join(mdir, "build.log")
        with open(log, "w") as out:
            result = subprocess.run(cmd, cwd=root, stdout=out, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return None, log
        with open(stamp, "w") as handle:
            handle.write(digest.hexdigest())
        return binary, None


def run_one(test, args, root, build_root, built):
    start = time.time()
    binary, build_log = built[(test["top"], test["flist"])]
    if binary is None:
        return test["name"], "FAIL", f"build failed, see {os.path.relpath(build_log, root)}", time.time() - start
    seed = args.seed if test["seed"] is None else test["seed"]
    phy_dly = args.phy_dly if test["phy_dly"] is None else test["phy_dly"]
    run_dir = run_folder(test, args, build_root)
    os.makedirs(run_dir, exist_ok=True)
    log_path = os.path.join(run_dir, "sim.log")
    coverage_file = os.path.join(run_dir, "coverage.dat")
    if os.path.exists(coverage_file):
        os.unlink(coverage_file)
    with open(log_path, "w") as log:
        if test["gen"]:
            gen = [sys.executable, os.path.join(root, test["gen"][0]), *test["gen"][1:],
                   "--seed", str(seed), "--out", run_dir]
            result = subprocess.run(gen, cwd=root, stdout=log, stderr=subprocess.STDOUT)
            if result.returncode != 0:
                return test["name"], "FAIL", "vector generator failed", time.time() - start
        cmd = [binary, f"+TEST={test['plusarg']}", f"+SEED={seed}", f"+PHY_DLY={phy_dly}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}", *test["plusargs"]]
        if args.coverage:
            cmd.append(f"+verilator+coverage+file+{coverage_file}")
        try:
            result = subprocess.run(cmd, cwd=run_dir, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            return test["name"], "FAIL", f"wall-clock time-out after {args.timeout} s", time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    for line in text.splitlines():
        if line.startswith("RESULT "):
            print(f"  {test['name']}: {line}", flush=True)
    if code == 0 and "TEST PASSED" in text and not any(mark in text for mark in FAIL_MARKS):
        return test["name"], "PASS", "", time.time() - start
    reason = next((l for l in text.splitlines() if any(m in l for m in FAIL_MARKS)), f"exit code {code}")
    return test["name"], "FAIL", reason.strip()[:200], time.time() - start


def run_folder(test, args, build_root):
    seed = args.seed if test["seed"] is None else test["seed"]
    phy_dly = args.phy_dly if test["phy_dly"] is None else test["phy_dly"]
    return os.path.join(build_root, "run", f"{test['name']}_s{seed}_d{phy_dly}")


def build_all(tests, args, root, build_root):
    """Build each distinct testbench once, the top level first, before any test runs."""
    wanted = {}
    for test in tests:
        wanted.setdefault((test["top"], test["flist"]), test)
    order = sorted(wanted, key=lambda key: key[0] != "tb_top")
    workers = max(1, min(args.jobs, len(order)))
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(build, wanted[key], root, build_root, args.build_jobs, args.coverage): key
                   for key in order}
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            built[key] = future.result()
            print(f"built {key[0]} ({'ok' if built[key][0] else 'FAILED'})", flush=True)
    return built


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="", help="comma-separated test names; all when empty")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--phy-dly", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--build-jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--root", default=ROOT)
    parser.add_argument("--build-root", default="")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and covergroup coverage and keep a coverage file per run")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    build_root = os.path.abspath(args.build_root or os.path.join(root, "build", "test"))
    tests = read_list(os.path.join(root, args.list))
    known = read_known(os.path.join(root, args.known))
    if args.test:
        wanted = args.test.split(",")
        missing = [name for name in wanted if name not in {t["name"] for t in tests}]
        if missing:
            print(f"unknown test: {' '.join(missing)}")
            print("0 passed, 1 failed")
            return 1
        tests = [t for t in tests if t["name"] in wanted]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    start = time.time()
    built = build_all(tests, args, root, build_root)
    print(f"builds took {time.time() - start:.0f} s", flush=True)

    # Top-level tests run longest, so they start first
    tests = sorted(tests, key=lambda t: t["top"] != "tb_top")
    manifest = os.path.join(build_root, "coverage_runs.txt")
    if os.path.exists(manifest):
        os.unlink(manifest)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args, root, build_root, built) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, status, reason, seconds = future.result()
            if status == "FAIL" and name in known:
                status = "KNOWN"
            results.append((name, status))
            print(f"{status:5s} {name} ({seconds:.0f} s) {reason}", flush=True)

    # The coverage target merges the files of a complete coverage run only
    if args.coverage and not args.test:
        status = dict(results)
        with open(manifest, "w") as handle:
            for test in tests:
                path = os.path.join(run_folder(test, args, build_root), "coverage.dat")
                handle.write(f"{path}\t{status[test['name']]}\n")

    passed = sum(1 for _, s in results if s == "PASS")
    failed = sum(1 for _, s in results if s == "FAIL")
    known_failed = [n for n, s in results if s == "KNOWN"]
    if known_failed:
        print(f"known failures, listed in doc/known_issues.rst: {' '.join(sorted(known_failed))}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
