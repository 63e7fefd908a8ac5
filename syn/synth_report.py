#!/usr/bin/env python3
"""Print cell area and SRAM bits from an OpenROAD flow synthesis report."""
import re
import sys

MACRO = re.compile(r"^\s*(\d+)\s+(?:[\d.Ee+-]+\s+)?(fake(?:ram7|regfile)_(\d+)x(\d+))\s*$")


def main(path):
    text = open(path).read()
    area = re.findall(r"Chip area for (?:top )?module '\\?hfh_top': ([\d.]+)", text)
    if not area:
        area = re.findall(r"Chip area for module '\\?hfh_top': ([\d.]+)", text)
    if not area:
        print(f"no chip area for hfh_top in {path}")
        return 1
    bits = 0
    macros = {}
    for line in text.splitlines():
        match = MACRO.match(line)
        if match:
            count, name, depth, width = match.groups()
            macros[name] = macros.get(name, 0) + int(count)
    for name, count in macros.items():
        depth, width = map(int, re.findall(r"(\d+)x(\d+)", name)[0])
        bits += count * depth * width
    if not macros:
        print(f"no SRAM macros found in {path}")
        return 1
    cells = re.findall(r"^\s*(\d+)\s+[\d.Ee+-]+\s+cells\s*$", text, re.MULTILINE)
    print(f"cell area {float(area[-1]):.0f} um2 (SRAM macros included)")
    if cells:
        print(f"cells {cells[-1]}")
    for name, count in sorted(macros.items()):
        print(f"  {count} x {name}")
    print(f"SRAM bits {bits}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
