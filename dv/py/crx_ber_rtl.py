#!/usr/bin/env python3
"""Receiver pre-FEC BER curve on the RTL, against theory and the float model."""

import argparse
import csv
import math
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TARGET_BER = 1e-2
RESULT = re.compile(r"^\S+: result (.*)$")

# Float model options that follow the RTL's reset settings: MU_DD 7, slope alone in lock
FLOAT_COMMON = ["--mu-dd", "7", "--locked-freq-gain", "0"]
FLOAT_CHANNEL = {
    "awgn": [],
    "reference": ["--words", "24000", "--cma-words", "14000", "--skip-words", "4000"],
}


def theory_ber(esn0_db):
    # Gray 16QAM, levels -3, -1, 1, 3: sign bit (Q(a) + Q(3a)) / 2, amplitude bit (2 Q(a) + Q(3a) - Q(5a)) / 2
    a = math.sqrt(10 ** (esn0_db / 10) / 5)

    def q(x):
        return 0.5 * math.erfc(x / math.sqrt(2))

    return (3 * q(a) + 2 * q(3 * a) - q(5 * a)) / 4


def theory_esn0(target):
    low, high = 0.0, 30.0
    for _ in range(60):
        middle = (low + high) / 2
        if theory_ber(middle) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def crossing(points, target=TARGET_BER):
    # Es/N0 where the BER crosses the target, linear in dB and log10 BER between the bracketing points
    points = sorted((e, b) for e, b in points if b and b > 0)
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= target >= y1 and y0 != y1:
            t = (math.log10(y0) - math.log10(target)) / (math.log10(y0) - math.log10(y1))
            return x0 + t * (x1 - x0)
    return None


def run_rtl(args, seed, channel, esn0, rotation):
    # Run one point of the accuracy test in its own build folder
    cdb = int(round(esn0 * 100))
    label = f"{channel}_{cdb}_r{rotation}_s{seed}"
    build = os.path.join(args.build, label)
    os.makedirs(build, exist_ok=True)
    command = ["tools/sim.sh", "crx_top_accuracy", str(seed), f"+channel={channel}", f"+esn0_cdb={cdb}",
               f"+acquire_cdb={args.acquire_cdb}", f"+settle_words={args.settle_words}",
               f"+measure_words={args.measure_words}", f"+min_bits={args.min_bits}", f"+rotation_krad_s={rotation}"]
    start = time.time()
    env = dict(os.environ, BUILD_DIR=build)
    done = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    log = os.path.join(build, "sim", f"crx_top_accuracy.{seed}", "sim.log")
    fields = {}
    if os.path.exists(log):
        with open(log) as handle:
            for line in handle:
                match = RESULT.match(line.strip())
                if match:
                    fields = dict(item.split("=", 1) for item in match.group(1).split())
    passed = done.returncode == 0 and done.stdout.strip().splitlines()[-1].startswith("PASS")
    row = dict(source="rtl", channel=channel, rotation_krad_s=rotation, esn0_db=esn0, seed=seed,
               ber=float(fields["ber"]) if "ber" in fields else None,
               errors=float(fields.get("errors", 0)), bits=int(fields.get("bits", 0)),
               lock_word=int(fields.get("lock_word", -1)), lock_losses=int(fields.get("lock_losses", -1)),
               mismatches=int(fields.get("mismatches", -1)), passed=passed, log=log)
    ber_text = "none" if row["ber"] is None else f"{row['ber']:.3e}"
    print(f"crx_ber_rtl: rtl seed {seed} {channel} {esn0:.2f} dB rotation {rotation} krad/s: BER {ber_text}, "
          f"{row['errors']:.0f} errors in {row['bits']} bits, lock at word {row['lock_word']}, "
          f"{row['lock_losses']} losses, {row['mismatches']} model mismatches, "
          f"{'PASS' if passed else 'FAIL'} ({time.time() - start:.0f} s)")
    sys.stdout.flush()
    return row


