#!/usr/bin/env python3
# RTL accuracy curve

import argparse
import concurrent.futures
import csv
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RESULT = re.compile(r"^ber: ebn0_db (\S+) blocks (\d+) bit_errors (\d+) bits (\d+)$", re.M)
BLOCKS = re.compile(r"^ber: (\d+) blocks framed, (\d+) released, (\d+) clean blocks with payload errors$", re.M)
LOCK = re.compile(r"^lock: (\d+) rises, (\d+) falls of rx_lock, (\d+) lock-lost blocks$", re.M)


def grid(text):
    if ":" in text:
        start, stop, step = (float(v) for v in text.split(":"))
        count = int(round((stop - start) / step)) + 1
        return [round(start + i * step, 4) for i in range(count)]
    return [float(v) for v in text.split(",")]


def run_point(ebn0, blocks, seed, runner, build):
    env = dict(os.environ, BUILD_DIR=build)
    start = time.time()
    proc = subprocess.run([runner, "top_ber", str(seed), f"+ebn0_mdb={int(round(ebn0 * 1000))}",
                           f"+blocks={blocks}"], cwd=ROOT, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    log = os.path.join(build, "sim", f"top_ber.{seed}", "sim.log")
    text = open(log).read() if os.path.exists(log) else ""
    matches = (RESULT.search(text), BLOCKS.search(text), LOCK.search(text))
    return ebn0, seed, proc.returncode, proc.stdout, matches, time.time() - start


def framing_faults(blocks, result, framing, lock):
    """Reasons why a point lost the true phase or a framed block."""
    faults = []
    measured = int(result.group(2))
    framed, released, wrong_clean = (int(framing.group(i)) for i in (1, 2, 3))
    rises, falls, lost = (int(lock.group(i)) for i in (1, 2, 3))
    if measured < blocks:
        faults.append(f"{measured} of {blocks} blocks measured")
    if released != framed:
        faults.append(f"{framed} blocks framed but {released} released")
    if rises != 1 or falls != 0 or lost != 0:
        faults.append(f"rx_lock rose {rises} times and fell {falls} times, {lost} lock-lost blocks")
    if wrong_clean:
        faults.append(f"{wrong_clean} clean blocks with payload errors")
    return faults


def main():
    parser = argparse.ArgumentParser(description="BER curve of the RTL from the top-level testbench")
    parser.add_argument("--ebn0", default="3.8:4.5:0.1", help="start:stop:step or a comma list, dB")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1001, help="seed of the first point, the next points count up")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")))
    parser.add_argument("--runner", default=os.path.join(ROOT, "tools", "sim.sh"))
    parser.add_argument("--float-csv", help="float curve, default BUILD/accuracy/float.csv")
    parser.add_argument("--csv", help="RTL curve, default BUILD/accuracy/rtl.csv")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    runner = os.path.join(ROOT, args.runner)
    out_dir = os.path.join(build, "accuracy")
    os.makedirs(out_dir, exist_ok=True)
    csv_path = args.csv or os.path.join(out_dir, "rtl.csv")
    float_path = args.float_csv or os.path.join(out_dir, "float.csv")
    points = grid(args.ebn0)
    print(f"rtl curve: {args.blocks} blocks per point, {len(points)} points, {args.jobs} jobs", flush=True)

    # Run one simulation per point, each with its own seed
    rows = []
    failed = 0
    framed_total = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_point, ebn0, args.blocks, args.seed + i, runner, build)
                for i, ebn0 in enumerate(points)]
        for job in concurrent.futures.as_completed(jobs):
            ebn0, seed, code, output, (result, framing, lock), seconds = job.result()
            if code != 0 or None in (result, framing, lock):
                failed += 1
                print(output.rstrip(), flush=True)
                print(f"FAIL {ebn0:.3f} dB seed {seed} ({seconds:.0f} s)", flush=True)
                continue
            blocks, errors, bits = (int(result.group(i)) for i in (2, 3, 4))
            framed, released = int(framing.group(1)), int(framing.group(2))
            rises, falls, lost = (int(lock.group(i)) for i in (1, 2, 3))
            print(f"{ebn0:.3f} dB seed {seed}: {errors} of {bits} bits, BER {errors / bits:.3e}, "
                  f"{framed} framed, {released} released, rx_lock rose {rises} and fell {falls} times, "
                  f"{lost} lock-lost blocks ({seconds:.0f} s)", flush=True)

            # Keep the true phase and every framed block at every point
            faults = framing_faults(args.blocks, result, framing, lock)
            if faults:
                failed += 1
                print(f"FAIL {ebn0:.3f} dB seed {seed}: {', '.join(faults)}", flush=True)
                continue
            framed_total += framed
            rows.append((ebn0, blocks, errors, bits))
    print(f"rtl curve: total {time.time() - start:.0f} s", flush=True)
    if failed:
        print(f"FAIL {failed} of {len(points)} points did not run to a result or lost a framed block or the lock",
              flush=True)
        return 1
    print(f"rtl curve: {len(points)} points locked once with no drop, all {framed_total} framed blocks released",
          flush=True)

    # Write the curve and compare it with the float model
    rows.sort()
    with open(csv_path, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(("ebn0_db", "blocks", "bit_errors", "bits"))
        for ebn0, blocks, errors, bits in rows:
            writer.writerow((f"{ebn0:.3f}", blocks, errors, bits))
    print(f"rtl curve: wrote {csv_path}", flush=True)
    compare = [sys.executable, os.path.join(ROOT, "dv", "py", "ber_compare.py"), float_path, csv_path]
    return subprocess.run(compare, cwd=ROOT).returncode


if __name__ == "__main__":
    sys.exit(main())
