#!/usr/bin/env python3
"""Merge the coverage files of the last full make test run and check the sign-off targets."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

from run_tests import read_known

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
WAIVERS = "dv/coverage_waivers.txt"
COVERGROUPS = ("kd_cg_flit", "kd_cg_decoder", "kd_cg_verdict", "kd_cg_lane_error", "kd_cg_corner")
LCOV_RC = ["--rc", "branch_coverage=1"]


def fail(message):
    print(f"coverage: {message}")
    print("COVERAGE FAILED")
    return 1


def read_waivers(path):
    """Each line: kind (file or lines), a pattern, and the reason, separated by tabs."""
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [f.strip() for f in line.rstrip("\n").split("\t") if f.strip()]
            if len(fields) != 3 or fields[0] not in ("file", "lines"):
                raise ValueError(f"{path}:{number}: expected kind, pattern and reason separated by tabs")
            waivers.append(tuple(fields))
    return waivers


def run(cmd, log):
    log.write("$ " + " ".join(cmd) + "\n")
    log.flush()
    result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log.write(result.stdout)
    return result


def covergroup_bins(path):
    """Sum the covergroup bins of a Verilator coverage file by their hierarchical name."""
    bins = {}
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            keys = {}
            # fields are separated by \x01, and each key from its value by \x02
            for field in match.group(1).split("\x01"):
                if "\x02" in field:
                    key, value = field.split("\x02", 1)
                    keys[key] = value
            if keys.get("t") != "covergroup":
                continue
            name = keys.get("h", "")
            bins[name] = bins.get(name, 0) + int(match.group(2))
    return bins


def summary_figure(text, what):
    match = re.search(rf"{what}\.*:\s*([\d.]+)%\s*\((\d+) of (\d+)", text)
    if not match:
        return None
    return float(match.group(1)), int(match.group(2)), int(match.group(3))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "test"))
    args = parser.parse_args()

    for tool in ("verilator_coverage", "lcov"):
        if subprocess.run(["sh", "-c", f"command -v {tool}"], capture_output=True).returncode != 0:
            return fail(f"{tool} not found")

    manifest = os.path.join(args.build_root, "coverage_runs.txt")
    if not os.path.exists(manifest):
        return fail(f"{manifest} is missing: run make test (it builds with coverage) first")
    entries = [line.rstrip("\n").split("\t") for line in open(manifest) if line.strip()]
    files = []
    problems = []
    for path, status in entries:
        test = os.path.basename(os.path.dirname(path))
        if os.path.exists(path):
            files.append(path)
        elif status == "PASS":
            problems.append(f"test {test} passed but wrote no coverage file")
        else:
            print(f"coverage: no coverage file from {test}, which failed ({status}); its run is not counted")
    if problems:
        for problem in problems:
            print(f"coverage: {problem}")
        return fail("coverage files missing")
    if not files:
        return fail("no coverage files")

    try:
        waivers = read_waivers(os.path.join(ROOT, WAIVERS))
    except (OSError, ValueError) as error:
        return fail(str(error))

    out = os.path.join(args.build_root, "coverage")
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    rtl_info = os.path.join(out, "rtl.info")
    with open(os.path.join(out, "coverage.log"), "w") as log:
        steps = [
            ["verilator_coverage", "--write", merged, *files],
            ["verilator_coverage", "--write-info", info, merged],
            ["lcov", *LCOV_RC, "--ignore-errors", "unused", "--extract", info, "rtl/*", "-o", rtl_info],
        ]
        removed = [pattern for kind, pattern, _ in waivers if kind == "file"]
        if removed:
            steps.append(["lcov", *LCOV_RC, "--ignore-errors", "unused", "--remove", rtl_info, *removed,
                          "-o", rtl_info])
        omit = [x for kind, pattern, _ in waivers if kind == "lines" for x in ("--omit-lines", pattern)]
        if omit:
            steps.append(["lcov", *LCOV_RC, "--ignore-errors", "unused", "-a", rtl_info, *omit,
                          "-o", rtl_info])
        for step in steps:
            result = run(step, log)
            if result.returncode != 0:
                return fail(f"{step[0]} failed, see {os.path.join(out, 'coverage.log')}")
        listing = run(["lcov", *LCOV_RC, "--list", rtl_info], log).stdout
        summary = run(["lcov", *LCOV_RC, "--summary", rtl_info], log).stdout

    print(f"coverage: merged {len(files)} runs of make test")
    for kind, pattern, reason in waivers:
        print(f"excluded {kind} {pattern}: {reason}")

    # LINES AND BRANCHES OF rtl/
    lines = summary_figure(summary, "lines")
    branches = summary_figure(summary, "branches")
    if lines is None or branches is None:
        return fail("could not read the lcov summary")
    status = 0
    for what, figure, target in (("lines", lines, LINE_TARGET), ("branches", branches, BRANCH_TARGET)):
        ok = figure[0] >= target
        status |= not ok
        print(f"RESULT rtl {what} {figure[0]:.1f}% ({figure[1]} of {figure[2]}) target {target:.0f}% "
              f"{'met' if ok else 'MISSED'}")
    print("files below the line target:")
    for row in listing.splitlines():
        match = re.match(r"\s*(\S+\.sv)\s*\|\s*([\d.]+)%", row)
        if match and float(match.group(2)) < LINE_TARGET:
            print(f"  {row.strip()}")

    # COVER POINTS
    bins = covergroup_bins(merged)
    hit = sorted(name for name, count in bins.items() if count > 0)
    missed = sorted(name for name, count in bins.items() if count == 0)
    absent = [group for group in COVERGROUPS if not any(name.startswith(group + ".") for name in bins)]
    for group in absent:
        print(f"MISSED cover group {group}: no bins in the coverage files")
    for name in missed:
        print(f"MISSED cover point {name}")
    print(f"RESULT cover points {len(hit)} hit, {len(missed)} missed of {len(bins)}")
    if missed or absent:
        status = 1

    print("COVERAGE PASSED" if status == 0 else "COVERAGE FAILED")
    # A missed target listed as coverage in dv/known_failures.list is reported but does not fail CI;
    # its figures are in doc/known_issues.rst. A run that cannot be read still fails above.
    if status and "coverage" in read_known(os.path.join(ROOT, "dv/known_failures.list")):
        print("coverage target missed, listed in doc/known_issues.rst")
        return 0
    return status


if __name__ == "__main__":
    sys.exit(main())
