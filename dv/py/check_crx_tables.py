#!/usr/bin/env python3
# Receiver constant tables recomputed from their chapters

import math
import re
import sys
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
INCLUDE = ROOT / "rtl" / "include"

# A float this close to a half is not trusted to round the right way
TIE_MARGIN = 1e-9

ITEM = re.compile(r"(\d+)'d(\d+)")
INTEGER = re.compile(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;")


class TableError(Exception):
    pass


def round_away(value):
    """Round a float to the nearest integer, halves away from zero."""
    magnitude = abs(value)
    if abs(magnitude - math.floor(magnitude) - 0.5) < TIE_MARGIN:
        raise TableError(f"{value!r} lies too close to a half to round in floating point")
    rounded = math.floor(magnitude + 0.5)
    return rounded if value >= 0 else -rounded


def round_away_exact(value):
    """Round a Fraction to the nearest integer, halves away from zero."""
    magnitude = abs(value)
    rounded = math.floor(magnitude + Fraction(1, 2))
    return rounded if value >= 0 else -rounded


def integer_params():
    names = {}
    for path in sorted(INCLUDE.glob("imt_crx_*.vh")):
        for name, value in INTEGER.findall(path.read_text()):
            names[name] = int(value)
    return names


def read_table(file_name, name, names):
    """Return the entries of a concatenated table, entry 0 in the low bits, and the item width."""
    text = (INCLUDE / file_name).read_text()
    match = re.search(r"localparam\s+\[([^\]]+)-1:0\]\s+" + name + r"\s*=\s*\{(.*?)\};", text, re.S)
    if not match:
        raise TableError(f"no table {name} in {file_name}")
    items = ITEM.findall(match.group(2))
    if not items:
        raise TableError(f"{name} holds no sized decimal items")
    widths = {int(width) for width, _ in items}
    if len(widths) != 1:
        raise TableError(f"{name} mixes item widths {sorted(widths)}")
    width = widths.pop()
    declared = re.sub(r"\b[A-Za-z_]\w*\b", lambda m: str(names[m.group(0)]), match.group(1))
    if not re.fullmatch(r"[\d\s*+]+", declared):
        raise TableError(f"{name}: cannot read the declared width '{match.group(1)}'")
    if eval(declared) != len(items) * width:
        raise TableError(f"{name}: declared {eval(declared)} bits, holds {len(items)} items of {width}")
    values = [int(value) for _, value in items][::-1]
    if any(value >> width for value in values):
        raise TableError(f"{name}: an item does not fit {width} bits")
    return values, width


def sine_table():
    # Frequency unit, section "Sine table and derotation"
    return [round_away(2048 * math.sin(2 * math.pi * k / 1024)) for k in range(257)]


def bps_cos_table():
    # Phase search, section "Metric"
    return [round_away(128 * math.cos(2 * math.pi * (b - 16) / 128)) for b in range(32)]


def bps_sin_table():
    # Phase search, section "Metric"
    return [round_away(128 * math.sin(2 * math.pi * (b - 16) / 128)) for b in range(32)]


def atan_table():
    # Frequency unit, section "CORDIC": steps n = 0..19, the rest of the 32 entries zero
    steps = [round_away(2**22 * math.atan(2.0**-n) / (2 * math.pi)) for n in range(20)]
    return steps + [0] * 12


def recip_table():
    # Demapper, section "Reciprocal table", in exact arithmetic
    return [round_away_exact(Fraction(65536, 129 + 2 * j)) for j in range(64)]


def adapt_cos_table():
    # Equalizer adaptation, section "Error"
    return [round_away(1024 * math.cos(2 * math.pi * t / 1024)) for t in range(257)]


# File, table, formula, signed reading, values the chapter states
TABLES = [
    ("imt_crx_phase_tables.vh", "CRX_SIN_TABLE", sine_table, False, {0: 0, 256: 2048}),
    ("imt_crx_phase_tables.vh", "CRX_BPS_COS_TABLE", bps_cos_table, False, {16: 128}),
    ("imt_crx_phase_tables.vh", "CRX_BPS_SIN_TABLE", bps_sin_table, True, {16: 0}),
    ("imt_crx_phase_tables.vh", "CRX_ATAN_TABLE", atan_table, False, {0: 524288, 19: 1}),
    ("imt_crx_recip.vh", "CRX_DEM_RECIP_TABLE", recip_table, False, {0: 508, 63: 257}),
    ("imt_crx_adapt_cos.vh", "CRX_ADAPT_COS", adapt_cos_table, False, {0: 1024, 256: 0}),
]


def check_table(file_name, name, formula, signed, stated, names):
    errors = []
    values, width = read_table(file_name, name, names)
    want = formula()
    if len(values) != len(want):
        return [f"{name}: {len(values)} entries, the formula gives {len(want)}"]
    for index, value in stated.items():
        if want[index] != value:
            errors.append(f"{name}: the formula gives entry {index} = {want[index]}, the chapter states {value}")
    low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
    for index, (got, expected) in enumerate(zip(values, want)):
        if not low <= expected <= high:
            errors.append(f"{name}[{index}] = {expected} does not fit {width} bits "
                          f"{'signed' if signed else 'unsigned'}")
        elif got != expected % (1 << width):
            errors.append(f"{name}[{index}] is {got}, the formula gives {expected}")
    if not errors:
        print(f"{name}: {len(values)} entries of {width} bits match the chapter's formula", flush=True)
    return errors


def main():
    names = integer_params()
    errors = []
    for file_name, name, formula, signed, stated in TABLES:
        try:
            errors += check_table(file_name, name, formula, signed, stated, names)
        except (OSError, KeyError, TableError) as err:
            errors.append(f"{name}: {err}")
    for text in errors[:20]:
        print(f"  {text}", flush=True)
    print("PASS receiver tables" if not errors else f"FAIL receiver tables, {len(errors)} errors", flush=True)
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
