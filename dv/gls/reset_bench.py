#!/usr/bin/env python3
"""Write the reset X check bench of one module from its netlist port declarations."""
import argparse
import re
import sys

DECL = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:\[(\d+):(\d+)\]\s*)?"
                  r"([A-Za-z_][A-Za-z0-9_$]*)\s*;")
SLICE = re.compile(r"^([A-Za-z_][A-Za-z0-9_$]*)(?:\[(\d+)(?::(\d+))?\])?$")


def read_ports(netlist, module):
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = re.match(r"\s*module\s+" + re.escape(module) + r"\b", line) is not None
                continue
            if re.match(r"\s*endmodule\b", line):
                break
            match = DECL.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
            elif re.match(r"\s*(input|output|inout)\b", line):
                sys.exit(f"reset_bench: cannot parse port declaration: {line.strip()}")
    if not inside:
        sys.exit(f"reset_bench: module {module} not found in {netlist}")
    return ports


def parse_slice(text, widths):
    match = SLICE.match(text)
    if not match or match.group(1) not in widths:
        sys.exit(f"reset_bench: {text} is not a port of the module that may qualify a payload")
    name, msb, lsb = match.groups()
    msb = widths[name] - 1 if msb is None else int(msb)
    lsb = msb if lsb is None and match.group(2) is not None else int(lsb or 0)
    if not widths[name] > msb >= lsb >= 0:
        sys.exit(f"reset_bench: {text} is outside the port")
    return name, msb, lsb


def read_payload(path, module, widths, valid_widths):
    """Rows 'module payload valid reason'. A valid of n bits splits its payload into n equal
    elements, lowest first, and each element may be unknown while its own bit is low. The valid
    may be an input, a request that the bench holds low, for a payload that answers it. A valid
    written as |name qualifies the whole payload while every one of its bits is low."""
    rules = []
    if path is None:
        return rules
    with open(path) as text:
        for line in text:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] != module:
                continue
            if len(fields) < 4:
                sys.exit(f"reset_bench: payload row without a reason: {line.strip()}")
            whole = fields[2].startswith("|")
            payload = parse_slice(fields[1], widths)
            valid = parse_slice(fields[2].lstrip("|"), valid_widths)
            if not whole and (payload[1] - payload[2] + 1) % (valid[1] - valid[2] + 1):
                sys.exit(f"reset_bench: {fields[1]} does not split into one element per bit of "
                         f"{fields[2]}")
            rules.append((payload, valid, whole))
    return rules


def report_runs(name, width, flag, text):
    """Print each run of newly flagged bits of one port as one line."""
    return ["      run = -1;",
            f"      for (bit_index = 0; bit_index <= {width}; bit_index = bit_index + 1) begin",
            f"        if (bit_index < {width} && {flag}[bit_index]) begin",
            "          if (run < 0) run = bit_index;",
            "        end else if (run >= 0) begin",
            "          if (bit_index - 1 == run)",
            f"            $display(\"cycle %0d: {name}[%0d] {text}\", cycle, run);",
            "          else",
            f"            $display(\"cycle %0d: {name}[%0d:%0d] {text}\", cycle, bit_index - 1, run);",
            "          run = -1;",
            "        end",
            "      end"]


