#!/usr/bin/env python3
# Receiver pilot sequences against galois and their recurrences

import argparse
import re
import sys
from pathlib import Path

try:
    import galois
except ImportError as err:
    print(f"FAIL galois not importable: {err}", flush=True)
    sys.exit(1)

ROOT = Path(__file__).resolve().parents[2]
PILOT_DOC = ROOT / "doc" / "crx_pilot.rst"
DEGREE = 7
PERIOD = 2**DEGREE - 1

# The conventions of the receiver microarchitecture: b[n] = b[n - tap] xor b[n - 7]
SEQUENCES = {
    0: {"name": "x^7 + x^6 + 1", "degrees": [7, 6, 0], "tap": 6},
    1: {"name": "x^7 + x^3 + 1", "degrees": [7, 3, 0], "tap": 3},
}


def run_recurrence(tap, history, count):
    """Continue b[n] = b[n - tap] ^ b[n - 7] from history, given oldest first."""
    bits = list(history)
    for _ in range(count):
        bits.append(bits[-tap] ^ bits[-DEGREE])
    return bits[len(history):]


def check_polynomials():
    errors = []
    gf2 = galois.GF(2)
    for poly, info in SEQUENCES.items():
        stated = galois.Poly.Degrees(info["degrees"], field=gf2)
        # The recurrence's characteristic polynomial is the reciprocal of the stated one
        characteristic = galois.Poly.Degrees([DEGREE - d for d in info["degrees"]], field=gf2)
        for label, item in (("stated", stated), ("characteristic", characteristic)):
            if not item.is_primitive():
                errors.append(f"poly {poly}: {label} polynomial {item} is not primitive")
        bits = run_recurrence(info["tap"], [0] * (DEGREE - 1) + [1], 2 * PERIOD)
        period = next((p for p in range(1, 2 * PERIOD) if bits[p:] == bits[:-p]), None)
        if period != PERIOD:
            errors.append(f"poly {poly}: period {period}, expected {PERIOD}")
        if sum(bits[:PERIOD]) != 2**(DEGREE - 1):
            errors.append(f"poly {poly}: {sum(bits[:PERIOD])} ones in a period, expected {2**(DEGREE - 1)}")
        print(f"poly {poly} ({info['name']}): stated {stated} and characteristic {characteristic} "
              f"primitive, period {period}", flush=True)
    return errors


def read_prediction_table():
    """Read the checker prediction table of the pilot chapter, section PRBS checkers."""
    text = PILOT_DOC.read_text()
    section = text.split("PRBS checkers\n-------------", 1)
    if len(section) != 2:
        raise ValueError(f"no section 'PRBS checkers' in {PILOT_DOC}")
    rows = re.findall(r"\*\s+-\s+(\d)\s*\n\s+-\s+(R\[\d\] xor R\[\d\])\s*\n\s+-\s+(R\[\d\] xor R\[\d\])",
                      section[1].split("\n\n\n", 1)[0])
    table = {}
    for poly, pred_i, pred_q in rows:
        table[int(poly)] = tuple(tuple(int(i) for i in re.findall(r"R\[(\d)\]", p)) for p in (pred_i, pred_q))
    if sorted(table) != [0, 1]:
        raise ValueError(f"prediction table rows {sorted(table)}, expected polys 0 and 1")
    return table


def check_prediction_table():
    errors = []
    try:
        table = read_prediction_table()
    except (OSError, ValueError) as err:
        return [f"prediction table: {err}"]
    for poly, info in SEQUENCES.items():
        (i_a, i_b), (q_a, q_b) = table[poly]
        before = len(errors)
        for state in range(2**DEGREE):
            # R[0] is the newest bit, so R[k] = b[m - k] for the newest index m
            register = [(state >> k) & 1 for k in range(DEGREE)]
            history = register[::-1]
            want_i, want_q = run_recurrence(info["tap"], history, 2)
            got_i = register[i_a] ^ register[i_b]
            got_q = register[q_a] ^ register[q_b]
            if (got_i, got_q) != (want_i, want_q):
                errors.append(f"poly {poly} state {state:#04x}: table predicts {got_i}{got_q}, "
                              f"recurrence gives {want_i}{want_q}")
        if len(errors) == before:
            print(f"poly {poly}: chapter prediction R[{i_a}]^R[{i_b}], R[{q_a}]^R[{q_b}] "
                  f"matches the recurrence in all {2**DEGREE} states", flush=True)
    return errors


def check_model_dump(path):
    errors = []
    lines = [line.split() for line in Path(path).read_text().splitlines() if line.strip()]
    if not lines:
        return [f"model dump {path} is empty"]
    seen_polys = set()
    for number, fields in enumerate(lines, 1):
        poly, seed = int(fields[0]), int(fields[1])
        pilots = [int(value) for value in fields[2:]]
        seen_polys.add(poly)
        # The seed holds the last seven bits, bit 0 the latest
        history = [(seed >> k) & 1 for k in reversed(range(DEGREE))]
        bits = run_recurrence(SEQUENCES[poly]["tap"], history, 2 * len(pilots))
        want = [bits[2 * k] | (bits[2 * k + 1] << 1) for k in range(len(pilots))]
        wrong = [k for k in range(len(pilots)) if pilots[k] != want[k]]
        if wrong:
            errors.append(f"dump line {number} (poly {poly}, seed {seed:#04x}): {len(wrong)} pilots differ, "
                          f"first at pilot {wrong[0]}")
        else:
            print(f"model poly {poly} seed {seed:#04x}: {len(pilots)} pilots match the recurrence", flush=True)
    if seen_polys != {0, 1}:
        errors.append(f"model dump covers polys {sorted(seen_polys)}, expected 0 and 1")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--prbs-dump", required=True, help="pilot dump of tb_crx_prbs_dump")
    args = parser.parse_args()

    errors = check_polynomials() + check_prediction_table()
    if not Path(args.prbs_dump).is_file():
        errors.append(f"no model dump {args.prbs_dump}")
    else:
        errors += check_model_dump(args.prbs_dump)

    for text in errors[:20]:
        print(f"  {text}", flush=True)
    print("PASS pilot sequences" if not errors else f"FAIL pilot sequences, {len(errors)} errors", flush=True)
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
