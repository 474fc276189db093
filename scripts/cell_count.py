#!/usr/bin/env python3
"""Standard cell count of a synthesis report"""

import argparse
import re
import sys

CELL_LIMIT = 120000
MACRO_PATTERN = re.compile(r"^fake(ram|regfile)")
IGNORED_TYPES = ("$scopeinfo",)


def parse_section(lines):
    """Return the total cell count and the count per cell type of one stat section."""
    total = None
    types = {}
    for line in lines:
        match = re.match(r"^\s*(\d+)\s+(?:[-+0-9.eE]+\s+|-\s+)?cells$", line)
        if match:
            total = int(match.group(1))
            continue
        match = re.match(r"^\s*(\d+)\s+(?:[-+0-9.eE]+|-)\s+(\S+)$", line)
        if match and total is not None and not line.rstrip().endswith(("wires", "bits", "ports")):
            types[match.group(2)] = types.get(match.group(2), 0) + int(match.group(1))
    return total, types


def unit_table(sections, top):
    """Standard cells of each unit instance of the top module, submodules included."""
    memo = {}

    def children(name):
        # a module without cells of its own has no cell count line, so read its submodules apart
        found = {}
        for line in sections[name]:
            match = re.match(r"^\s*(\d+)\s+-\s+(\S+)$", line)
            if match and match.group(2) in sections:
                found[match.group(2)] = found.get(match.group(2), 0) + int(match.group(1))
        return found

    def local(name):
        _, types = parse_section(sections[name])
        return sum(
            number
            for cell, number in types.items()
            if cell not in sections and cell != "submodules" and cell not in IGNORED_TYPES and not MACRO_PATTERN.match(cell)
        )

    def standard(name):
        if name not in memo:
            memo[name] = local(name) + sum(number * standard(child) for child, number in children(name).items())
        return memo[name]

    rows = [(f"{top} (glue)", local(top))]
    for child, number in sorted(children(top).items()):
        rows.append((child.split("$")[0], number * standard(child)))
    return rows, standard(top)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", help="Yosys stat report")
    parser.add_argument("--top", default="lr_top")
    parser.add_argument("--limit", type=int, default=CELL_LIMIT)
    parser.add_argument("--units", action="store_true", help="print standard cells per unit of a hierarchical report")
    options = parser.parse_args()

    try:
        with open(options.report, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        print(f"ERROR: cannot read the synthesis report: {error}")
        return 1

    # pick the design hierarchy section, else the top module
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^=== (.+) ===$", line.strip())
        if match:
            name = match.group(1).strip("\\")
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    # count each unit of a hierarchical report
    if options.units:
        if options.top not in sections:
            print(f"ERROR: no section for {options.top} in {options.report}")
            return 1
        rows, total = unit_table(sections, options.top)
        if len(rows) < 2:
            print(f"ERROR: {options.report} keeps no unit hierarchy")
            return 1
        for unit, count in rows:
            print(f"unit {unit}: {count}")
        print(f"standard cells with the unit hierarchy kept: {total}")
        return 0

    key = "design hierarchy" if "design hierarchy" in sections else options.top
    if key not in sections:
        print(f"ERROR: no section for {options.top} in {options.report}")
        return 1
    total, types = parse_section(sections[key])
    if total is None or not types:
        print(f"ERROR: no cell count line in {options.report}")
        return 1
    if sum(types.values()) != total:
        print(f"ERROR: cell types add up to {sum(types.values())}, report says {total}")
        return 1

    # count macros apart
    macros = sum(count for cell, count in types.items() if MACRO_PATTERN.match(cell))
    ignored = sum(count for cell, count in types.items() if cell in IGNORED_TYPES)
    standard = total - macros - ignored
    unmapped = sorted(cell for cell in types if cell.startswith("$") and cell not in IGNORED_TYPES)
    for cell in sorted(types):
        if MACRO_PATTERN.match(cell):
            print(f"macro {cell}: {types[cell]}")
    if unmapped:
        print(f"ERROR: unmapped cells left: {', '.join(unmapped)}")
        return 1
    verdict = "within" if standard <= options.limit else "OVER"
    print(f"standard cells: {standard} ({verdict} the limit of {options.limit}), macros: {macros}")
    return 0 if standard <= options.limit else 1


if __name__ == "__main__":
    sys.exit(main())
