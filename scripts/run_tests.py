#!/usr/bin/env python3
"""Regression runner: runs the tests of a list in parallel and prints a summary."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SUMMARY = re.compile(r"^summary: (\d+) cycles simulated", re.M)


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            name = words[0]
            seeds = [1]
            random_init = ""
            plusargs = []
            for word in words[1:]:
                if word.startswith("seeds="):
                    seeds = [int(s) for s in word[6:].split(",")]
                elif word.startswith("random_init="):
                    random_init = word[12:]
                elif word.startswith("+"):
                    plusargs.append(word)
                else:
                    raise SystemExit(f"{path}: cannot read '{word}' of test {name}")
            for seed in seeds:
                entries.append((name, seed, random_init, tuple(plusargs)))
    return entries


class Processors:
    """Hand each job a processor of its own, so that one simulation never spreads its threads
    over the processors of the others. With more jobs than processors they share in turn."""

    def __init__(self, jobs):
        allowed = sorted(os.sched_getaffinity(0))
        self.free = [allowed[i % len(allowed)] for i in range(jobs)]
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            return self.free.pop(0)

    def give(self, cpu):
        with self.lock:
            self.free.append(cpu)

    def pinned(self, cpu, command):
        return ["taskset", "-c", str(cpu), *command] if shutil.which("taskset") else command


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def speed(name, seed, seconds):
    """Cycles and cycles per second of a top-level run, from its log."""
    build = os.environ.get("BUILD_DIR", os.path.join(ROOT, "build"))
    log = os.path.join(build, "sim", f"{name}.{seed}", "sim.log")
    if not os.path.exists(log):
        return ""
    with open(log, errors="replace") as handle:
        match = SUMMARY.search(handle.read())
    if not match:
        return ""
    cycles = int(match.group(1))
    return f", {cycles} cycles, {cycles / max(seconds, 1e-3):.0f} cycles/s with compile"


def run_one(entry, runner, processors):
    name, seed, random_init, plusargs = entry
    env = dict(os.environ)
    if random_init:
        env["SIM_RANDOM_INIT"] = random_init
    start = time.time()
    cpu = processors.take()
    try:
        proc = subprocess.run(processors.pinned(cpu, [runner, name, str(seed), *plusargs]), cwd=ROOT, env=env,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    finally:
        processors.give(cpu)
    return name, seed, proc.returncode, proc.stdout, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.list"))
    parser.add_argument("--runner", default=os.path.join(ROOT, "tools", "sim.sh"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    entries = read_list(args.list)
    if args.only:
        entries = [e for e in entries if e[0] in args.only.split(",")]
    known = read_known(args.known)
    if not entries:
        print("no tests in the list")
        print("0 passed, 1 failed")
        return 1

    passed = failed = expected = 0
    print(f"running {len(entries)} tests on {args.jobs} jobs")
    processors = Processors(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, e, args.runner, processors) for e in entries]
        for future in concurrent.futures.as_completed(futures):
            name, seed, code, output, seconds = future.result()
            if code == 0:
                passed += 1
                print(f"PASS {name} seed {seed} ({seconds:.0f} s{speed(name, seed, seconds)})", flush=True)
            elif name in known:
                expected += 1
                print(f"KNOWN {name} seed {seed} ({seconds:.0f} s): {known[name]}", flush=True)
            else:
                failed += 1
                print(output.rstrip())
                print(f"FAIL {name} seed {seed} ({seconds:.0f} s)", flush=True)

    if expected:
        print(f"{expected} known failures, listed in the known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
