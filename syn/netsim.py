#!/usr/bin/env python3
"""Write a test list whose builds take one unit from its synthesized netlist instead of its RTL."""
import argparse
import hashlib
import os
import re
import shlex
import sys

RTL_MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
NETLIST_MODULE = re.compile(r"^module\s+\\?(\S+?)\s*\(", re.M)
MODULE_BODY = re.compile(r"^module\s+\\?(\S+?)\s*\(.*?^endmodule\b", re.M | re.S)
MODULE_NAME = re.compile(r"^module\s+\\?\S+?\s+(?=\()|^module\s+\\?\S+?(?=\()", re.M)
INSTANCE = re.compile(r"^\s+\\?(\S+)\s+\\?\S+\s*\(", re.M)
ESCAPED_MODULE = re.compile(r"^module\s+\\(\S+)", re.M)
INSTANCE_LINE = re.compile(r"^[ \t]+\\?(\S+)[ \t]+\\?\S+[ \t]*\(", re.M)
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


def extract(netlist, unit, top, out):
    """Write the module of one instance of unit in the netlist of top, with every module below it.

    The hierarchical netlist names the module of an instance after the unit and its instance path
    (unit$top.u_name). The first such module is renamed to unit, so that it takes the place of the RTL.
    """
    with open(netlist) as handle:
        text = handle.read()
    bodies = {}
    for match in MODULE_BODY.finditer(text):
        bodies[match.group(1)] = match.group(0)
    prefix = "%s$%s." % (unit, top)
    names = sorted(name for name in bodies if name == unit or name.startswith(prefix))
    if not names:
        sys.exit("netsim: %s holds no instance of %s" % (netlist, unit))
    chosen = names[0]
    kept = []
    pending = [chosen]
    while pending:
        name = pending.pop()
        if name in kept:
            continue
        kept.append(name)
        for cell in INSTANCE.findall(bodies[name]):
            if cell in bodies and cell not in kept:
                pending.append(cell)
    with open(out, "w") as handle:
        for name in kept:
            body = bodies[name]
            if name == chosen:
                body = MODULE_NAME.sub("module %s " % unit, body, count=1)
            handle.write(body + "\n\n")
    return chosen, len(kept)


def write_if_changed(path, text):
    """Write a file only when its text changes, so that make rebuilds only what depends on it."""
    if os.path.exists(path):
        with open(path) as handle:
            if handle.read() == text:
                return
    with open(path, "w") as handle:
        handle.write(text)


