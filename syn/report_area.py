#!/usr/bin/env python3
# Cell and flop counts of an Osier-MBIST netlist

"""Summarize Yosys statistics and flop names of an ASAP7 netlist.

units STAT          per-module cells and flops of a hierarchical run
tiles STAT NETLIST  totals, and flops per tile against the 4W + 135 budget
"""

import collections
import re
import sys

CELL_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+_ASAP7\S*|fakeram\S*)\s*$")
MODULE_LINE = re.compile(r"^=== (.+) ===$")
FLOP_TYPES = ("DFF", "SDF", "ASYNC_DFF", "DHL", "DLL")
INSTANCE_LINE = re.compile(r"^\s*(DFF\S+|SDF\S+|ASYNC_DFF\S+)\s+(\\\S+|\S+)\s*\(")
TILE_PATH = re.compile(r"g_tile\[(\d+)\]\.u_tile\.(\w+)")
MISR_BIT = re.compile(r"u_signature\.misr_q\[\d+\]")


def read_stat(path):
    """Return {module: Counter(cell type -> count)}."""
    modules = collections.OrderedDict()
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            header = MODULE_LINE.match(line.strip())
            if header:
                current = header.group(1).lstrip("\\")
                if current == "design hierarchy":
                    current = None
                else:
                    modules[current] = collections.Counter()
                continue
            cell = CELL_LINE.match(line)
            if cell and current is not None:
                modules[current][cell.group(2)] += int(cell.group(1))
    return modules


def split_counts(counter):
    flops = sum(n for t, n in counter.items() if t.startswith(FLOP_TYPES))
    macros = sum(n for t, n in counter.items() if t.startswith("fakeram"))
    cells = sum(counter.values()) - macros
    return cells, flops, macros


def report_units(stat_path):
    modules = read_stat(stat_path)
    print(f"{'unit':<14} {'instance':<52} {'cells':>7} {'flops':>6} {'macros':>6}")
    totals = [0, 0, 0]
    for name, counter in modules.items():
        unit, _, instance = name.partition("$")
        cells, flops, macros = split_counts(counter)
        totals = [a + b for a, b in zip(totals, (cells, flops, macros))]
        instance = instance.replace("obm_synth_top.u_top.", "") or "(top)"
        print(f"{unit:<14} {instance:<52} {cells:>7} {flops:>6} {macros:>6}")
    print(f"{'total':<14} {'':<52} {totals[0]:>7} {totals[1]:>6} {totals[2]:>6}")


def report_tiles(stat_path, netlist_path):
    modules = read_stat(stat_path)
    total = collections.Counter()
    for counter in modules.values():
        total.update(counter)
    cells, flops, macros = split_counts(total)
    print(f"total: {cells} cells, {flops} flops, {macros} macros")
    for kind, count in sorted(total.items()):
        if kind.startswith("fakeram"):
            print(f"  {kind}: {count}")

    # Group flops by tile and unit from their instance names
    per_tile = collections.defaultdict(collections.Counter)
    width = collections.Counter()
    outside = 0
    unnamed = 0
    with open(netlist_path, encoding="utf-8") as handle:
        for line in handle:
            instance = INSTANCE_LINE.match(line)
            if not instance:
                continue
            name = instance.group(2)
            if name.startswith("_"):
                unnamed += 1
                continue
            tile = TILE_PATH.search(name)
            if not tile:
                outside += 1
                continue
            index = int(tile.group(1))
            per_tile[index][tile.group(2)] += 1
            if MISR_BIT.search(name):
                width[index] += 1

    units = sorted({u for c in per_tile.values() for u in c})
    print(f"flops outside the tiles: {outside}, flops renamed by synthesis: {unnamed}")
    print("tile  W    " + " ".join(f"{u:>12}" for u in units) + "  state  budget")
    over = 0
    state_total = 0
    for index in sorted(per_tile):
        counter = per_tile[index]
        state = sum(n for u, n in counter.items() if u != "u_ram")
        budget = 4 * width[index] + 135
        state_total += state
        flag = ""
        if state > budget:
            over += 1
            flag = "  over"
        print(
            f"{index:4d} {width[index]:3d}  "
            + " ".join(f"{counter.get(u, 0):>12}" for u in units)
            + f"  {state:5d}  {budget:6d}{flag}"
        )
    print(f"tile state flops (RAM storage excluded): {state_total}, tiles over budget: {over}")


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "units":
        report_units(sys.argv[2])
    elif len(sys.argv) == 4 and sys.argv[1] == "tiles":
        report_tiles(sys.argv[2], sys.argv[3])
    else:
        print(__doc__)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
