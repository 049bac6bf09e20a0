#!/usr/bin/env python3
"""Run the top-level tests of dv/tests.list over a range of seeds and print a test-by-seed table."""

import argparse
import concurrent.futures
import copy
import os
import sys

import run_tests

MARKS = {"PASS": "pass", "FAIL": "FAIL", "KNOWN": "known"}


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds += range(int(low), int(high or low) + 1)
    return seeds


def read_results(path):
    results = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                name, seed, status, reason = (line.rstrip("\n").split("\t") + ["", "", "", ""])[:4]
                if name:
                    results[(name, int(seed))] = (status, reason)
    return results


def print_table(tests, seeds, results):
    names = [t["name"] for t in tests]
    width = max(len(n) for n in names)
    print(f"{'test':{width}s} " + " ".join(f"{s:>5d}" for s in seeds))
    for test in tests:
        cells = []
        for seed in seeds:
            if test["seed"] is not None and seed != seeds[0]:
                cells.append(f"{'':>5s}")
                continue
            key = (test["name"], test["seed"] if test["seed"] is not None else seed)
            status = results.get(key, ("-", ""))[0]
            cells.append(f"{MARKS.get(status, status):>5s}")
        fixed = f"  (seed {test['seed']} only)" if test["seed"] is not None else ""
        print(f"{test['name']:{width}s} " + " ".join(cells) + fixed)
    failed = sorted((k, v) for k, v in results.items() if v[0] != "PASS" and k[0] in names)
    if failed:
        print("\nfailing runs:")
        for (name, seed), (status, reason) in failed:
            print(f"  {name} seed {seed}: {MARKS.get(status, status)} {reason}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="1-10", help="seeds as ranges and lists, for example 1-10 or 2,5")
    parser.add_argument("--top", default="tb_top")
    parser.add_argument("--test", default="", help="comma-separated test names; every test of --top when empty")
    parser.add_argument("--phy-dly", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--build-root", default="")
    parser.add_argument("--table-only", action="store_true", help="print the table of earlier runs and exit")
    args = parser.parse_args()
    args.coverage = False

    root = run_tests.ROOT
    build_root = os.path.abspath(args.build_root or os.path.join(root, "build", "sweep"))
    tests = [t for t in run_tests.read_list(os.path.join(root, args.list)) if t["top"] == args.top]
    if args.test:
        wanted = args.test.split(",")
        missing = [name for name in wanted if name not in {t["name"] for t in tests}]
        if missing:
            print(f"unknown test: {' '.join(missing)}")
            return 1
        tests = [t for t in tests if t["name"] in wanted]
    known = run_tests.read_known(os.path.join(root, args.known))
    seeds = parse_seeds(args.seeds)
    result_file = os.path.join(build_root, "sweep_results.tsv")
    results = read_results(result_file)
    if args.table_only:
        print_table(tests, seeds, results)
        return 0

    built = run_tests.build_all(tests, args, root, build_root)

    # Seed by seed, so that the first seeds are complete early; a fixed-seed line runs once
    runs = []
    for seed in seeds:
        for test in tests:
            if test["seed"] is not None and seed != seeds[0]:
                continue
            run_args = copy.copy(args)
            run_args.seed = seed
            runs.append((test, run_args))

    os.makedirs(build_root, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, test, run_args, root, build_root, built): (test, run_args)
                   for test, run_args in runs}
        for future in concurrent.futures.as_completed(futures):
            test, run_args = futures[future]
            name, status, reason, seconds = future.result()
            seed = test["seed"] if test["seed"] is not None else run_args.seed
            # a failing seed listed as its own line (name.sN) counts as known too
            if status == "FAIL" and (name in known or f"{name}.s{seed}" in known):
                status = "KNOWN"
            results[(name, seed)] = (status, reason)
            with open(result_file, "a") as handle:
                handle.write(f"{name}\t{seed}\t{status}\t{reason}\n")
            print(f"{status:5s} {name} seed {seed} ({seconds:.0f} s) {reason}", flush=True)

    print()
    print_table(tests, seeds, results)
    names = {t["name"] for t in tests}
    return 1 if any(v[0] == "FAIL" for k, v in results.items() if k[0] in names) else 0


if __name__ == "__main__":
    sys.exit(main())