def bench(module, ports, rules, clock, reset):
    names = {name for _, name, _ in ports}
    for needed in (clock, reset):
        if needed not in names:
            sys.exit(f"reset_bench: {module} has no port {needed}")
    if any(direction == "inout" for direction, _, _ in ports):
        sys.exit(f"reset_bench: {module} has an inout port")
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    if not outputs:
        sys.exit(f"reset_bench: {module} has no output")

    lines = ["`timescale 1ns / 10ps", "module tb_gls_reset;", "  reg clk = 1'b0;",
             "  reg rst_n = 1'b0;", "  integer reset_cycles;", "  integer check_cycles;",
             "  integer cycle;", "  integer bit_index;", "  integer run;", "  integer unknown;",
             "  integer unknown_total;", "  integer payload_total;", ""]
    lines.append("  // inputs idle")
    for direction, name, width in ports:
        if direction == "input" and name not in (clock, reset):
            lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    lines.append("")
    lines.append("  // outputs, bits found unknown and bits allowed to be unknown this cycle")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
        for suffix in ("seen", "new", "exempt", "payload_seen", "payload_new"):
            lines.append(f"  reg [{width - 1}:0] {name}_{suffix} = {width}'d0;")
    lines.append("")

    connections = []
    for _, name, _ in ports:
        signal = {clock: "clk", reset: "rst_n"}.get(name, name)
        connections.append(f"    .{name}({signal})")
    lines.append(f"  {module} dut (")
    lines.append(",\n".join(connections))
    lines += ["  );", "", "  always #5 clk = ~clk;", ""]

    lines += ["  task check_outputs;", "    begin", "      unknown = 0;"]
    for name, width in outputs:
        lines.append(f"      {name}_exempt = {width}'d0;")
    for (pname, pmsb, plsb), (vname, vmsb, vlsb), whole in rules:
        if whole:
            lines.append(f"      if ({vname}[{vmsb}:{vlsb}] === 0) "
                         f"{pname}_exempt[{pmsb}:{plsb}] = {{{pmsb - plsb + 1}{{1'b1}}}};")
            continue
        elements = vmsb - vlsb + 1
        width = (pmsb - plsb + 1) // elements
        for index in range(elements):
            low = plsb + index * width
            lines.append(f"      if ({vname}[{vlsb + index}] === 1'b0) "
                         f"{pname}_exempt[{low + width - 1}:{low}] = {{{width}{{1'b1}}}};")
    for name, width in outputs:
        lines += [f"      {name}_new = {width}'d0;",
                  f"      {name}_payload_new = {width}'d0;",
                  f"      for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1) begin",
                  f"        if ({name}[bit_index] !== 1'b0 && {name}[bit_index] !== 1'b1) begin",
                  f"          if ({name}_exempt[bit_index]) begin",
                  "            payload_total = payload_total + 1;",
                  f"            {name}_payload_new[bit_index] = !{name}_payload_seen[bit_index];",
                  "          end else begin",
                  "            unknown = unknown + 1;",
                  f"            {name}_new[bit_index] = !{name}_seen[bit_index];",
                  "          end",
                  "        end",
                  "      end",
                  f"      {name}_seen = {name}_seen | {name}_new;",
                  f"      {name}_payload_seen = {name}_payload_seen | {name}_payload_new;"]
        lines += report_runs(name, width, f"{name}_new", "unknown")
        lines += report_runs(name, width, f"{name}_payload_new",
                             "unknown while its valid is low, allowed")
    lines += ["      unknown_total = unknown_total + unknown;", "    end", "  endtask", ""]

    # The count before the first edge shows that the flops start at X.
    lines += ["  initial begin",
              "    if (!$value$plusargs(\"reset_cycles=%d\", reset_cycles)) reset_cycles = 16;",
              "    if (!$value$plusargs(\"check_cycles=%d\", check_cycles)) check_cycles = 200;",
              "    #1;",
              "    unknown = 0;"]
    for name, width in outputs:
        lines += [f"    for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1)",
                  f"      if ({name}[bit_index] !== 1'b0 && {name}[bit_index] !== 1'b1)"
                  " unknown = unknown + 1;"]
    lines += ["    $display(\"%0d output bits unknown before the first clock edge\", unknown);",
              "    unknown_total = 0;",
              "    payload_total = 0;",
              "    repeat (reset_cycles) @(posedge clk);",
              "    @(negedge clk);",
              "    rst_n = 1'b1;",
              "    for (cycle = 0; cycle < check_cycles; cycle = cycle + 1) begin",
              "      #1;",
              "      check_outputs();",
              "      @(negedge clk);",
              "    end",
              "    if (payload_total != 0)",
              "      $display(\"%0d payload bit-cycles unknown while their valid was low\","
              " payload_total);",
              "    if (unknown_total == 0) begin",
              f"      $display(\"{module}: every output known for %0d cycles after %0d cycles"
              " of reset\",",
              "               check_cycles, reset_cycles);",
              "      $display(\"TEST PASSED\");",
              "    end else begin",
              f"      $display(\"{module}: %0d unknown output bit-cycles after reset\","
              " unknown_total);",
              "      $display(\"TEST FAILED\");",
              "    end",
              "    $finish;",
              "  end",
              "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("output")
    parser.add_argument("--payload", help="rows of outputs that may be unknown while not valid")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    args = parser.parse_args()
    ports = read_ports(args.netlist, args.module)
    widths = {name: width for direction, name, width in ports if direction == "output"}
    valid_widths = {name: width for _, name, width in ports}
    rules = read_payload(args.payload, args.module, widths, valid_widths)
    with open(args.output, "w") as out:
        out.write(bench(args.module, ports, rules, args.clock, args.reset))
    print(f"reset_bench: {args.module} has {len(ports)} ports and {len(rules)} payload rules")


if __name__ == "__main__":
    main()
