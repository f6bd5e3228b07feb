#!/usr/bin/env python3
# Fixed-point against floating-point BER gap

import argparse
import csv
import math
import sys

TARGET_BER = 1e-4
MAX_GAP_DB = 0.25
COLUMNS = ("ebn0_db", "blocks", "bit_errors", "bits")


def read_curve(path):
    try:
        with open(path, newline="") as handle:
            reader = csv.DictReader(handle)
            missing = [c for c in COLUMNS if c not in (reader.fieldnames or [])]
            if missing:
                raise ValueError(f"missing columns {', '.join(missing)}")
            points = []
            for line, row in enumerate(reader, start=2):
                try:
                    ebn0 = float(row["ebn0_db"])
                    blocks = int(row["blocks"])
                    errors = int(row["bit_errors"])
                    bits = int(row["bits"])
                except (TypeError, ValueError) as err:
                    raise ValueError(f"line {line}: {err}") from err
                if bits <= 0 or errors < 0 or errors > bits or blocks <= 0:
                    raise ValueError(f"line {line}: impossible counts")
                points.append((ebn0, blocks, errors, bits))
    except OSError as err:
        raise ValueError(str(err)) from err
    if not points:
        raise ValueError("no points")
    points.sort()
    if len({p[0] for p in points}) != len(points):
        raise ValueError("repeated Eb/N0 point")
    return points


def crossing(points):
    """Eb/N0 where log10(BER) crosses the target, between two points with errors."""
    measured = [(e, n / b) for e, _, n, b in points if n > 0]
    above = [i for i, (_, ber) in enumerate(measured) if ber >= TARGET_BER]
    if not above:
        raise ValueError(f"no point at or above BER {TARGET_BER:g}")
    upper = above[-1]
    if upper + 1 >= len(measured):
        raise ValueError(f"no point with errors below BER {TARGET_BER:g} after {measured[upper][0]} dB")
    (e0, b0), (e1, b1) = measured[upper], measured[upper + 1]
    y0, y1 = math.log10(b0), math.log10(b1)
    return e0 + (math.log10(TARGET_BER) - y0) * (e1 - e0) / (y1 - y0)


def show(name, points):
    print(f"{name}:", flush=True)
    print(f"  {'Eb/N0 dB':>9} {'blocks':>7} {'errors':>9} {'bits':>10} {'BER':>11}")
    for ebn0, blocks, errors, bits in points:
        print(f"  {ebn0:9.3f} {blocks:7d} {errors:9d} {bits:10d} {errors / bits:11.3e}")


def main():
    parser = argparse.ArgumentParser(description="Compare two BER curves at post-FEC BER 1e-4")
    parser.add_argument("float_csv")
    parser.add_argument("fixed_csv")
    parser.add_argument("--max-gap", type=float, default=MAX_GAP_DB)
    args = parser.parse_args()

    results = {}
    for name, path in (("float", args.float_csv), ("fixed", args.fixed_csv)):
        try:
            points = read_curve(path)
            show(f"{name} curve {path}", points)
            results[name] = crossing(points)
            print(f"  Eb/N0 at BER {TARGET_BER:g}: {results[name]:.3f} dB", flush=True)
        except ValueError as err:
            print(f"FAIL {name} curve {path}: {err}", flush=True)
            return 1

    # Fixed point must sit within the limit on either side
    gap = results["fixed"] - results["float"]
    verdict = "PASS" if abs(gap) <= args.max_gap else "FAIL"
    print(f"{verdict} gap {gap:+.3f} dB (limit {args.max_gap:.2f} dB)", flush=True)
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
