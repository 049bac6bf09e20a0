#!/usr/bin/env python3
"""Write the reset testbench for the top module of a synthesized netlist."""
import argparse
import re
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 64
HALF_PERIOD_PS = 1000


def read_ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module\s+%s\s*\(" % re.escape(top), text, re.M)
    if not start:
        sys.exit("gatesim: module %s not found in %s" % (top, netlist))
    end = text.index("endmodule", start.end())
    ports = []
    for match in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\w+)\s*;", text[start.end():end], re.M):
        width = 1 if match.group(2) is None else abs(int(match.group(3)) - int(match.group(4))) + 1
        ports.append((match.group(1), width, match.group(5)))
    if not ports:
        sys.exit("gatesim: no ports parsed for %s" % top)
    return ports


def read_data_ports(listing, top):
    data = set()
    for line in open(listing):
        fields = line.split("#")[0].split()
        if len(fields) >= 2 and fields[0] == top:
            data.add(fields[1])
    return data


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("data_ports")
    parser.add_argument("out")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    data = read_data_ports(args.data_ports, args.top)
    names = {name for _, _, name in ports}
    missing = sorted(data - names)
    if missing:
        sys.exit("gatesim: data ports listed for %s but not in the netlist: %s" % (args.top, " ".join(missing)))
    if "i_clk" not in names or "i_rst_n" not in names:
        sys.exit("gatesim: %s has no i_clk or i_rst_n" % args.top)

    lines = ["`timescale 1ps / 1ps", "module kd_gatesim_tb;", ""]
    for direction, width, name in ports:
        vector = "" if width == 1 else "[%d:0] " % (width - 1)
        if direction == "input":
            lines.append("  reg %s%s = %d'd0;" % (vector, name, width))
        else:
            lines.append("  wire %s%s;" % (vector, name))
    lines += [
        "  integer cycle;",
    ]
    lines += ["  integer unknown_%s = 0;" % name for direction, _, name in ports if direction == "output" and name not in data]
    lines += [
        "  integer checks = 0;",
        "  integer unknown = 0;",
        "  integer data_unknown = 0;",
        "",
        "  always #%d i_clk = !i_clk;" % HALF_PERIOD_PS,
        "",
        "  %s u_dut (" % args.top,
        ",\n".join("      .%s(%s)" % (name, name) for _, _, name in ports),
        "  );",
        "",
        "  task check_outputs(input integer after_reset);",
        "    begin",
    ]
    for direction, width, name in ports:
        if direction != "output":
            continue
        if name in data:
            lines.append("      if (^%s === 1'bx) data_unknown = data_unknown + 1;" % name)
        else:
            lines += [
                "      checks = checks + 1;",
                "      if (^%s === 1'bx) begin" % name,
                "        if (unknown_%s == 0)" % name,
                '          $display("unknown %s first %%0s, cycle %%0d", after_reset ? "after reset" : "in reset", cycle);'
                % name,
                "        unknown_%s = unknown_%s + 1;" % (name, name),
                "        unknown = unknown + 1;",
                "      end",
            ]
    lines += [
        "    end",
        "  endtask",
        "",
        "  // Reset is held with every other input low, then released with the inputs idle",
        "  initial begin",
        "    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % RESET_CYCLES,
        "      @(negedge i_clk);",
        "      if (cycle >= %d) check_outputs(0);" % (RESET_CYCLES - 2),
        "    end",
        "    i_rst_n = 1'b1;",
        "    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % CHECK_CYCLES,
        "      @(negedge i_clk);",
        "      check_outputs(1);",
        "    end",
        '    $display("gatesim %s: %%0d control output checks, %%0d unknown, %%0d data output samples unknown",'
        % args.top,
        "             checks, unknown, data_unknown);",
        '    $display("gatesim %s: %%0s", unknown == 0 ? "PASS" : "FAIL");' % args.top,
        "    $finish;",
        "  end",
        "endmodule",
    ]
    open(args.out, "w").write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
