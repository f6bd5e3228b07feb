#!/usr/bin/env python3
# Component code tables against galois

import argparse
import re
import sys
from pathlib import Path

import numpy as np

try:
    import galois
except ImportError as err:
    print(f"FAIL galois not importable: {err}", flush=True)
    sys.exit(1)

ROOT = Path(__file__).resolve().parents[2]
N = 128
CYC_N = 127
K = 120
PARITY_POS = 127

LOCALPARAM = re.compile(r"localparam\s+(?:(?:integer|logic|bit|reg)\s+)?(?:\[([^\]:]+):([^\]]+)\]\s*)?"
                        r"(\w+)\s*=\s*(.*?);", re.S)
LITERAL = re.compile(r"(\d+)?\s*'\s*([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_xXzZ]+)|(\d+)")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


class TableError(Exception):
    pass


def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)


def eval_int(expr, names):
    """Evaluate an integer constant expression of names, numbers and + - * / ( )."""
    text = re.sub(r"\b[A-Za-z_]\w*\b", lambda m: str(names[m.group(0)]) if m.group(0) in names else m.group(0), expr)
    if not re.fullmatch(r"[\d\s+\-*/()]+", text):
        raise TableError(f"cannot evaluate '{expr.strip()}'")
    return int(eval(text.replace("/", "//")))


def eval_literal(token):
    """Return (value, width) of one sized literal; unsized numbers get width None."""
    match = LITERAL.fullmatch(token.strip())
    if not match:
        raise TableError(f"not a literal: '{token.strip()}'")
    if match.group(5) is not None:
        return int(match.group(5)), None
    width = int(match.group(1)) if match.group(1) else None
    digits = match.group(4).replace("_", "")
    if re.search(r"[xXzZ]", digits):
        raise TableError(f"unknown bits in '{token.strip()}'")
    value = int(digits, BASES[match.group(3).lower()])
    if width is not None and value >> width:
        raise TableError(f"'{token.strip()}' does not fit its width")
    return value, width


def eval_value(expr):
    """Evaluate a literal or a concatenation of sized literals into (value, width)."""
    expr = expr.strip()
    if not expr.startswith("{"):
        return eval_literal(expr)
    if not expr.endswith("}"):
        raise TableError("unbalanced concatenation")
    value = 0
    total = 0
    for item in expr[1:-1].split(","):
        part, width = eval_literal(item)
        if width is None:
            raise TableError(f"unsized item '{item.strip()}' in a concatenation")
        value = (value << width) | part
        total += width
    return value, total


def load_params(path):
    names = {}
    for _, _, name, expr in LOCALPARAM.findall(strip_comments(path.read_text())):
        try:
            names[name] = eval_int(expr, names)
        except (TableError, SyntaxError):
            pass
    return names


def load_table(text, name, names, entry_width, entries):
    for msb, lsb, found, expr in LOCALPARAM.findall(text):
        if found != name:
            continue
        if not msb:
            raise TableError(f"{name} has no packed range")
        width = eval_int(msb, names) - eval_int(lsb, names) + 1
        value, literal_width = eval_value(expr)
        if literal_width is not None and literal_width != width:
            raise TableError(f"{name} declared {width} bits, value holds {literal_width}")
        if width != entry_width * entries:
            raise TableError(f"{name} is {width} bits, expected {entries} entries of {entry_width}")
        mask = (1 << entry_width) - 1
        return [(value >> (entry_width * i)) & mask for i in range(entries)]
    raise TableError(f"{name} not found")


def syndrome_of_unit_error(code, position):
    """Remainder of x^(126-j) by the generator, bit i is the coefficient of x^i."""
    error = galois.Poly.Degrees([CYC_N - 1 - position], field=galois.GF2)
    remainder = error % code.generator_poly
    value = 0
    for degree, coeff in zip(remainder.degrees, remainder.coeffs):
        value |= int(coeff) << int(degree)
    return value


def hex_bits(text):
    if not re.fullmatch(r"[0-9a-fA-F]{32}", text):
        raise TableError(f"'{text}' is not 32 hex digits")
    value = int(text, 16)
    return np.array([(value >> j) & 1 for j in range(N)], dtype=np.uint8)


def galois_extended_decode(code, words):
    """Decode positions 0..126 with galois, then set position 127 to the even parity."""
    decoded = code.decode(galois.GF2(words[:, :CYC_N]), output="codeword").view(np.ndarray).astype(np.uint8)
    parity = decoded.sum(axis=1, keepdims=True) & 1
    return np.concatenate([decoded, parity.astype(np.uint8)], axis=1)


