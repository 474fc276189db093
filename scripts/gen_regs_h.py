#!/usr/bin/env python3
# C register header generator

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
REGS_VH = "rtl/include/lr_regs.vh"
DEFS_VH = "rtl/include/lr_defs.vh"
HEADER = "sw/lr_regs.h"
SCRIPT = "scripts/gen_regs_h.py"

# Register tables of the units that answer on the unit register bus, with the
# localparams of the first and last offset that each unit answers
UNIT_TABLES = (
    ("doc/quiet_windows.rst", "LR_P_QWN_FIRST", "LR_P_QWN_LAST"),
    ("doc/events.rst", "LR_P_EVQ_FIRST", "LR_P_EVQ_LAST"),
)
TABLE_HEADER = ["Offset", "Name", "Access", "Reset", "Fields"]
REGISTER_BITS = 32

LOCALPARAM = re.compile(
    r"^localparam\s+(?:integer\s+|\[(\d+):0\]\s+)?(LR_[A-Z0-9_]+)\s*=\s*([^;]+);$"
)
SIZED = re.compile(r"^(\d+)'([bdh])([0-9a-fA-F_]+)$")
DECIMAL = re.compile(r"^\d+$")
FIELD = re.compile(r"(?:^|[,;]\s+)(\d+)(?::(\d+))?\s+([A-Z][A-Z0-9_]*)\b")
WHOLE_VALUE = re.compile(r"^31:0\s+[a-z]")

# Definitions of lr_defs.vh that software sees. The internal formats
# (map entries, replay and grant records, port configuration, jobs and
# slice requesters) stay out of the header.
DEFS_PREFIXES = (
    "LR_FRAME_WORDS",
    "LR_EIGHTH_WORDS",
    "LR_WORD_W",
    "LR_OCC_W",
    "LR_FTAG_W",
    "LR_ALLOC_W",
    "LR_ONU_W",
    "LR_PROF_W",
    "LR_NPROF",
    "LR_CLASS_",
    "LR_SPREAD_",
    "LR_WEIGHT_W",
    "LR_POLL_W",
    "LR_CFG_",
    "LR_PROF_",
    "LR_GD_",
    "LR_ST_",
    "LR_VERDICT_",
    "LR_TL_",
    "LR_EV_",
)
DEFS_EXCLUDED = ("LR_CFG_NREQ", "LR_CFG_REQ_")

ACCESS_MACROS = """\
/* address helpers */
#define LR_PORT_REG(port, offset) \\
  (LR_PORT_BASE + (port) * LR_PORT_STRIDE + (offset))
#define LR_CFG_SHADOW_ADDR(port, index, column) \\
  (LR_WIN_CFG_SHADOW + (port) * LR_WIN_PORT_STRIDE + \\
   (index) * LR_WIN_ENTRY_STRIDE + (column) * 4U)
#define LR_CFG_ACTIVE_ADDR(port, index, column) \\
  (LR_WIN_CFG_ACTIVE + (port) * LR_WIN_PORT_STRIDE + \\
   (index) * LR_WIN_ENTRY_STRIDE + (column) * 4U)
#define LR_COUNTER_ADDR(port, index, offset) \\
  (LR_WIN_COUNTERS + (port) * LR_WIN_PORT_STRIDE + \\
   (index) * LR_WIN_ENTRY_STRIDE + (offset))
"""


class ParseError(Exception):
    pass


def parse_value(text, width, where):
    text = text.strip()
    if DECIMAL.match(text):
        return int(text), width is not None
    match = SIZED.match(text)
    if not match:
        raise ParseError(f"{where}: cannot read the value '{text}'")
    size, base, digits = match.groups()
    digits = digits.replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
    if width is not None and int(size) != width:
        raise ParseError(f"{where}: literal size {size} does not match [{width - 1}:0]")
    if value >= 1 << int(size):
        raise ParseError(f"{where}: value does not fit {size} bits")
    return value, True


def read_include(relative):
    path = os.path.join(ROOT, relative)
    entries = []
    comment = []
    group = None
    with open(path, encoding="ascii") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            where = f"{relative}:{number}"
            if not line:
                comment = []
                group = None
                continue
            if line.startswith("//"):
                comment.append(line[2:].strip())
                continue
            if comment:
                group = " ".join(part for part in comment if part)
                comment = []
            match = LOCALPARAM.match(line)
            if not match:
                raise ParseError(f"{where}: cannot parse '{line}'")
            msb, name, text = match.groups()
            width = int(msb) + 1 if msb is not None else None
            value, as_hex = parse_value(text, width, where)
            entries.append((group, name, value, as_hex, width))
    if not entries:
        raise ParseError(f"{relative}: no localparam found")
    return entries


def read_list_tables(relative):
    """Return the rows of every list-table of a document, as lists of cell texts."""
    path = os.path.join(ROOT, relative)
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    tables = []
    index = 0
    while index < len(lines):
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        index += 1
        rows = []
        while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   ")):
            text = lines[index].strip()
            index += 1
            if not text or text.startswith(":"):
                continue
            if text.startswith("* - "):
                rows.append([text[4:]])
            elif text.startswith("- ") and rows:
                rows[-1].append(text[2:])
            elif rows:
                rows[-1][-1] += " " + text
            else:
                raise ParseError(f"{relative}:{index}: cannot parse '{text}' in a list-table")
        tables.append(rows)
    return tables


