#!/usr/bin/env python3
"""Generate the C register header from the register tables of the specification."""

import argparse
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DEFAULT_RST = REPO / "doc" / "interface.rst"
DEFAULT_HEADER = REPO / "sw" / "blm_lmon_regs.h"

REGISTER_COLUMNS = ["Offset", "Register", "Field", "Bits", "Access", "Reset", "Meaning"]
BLOCK_COLUMNS = ["Offset", "Size", "Block", "Contents"]
ACCESS_TYPES = {"RO", "RW", "W1C", "W1P", "WO"}
PREFIX = "BLM_"
WORD_BITS = 32


class MapError(Exception):
    pass


def read_list_tables(text):
    """Return every list-table as a list of rows, each a list of cell strings."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        index += 1
        rows = []
        cell = None
        while index < len(lines):
            line = lines[index]
            if line.strip() and not line.startswith(" "):
                break
            stripped = line.strip()
            if stripped.startswith("* -"):
                rows.append([])
                cell = stripped[3:].strip()
                rows[-1].append(cell)
            elif stripped.startswith("- ") or stripped == "-":
                cell = stripped[1:].strip()
                rows[-1].append(cell)
            elif stripped and rows and not stripped.startswith(":"):
                rows[-1][-1] = (rows[-1][-1] + " " + stripped).strip()
            index += 1
        tables.append(rows)
    return tables


def parse_bits(text, where):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        raise MapError(f"{where}: bits '{text}' are not N or M:N")
    msb = int(match.group(1))
    lsb = int(match.group(2)) if match.group(2) is not None else msb
    if msb < lsb or msb >= WORD_BITS:
        raise MapError(f"{where}: bits {text} outside a 32-bit word")
    return msb, lsb


def parse_number(text, where):
    try:
        return int(text, 0)
    except ValueError as error:
        raise MapError(f"{where}: '{text}' is not a number") from error


def collect(tables):
    """Sort the tables into register blocks and registers with their fields."""
    blocks = []
    registers = {}
    for rows in tables:
        if not rows:
            continue
        header, body = rows[0], rows[1:]
        if header == BLOCK_COLUMNS:
            for offset, size, name, _ in body:
                blocks.append((name, parse_number(offset, name), parse_number(size, name)))
        elif header == REGISTER_COLUMNS:
            offset = name = None
            for row in body:
                if len(row) != len(REGISTER_COLUMNS):
                    raise MapError(f"row {row} has {len(row)} cells")
                if row[0]:
                    offset = parse_number(row[0], row[1])
                    name = row[1]
                if name is None:
                    raise MapError(f"field {row[2]} comes before any register")
                where = f"{name}.{row[2]}"
                msb, lsb = parse_bits(row[3], where)
                if row[4] not in ACCESS_TYPES:
                    raise MapError(f"{where}: unknown access {row[4]}")
                reset = parse_number(row[5], where)
                if reset >> (msb - lsb + 1):
                    raise MapError(f"{where}: reset {row[5]} does not fit bits {row[3]}")
                register = registers.setdefault(name, {"offset": offset, "fields": []})
                if register["offset"] != offset:
                    raise MapError(f"{name} appears at two offsets")
                register["fields"].append((row[2], msb, lsb, row[4], reset))
    return blocks, registers


def check(blocks, registers):
    """Refuse overlapping fields, shared offsets and registers outside a mapped block."""
    seen = {}
    for name, register in registers.items():
        offset = register["offset"]
        if offset % 4:
            raise MapError(f"{name} at 0x{offset:03X} is not word aligned")
        if offset in seen:
            raise MapError(f"{name} and {seen[offset]} share offset 0x{offset:03X}")
        seen[offset] = name
        used = 0
        for field, msb, lsb, _, _ in register["fields"]:
            mask = ((1 << (msb - lsb + 1)) - 1) << lsb
            if used & mask:
                raise MapError(f"{name}.{field} overlaps another field")
            used |= mask
        owner = [b for b in blocks if b[1] <= offset < b[1] + b[2]]
        if not owner or owner[0][0].startswith("RSVD"):
            raise MapError(f"{name} at 0x{offset:03X} lies outside every mapped block")


def define(name, value, comment=""):
    line = f"#define {PREFIX}{name} {value}"
    if comment:
        line = f"{line:<56} /* {comment} */"
    return line


def render(blocks, registers, source):
    out = [
        "/* Basinet-LMON register map",
        " *",
        f" * Generated by sw/gen_regs_header.py from {source}. Do not edit;",
        " * change the tables and run the script again.",
        " */",
        "",
        "#ifndef BLM_LMON_REGS_H",
        "#define BLM_LMON_REGS_H",
        "",
        "/* Register blocks */",
    ]
    bases = {}
    for name, offset, size in blocks:
        bases[name] = offset
        out.append(define(f"{name}_BASE", f"0x{offset:03X}u"))
        out.append(define(f"{name}_SIZE", f"0x{size:03X}u"))
    if "STATS_DIR0" in bases and "STATS_DIR1" in bases:
        stride = bases["STATS_DIR1"] - bases["STATS_DIR0"]
        out.append("")
        out.append("/* Per-direction statistics: the tables give direction 0 */")
        out.append(define("STATS_DIR_STRIDE", f"0x{stride:03X}u"))
        out.append(define("STAT_OFFSET(reg, dir)", "((reg) + (dir) * BLM_STATS_DIR_STRIDE)"))
    for name, register in sorted(registers.items(), key=lambda item: item[1]["offset"]):
        reset = 0
        for _, _, lsb, _, field_reset in register["fields"]:
            reset |= field_reset << lsb
        out.append("")
        out.append(f"/* {name} */")
        out.append(define(name, f"0x{register['offset']:03X}u"))
        out.append(define(f"{name}_RESET", f"0x{reset:08X}u"))
        for field, msb, lsb, access, _ in register["fields"]:
            mask = ((1 << (msb - lsb + 1)) - 1) << lsb
            out.append(define(f"{name}_{field}_SHIFT", f"{lsb}u"))
            out.append(define(f"{name}_{field}_MASK", f"0x{mask:08X}u", access))
    out += ["", "#endif /* BLM_LMON_REGS_H */", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rst", type=Path, default=DEFAULT_RST, help="specification holding the register tables")
    parser.add_argument("--out", type=Path, default=DEFAULT_HEADER, help="header to write")
    parser.add_argument("--check", action="store_true",
                        help="compare with the existing header instead of writing it")
    args = parser.parse_args()

    print(f"gen_regs_header: reading {args.rst}")
    try:
        blocks, registers = collect(read_list_tables(args.rst.read_text()))
        if not blocks or not registers:
            raise MapError("no block table or no register table found")
        check(blocks, registers)
    except (MapError, OSError) as error:
        print(f"gen_regs_header: {error}", file=sys.stderr)
        return 1
    fields = sum(len(register["fields"]) for register in registers.values())
    print(f"gen_regs_header: {len(blocks)} blocks, {len(registers)} registers, {fields} fields")

    try:
        source = args.rst.resolve().relative_to(REPO)
    except ValueError:
        source = args.rst
    text = render(blocks, registers, source)
    if args.check:
        current = args.out.read_text() if args.out.exists() else ""
        if current != text:
            print(f"gen_regs_header: {args.out} is out of date", file=sys.stderr)
            return 1
        print(f"gen_regs_header: {args.out} is up to date")
        return 0
    args.out.write_text(text)
    print(f"gen_regs_header: wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
