#!/usr/bin/env python3
"""usage: fault.py drop-reset|invert IN_DIR OUT_DIR MODULE REGISTER

Copies the prepared netlist of IN_DIR (dv/netlist/prepare.sh) to OUT_DIR with
one deliberate fault on REGISTER, a register bit of MODULE as the netlist names
it (pcp_config_gates, irq_status_r[0]).

drop-reset ties the reset input of the gate in front of the register's D pin to
its inactive level, so the register keeps its next state but no longer resets.
Other logic of the next state may still read the reset, as a bus decode does.
invert puts an inverter behind the register's output.
"""

import re
import shutil
import sys
from pathlib import Path

FLOP = re.compile(r"sg13g2_s?dfr")
BUFFERS = {"sg13g2_buf_1", "sg13g2_buf_2", "sg13g2_buf_4", "sg13g2_buf_8", "sg13g2_buf_16"}
INVERTERS = {"sg13g2_inv_1", "sg13g2_inv_2", "sg13g2_inv_4", "sg13g2_inv_8", "sg13g2_inv_16"}
OUTPUT_PINS = {"X", "Y", "Q", "Q_N", "Z"}
RESET = "i_rst_n"


def fail(message):
    sys.exit(f"fault: {message}")


def net_name(text):
    text = text.strip()
    return text + " " if text.startswith("\\") else text


class Cell:
    def __init__(self, kind, name, pins, start, end):
        self.kind = kind
        self.name = name
        self.pins = pins
        self.start = start
        self.end = end


def read_cells(body, offset):
    cells = []
    for match in re.finditer(r"^  (\S+) (\\\S+ |\S+) *\((.*?)\n  \);", body, re.M | re.S):
        pins = {pin: net_name(net) for pin, net in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(3))}
        cells.append(Cell(match.group(1), match.group(2).strip(), pins,
                          offset + match.start(), offset + match.end()))
    return cells


def find_module(text, module):
    start = text.find(f"\nmodule {module}(")
    if start < 0:
        fail(f"no module {module}")
    end = text.find("\nendmodule", start)
    return start, end


def find_register(cells, register):
    name = "\\" + register + "$"
    found = [cell for cell in cells if cell.name.startswith(name) and FLOP.match(cell.kind)]
    if len(found) != 1:
        fail(f"{len(found)} flip-flops named {register}")
    return found[0]


def drivers_of(cells):
    drivers = {}
    for cell in cells:
        for pin, net in cell.pins.items():
            if pin in OUTPUT_PINS:
                drivers[net] = cell
    return drivers


def reset_parity(net, drivers):
    """Inversions between the reset port and net through buffers and inverters, or None."""
    inversions = 0
    while net.strip() != RESET:
        cell = drivers.get(net)
        if cell is None or (cell.kind not in BUFFERS and cell.kind not in INVERTERS):
            return None
        inversions += cell.kind in INVERTERS
        net = cell.pins["A"]
    return inversions % 2


def replace_pin(text, cell, pin, new_net):
    block = text[cell.start:cell.end]
    changed, count = re.subn(rf"\.{pin}\([^()]*\)", lambda _: f".{pin}({new_net})", block)
    if count != 1:
        fail(f"pin {pin} of {cell.name} not found once")
    return text[:cell.start] + changed + text[cell.end:]


def drop_reset(text, module, register):
    start, end = find_module(text, module)
    cells = read_cells(text[start:end], start)
    drivers = drivers_of(cells)
    flop = find_register(cells, register)
    gate = drivers.get(flop.pins["D"])
    if gate is None:
        fail(f"the D pin of {register} has no driving cell")
    resets = [(pin, parity) for pin, net in gate.pins.items() if pin not in OUTPUT_PINS
              for parity in [reset_parity(net, drivers)] if parity is not None]
    if len(resets) != 1:
        fail(f"{gate.kind} {gate.name} in front of {register} has {len(resets)} reset inputs")
    pin, parity = resets[0]
    inactive = "1'b1" if parity == 0 else "1'b0"
    text = replace_pin(text, gate, pin, inactive)
    print(f"fault: {module}.{register} no longer resets: "
          f"{gate.kind} {gate.name} pin {pin} tied to {inactive}")
    return text


def invert(text, module, register):
    start, end = find_module(text, module)
    cells = read_cells(text[start:end], start)
    flop = find_register(cells, register)
    net = flop.pins["Q"]
    raw = "\\fault_" + register + " "
    text = replace_pin(text, flop, "Q", raw)
    inverter = f"  sg13g2_inv_1 \\fault_invert  (\n    .Y({net}),\n    .A({raw})\n  );\n"
    start, end = find_module(text, module)
    text = text[:end + 1] + inverter + text[end + 1:]
    wires = text.find("\n  wire ", start)
    text = text[:wires + 1] + f"  wire {raw};\n" + text[wires + 1:]
    print(f"fault: {module}.{register} inverted at its output")
    return text


def main():
    if len(sys.argv) != 6 or sys.argv[1] not in ("drop-reset", "invert"):
        sys.exit(__doc__)
    kind, source, target, module, register = sys.argv[1:]
    source, target = Path(source), Path(target)
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target)
    netlist = target / "pcp_top_gates.v"
    text = netlist.read_text()
    text = drop_reset(text, module, register) if kind == "drop-reset" else invert(text, module, register)
    netlist.write_text(text)


if __name__ == "__main__":
    main()