def run_float(args, seed, channel, esn0):
    # Run the float model for one point with the RTL's settings
    out = os.path.join(args.build, f"float_{channel}_{int(round(esn0 * 100))}_s{seed}.csv")
    command = [sys.executable, os.path.join(ROOT, "dv", "py", "crx_float_model.py"), "--channel", channel,
               "--esn0", str(esn0), "--seed", str(seed), "--csv", out] + FLOAT_COMMON + FLOAT_CHANNEL[channel]
    start = time.time()
    if not (args.reuse_float and os.path.exists(out)):
        subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    row = dict(source="float", channel=channel, rotation_krad_s=0, esn0_db=esn0, seed=seed, ber=None,
               errors=0.0, bits=0, lock_word=-1, lock_losses=-1, mismatches=-1, passed=False, log=out)
    if os.path.exists(out):
        with open(out) as handle:
            for record in csv.DictReader(handle):
                if record["ber"]:
                    row["ber"] = float(record["ber"])
                    row["bits"] = int(record["bits"])
                    row["errors"] = round(row["ber"] * row["bits"], 1)
                    row["passed"] = True
    ber_text = "none" if row["ber"] is None else f"{row['ber']:.3e}"
    print(f"crx_ber_rtl: float seed {seed} {channel} {esn0:.2f} dB: BER {ber_text} over {row['bits']} bits "
          f"({time.time() - start:.0f} s)")
    sys.stdout.flush()
    return row


