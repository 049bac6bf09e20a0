#!/usr/bin/env python3
"""Write Verilator models of the ASAP7 standard cells from the functions in their Liberty files."""
import argparse
import gzip
import os
import re
import sys

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*("[^"]*"|[^;]*?)\s*;')
TOKEN = re.compile(r"\s*(?:([A-Za-z_]\w*)|([01])|(.))")
KEPT = ("cell", "pin", "ff", "latch", "statetable")


class LibertyError(Exception):
    pass


def read_liberty(path):
    """Return the cell groups of one Liberty file with their pins and state groups, and nothing else."""
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = text.replace("\\\n", " ")
    cells = []
    stack = []
    for line in text.splitlines():
        group = GROUP.match(line)
        rest = line
        if group:
            rest = line[group.end():]
            node = {"kind": group.group(1), "args": group.group(2).strip(), "attributes": {}, "groups": []}
            if group.group(1) == "cell" and len(stack) == 1:
                cells.append(node)
                stack.append(node)
            elif len(stack) > 1 and stack[-1] is not None and group.group(1) in KEPT:
                stack[-1]["groups"].append(node)
                stack.append(node)
            else:
                stack.append(None if stack else node)
        attribute = ATTRIBUTE.match(rest)
        if attribute and stack and stack[-1] is not None:
            stack[-1]["attributes"][attribute.group(1)] = attribute.group(2).strip('"').strip()
        for _ in range(line.count("}")):
            if not stack:
                raise LibertyError("%s: unbalanced braces" % path)
            stack.pop()
    if stack:
        raise LibertyError("%s: unbalanced braces" % path)
    return cells


def expression(text, names):
    """Translate a Liberty Boolean function into a Verilog expression over the given names."""
    tokens = [m for m in TOKEN.findall(text.strip()) if any(m)]
    position = [0]

    def peek():
        return tokens[position[0]] if position[0] < len(tokens) else None

    def take():
        token = peek()
        position[0] += 1
        return token

    def primary():
        token = take()
        if token is None:
            raise LibertyError("function %r ends early" % text)
        name, constant, symbol = token
        if symbol == "!":
            return "~%s" % primary()
        if symbol == "(":
            inner = disjunction()
            if take() != ("", "", ")"):
                raise LibertyError("function %r has an open parenthesis" % text)
            result = "(%s)" % inner if " " in inner else inner
        elif constant:
            result = "1'b%s" % constant
        elif name:
            if name not in names:
                raise LibertyError("function %r names %s, which is no pin or state" % (text, name))
            result = name
        else:
            raise LibertyError("function %r has %r" % (text, symbol))
        while peek() == ("", "", "'"):
            take()
            result = "~%s" % result
        return result

    def conjunction():
        terms = [primary()]
        while peek() is not None and (peek()[2] in ("*", "&") or peek()[0] or peek()[1] or peek()[2] in ("!", "(")):
            if peek()[2] in ("*", "&"):
                take()
            terms.append(primary())
        return " & ".join(terms)

    def joined(terms, operator):
        if len(terms) == 1:
            return terms[0]
        return operator.join("(%s)" % t if " " in t and not wrapped(t) else t for t in terms)

    def exclusive():
        terms = [conjunction()]
        while peek() == ("", "", "^"):
            take()
            terms.append(conjunction())
        return joined(terms, " ^ ")

    def disjunction():
        terms = [exclusive()]
        while peek() is not None and peek()[2] in ("+", "|"):
            take()
            terms.append(exclusive())
        return joined(terms, " | ")

    result = disjunction()
    if peek() is not None:
        raise LibertyError("function %r has trailing text" % text)
    return result


def wrapped(text):
    """True when the whole expression sits in one pair of parentheses."""
    if not text.startswith("("):
        return False
    depth = 0
    for index, character in enumerate(text):
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth == 0:
            return index == len(text) - 1
    return False


