#!/usr/bin/env python3
"""Inline the kit's standard cell models into a netlist for Icarus Verilog."""

import argparse
import itertools
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|wire|reg)\s+([^;]*);")
PRIMITIVE = re.compile(r"^\s*(\w+)\s*\((.*)\)\s*;")
INSTANCE = re.compile(r"^(\s*)([A-Za-z_][\w$]*)\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
CONSTANT = re.compile(r"1'[bh][01x]")

GATES = ("and", "or", "xor", "nand", "nor", "xnor", "not", "buf")
VALUES = "01x"

# Every flop clock pin sees exactly CLOCK_DEPTH buffers, every other net
# drives at most FANOUT loads.
FANOUT = 64
CLOCK_DEPTH = 3
PREFIX = "_gls_"


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.wires = []
        self.primitives = []

    def combinational(self):
        return all(kind in GATES for kind, _ in self.primitives)


def read_models(path, cells):
    """The function part of every cell model, up to its timing part."""
    cell = None
    in_function = False
    with open(path) as text:
        for line in text:
            match = MODULE.match(line)
            if match:
                cell = Cell(match.group(1).strip())
                in_function = False
                continue
            if cell is None:
                continue
            stripped = line.strip()
            if stripped == "// Function":
                in_function = True
            elif stripped in ("// Timing", "endmodule"):
                if cell.primitives:
                    cells[cell.name] = cell
                cell = None
            else:
                match = DECLARATION.match(line)
                if match:
                    names = [n.strip() for n in match.group(2).split(",")]
                    if match.group(1) == "input":
                        cell.inputs += names
                    elif match.group(1) == "output":
                        cell.outputs += names
                    elif in_function and match.group(1) == "wire":
                        cell.wires += names
                elif in_function:
                    match = PRIMITIVE.match(line)
                    if match:
                        cell.primitives.append((match.group(1), [a.strip() for a in match.group(2).split(",")]))


# Four-valued gates as Verilog defines them, z read as x
def gate_value(kind, operands):
    if kind in ("buf", "not"):
        value = operands[0]
    elif kind in ("and", "nand"):
        value = "0" if "0" in operands else ("x" if "x" in operands else "1")
    elif kind in ("or", "nor"):
        value = "1" if "1" in operands else ("x" if "x" in operands else "0")
    else:
        value = "x" if "x" in operands else str(operands.count("1") % 2)
    if kind in ("not", "nand", "nor", "xnor") and value != "x":
        value = "1" if value == "0" else "0"
    return value


def evaluate(cell, output, inputs):
    values = dict(zip(cell.inputs, inputs))
    for kind, arguments in cell.primitives:
        operands = []
        for argument in arguments[1:]:
            if CONSTANT.fullmatch(argument):
                operands.append(argument[-1])
            else:
                operands.append(values[argument])
        values[arguments[0]] = gate_value(kind, operands)
    return values[output]


def merge_rows(rows):
    """Fold rows that differ in one input only into ? (0, 1 or x) or b (0 or 1)."""
    rows = set(rows)
    changed = True
    while changed:
        changed = False
        for position in range(len(next(iter(rows))[0])):
            groups = {}
            for inputs, output in rows:
                key = (inputs[:position] + inputs[position + 1:], output)
                groups.setdefault(key, set()).add(inputs[position])
            merged = set()
            for (rest, output), symbols in groups.items():
                if symbols >= set("01x"):
                    symbols = (symbols - set("01xb")) | {"?"}
                elif symbols >= set("01"):
                    symbols = (symbols - set("01")) | {"b"}
                if "?" in symbols:
                    symbols = {"?"}
                for symbol in symbols:
                    merged.add((rest[:position] + symbol + rest[position:], output))
            if merged != rows:
                rows = merged
                changed = True
    return sorted(rows)


def udp_definition(cell, output, name):
    """A combinational UDP with the four-valued function of the kit's gates."""
    rows = []
    for inputs in itertools.product(VALUES, repeat=len(cell.inputs)):
        value = evaluate(cell, output, inputs)
        if value != "x":
            rows.append(("".join(inputs), value))
    lines = [f"primitive {name} ({output}, {', '.join(cell.inputs)});\n",
             f"  output {output};\n", f"  input {', '.join(cell.inputs)};\n", "  table\n"]
    for inputs, value in merge_rows(rows):
        lines.append(f"    {' '.join(inputs)} : {value};\n")
    lines += ["  endtable\n", "endprimitive\n\n"]
    return lines


class Module:
    """The gates that stand for the cells of one netlist module."""

    def __init__(self, numbers):
        self.numbers = numbers
        self.gates = []
        self.wires = []
        self.inverted = {}
        self.flops = []

    def new_net(self, kind):
        net = f"{PREFIX}{kind}_{next(self.numbers)}_"
        self.wires.append(net)
        return net

    def inverse(self, net):
        if net not in self.inverted:
            inverted = self.new_net("inv")
            self.gates.append(["not", inverted, [net], [False]])
            self.inverted[net] = inverted
        return self.inverted[net]

    def add_combinational(self, cell, pins, used):
        inputs = [pins[pin] for pin in cell.inputs]
        for output in cell.outputs:
            if not pins.get(output):
                continue
            if not cell.inputs:
                self.gates.append(["assign", pins[output], ["1'b" + evaluate(cell, output, ())], []])
                continue
            name = f"{cell.name}__{output}"
            used[name] = (cell, output)
            self.gates.append([name, pins[output], list(inputs), [False] * len(inputs)])

    def add_sequential(self, cell, instance, pins):
        """The kit's flop primitives, with their timing checks left out.

        A delayed_ pin is the pin itself, and the notifier is the X that the
        kit's never-written notifier register holds. Inverters on pins are
        shared by every cell of the module.
        """
        base = instance.rstrip()
        escape = " " if base.startswith("\\") else ""
        reads = {}
        for _, arguments in cell.primitives:
            for argument in arguments[1:]:
                reads[argument] = reads.get(argument, 0) + 1
        values = {"notifier": ("1'bx", False)}
        for pin in cell.inputs:
            values[pin] = values["delayed_" + pin] = (pins[pin], pin == "CLK")
        driven = {}
        for kind, arguments in cell.primitives:
            output, operands = arguments[0], []
            for argument in arguments[1:]:
                if CONSTANT.fullmatch(argument):
                    operands.append((argument, False))
                elif argument in values:
                    operands.append(values[argument])
                else:
                    raise ValueError(f"{cell.name}: {argument} is read before it is driven")
            if kind == "not" and output in cell.wires:
                net, clock = operands[0]
                if clock:
                    raise ValueError(f"{cell.name}: an inverted clock is not supported")
                values[output] = (self.inverse(net), False)
            elif kind == "buf" and output in cell.outputs and arguments[1] in driven and reads[arguments[1]] == 1:
                # The primitive drives the pin's net, without the buffer
                if pins.get(output):
                    driven[arguments[1]][1] = pins[output]
                    self.flops.append((base, pins[output]))
            elif kind in GATES:
                raise ValueError(f"{cell.name}: gate {kind} on {output} is not supported")
            else:
                gate = [kind, f"{base}${output}{escape}", [n for n, _ in operands], [c for _, c in operands]]
                driven[output] = gate
                values[output] = (gate[1], False)
                self.gates.append(gate)
        for gate in driven.values():
            if gate[1].startswith(base + "$"):
                self.wires.append(gate[1])

    def buffer(self):
        """Buffer trees for the flop clocks and for every net past FANOUT loads."""
        clock_loads = {}
        other_loads = {}
        for index, gate in enumerate(self.gates):
            for position, (net, clock) in enumerate(zip(gate[2], gate[3])):
                if not CONSTANT.fullmatch(net):
                    (clock_loads if clock else other_loads).setdefault(net, []).append((index, position))
        for net, loads in clock_loads.items():
            self.tree(net, loads, CLOCK_DEPTH)
        for net, loads in other_loads.items():
            if len(loads) > FANOUT:
                depth = 1
                while FANOUT ** (depth + 1) < len(loads):
                    depth += 1
                self.tree(net, loads, depth)

    def tree(self, net, loads, depth):
        """Exactly depth levels of buffers between net and every load."""
        for _ in range(depth):
            level = []
            for start in range(0, len(loads), FANOUT):
                buffered = self.new_net("buf")
                for index, position in loads[start:start + FANOUT]:
                    self.gates[index][2][position] = buffered
                level.append((len(self.gates), 0))
                self.gates.append(["buf", buffered, [net], [False]])
            loads = level
        if len(loads) > FANOUT:
            raise ValueError(f"{net} has more loads than {depth} levels of buffers take")

    def lines(self):
        text = []
        for start in range(0, len(self.wires), 16):
            text.append("  wire " + ", ".join(self.wires[start:start + 16]) + ";\n")
        for kind, output, inputs, _ in self.gates:
            if kind == "assign":
                text.append(f"  assign {output} = {inputs[0]};\n")
            else:
                text.append(f"  {kind} ({output}, {', '.join(inputs)});\n")
        return text


def read_instance(lines, path):
    pins = {}
    for connection in lines:
        if connection.strip() == ");":
            return pins
        match = CONNECTION.match(connection)
        if not match:
            raise ValueError(f"cannot read {connection.strip()} in {path}")
        # An escaped name ends at a space, which must stay
        value = match.group(2).strip()
        pins[match.group(1)] = value + " " if value.startswith("\\") else value
    raise ValueError(f"instance not closed in {path}")


class Design:
    """Netlist modules with their cells inlined, and the UDPs they use."""

    def __init__(self, cells):
        self.cells = cells
        self.numbers = itertools.count()
        self.used = {}
        self.counts = {}
        self.flops = []

    def convert(self, text, path):
        if PREFIX in text:
            raise ValueError(f"{path} has names that start with {PREFIX}")
        body = []
        lines = iter(text.splitlines(keepends=True))
        module = None
        for line in lines:
            # Attributes carry nothing the simulation needs and cost memory
            if line.lstrip().startswith("(*") and line.rstrip().endswith("*)"):
                continue
            match = MODULE.match(line)
            if match:
                module = Module(self.numbers)
                name = match.group(1).strip()
                kept = []
                insert = None
            elif line.strip() == "endmodule" and module:
                module.buffer()
                insert = len(kept) if insert is None else insert
                body += kept[:insert] + module.lines() + kept[insert:] + [line]
                self.flops += [f"{name} {instance} {net.strip()}\n" for instance, net in module.flops]
                module = None
                continue
            match = INSTANCE.match(line)
            if module is None or not match or match.group(2) not in self.cells:
                (kept if module else body).append(line)
                continue
            cell = self.cells[match.group(2)]
            pins = read_instance(lines, path)
            insert = len(kept) if insert is None else insert
            if cell.combinational():
                module.add_combinational(cell, pins, self.used)
            else:
                module.add_sequential(cell, match.group(3), pins)
            self.counts[cell.name] = self.counts.get(cell.name, 0) + 1
        return body

    def primitives(self):
        lines = []
        for name, (cell, output) in sorted(self.used.items()):
            lines += udp_definition(cell, output, name)
        return lines


def cell_check(cells, names):
    """Testbench that compares the kit's models of the named cells with their inlined form.

    Every input takes 0, 1 or X at random. Clock pins move apart from the
    other pins, because a flop's answer to both at once depends on the order
    of events.
    """
    stimulus = 0
    response = 0
    clocks = []
    instances = []
    for name in names:
        cell = cells[name]
        pins = {}
        for pin in cell.inputs:
            pins[pin] = f"stimulus[{stimulus}]"
            if pin == "CLK":
                clocks.append(stimulus)
            stimulus += 1
        for pin in cell.outputs:
            pins[pin] = f"response[{response}]"
            response += 1
        connections = ",\n".join(f"    .{pin}({net})" for pin, net in pins.items())
        instances.append(f"  {name} cell_{len(instances)} (\n{connections}\n  );\n")
    kit = [f"module gls_cells_kit (input [{stimulus - 1}:0] stimulus, output [{response - 1}:0] response);\n"]
    kit += instances + ["endmodule\n"]
    design = Design(cells)
    inline = design.convert("".join(kit).replace("gls_cells_kit", "gls_cells_inline"), "cell check")
    widest = max(len(cells[name].inputs) for name in names)
    steps = min(200000, 40 * 3 ** widest)
    clock_mask = "".join("1" if bit in clocks else "0" for bit in reversed(range(stimulus)))
    bench = f"""
module gls_cells_check;
    reg  [{stimulus - 1}:0] stimulus;
    reg  [{stimulus - 1}:0] next;
    wire [{response - 1}:0] kit;
    wire [{response - 1}:0] inline;
    integer step;
    integer bit;
    integer errors;

    localparam [{stimulus - 1}:0] CLOCKS = {stimulus}'b{clock_mask};

    gls_cells_kit kit_cells (.stimulus(stimulus), .response(kit));
    gls_cells_inline inline_cells (.stimulus(stimulus), .response(inline));

    initial begin
        errors = 0;
        stimulus = {{{stimulus}{{1'bx}}}};
        for (step = 0; step < {steps}; step = step + 1) begin
            for (bit = 0; bit < {stimulus}; bit = bit + 1) begin
                case ($urandom % 3)
                    0: next[bit] = 1'b0;
                    1: next[bit] = 1'b1;
                    default: next[bit] = 1'bx;
                endcase
            end
            stimulus = (stimulus & CLOCKS) | (next & ~CLOCKS);
            #1;
            stimulus = (stimulus & ~CLOCKS) | (next & CLOCKS);
            #1;
            if (kit !== inline) begin
                errors = errors + 1;
                if (errors <= 10) begin
                    $display("cell check: step %0d stimulus %b kit %b inline %b", step, stimulus, kit, inline);
                end
            end
        end
        if (errors == 0) begin
            $display("cell check passed: {len(names)} cells, {steps} steps");
        end else begin
            $display("cell check FAILED: %0d steps differ", errors);
        end
        $finish;
    end
endmodule
"""
    return design.primitives() + kit + inline + [bench]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--models", action="append", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--flops", required=True)
    parser.add_argument("--check", required=True)
    parser.add_argument("netlists", nargs="+")
    arguments = parser.parse_args()

    cells = {}
    for path in arguments.models:
        read_models(path, cells)

    design = Design(cells)
    body = []
    try:
        for path in arguments.netlists:
            with open(path) as netlist:
                body += design.convert(netlist.read(), path)
        check = cell_check(cells, sorted(design.counts))
    except (KeyError, ValueError) as error:
        sys.exit(f"gls_inline: {error}")

    with open(arguments.output, "w") as out:
        out.writelines(design.primitives())
        out.writelines(body)
    with open(arguments.flops, "w") as out:
        out.writelines(design.flops)
    with open(arguments.check, "w") as out:
        out.write("`timescale 1ns / 1ps\n")
        out.writelines(check)
    print(f"gls_inline: {sum(design.counts.values())} cells of {len(design.counts)} types, {len(design.flops)} flops")


if __name__ == "__main__":
    main()
