#!/usr/bin/env python3
"""Two-state functional models of the ASAP7 cells, from the functions of their Liberty files.

Usage: cell_models.py --check BENCH.sv MODELS.v CELL...
       cell_models.py --expand NETLIST.v OUT.v

With --check the models of the named cells are written with a _fn suffix, together with an
Icarus testbench that compares each against the PDK's own Verilog model. With --expand every
cell instance of a flat netlist is replaced by its function, as assignments for gates and one
always block for each flop, and RAM macros and other instances are kept as they are.
"""
import glob
import gzip
import os
import re
import sys

LIBRARIES = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]
BRACES = re.compile(r"[{}]")


def library_text():
    root = os.environ["FLOW_HOME"] + "/platforms/asap7/lib/NLDM"
    text = ""
    for name in LIBRARIES:
        paths = sorted(glob.glob(f"{root}/asap7sc7p5t_{name}_RVT_TT_nldm_*.lib*"))
        if not paths:
            sys.exit(f"no Liberty file for {name} in {root}")
        opener = gzip.open if paths[0].endswith(".gz") else open
        with opener(paths[0], "rt") as handle:
            text += handle.read()
    return text


def block(text, start):
    """Text between the brace at or after start and its partner."""
    open_at = text.index("{", start)
    depth = 0
    for brace in BRACES.finditer(text, open_at):
        depth += 1 if brace.group() == "{" else -1
        if depth == 0:
            return text[open_at + 1:brace.start()]
    raise ValueError("unbalanced braces")


def groups(text, kind, wanted=None):
    """Groups of one kind in a block, as (argument, body), optionally only the named ones."""
    found = []
    for match in re.finditer(rf"(?<![\w_]){kind}\s*\(([^)]*)\)\s*\{{", text):
        name = match.group(1).strip().strip('"')
        if not wanted or name in wanted:
            found.append((name, block(text, match.end() - 1)))
    return found


def attribute(text, name):
    match = re.search(rf"^\s*{name}\s*:\s*\"?([^\";]*)\"?\s*;", text, re.M)
    return match.group(1).strip() if match else None


def expression(function):
    """Liberty function to Verilog: ! is not, * and space are and, + is or, ^ is xor."""
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")
    text = re.sub(r"([\w)])\s+(?=[\w(~])", r"\1 & ", text)
    return {"1": "1'b1", "0": "1'b0"}.get(text, text)


def edge(condition):
    """Edge that starts an asynchronous condition on one pin, such as !SETN."""
    match = re.fullmatch(r"(!?)\s*(\w+)", condition)
    if not match:
        raise ValueError(f"condition {condition} is not a single pin")
    return ("negedge " if match.group(1) else "posedge ") + match.group(2)


