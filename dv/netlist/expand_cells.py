"""Replace the standard cells of a netlist by the logic of their Verilog models.

Verilator's inliner and scope passes slow down with the square of the number
of instances of one module, which stops a build of the whole block. Every
combinational cell becomes an assign whose expression is built from the gate
primitives of the PDK's model, and every sequential cell becomes a copy of
the body of our own model. RAM macros and the netlist's own modules stay.

usage: expand_cells.py <netlist> <output> <model files...>
"""

import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+(\S+)\s*\((.*?)\)\s*;(.*?)^\s*endmodule", re.S | re.M)
PRIMITIVE = re.compile(r"^\s*primitive\b.*?^\s*endprimitive", re.S | re.M)
GATE = re.compile(r"^\s*(and|or|not|buf|nand|nor|xor|xnor)\s*\(([^;]*)\)\s*;", re.M)
DECLARATION = re.compile(r"^\s*(input|output)\s+(?:reg\s+)?([^;]*);", re.M)
ANSI_PORT = re.compile(r"\b(input|output)\s+(?:reg\s+)?([A-Za-z_]\w*)")
INSTANCE = re.compile(r"^  (\\\S+|[A-Za-z_][\w$]*) +(\\\S+|[A-Za-z_][\w$]*) +\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
OPERATORS = {"and": "&", "or": "|", "xor": "^", "nand": "&", "nor": "|", "xnor": "^"}


class Cell:
    """A combinational cell as output expressions, or a sequential one as a template."""

    def __init__(self, name, inputs, outputs):
        self.name = name
        self.inputs = inputs
        self.outputs = outputs
        self.expressions = {}
        self.body = None
        self.states = []


def gate_expressions(body, inputs, outputs):
    drivers = {}
    for kind, arguments in GATE.findall(body):
        terms = [term.strip() for term in arguments.split(",")]
        drivers[terms[0]] = (kind, terms[1:])

    def expand(net, depth=0):
        if net in inputs:
            return "{" + net + "}"
        if re.fullmatch(r"1'b[01]", net):
            return net
        if net not in drivers or depth > 32:
            raise ValueError(f"net {net} has no driver")
        kind, terms = drivers[net]
        parts = [expand(term, depth + 1) for term in terms]
        if kind == "not":
            return "~" + parts[0]
        if kind == "buf":
            return parts[0]
        joined = "(" + f" {OPERATORS[kind]} ".join(parts) + ")"
        return "~" + joined if kind in ("nand", "nor", "xnor") else joined

    return {output: expand(output) for output in outputs}


def read_models(paths):
    cells = {}
    for path in paths:
        text = PRIMITIVE.sub("", Path(path).read_text())
        for name, _, body in MODULE.findall(text):
            inputs, outputs = [], []
            if "always" in body:
                continue
            for direction, names in DECLARATION.findall(body):
                target = inputs if direction == "input" else outputs
                target += [item.strip().split()[-1] for item in names.split(",") if item.strip()]
            if GATE.search(body):
                cell = Cell(name, inputs, outputs)
                cell.expressions = gate_expressions(body, set(inputs), outputs)
                cells[name] = cell
    return cells


def read_ansi_models(paths, cells):
    # Our own models declare their ports in the header
    for path in paths:
        text = Path(path).read_text()
        for match in re.finditer(r"^module\s+(\S+)\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
            name, header, body = match.groups()
            ports = ANSI_PORT.findall(header)
            if not ports or "always" not in body:
                continue
            cell = Cell(name, [port for direction, port in ports if direction == "input"],
                        [port for direction, port in ports if direction == "output"])
            cell.body = body
            cell.states = [port for port in cell.outputs
                           if re.search(rf"\boutput\s+reg\s+{port}\b", header)]
            cells[name] = cell


def substitute(text, names):
    def replace(match):
        word = match.group(0)
        return names.get(word, word)
    return re.sub(r"(?<![\\\w$.'])[A-Za-z_]\w*", replace, text)


def expand(cell, instance, pins, serial):
    connected = {pin: expression for pin, expression in pins.items() if expression.strip()}
    values = {pin: "(" + connected.get(pin, "1'b0") + ")" for pin in cell.inputs}
    lines = []
    if cell.body is None:
        for output, expression in cell.expressions.items():
            if output in connected:
                lines.append(f"  assign {connected[output]} = {expression.format(**values)};")
        return lines

    # A sequential cell keeps its state in a register of its own, and a
    # comment with the instance name goes above its body
    names = dict(values)
    for state in cell.states:
        register = f"cell_state_{serial}_{state}"
        names[state] = register
        lines.append(f"  reg {register};")
    body = re.sub(r"//.*", "", cell.body)
    lines.append(f"  // {instance.strip()}")
    for line in body.strip().splitlines():
        if line.strip():
            lines.append("  " + substitute(line.strip(), names))
    for state in cell.states:
        if state in connected:
            lines.append(f"  assign {connected[state]} = {names[state]};")
    return lines


def main():
    netlist, output = sys.argv[1:3]
    cells = read_models(sys.argv[3:])
    read_ansi_models(sys.argv[3:], cells)
    expanded = 0
    serial = 0
    out = []
    with open(netlist) as source:
        lines = iter(source)
        attributes = []
        for line in lines:
            if line.startswith("  (*"):
                attributes.append(line)
                continue
            match = INSTANCE.match(line.rstrip("\n"))
            if not match or match.group(1) not in cells:
                out.extend(attributes)
                out.append(line)
                attributes = []
                continue
            attributes = []
            kind, instance = match.groups()
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                connection = CONNECTION.match(pin_line)
                if not connection:
                    sys.exit(f"expand_cells: cannot read {pin_line.strip()} of {instance}")
                pins[connection.group(1)] = connection.group(2)
            out.extend(item + "\n" for item in expand(cells[kind], instance, pins, serial))
            serial += 1
            expanded += 1
    Path(output).write_text("".join(out))
    print(f"expand_cells: {expanded} cells expanded")


if __name__ == "__main__":
    main()