def check_dump(code, path, min_positions):
    failures = 0
    cases = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip():
            continue
        fields = line.split()
        try:
            # Take 'pos <j> in <hex> out <hex>' or the testbench's '<case> <j> <hex> <hex>'
            if len(fields) == 6 and fields[0] == "pos" and fields[2] == "in" and fields[4] == "out":
                word_in, word_out = fields[3], fields[5]
            elif len(fields) == 4 and fields[0] in ("equal", "random"):
                word_in, word_out = fields[2], fields[3]
            else:
                raise TableError("expected 'pos <j> in <hex> out <hex>' or '<equal|random> <j> <hex> <hex>'")
            position = int(fields[1])
            if not 0 <= position < N:
                raise TableError(f"position {position} out of range")
            cases.append((number, position, hex_bits(word_in), hex_bits(word_out)))
        except (TableError, ValueError) as err:
            print(f"FAIL {path.name} line {number}: {err}", flush=True)
            failures += 1
    if not cases:
        print(f"FAIL {path.name}: no cases", flush=True)
        return failures + 1

    # Compare every output with the galois decoding of its input
    inputs = np.array([c[2] for c in cases])
    outputs = np.array([c[3] for c in cases])
    expected = galois_extended_decode(code, inputs)
    for (number, position, word_in, word_out), ref in zip(cases, expected):
        wrong = np.flatnonzero(word_out != ref)
        changed = np.flatnonzero(word_out != word_in)
        if wrong.size:
            print(f"FAIL {path.name} line {number}: pos {position}, output differs from galois at {wrong.tolist()}",
                  flush=True)
            failures += 1
        elif changed.tolist() != [position]:
            print(f"FAIL {path.name} line {number}: pos {position}, output corrects {changed.tolist()}", flush=True)
            failures += 1

    covered = len({c[1] for c in cases})
    print(f"dump: {len(cases)} cases, {covered} positions covered", flush=True)
    if covered < min_positions:
        print(f"FAIL {path.name}: {covered} positions covered, {min_positions} required", flush=True)
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check the component code tables with galois")
    parser.add_argument("--tables", default=str(ROOT / "rtl/include/imt_code_tables.vh"))
    parser.add_argument("--params", default=str(ROOT / "rtl/include/imt_params.vh"))
    parser.add_argument("--single-dump", help="lane results for single errors")
    parser.add_argument("--min-positions", type=int, default=N, help="positions the dump must cover")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    failures = 0
    code = galois.BCH(CYC_N, K)
    print(f"galois: {code.n},{code.k} generator {code.generator_poly}", flush=True)

    # Read the generated tables
    try:
        names = load_params(Path(args.params))
        syn_width = names.get("IMT_SYN_W")
        if syn_width is None:
            raise TableError("IMT_SYN_W not found in the parameters")
        text = strip_comments(Path(args.tables).read_text())
        columns = load_table(text, "IMT_H_COLUMNS", names, syn_width, N)
        syn_pos = load_table(text, "IMT_SYN_POS", names, syn_width, N)
    except (OSError, TableError) as err:
        print(f"FAIL tables: {err}", flush=True)
        return 1
    print(f"tables: read {args.tables}", flush=True)

    # Check each column against the galois remainder
    bad = [j for j in range(CYC_N) if columns[j] != syndrome_of_unit_error(code, j)]
    if columns[PARITY_POS] != 0:
        bad.append(PARITY_POS)
    print(f"columns: {N - len(bad)} of {N} match galois", flush=True)
    for j in bad[:10]:
        print(f"FAIL column {j}: table {columns[j]}", flush=True)
    failures += len(bad)

    # Check that the position table inverts the columns
    bad = [s for s in range(1, 128) if syn_pos[s] >= CYC_N or columns[syn_pos[s]] != s]
    if syn_pos[0] != PARITY_POS:
        bad.append(0)
    print(f"positions: {128 - len(bad)} of 128 syndromes invert", flush=True)
    for s in bad[:10]:
        print(f"FAIL syndrome {s}: table names position {syn_pos[s]}", flush=True)
    failures += len(bad)

    # Correct one error at every position with galois and with the tables
    rng = np.random.default_rng(args.seed)
    message = galois.GF2(rng.integers(0, 2, size=(N, K)))
    words = code.encode(message).view(np.ndarray).astype(np.uint8)
    words = np.concatenate([words, (words.sum(axis=1, keepdims=True) & 1).astype(np.uint8)], axis=1)
    received = words.copy()
    received[np.arange(N), np.arange(N)] ^= 1
    decoded, counts = code.decode(galois.GF2(received[:, :CYC_N]), output="codeword", errors=True)
    decoded = decoded.view(np.ndarray).astype(np.uint8)
    bad = 0
    for j in range(N):
        syndrome = 0
        for i in np.flatnonzero(received[j, :CYC_N]):
            syndrome ^= columns[i]
        parity = int(received[j].sum()) & 1
        expected_count = 0 if j == PARITY_POS else 1
        galois_ok = np.array_equal(decoded[j], words[j, :CYC_N]) and int(counts[j]) == expected_count
        table_ok = parity == 1 and syn_pos[syndrome] == j
        if not (galois_ok and table_ok):
            print(f"FAIL single error at {j}: galois {'ok' if galois_ok else 'wrong'}, "
                  f"syndrome {syndrome} parity {parity} names {syn_pos[syndrome]}", flush=True)
            bad += 1
    print(f"single errors: {N - bad} of {N} positions corrected", flush=True)
    failures += bad

    # Check that double errors give even parity and a nonzero syndrome
    bad = 0
    for _ in range(200):
        first, second = rng.choice(N, size=2, replace=False)
        syndrome = columns[first] ^ columns[second]
        if syndrome == 0:
            bad += 1
    print(f"double errors: {200 - bad} of 200 detected", flush=True)
    failures += bad

    if args.single_dump:
        try:
            failures += check_dump(code, Path(args.single_dump), args.min_positions)
        except OSError as err:
            print(f"FAIL dump: {err}", flush=True)
            failures += 1

    print("PASS code tables" if failures == 0 else f"FAIL code tables, {failures} errors", flush=True)
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
