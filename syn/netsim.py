#!/usr/bin/env python3
"""Write a test list whose builds take one unit from its synthesized netlist instead of its RTL."""
import argparse
import os
import re
import shlex
import sys

RTL_MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
NETLIST_MODULE = re.compile(r"^module\s+\\?(\S+?)\s*\(", re.M)
CELL_MODELS = "build/cells/gatesim_cells.v"
MACRO_MODELS = "syn/gatesim_macros.v"


def expand(root, flist):
    """Lines of a file list with nested -f lists read in place."""
    lines = []
    with open(os.path.join(root, flist)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].split("#", 1)[0].strip()
            if line.startswith("-f "):
                lines += expand(root, line[3:].strip())
            elif line:
                lines.append(line)
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--tests", required=True, help="comma-separated names from dv/tests.list")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--out", required=True, help="test list to write")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        netlist_modules = set(NETLIST_MODULE.findall(handle.read()))
    if args.unit not in netlist_modules:
        sys.exit("netsim: %s defines no module %s" % (args.netlist, args.unit))
    for path in (CELL_MODELS, MACRO_MODELS):
        if not os.path.exists(os.path.join(args.root, path)):
            sys.exit("netsim: %s is missing" % path)

    entries = {}
    with open(os.path.join(args.root, "dv/tests.list")) as handle:
        for line in handle:
            fields = shlex.split(line.split("#", 1)[0])
            if fields:
                entries[fields[0]] = fields
    wanted = args.tests.split(",")
    missing = [name for name in wanted if name not in entries]
    if missing:
        sys.exit("netsim: not in dv/tests.list: %s" % " ".join(missing))

    os.makedirs(args.work, exist_ok=True)
    lists = {}
    out = []
    for name in wanted:
        fields = entries[name]
        flist = fields[2]
        if flist not in lists:
            kept = []
            replaced = []
            for line in expand(args.root, flist):
                if line.startswith(("+", "-")) or not line.startswith("rtl/"):
                    kept.append(line)
                    continue
                with open(os.path.join(args.root, line)) as handle:
                    defined = set(RTL_MODULE.findall(handle.read()))
                # An RTL module that the netlist also defines would clash, so its file leaves the build
                if defined & netlist_modules:
                    replaced.append(line)
                else:
                    kept.append(line)
            unit_files = [f for f in replaced if re.search(r"(^|/)%s\.sv$" % re.escape(args.unit), f)]
            if not unit_files:
                sys.exit("netsim: the build of %s (%s) does not contain %s" % (name, flist, args.unit))
            target = os.path.join(args.work, os.path.basename(flist))
            with open(target, "w") as handle:
                handle.write("\n".join(["+define+KD_NETSIM"] + kept + [CELL_MODELS, MACRO_MODELS,
                                                                       os.path.abspath(args.netlist)]) + "\n")
            lists[flist] = target
            print("netsim: %s builds with the netlist in place of %s" % (fields[1], " ".join(replaced)))
        out.append(" ".join([name, fields[1], lists[flist]] + [shlex.quote(f) for f in fields[3:]]))
    with open(args.out, "w") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
