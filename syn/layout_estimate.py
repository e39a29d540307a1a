#!/usr/bin/env python3

import argparse
import collections
import json
import sys
from pathlib import Path

FLOPS = ("$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre")
ADDERS = ("$add", "$sub", "$neg", "$alu")
COMPARATORS = ("$lt", "$le", "$gt", "$ge")
EQUALITIES = ("$eq", "$ne", "$eqx", "$nex")
SHIFTS = ("$shl", "$shr", "$sshl", "$sshr", "$shift", "$shiftx")
REDUCTIONS = ("$reduce_and", "$reduce_or", "$reduce_bool", "$reduce_xor", "$logic_not")
WIDE_MUX = 1024  # bits, an indexed write into a flop array


def parameter(cell, name):
    value = cell["parameters"].get(name, "0")
    return int(value, 2) if isinstance(value, str) else int(value)


def variable_ports(cell, side):
    ports = parameter(cell, f"{side}_PORTS")
    address_bits = parameter(cell, "ABITS")
    address = cell["connections"][f"{side}_ADDR"]
    return sum(any(isinstance(bit, int) for bit in address[port * address_bits:(port + 1) * address_bits])
               for port in range(ports))


# Standard cells per word-level cell, and the flop bits among them.
def weight(cell):
    kind = cell["type"]
    width = lambda: parameter(cell, "WIDTH")
    a_width = parameter(cell, "A_WIDTH")
    b_width = parameter(cell, "B_WIDTH")
    y_width = parameter(cell, "Y_WIDTH")
    if kind in FLOPS:
        controls = kind.startswith("$sdff") + ("e" in kind[-2:])
        return width() * (1 + 0.8 * controls), width()
    if kind == "$mem_v2":
        # A port at a constant address is a flop array's own wiring, not a decoder or a
        # read multiplexer, so it costs nothing to read and one multiplexer bit to write.
        size = parameter(cell, "SIZE")
        bits = width() * size
        reads = variable_ports(cell, "RD")
        writes = variable_ports(cell, "WR")
        fixed_writes = parameter(cell, "WR_PORTS") - writes
        return bits * (1.8 + 0.6 * reads) + writes * size * 2 + fixed_writes * width(), bits
    if kind == "$mux":
        return width() * (0.4 if width() >= WIDE_MUX else 1), 0
    if kind == "$pmux":
        return width() * parameter(cell, "S_WIDTH") * 0.6, 0
    if kind == "$bmux":
        return width() * (2 ** parameter(cell, "S_WIDTH") - 1) * 0.8, 0
    if kind == "$demux":
        return width() * 2 ** parameter(cell, "S_WIDTH") * 0.8, 0
    if kind in ADDERS:
        return y_width * 5, 0
    if kind in COMPARATORS:
        return max(a_width, b_width) * 2, 0
    if kind in EQUALITIES:
        return max(a_width, b_width) * 1.2, 0
    if kind == "$mul":
        return min(a_width, y_width) * min(b_width, y_width), 0
    if kind in SHIFTS:
        return y_width * max(1, b_width) * 0.8, 0
    if kind in ("$and", "$or", "$not"):
        return y_width * 0.3, 0
    if kind in ("$xor", "$xnor", "$bwmux"):
        return y_width, 0
    if kind in REDUCTIONS:
        return a_width / 2.5, 0
    if kind in ("$logic_and", "$logic_or"):
        return 1 + (a_width + b_width) / 3, 0
    return None


def estimate(path, largest):
    design = json.loads(path.read_text())
    tops = [name for name, module in design["modules"].items()
            if int(module.get("attributes", {}).get("top", "0"), 2)]
    if len(tops) != 1:
        raise SystemExit(f"{path} has {len(tops)} top modules, not one flattened top")
    totals = collections.Counter()
    rows = []
    for name, cell in design["modules"][tops[0]]["cells"].items():
        if cell["type"].startswith(("fakeram", "fakeregfile")):
            totals["macros"] += 1
            continue
        figures = weight(cell)
        if figures is None:
            raise SystemExit(f"{path}: no weight for {cell['type']} ({name})")
        cells, flop_bits = figures
        totals["cells"] += cells
        totals["flop bits"] += flop_bits
        rows.append((cells, cell["type"], name))
    print(f"{path.stem}: {round(totals['cells'], -2):,.0f} cells, {totals['flop bits']:,} flop bits, "
          f"{totals['macros']} macros")
    for cells, kind, name in sorted(rows, reverse=True)[:largest]:
        print(f"  {cells:8.0f} {kind:10} {name[:100]}")


def main():
    parser = argparse.ArgumentParser(description="Estimated cells of flattened word-level designs.")
    parser.add_argument("designs", nargs="+", type=Path, help="Yosys JSON of a flattened top")
    parser.add_argument("--largest", type=int, default=0, help="list the largest cells")
    args = parser.parse_args()
    for path in args.designs:
        estimate(path, args.largest)
    return 0


if __name__ == "__main__":
    sys.exit(main())
