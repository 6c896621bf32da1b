"""Reset testbench for a gate-level netlist, driven from the netlist's own port list."""

import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([A-Za-z_][\w$]*)\s*;")
CLOCK = "clk"
RESET = "rst_n"
RESET_CYCLES = 8
RUN_CYCLES = 32
FLOP_CELL = re.compile(r"^\s*(DFF\w*|DHL\w*|DLL\w*|SDF\w*|ASYNC_DFF\w*)\s", re.M)


def module_body(netlist, unit):
    text = Path(netlist).read_text()
    start = re.search(rf"^module\s+{re.escape(unit)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"gen_tb: no module {unit} in {netlist}")
    return text[start.end():text.index("endmodule", start.end())]


def read_ports(netlist, unit):
    ports = []
    for line in module_body(netlist, unit).splitlines():
        match = PORT.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((direction, name, width))
    return ports


def read_controls(path, unit):
    for line in Path(path).read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields and fields[0] == unit:
            return fields[1:]
    sys.exit(f"gen_tb: no control outputs listed for {unit} in {path}")


def main():
    netlist, unit, controls_file, out = sys.argv[1:5]
    ports = read_ports(netlist, unit)
    names = {name: (direction, width) for direction, name, width in ports}
    controls = read_controls(controls_file, unit)
    if names.get(CLOCK, ("", 0))[0] != "input":
        sys.exit(f"gen_tb: {unit} has no input {CLOCK}")

    # A unit without a reset input may list no control output. The ring
    # bank is one, whose only flops are the RAM wrapper's read row and hold
    # registers, so every output is read data until the ring qualifies it.
    has_reset = names.get(RESET, ("", 0))[0] == "input"
    flops = len(FLOP_CELL.findall(module_body(netlist, unit)))
    if not has_reset and controls:
        sys.exit(f"gen_tb: {unit} has no input {RESET} but lists "
                 f"{len(controls)} control outputs")
    for name in controls:
        if names.get(name, ("", 0))[0] != "output":
            sys.exit(f"gen_tb: {unit} has no output {name}")
    others = [name for direction, name, _ in ports
              if direction == "output" and name not in controls]

    lines = ["`timescale 1ps / 1ps", "", "module tb;"]
    for direction, name, width in ports:
        kind = "reg " if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append("  integer errors = 0;")
    lines.append("  integer cycle;")
    lines.append("")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines.append(f"  {unit} dut (\n{connections}\n  );")
    lines.append("")
    lines.append(f"  always #1250 {CLOCK} = ~{CLOCK};")
    lines.append("")
    lines.append("  task automatic check_controls(input [8*16-1:0] phase);")
    lines.append("    begin")
    for name in controls:
        lines.append(f"      if ((^{name}) === 1'bx) begin")
        lines.append(f"        $display(\"X on {name} = %b %0s cycle %0d\", {name}, phase, cycle);")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    {CLOCK} = 1'b0;")
    if has_reset:
        lines.append(f"    {RESET} = 1'bx;")
    for direction, name, _ in ports:
        if direction == "input" and name not in (CLOCK, RESET):
            lines.append(f"    {name} = '0;")
    lines.append("    cycle = 0;")
    if has_reset:
        lines.append(f"    #100 {RESET} = 1'b0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge {CLOCK});")
    lines.append(f"    @(negedge {CLOCK});")
    lines.append("    check_controls(\"in reset\");")
    if has_reset:
        lines.append(f"    {RESET} = 1'b1;")
    lines.append(f"    for (cycle = 1; cycle <= {RUN_CYCLES}; cycle = cycle + 1) begin")
    lines.append(f"      @(negedge {CLOCK});")
    lines.append("      check_controls(\"after reset\");")
    lines.append("    end")
    for name in others:
        lines.append(f"    if ((^{name}) === 1'bx) $display(\"note: data output {name} has unknown bits\");")
    if has_reset:
        verdict = f"{len(controls)} control outputs known"
    else:
        verdict = f"no reset input, no control output, {flops} flops"
    lines.append(f"    if (errors == 0) $display(\"PASS {unit} netlist: {verdict}\");")
    lines.append(f"    else $display(\"FAIL {unit} netlist: %0d unknown control outputs\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    Path(out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