class Cell:
    """Pins, output functions and state of one Liberty cell."""

    def __init__(self, name, body):
        self.name = name
        pins = {pin: (attribute(text, "direction"), attribute(text, "function"))
                for pin, text in groups(body, "pin")}
        self.outputs = {pin: expression(function) for pin, (direction, function) in pins.items()
                        if direction == "output" and function is not None}
        self.inputs = [pin for pin, (direction, _) in pins.items() if direction == "input"]
        self.complete = bool(self.outputs) and len(self.outputs) == sum(
            direction == "output" for direction, _ in pins.values())
        flops = groups(body, "ff")
        latches = groups(body, "latch")
        if groups(body, "ff_bank") or groups(body, "statetable") or len(flops) + len(latches) > 1:
            self.complete = False
        self.state = None
        for arguments, text in flops + latches:
            true_var, false_var = [part.strip() for part in arguments.split(",")]
            clear, preset = attribute(text, "clear"), attribute(text, "preset")
            if clear and preset and attribute(text, "clear_preset_var1") != "L":
                self.complete = False
            self.state = dict(true=true_var, false=false_var, flop=bool(flops), clear=clear,
                              preset=preset, clock=attribute(text, "clocked_on"),
                              next=attribute(text, "next_state"), enable=attribute(text, "enable"),
                              data=attribute(text, "data_in"))

    def statements(self, pin_text, state_base=None):
        """Body of the cell, with each pin written as pin_text gives it and the state variables
        named after state_base."""
        state = self.state
        names = {}
        if state:
            names = {state["true"]: state_base or state["true"],
                     state["false"]: f"{state_base}_n" if state_base else state["false"]}

        def rename(text):
            return re.sub(r"\b[A-Z][A-Z0-9]*\b",
                          lambda match: names.get(match.group()) or pin_text(match.group()), text)

        lines = []
        if state:
            true_var = names[state["true"]]
            lines += [f"reg {true_var};", f"wire {names[state['false']]} = ~{true_var};"]
            if state["flop"]:
                events = [edge(state["clock"])] + [edge(c) for c in (state["clear"], state["preset"]) if c]
                lines += [f"always @({rename(' or '.join(events))})"]
                step = "  "
                for condition, value in ((state["clear"], "1'b0"), (state["preset"], "1'b1")):
                    if condition:
                        lines += [f"{step}if ({rename(expression(condition))}) {true_var} <= {value};"]
                        step = "  else "
                lines += [f"{step}{true_var} <= {rename(expression(state['next']))};"]
            else:
                lines += ["always @*",
                          f"  if ({rename(expression(state['enable']))}) "
                          f"{true_var} = {rename(expression(state['data']))};"]
        for pin, function in self.outputs.items():
            lines += [f"assign {pin_text(pin)} = {rename(function)};"]
        return lines

    def module(self, suffix):
        ports = list(self.outputs) + self.inputs
        lines = [f"module {self.name}{suffix} ({', '.join(ports)});",
                 f"  output {', '.join(self.outputs)};"]
        if self.inputs:
            lines += [f"  input {', '.join(self.inputs)};"]
        lines += ["  " + line for line in self.statements(lambda pin: pin)]
        return "\n".join(lines + ["endmodule", ""])


def cells(wanted=None):
    found = {}
    for name, body in groups(library_text(), "cell", wanted):
        cell = Cell(name, body)
        if cell.complete:
            found[name] = cell
    return found


def check(cell):
    """Testbench block that drives one PDK cell and its model alike and compares the outputs.

    Gates get every input combination. Flops and latches get 4,000 random steps, each a change
    of the other inputs and then a separate change of CLK, so that data never moves with the
    clock edge. An asynchronous control (a pin named RESET or SET) is low one step in eight,
    never two at once, and outputs are compared wherever the PDK model is known.
    """
    name, outputs, inputs, sequential = cell.name, list(cell.outputs), cell.inputs, bool(cell.state)
    width = max(len(inputs), 1)
    stimulus = f"in_{name}"
    connections = lambda tag: ", ".join(
        [f".{pin}({name}_{tag}_{pin})" for pin in outputs]
        + [f".{pin}({stimulus}[{index}])" for index, pin in enumerate(inputs)])
    compare = []
    for pin in outputs:
        compare += [f"        if ({name}_ref_{pin} !== 1'bx) begin",
                    "          compared++;",
                    f"          if ({name}_fn_{pin} !== {name}_ref_{pin}) begin",
                    f'            $display("FAIL cell {name} {pin}: inputs %b, PDK %b, model %b",',
                    f"                     {stimulus}, {name}_ref_{pin}, {name}_fn_{pin});",
                    "            errors++;",
                    "          end",
                    "        end"]
    # Asynchronous controls start inactive, because the models act on their edges only
    lines = [f"  logic [{width - 1}:0] {stimulus} = '{int(sequential)};",
             f"  wire {', '.join(f'{name}_ref_{pin}, {name}_fn_{pin}' for pin in outputs)};",
             f"  {name} u_{name}_ref ({connections('ref')});",
             f"  {name}_fn u_{name}_fn ({connections('fn')});",
             "  initial begin",
             "    int compared;",
             "    compared = 0;"]
    if not sequential:
        lines += [f"    for (int step = 0; step < {1 << len(inputs)}; step++) begin",
                  f"        {stimulus} = step;",
                  "        #1;"] + compare + ["    end"]
    else:
        clock = inputs.index("CLK") if "CLK" in inputs else None
        controls = [index for index, pin in enumerate(inputs) if "RESET" in pin or "SET" in pin]
        lines += ["    for (int step = 0; step < 4000; step++) begin"]
        for index in range(len(inputs)):
            if index == clock:
                continue
            value = "$urandom_range(7) != 0" if index in controls else "$urandom_range(1)"
            lines += [f"        {stimulus}[{index}] = {value};"]
        if len(controls) == 2:
            lines += [f"        if (!{stimulus}[{controls[0]}]) {stimulus}[{controls[1]}] = 1'b1;"]
        lines += ["        #1;"] + compare
        if clock is not None:
            lines += [f"        {stimulus}[{clock}] = $urandom_range(1);", "        #1;"] + compare
        lines += ["    end"]
    lines += ["    if (compared == 0) begin",
              f'      $display("FAIL cell {name}: PDK output never known");',
              "      errors++;",
              "    end",
              "    done++;",
              "  end",
              ""]
    return lines


INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+\s|\S+)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def expand(netlist, out):
    """Netlist with every known cell instance replaced by its statements."""
    with open(netlist) as handle:
        lines = handle.read().split("\n")
    names = set()
    for line in lines:
        match = INSTANCE.match(line)
        if match and not line.lstrip().startswith(("module", "input", "output", "wire", "assign")):
            names.add(match.group(1))
    library = cells(names)
    written = []
    index = 0
    position = 0
    while position < len(lines):
        line = lines[position]
        match = INSTANCE.match(line)
        if not match or match.group(1) not in library:
            written.append(line)
            position += 1
            continue
        cell = library[match.group(1)]
        connections = {}
        position += 1
        while lines[position].strip() != ");":
            pin = CONNECTION.match(lines[position])
            if not pin:
                sys.exit(f"cannot read the connection {lines[position]!r} of {match.group(2)}")
            connections[pin.group(1)] = pin.group(2).strip()
            position += 1
        position += 1

        # Unconnected inputs read as 0 and unconnected outputs are dropped
        def pin_text(pin):
            if pin in cell.outputs:
                return connections.get(pin, "")
            text = connections.get(pin) or "1'b0"
            return f"({text} )" if text.startswith("\\") else f"({text})"

        statements = cell.statements(pin_text, f"cell_state_{index}")
        written += ["  " + text for text in statements if not text.startswith("assign  =")]
        index += 1
    with open(out, "w") as handle:
        handle.write("\n".join(written))
    print(f"expanded {index} cell instances of {len(library)} kinds")


def main():
    if sys.argv[1] == "--expand":
        expand(sys.argv[2], sys.argv[3])
        return
    bench, out, names = sys.argv[2], sys.argv[3], set(sys.argv[4:])
    library = cells(names)
    if names - set(library):
        sys.exit(f"no functional model for {' '.join(sorted(names - set(library)))}")
    with open(out, "w") as handle:
        handle.write("// Functional models of the ASAP7 cells, generated by cell_models.py\n")
        handle.write("`timescale 1ns/10ps\n\n")
        handle.write("\n".join(cell.module("_fn") for cell in library.values()))
    checks = [line for cell in library.values() for line in check(cell)]
    with open(bench, "w") as handle:
        handle.write("\n".join(["// PDK cell models against the functional ones, generated by cell_models.py",
                                "`timescale 1ns/10ps", "module tb_cells;", "  int errors = 0;",
                                "  int done = 0;"] + checks + [
                                "  initial begin",
                                f"    wait (done == {len(library)});",
                                f'    if (errors == 0) $display("PASS cell models: {len(library)} cells");',
                                '    else $display("FAIL cell models: %0d mismatches", errors);',
                                "    $finish;", "  end", "endmodule", ""]))


if __name__ == "__main__":
    main()