def parse_fields(text, where):
    """Return (name, msb, lsb) for every named bit field of a register description."""
    fields = []
    for match in FIELD.finditer(text):
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) is not None else msb
        if lsb > msb or msb >= REGISTER_BITS:
            raise ParseError(f"{where}: field {match.group(3)} has bits {msb}:{lsb}")
        fields.append((match.group(3), msb, lsb))
    used = 0
    for name, msb, lsb in fields:
        mask = ((1 << (msb - lsb + 1)) - 1) << lsb
        if used & mask:
            raise ParseError(f"{where}: field {name} overlaps another field")
        used |= mask
    return fields


def read_unit_fields(regs):
    """Read the field positions of the unit registers from their register tables."""
    values = {name: value for _, name, value, _, _ in regs}
    blocks = []
    for relative, first_name, last_name in UNIT_TABLES:
        first = values[first_name]
        last = values[last_name]
        expected = {name for name, value in values.items()
                    if name.startswith("LR_P_") and first <= value <= last
                    and name not in (first_name, last_name)}
        found = set()
        entries = []
        for rows in read_list_tables(relative):
            if not rows or rows[0] != TABLE_HEADER:
                continue
            for row in rows[1:]:
                if len(row) != len(TABLE_HEADER):
                    raise ParseError(f"{relative}: register row {row} has {len(row)} cells")
                offset, name, _, _, text = row
                where = f"{relative}: {name}"
                macro = f"LR_P_{name}"
                if macro not in expected:
                    raise ParseError(f"{where}: no {macro} between {first_name} and {last_name}")
                if int(offset, 16) != values[macro]:
                    raise ParseError(f"{where}: offset {offset} differs from {macro}")
                found.add(macro)
                fields = parse_fields(text, where)
                if not fields:
                    # a register that holds one unnamed 32-bit value has no field macros
                    if WHOLE_VALUE.match(text):
                        continue
                    raise ParseError(f"{where}: no field found in '{text}'")
                for field, msb, lsb in fields:
                    base = f"LR_{name}_{field}"
                    if msb == lsb:
                        entries.append((None, base, lsb, False, None))
                    else:
                        entries.append((None, f"{base}_LSB", lsb, False, None))
                        entries.append((None, f"{base}_W", msb - lsb + 1, False, None))
        missing = sorted(expected - found)
        if missing:
            raise ParseError(f"{relative}: no register table row for " + ", ".join(missing))
        with open(os.path.join(ROOT, relative), encoding="utf-8") as handle:
            title = handle.readline().strip()
        group = f"register fields, {title}"
        blocks.extend((group, name, value, as_hex, width) for _, name, value, as_hex, width in entries)
    return blocks


def software_visible(name):
    if any(name.startswith(prefix) for prefix in DEFS_EXCLUDED):
        return False
    return any(name.startswith(prefix) for prefix in DEFS_PREFIXES)


def format_value(value, as_hex, width):
    if as_hex:
        digits = max(1, ((width or 32) + 3) // 4)
        return f"0x{value:0{digits}X}U"
    return f"{value}U"


def emit_block(lines, entries):
    last_group = None
    for group, name, value, as_hex, width in entries:
        if group != last_group:
            if lines[-1] != "":
                lines.append("")
            if group:
                lines.append(f"/* {group} */")
            last_group = group
        lines.append(f"#define {name} {format_value(value, as_hex, width)}")


def generate():
    regs = read_include(REGS_VH)
    defs = [entry for entry in read_include(DEFS_VH) if software_visible(entry[1])]
    fields = read_unit_fields(regs)
    names = [entry[1] for entry in regs + fields + defs]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise ParseError("defined twice: " + ", ".join(duplicates))

    lines = [
        f"/* Generated by {SCRIPT} from {REGS_VH}, {DEFS_VH} and the register */",
        "/* tables of " + " and ".join(path for path, _, _ in UNIT_TABLES) + ". Do not edit. */",
        "#ifndef LR_REGS_H",
        "#define LR_REGS_H",
        "",
    ]
    emit_block(lines, regs)
    emit_block(lines, fields)
    lines.append("")
    lines.extend(ACCESS_MACROS.rstrip("\n").split("\n"))
    emit_block(lines, defs)
    lines.extend(["", "#endif", ""])
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=f"Generate {HEADER} from the RTL include files and register tables")
    parser.add_argument(
        "--check",
        action="store_true",
        help="exit non-zero when the header differs from the generated text",
    )
    args = parser.parse_args()

    try:
        text = generate()
    except (OSError, ParseError) as error:
        print(f"gen_regs_h: ERROR {error}", file=sys.stderr)
        return 2

    header = os.path.join(ROOT, HEADER)
    if args.check:
        try:
            with open(header, encoding="ascii") as handle:
                current = handle.read()
        except OSError as error:
            print(f"gen_regs_h: ERROR {error}", file=sys.stderr)
            return 1
        if current != text:
            print(f"gen_regs_h: ERROR {HEADER} is out of date, run {SCRIPT}", file=sys.stderr)
            return 1
        print(f"gen_regs_h: {HEADER} is up to date")
        return 0

    with open(header, "w", encoding="ascii") as handle:
        handle.write(text)
    print(f"gen_regs_h: wrote {HEADER}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