def main():
    parser = argparse.ArgumentParser(description="Receiver pre-FEC BER on the RTL against theory and the float model")
    parser.add_argument("--awgn", type=float, nargs="*", default=[], help="Es/N0 points on AWGN (dB)")
    parser.add_argument("--reference", type=float, nargs="*", default=[],
                        help="Es/N0 points on the reference channel (dB)")
    parser.add_argument("--tracking", type=float, nargs="*", default=[],
                        help="Es/N0 points on the reference channel with the polarization rotating")
    parser.add_argument("--rotation", type=int, default=50, help="rotation of the tracking points (krad/s)")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--acquire-cdb", type=int, default=2000, help="Es/N0 during acquisition (0.01 dB)")
    parser.add_argument("--settle-words", type=int, default=500)
    parser.add_argument("--measure-words", type=int, default=6000)
    parser.add_argument("--min-bits", type=int, default=200000)
    parser.add_argument("--no-float", action="store_true", help="skip the float model")
    parser.add_argument("--no-rtl", action="store_true", help="run the float model alone")
    parser.add_argument("--reuse-float", action="store_true",
                        help="take a float model point from an earlier run in the same folder where one exists")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "crx_accuracy_rtl"))
    parser.add_argument("--csv", help="curve output (default BUILD/crx_ber_rtl.csv)")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)

    # Queue the RTL points, the float model's points and the tracking pairs, seed by seed
    jobs = []
    for seed in args.seeds:
        for channel, points in (("awgn", args.awgn), ("reference", args.reference)):
            for esn0 in points:
                if not args.no_rtl:
                    jobs.append((run_rtl, (args, seed, channel, esn0, 0)))
                if not args.no_float:
                    jobs.append((run_float, (args, seed, channel, esn0)))
        for esn0 in args.tracking if not args.no_rtl else []:
            jobs.append((run_rtl, (args, seed, "reference", esn0, args.rotation)))
            if esn0 not in args.reference:
                jobs.append((run_rtl, (args, seed, "reference", esn0, 0)))
    print(f"crx_ber_rtl: {len(jobs)} runs, {args.jobs} at a time, in {args.build}")
    sys.stdout.flush()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda job: job[0](*job[1]), jobs))

    # Write the curve
    out = args.csv or os.path.join(args.build, "crx_ber_rtl.csv")
    names = ["source", "channel", "rotation_krad_s", "esn0_db", "seed", "ber", "errors", "bits", "theory_ber",
             "lock_word", "lock_losses", "mismatches", "passed"]
    with open(out, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=names, extrasaction="ignore")
        writer.writeheader()
        for row in sorted(rows, key=lambda r: (r["source"], r["channel"], r["rotation_krad_s"], r["seed"],
                                              r["esn0_db"])):
            writer.writerow(dict(row, theory_ber=f"{theory_ber(row['esn0_db']):.4e}",
                                 ber="" if row["ber"] is None else f"{row['ber']:.4e}"))
    print(f"crx_ber_rtl: curve written to {out}")

    # Crossings, penalty and gap
    ideal = theory_esn0(TARGET_BER)
    print(f"crx_ber_rtl: theory reaches BER 1e-2 at {ideal:.2f} dB")
    failed = [r for r in rows if r["source"] == "rtl" and not r["passed"]]
    for channel in ("awgn", "reference"):
        found = {"rtl": [], "float": []}
        for seed in args.seeds:
            cross = {}
            for source in ("rtl", "float"):
                cross[source] = crossing([(r["esn0_db"], r["ber"]) for r in rows
                                          if r["source"] == source and r["channel"] == channel and
                                          r["seed"] == seed and r["rotation_krad_s"] == 0])
                if cross[source] is not None:
                    found[source].append(cross[source])
            text = f"crx_ber_rtl: seed {seed} {channel}:"
            for source in ("rtl", "float"):
                if cross[source] is None:
                    text += f" {source} not bracketed;"
                else:
                    text += f" {source} {cross[source]:.2f} dB, penalty {cross[source] - ideal:.2f} dB;"
            if cross["rtl"] is not None and cross["float"] is not None:
                text += f" rtl - float {cross['rtl'] - cross['float']:+.2f} dB"
            print(text.rstrip(";"))
        if len(args.seeds) > 1 and found["rtl"] and found["float"]:
            rtl = sum(found["rtl"]) / len(found["rtl"])
            flt = sum(found["float"]) / len(found["float"])
            print(f"crx_ber_rtl: mean over seeds, {channel}: rtl {rtl:.2f} dB ({len(found['rtl'])} seeds), "
                  f"penalty {rtl - ideal:.2f} dB; float {flt:.2f} dB ({len(found['float'])} seeds), "
                  f"penalty {flt - ideal:.2f} dB; rtl - float {rtl - flt:+.2f} dB")
    for seed in args.seeds:
        for esn0 in args.tracking:
            pair = {r["rotation_krad_s"]: r for r in rows
                    if r["source"] == "rtl" and r["channel"] == "reference" and r["esn0_db"] == esn0 and
                    r["seed"] == seed}
            still, moving = pair.get(0), pair.get(args.rotation)
            if still and moving and still["ber"] and moving["ber"]:
                # Read the rotating point's BER off the static curve, or through the theory curve's slope
                static = [(r["esn0_db"], r["ber"]) for r in rows
                          if r["source"] == "rtl" and r["channel"] == "reference" and r["rotation_krad_s"] == 0 and
                          r["seed"] == seed]
                equal = crossing(static, moving["ber"])
                if equal is not None:
                    delta = esn0 - equal
                else:
                    slope = (math.log10(theory_ber(esn0 - 0.25)) - math.log10(theory_ber(esn0 + 0.25))) / 0.5
                    delta = (math.log10(moving["ber"]) - math.log10(still["ber"])) / slope
                print(f"crx_ber_rtl: seed {seed} tracking at {esn0:.2f} dB: BER {still['ber']:.3e} static, "
                      f"{moving['ber']:.3e} at {args.rotation} krad/s, about {delta:+.2f} dB, "
                      f"{moving['lock_losses']} lock losses")
    if failed:
        print(f"crx_ber_rtl: {len(failed)} RTL runs failed: " + ", ".join(r["log"] for r in failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