def split_blocks(root, netlist, top, work, min_cells):
    """Write one file per module of the netlist and a makefile that builds the large ones as libraries.

    Verilator flattens a design before it optimizes it, and on a netlist of a million cells its inlining
    and scope passes grow faster than the cell count. Each module of at least min_cells cells becomes a
    block, verilated on its own with --lib-create from its own module files and the wrappers of the blocks
    below it. The test build then reads the wrapper of each block in place of its modules and links its
    library. Verilator's own --hierarchical build is not used, because it passes the whole file list of the
    test to every block, and the testbench then pulls the whole netlist into each of them. Escaped names
    (unit$top.u_name) are renamed to plain identifiers, because a library is named after its module.
    """
    with open(netlist) as handle:
        text = handle.read()
    digest = hashlib.sha1(text.encode()).hexdigest()
    for name in sorted(set(ESCAPED_MODULE.findall(text)), key=len, reverse=True):
        text = text.replace("\\%s " % name, "%s " % re.sub(r"\W", "_", name))
    bodies = {}
    for match in MODULE_BODY.finditer(text):
        bodies[match.group(1)] = match.group(0)
    if top not in bodies:
        sys.exit("netsim: %s defines no module %s" % (netlist, top))

    # MODULE FILES
    folder = os.path.join(work, "netlist")
    os.makedirs(folder, exist_ok=True)
    for old in os.listdir(folder):
        if old[:-2] not in bodies:
            os.unlink(os.path.join(folder, old))
    children = {}
    cells = {}
    for name, body in bodies.items():
        write_if_changed(os.path.join(folder, name + ".v"), body + "\n")
        instances = INSTANCE_LINE.findall(body)
        children[name] = sorted(set(cell for cell in instances if cell in bodies))
        cells[name] = sum(1 for cell in instances if cell not in bodies)
    blocks = set(name for name in bodies if name != top and cells[name] >= min_cells)

    def below(name):
        """Modules under name down to the next blocks, and those blocks."""
        modules, inner, pending = [], [], list(children[name])
        while pending:
            child = pending.pop()
            if child in modules or child in inner:
                continue
            if child in blocks:
                inner.append(child)
            else:
                modules.append(child)
                pending += children[child]
        return sorted(modules), sorted(inner)

    # BLOCK LIBRARIES
    sys.path.insert(0, os.path.join(root, "scripts"))
    from run_tests import VERILATOR_FLAGS
    flags = ["--cc", "--build"] + [flag for flag in VERILATOR_FLAGS if flag != "--binary"]
    models = [os.path.join(root, CELL_MODELS), os.path.join(root, MACRO_MODELS)]
    stamp = os.path.join(work, "block_flags.txt")
    write_if_changed(stamp, " ".join(flags) + "\n")

    def library(name):
        return os.path.join(work, "blocks", "V" + name, "lib%s.a" % name)

    def wrapper(name):
        return os.path.join(work, "blocks", "V" + name, name + ".sv")

    rules = []
    for name in sorted(blocks):
        modules, inner = below(name)
        sources = [os.path.join(folder, name + ".v")] + [wrapper(block) for block in inner] + models
        # The wrapper of an inner block comes with its library
        depends = [sources[0]] + models + [os.path.join(folder, module + ".v") for module in modules]
        depends += [library(block) for block in inner] + [stamp]
        mdir = os.path.dirname(library(name))
        command = (["verilator"] + flags + ["--lib-create", name, "--prefix", "V" + name, "--top-module", name,
                                            "-Mdir", mdir, "-j", "1"] + sources +
                   ["-y", folder, "+libext+.v"])
        rules.append("%s: %s\n\t@mkdir -p %s\n\t@echo 'netsim: building block %s'\n\t@cd %s && %s > %s.log 2>&1 || "
                     "{ tail -n 20 %s.log; echo 'netsim: block %s failed'; exit 1; }\n"
                     % (library(name), " ".join(depends), mdir, name, root,
                        " ".join(shlex.quote(f) for f in command), mdir, mdir, name))

    # Libraries link after the libraries that call them
    order = []

    def visit(name):
        if name in order:
            return
        for block in below(name)[1]:
            visit(block)
        order.append(name)
    for name in sorted(blocks):
        visit(name)
    order.reverse()

    makefile = os.path.join(work, "blocks.mk")
    write_if_changed(makefile, "# netlist sha1 %s, %d modules, %d blocks\n\nall: %s\n\n%s"
                     % (digest, len(bodies), len(blocks), " ".join(library(name) for name in order),
                        "\n".join(rules)))
    largest = max(blocks, key=lambda name: cells[name], default=top)
    print("netsim: %d modules in %s, %d of them built as libraries of at least %d cells (largest %s, %d cells)"
          % (len(bodies), folder, len(blocks), min_cells, largest, cells[largest]))
    visible = below(top)[1]
    return ([wrapper(name) for name in visible] + [library(name) for name in order] +
            ["-y " + folder, "+libext+.v"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--tests", required=True, help="comma-separated names from dv/tests.list")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--out", required=True, help="test list to write")
    parser.add_argument("--from-top", default="",
                        help="the netlist is of this larger module; take the instance of the unit out of it")
    parser.add_argument("--blocks", type=int, default=0,
                        help="build every netlist module of at least this many cells as its own library (0: off)")
    args = parser.parse_args()

    if args.from_top and args.from_top != args.unit:
        part = os.path.join(args.work, "%s_in_%s.v" % (args.unit, args.from_top))
        chosen, count = extract(args.netlist, args.unit, args.from_top, part)
        print("netsim: %s (%d modules) taken out of %s as %s" % (chosen, count, args.netlist, args.unit))
        args.netlist = part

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
    netlist_lines = [os.path.abspath(args.netlist)]
    if args.blocks > 0:
        netlist_lines = split_blocks(os.path.abspath(args.root), args.netlist, args.unit,
                                     os.path.abspath(args.work), args.blocks)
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
                handle.write("\n".join(["+define+KD_NETSIM"] + kept + [CELL_MODELS, MACRO_MODELS] +
                                        netlist_lines) + "\n")
            lists[flist] = target
            print("netsim: %s builds with the netlist in place of %s" % (fields[1], " ".join(replaced)))
        out.append(" ".join([name, fields[1], lists[flist]] + [shlex.quote(f) for f in fields[3:]]))
    with open(args.out, "w") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
