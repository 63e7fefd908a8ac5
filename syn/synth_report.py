#!/usr/bin/env python3
"""Print area, flops and SRAM bits per unit from a synthesis report, and the setup timing summary."""
import re
import sys

# Minimal-build budgets from the area requirements
STD_CELL_BUDGET = 65_000.0
OUTSIDE_POOL_BITS_BUDGET = 350 * 1024
PAID_AREA_BUDGET = 78_000.0
POOL_MACRO = "fakeram7_256x256"
POOL_UNIT = "u_page_buffer"

CELL = re.compile(r"^\s*(\d+)\s+([\d.Ee+-]+)\s+(\S+)\s*$")
MACRO = re.compile(r"fake(?:ram7|regfile)_(\d+)x(\d+)$")
FLOP = re.compile(r"^(DFF|SDF|DHL|DLL)")
UNITS = ["u_regs", "u_timing", "g_rx_framer", "u_tx_scheduler", "u_ul_demapper", "g_compress", "g_cw_tunnel",
         "u_ul_packetizer", "u_page_buffer", "u_rx_parser", "u_dl_transmit", "u_reset_sync"]


def module_blocks(text):
    """Local cells of every module block: name -> list of (count, area, cell)."""
    blocks = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===", line)
        if header:
            name = header.group(1).lstrip("\\")
            blocks[name] = []
            continue
        if name is None or name == "design hierarchy":
            continue
        match = CELL.match(line)
        if match and re.fullmatch(r"[\d.]+(?:[Ee][+-]?\d+)?", match.group(2)):
            blocks[name].append((int(match.group(1)), float(match.group(2)), match.group(3)))
    return blocks


def unit_of(module):
    if "$" not in module:
        return "top"
    path = module.split("$", 1)[1].split(".")
    if len(path) < 2:
        return "top"
    step = re.sub(r"\[\d+\]$", "", path[1])
    return step if step in UNITS else "top"


def main(stat_path, sta_path):
    text = open(stat_path).read()
    area = re.findall(r"Chip area for (?:top )?module '\\?hfh_top': ([\d.]+)", text)
    if not area:
        print(f"no chip area for hfh_top in {stat_path}")
        return 1
    units = {}
    macros = {}
    for module, cells in module_blocks(text).items():
        name = unit_of(module)
        unit = units.setdefault(name, {"std": 0.0, "cells": 0, "flops": 0, "bits": 0, "macro": 0.0, "pool": 0.0})
        for count, cell_area, cell in cells:
            macro = MACRO.search(cell)
            if macro:
                depth, width = map(int, macro.groups())
                unit["bits"] += count * depth * width
                unit["macro"] += cell_area
                unit["cells"] += count
                macros[cell] = macros.get(cell, 0) + count
                if name == POOL_UNIT and cell == POOL_MACRO:
                    unit["pool"] += cell_area
            elif cell.endswith("_ASAP7_75t_R"):
                unit["std"] += cell_area
                unit["cells"] += count
                if FLOP.match(cell):
                    unit["flops"] += count
    if not macros:
        print(f"no SRAM macros found in {stat_path}")
        return 1

    std = sum(u["std"] for u in units.values())
    cells = sum(u["cells"] for u in units.values())
    outside_pool = sum(u["macro"] - u["pool"] for u in units.values())
    bits = sum(u["bits"] for u in units.values())
    pool_bits = macros.get(POOL_MACRO, 0) * 256 * 256
    print(f"cell area {float(area[-1]):.0f} um2 (SRAM macros included), {cells} cells")
    print(f"standard-cell area {std:.0f} um2, budget {STD_CELL_BUDGET:.0f} um2 for the minimal build")
    print(f"standard cells plus macros outside the pool {std + outside_pool:.0f} um2 "
          f"({std:.0f} + {outside_pool:.0f}), budget {PAID_AREA_BUDGET:.0f} um2 for the minimal build")
    print(f"SRAM bits {bits}, outside the pool {bits - pool_bits} "
          f"(budget {OUTSIDE_POOL_BITS_BUDGET} for the minimal build)")
    for name, count in sorted(macros.items()):
        print(f"  {count} x {name}")
    print(f"{'unit':<16} {'std um2':>9} {'cells':>7} {'flops':>7} {'macro um2':>10} {'SRAM bits':>10}")
    for name in UNITS + ["top"]:
        if name in units:
            unit = units[name]
            print(f"{name:<16} {unit['std']:>9.0f} {unit['cells']:>7} {unit['flops']:>7} {unit['macro']:>10.0f} "
                  f"{unit['bits']:>10}")

    timing = open(sta_path).read()
    fields = {
        "worst setup slack (ps)": r"worst slack max (-?[\d.]+)",
        "total negative slack (ps)": r"tns max (-?[\d.]+)",
        "failing endpoints": r"failing endpoints (\d+)",
    }
    for label, pattern in fields.items():
        match = re.search(pattern, timing)
        if not match:
            print(f"no '{label}' in {sta_path}")
            return 1
        print(f"{label} {match.group(1)}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        print("usage: synth_report.py synth_stat.txt sta.txt")
        sys.exit(2)
    sys.exit(main(sys.argv[1], sys.argv[2]))