def edge(text, names):
    """Return the event of an asynchronous clear or preset given as one pin, active low or high."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", text)
    if not match or match.group(2) not in names:
        raise LibertyError("asynchronous control %r is not one pin" % text)
    return ("negedge " if match.group(1) else "posedge ") + match.group(2), expression(text, names)


def state_lines(group, pins, used):
    """Lines that hold the state of a flip-flop, latch or state table."""
    kind = group["kind"]
    attributes = group["attributes"]
    if kind == "statetable":
        return statetable_lines(group, pins)
    variables = [v.strip() for v in group["args"].split(",")]
    state = variables[0]
    names = set(pins)
    lines = ["  logic %s;" % state]
    if len(variables) > 1 and variables[1] in used:
        lines.append("  wire %s = ~%s;" % (variables[1], state))
    controls = []
    events = []
    for control in ("clear", "preset"):
        if control in attributes:
            if kind == "ff":
                event, condition = edge(attributes[control], names)
                events.append(event)
            else:
                condition = expression(attributes[control], names)
            controls.append((control, condition))
    # An edge-triggered process cannot see one of two asserted controls released, so such a cell gets no model
    if len(controls) == 2:
        raise LibertyError("clear and preset together")
    values = {"clear": "1'b0", "preset": "1'b1"}
    if kind == "ff":
        clock = attributes.get("clocked_on", "")
        clock_event, _ = edge(clock, names)
        lines.append("  always_ff @(%s) begin" % " or ".join([clock_event] + events))
        data = expression(attributes["next_state"], names)
        assign = "<="
    elif kind == "latch":
        lines.append("  always_latch begin")
        data = expression(attributes["data_in"], names)
        controls.append(("enable", expression(attributes["enable"], names)))
        values["enable"] = data
        assign = "="
    else:
        raise LibertyError("state group %s" % kind)
    for index, (control, condition) in enumerate(controls):
        keyword = "if" if index == 0 else "else if"
        lines.append("    %s (%s) %s %s %s;" % (keyword, condition, state, assign, values[control]))
    if kind == "ff":
        lines.append("    %s%s %s %s;" % ("else " if controls else "", state, assign, data))
    lines.append("  end")
    return lines


def statetable_lines(group, pins):
    """A level-sensitive state table, as in the integrated clock gates, becomes a latch."""
    columns = [c.strip() for c in group["args"].split(",")]
    if len(columns) != 2:
        raise LibertyError("state table header %r" % group["args"])
    inputs = columns[0].strip('"').split()
    state = columns[1].strip('"').strip()
    for name in inputs:
        if name not in pins:
            raise LibertyError("state table input %s is no pin" % name)
    lines = ["  logic %s;" % state, "  always_latch begin"]
    first = True
    for row in group["attributes"].get("table", "").split(","):
        fields = [f.split() for f in row.split(":")]
        if len(fields) != 3 or len(fields[0]) != len(inputs) or fields[1] != ["-"] or len(fields[2]) != 1:
            raise LibertyError("state table row %r" % row.strip())
        following = fields[2][0]
        if following == "N":
            continue
        if following not in ("L", "H"):
            raise LibertyError("state table row %r" % row.strip())
        terms = []
        for name, level in zip(inputs, fields[0]):
            if level not in ("L", "H", "-"):
                raise LibertyError("state table row %r" % row.strip())
            if level != "-":
                terms.append(name if level == "H" else "~%s" % name)
        condition = " & ".join(terms) if terms else "1'b1"
        lines.append("    %s (%s) %s = 1'b%d;" % ("if" if first else "else if", condition, state, following == "H"))
        first = False
    if first:
        raise LibertyError("state table sets no state")
    lines.append("  end")
    return lines


def wrap(line, limit=100):
    """Break a long assignment after its OR operators."""
    lines = []
    for term in line.split(" | "):
        if lines and len(lines[-1]) + len(term) + 3 <= limit:
            lines[-1] += " | " + term
        elif lines:
            lines[-1] += " |"
            lines.append("      " + term)
        else:
            lines.append(term)
    return lines


def cell_model(cell, prefix=""):
    name = cell["args"]
    pins = [g for g in cell["groups"] if g["kind"] == "pin"]
    states = [g for g in cell["groups"] if g["kind"] in ("ff", "latch", "statetable")]
    ports = [(p["args"], p["attributes"].get("direction")) for p in pins
             if p["attributes"].get("direction") in ("input", "output")]
    if not ports:
        raise LibertyError("no pins")
    names = [p for p, _ in ports]
    state_names = []
    for group in states:
        if group["kind"] == "statetable":
            state_names.append(group["args"].split(",")[1].strip().strip('"'))
        else:
            state_names += [v.strip() for v in group["args"].split(",") if v.strip()]
    functions = " ".join(p["attributes"].get("function", "") + " " + p["attributes"].get("state_function", "")
                         for p in pins)
    used = set(re.findall(r"\w+", functions))
    body = []
    for group in states:
        body += state_lines(group, names, used)
    for pin in pins:
        attributes = pin["attributes"]
        if attributes.get("direction") != "output":
            continue
        function = attributes.get("function") or attributes.get("state_function")
        if function is None:
            raise LibertyError("output %s has no function" % pin["args"])
        body += wrap("  assign %s = %s;" % (pin["args"], expression(function, set(names) | set(state_names))))
    width = max(len(d) for _, d in ports)
    lines = ["module %s%s (" % (prefix, name)]
    lines += ["    %s %s%s" % (d.ljust(width), p, "," if i < len(ports) - 1 else "") for i, (p, d) in enumerate(ports)]
    lines += [");"] + body + ["endmodule", ""]
    return lines


def cell_ports(cell):
    pins = [g for g in cell["groups"] if g["kind"] == "pin"]
    inputs = [p["args"] for p in pins if p["attributes"].get("direction") == "input"]
    outputs = [p["args"] for p in pins if p["attributes"].get("direction") == "output"]
    stateful = any(g["kind"] in ("ff", "latch", "statetable") for g in cell["groups"])
    return inputs, outputs, stateful


def check_bench(cells):
    """Icarus testbench that compares every model with the PDK's own Verilog model of the cell."""
    lines = ["`timescale 1ns / 10ps", "module kd_cells_check;", "  integer errors = 0;", "  integer compared;",
             "  integer step;", "  integer pick;", "  integer cell_errors;"]
    body = []
    for index, cell in enumerate(cells):
        name = cell["args"]
        inputs, outputs, stateful = cell_ports(cell)
        width = len(inputs)
        lines.append("  reg [%d:0] in_%d = 0;" % (max(width, 1) - 1, index))
        for prefix, tag in (("", "ref"), ("kd_model_", "model")):
            connections = ["." + pin + "(in_%d[%d])" % (index, bit) for bit, pin in enumerate(inputs)]
            for pin in outputs:
                lines.append("  wire %s_%d_%s;" % (tag, index, pin))
                connections.append(".%s(%s_%d_%s)" % (pin, tag, index, pin))
            lines.append("  %s%s %s_%d (%s);" % (prefix, name, tag, index, ", ".join(connections)))
        compare = []
        for pin in outputs:
            ref = "ref_%d_%s" % (index, pin)
            model = "model_%d_%s" % (index, pin)
            condition = "%s !== %s" % (model, ref)
            if stateful:
                condition = "%s !== 1'bx && %s" % (ref, condition)
                compare.append("      if (%s !== 1'bx) compared = compared + 1;" % ref)
            else:
                compare.append("      compared = compared + 1;")
            compare += ["      if (%s) begin" % condition,
                        '        if (errors - cell_errors < 4) $display("%s %s: model %%b, PDK %%b, inputs %%b", %s, %s, in_%d);'
                        % (name, pin, model, ref, index),
                        "        errors = errors + 1;", "      end"]
        body += ["    compared = 0;", "    cell_errors = errors;"]
        if stateful:
            # One input changes per step, so a clock edge never meets a data change
            body += ["    for (step = 0; step < 4000; step = step + 1) begin",
                     "      pick = $unsigned($random) %% %d;" % width,
                     "      in_%d[pick] = ~in_%d[pick];" % (index, index),
                     "      #1;"]
        else:
            body += ["    for (step = 0; step < %d; step = step + 1) begin" % (1 << width),
                     "      in_%d = step;" % index, "      #1;"]
        body += compare + ["    end",
                           "    if (compared < %d) begin" % (len(outputs) * (100 if stateful else 1 << width)),
                           '      $display("%s: only %%0d samples compared", compared);' % name,
                           "      errors = errors + 1;", "    end",
                           '    if (errors != cell_errors) $display("%s: %%0d mismatches", errors - cell_errors);' % name]
    lines += ["", "  initial begin"] + body + [
        '    $display("gatesim_cells: %d cells compared with the PDK models, %%0d mismatches", errors);' % len(cells),
        '    $display("gatesim_cells: %0s", errors == 0 ? "PASS" : "FAIL");', "    $finish;", "  end", "endmodule", ""]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", help="folder for a copy of the models and a testbench against the PDK models")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    models = {}
    modelled = {}
    skipped = []
    for path in args.liberty:
        for cell in read_liberty(path):
            name = cell["args"]
            try:
                lines = cell_model(cell)
            except LibertyError as error:
                skipped.append("%s (%s)" % (name, error))
                continue
            if name in models and models[name] != lines:
                sys.exit("gatesim_cells: %s differs between Liberty files" % name)
            models[name] = lines
            modelled[name] = cell
    if not models:
        sys.exit("gatesim_cells: no cell read")

    sources = sorted(os.path.basename(p) for p in args.liberty)
    header = ["// Generated by syn/gatesim_cells.py from the cell functions of these ASAP7 Liberty files:"]
    header += ["//   %s" % s for s in sources]
    header += ["// make gatesim_cells writes this file again, so edits here are lost."]
    if skipped:
        header.append("// Cells without a model:")
        header += ["//   %s" % s for s in sorted(skipped)]
    header.append("")
    with open(args.out, "w") as out:
        out.write("\n".join(header) + "\n")
        for name in sorted(models):
            out.write("\n".join(models[name]) + "\n")
    print("gatesim_cells: %d models, %d cells skipped" % (len(models), len(skipped)))

    if args.check:
        os.makedirs(args.check, exist_ok=True)
        cells = [modelled[name] for name in sorted(modelled)]
        with open(os.path.join(args.check, "models.v"), "w") as out:
            out.write("`timescale 1ns / 10ps\n")
            for cell in cells:
                out.write("\n".join(cell_model(cell, "kd_model_")) + "\n")
        with open(os.path.join(args.check, "check_tb.v"), "w") as out:
            out.write("\n".join(check_bench(cells)))


if __name__ == "__main__":
    main()
