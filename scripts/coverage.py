#!/usr/bin/env python3
"""Line and branch coverage"""
import argparse
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
from run_tests import read_known, read_list  # noqa: E402

TARGET = 90.0

# Verilate and compile in two steps, because the front end runs on one thread for minutes
# on the top level while the C++ compile takes every thread it is given. Keep the default
# loop unrolling, because a higher --unroll-count multiplies the C++ of the RTL loops and of
# the testbenches.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
]

# Compile the model at -O1, because -Os takes hours on the SISO lane code and -O0 runs the
# testbenches an order of magnitude slower
COMPILE_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Map RTL files to their units by name
UNITS = [
    ("framer", "rtl/imt_rx_framer"),
    ("cond", "rtl/imt_llr_cond"),
    ("blk_buf", "rtl/imt_blk_"),
    ("siso", "rtl/imt_siso"),
    ("iter_ctl", "rtl/imt_iter_"),
    ("out", "rtl/imt_out"),
    ("regs", "rtl/imt_regs"),
    ("tx", "rtl/imt_tx"),
    ("top", "rtl/imt_top"),
    ("lib", "rtl/lib/"),
    ("macros", "rtl/macros/"),
    ("crx_in", "rtl/imt_crx_in"),
    ("crx_fir", "rtl/imt_crx_fir"),
    ("crx_nco", "rtl/imt_crx_nco"),
    ("crx_bps", "rtl/imt_crx_bps"),
    ("crx_pilot", "rtl/imt_crx_pilot"),
    ("crx_acq", "rtl/imt_crx_acq"),
    ("crx_adapt", "rtl/imt_crx_adapt"),
    ("crx_demap", "rtl/imt_crx_demap"),
    ("crx_regs", "rtl/imt_crx_regs"),
    ("crx_top", "rtl/imt_crx_top"),
]

# Tests that drive a whole block at its ports, as opposed to one unit
TOP_TESTS = re.compile(r"^(top|crx_top|crx_system)")


def unit_of(path):
    for unit, prefix in UNITS:
        if path.startswith(prefix):
            return unit
    return "other"


def source_digest():
    digest = hashlib.sha256()
    for top in ("rtl", "dv"):
        for folder, _, names in sorted(os.walk(os.path.join(ROOT, top))):
            for name in sorted(names):
                path = os.path.join(folder, name)
                digest.update(path.encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def source_version():
    """The commit measured, and whether rtl/ or dv/ differ from it."""
    try:
        commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True, text=True,
                                check=True).stdout.strip()
        changes = subprocess.run(["git", "status", "--porcelain", "--", "rtl", "dv"], cwd=ROOT,
                                 capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "no git commit"
    return commit + (" with local changes in rtl/ or dv/" if changes else "")


def log(message):
    print(message, flush=True)


def read_exclusions(path):
    exclusions = []
    if not os.path.exists(path):
        raise SystemExit(f"coverage: no exclusion list {path}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                raise SystemExit(f"coverage: {path}:{number}: exclusion without a reason")
            target, reason = words
            file_name, _, function = target.partition("@")
            if not os.path.exists(os.path.join(ROOT, file_name)):
                raise SystemExit(f"coverage: {path}:{number}: no file {file_name}")
            first, last = 0, 1 << 30
            if function:
                first, last = function_span(os.path.join(ROOT, file_name), function)
                if first is None:
                    raise SystemExit(f"coverage: {path}:{number}: no function {function} in {file_name}")
            exclusions.append((file_name, first, last, reason))
    return exclusions


def function_span(path, name):
    first = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if first is None and re.match(rf"\s*function\b.*\b{re.escape(name)}\s*;", line):
                first = number
            elif first is not None and re.match(r"\s*endfunction\b", line):
                return first, number
    return None, None


def instrumented_files(build_dir):
    """RTL files that carry at least one coverage point in any built model."""
    files = set()
    for folder, _, names in os.walk(os.path.join(build_dir, "obj")):
        for name in names:
            if not name.endswith(".cpp"):
                continue
            with open(os.path.join(folder, name), errors="replace") as handle:
                for line in handle:
                    if "vlCoverInsert(" in line:
                        found = re.search(r'"(rtl/[^"]+)"', line)
                        if found:
                            files.add(found.group(1))
    return files


def excluded(exclusions, file_name, lines):
    for name, first, last, _ in exclusions:
        if name == file_name and all(first <= line <= last for line in lines):
            return True
    return False


def build_key(test):
    top = f"tb_{test}"
    top_file = os.path.join(ROOT, "dv", "flists", f"{test}.top")
    if os.path.exists(top_file):
        top = open(top_file).read().split()[0]
    flist = os.path.join(ROOT, "dv", "flists", f"{test}.f")
    words = open(flist).read().split()
    # Share one build between tests whose list only includes another list
    if len(words) == 2 and words[0] == "-f":
        flist = os.path.join(ROOT, words[1])
    return os.path.relpath(flist, ROOT), top


def plusargs(test):
    args_file = os.path.join(ROOT, "dv", "flists", f"{test}.args")
    if os.path.exists(args_file):
        return open(args_file).read().split()
    return []


def build_paths(key, build_dir):
    flist, top = key
    name = os.path.splitext(os.path.basename(flist))[0]
    return (os.path.join(build_dir, "obj", name), os.path.join(build_dir, "obj", f"{name}.log"))


def build_step(key, build_dir, step, threads):
    """Verilate a testbench, or compile its C++ on threads jobs, and log both steps in one file."""
    flist, top = key
    out_dir, log_file = build_paths(key, build_dir)
    if step == "verilate":
        shutil.rmtree(out_dir, ignore_errors=True)
        os.makedirs(out_dir)
        command = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "-f", flist,
                   "-Mdir", out_dir, "-o", top, "-j", "1"]
        mode = "w"
    else:
        command = ["make", "-C", out_dir, "-f", f"V{top}.mk", "-j", str(threads), *COMPILE_FLAGS]
        mode = "a"
    start = time.time()
    with open(log_file, mode) as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        proc = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    executable = os.path.join(out_dir, top)
    ok = proc.returncode == 0 and (step == "verilate" or os.path.exists(executable))
    reason = ""
    if not ok:
        with open(log_file) as handle:
            errors = [line.rstrip() for line in handle if line.startswith(("%Error", "make: ***"))]
        reason = errors[0] if errors else f"exit {proc.returncode}"
    return ok, executable, reason, time.time() - start


def run(entry, executable, build_dir, timeout):
    # Start from the zero state, because Verilator would randomize the testbench too
    test, seed, _, extra = entry
    run_dir = os.path.join(build_dir, "runs", f"{test}.{seed}")
    shutil.rmtree(run_dir, ignore_errors=True)
    os.makedirs(run_dir)
    data = os.path.join(run_dir, "coverage.dat")
    command = [executable, f"+verilator+seed+{seed}", f"+seed={seed}", *plusargs(test), *extra,
               f"+verilator+coverage+file+{data}"]
    start = time.time()
    log_file = os.path.join(run_dir, "sim.log")
    with open(log_file, "w") as handle:
        try:
            proc = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    passed, covers = read_log(log_file)
    if not os.path.exists(data):
        data = None
    return entry, passed and code == 0, code, data, covers, log_file, time.time() - start


def skip_test(entry, patterns):
    """Match a run against test names, prefixes ending in *, or a name and seed such as framer:2."""
    name, seed = entry[0], entry[1]
    for pattern in filter(None, (p.strip() for p in patterns.split(","))):
        test, _, only_seed = pattern.partition(":")
        if only_seed and (test != name or only_seed != str(seed)):
            continue
        if name == test or (test.endswith("*") and name.startswith(test[:-1])):
            return True
    return False


def schedule(keys, build_dir, jobs, threads, timeout, problems):
    """Build and run on jobs processor slots, each run as soon as its testbench is built.

    Verilating a testbench and running a test take one slot each. Compiling a testbench takes
    up to threads of the free slots, so it never waits for slots that runs hold. A compile goes
    first, then a verilation, then a run.
    """
    threads = min(threads, jobs)
    condition = threading.Condition()
    state = {"free": jobs, "open": 0, "order": 0}
    rank = {"compile": 0, "verilate": 1, "run": 2}
    pending = []
    runs = []

    def put(task):
        with condition:
            state["open"] += 1
            state["order"] += 1
            pending.append((rank[task[0]], state["order"], task))
            condition.notify_all()

    def take():
        with condition:
            while True:
                if state["open"] == 0:
                    return None, 0
                if pending and state["free"] >= 1:
                    pending.sort(key=lambda item: item[:2])
                    head = pending.pop(0)
                    slots = min(threads, state["free"]) if head[2][0] == "compile" else 1
                    state["free"] -= slots
                    return head[2], slots
                condition.wait()

    def done(slots):
        with condition:
            state["free"] += slots
            state["open"] -= 1
            condition.notify_all()

    def worker():
        while True:
            task, slots = take()
            if task is None:
                return
            try:
                work(task, slots)
            except Exception as error:  # noqa: BLE001
                with condition:
                    problems.append(f"{task[0]} {task[1]}: {error!r}")
            done(slots)

    def fail_build(key, reason):
        log(f"NOT BUILT {key[1]} from {key[0]}: {reason}")
        with condition:
            for entry in keys[key]:
                problems.append(f"{entry[0]} seed {entry[1]}: testbench {key[1]} did not build ({reason})")

    def work(task, slots):
        if task[0] in ("verilate", "compile"):
            key = task[1]
            ok, executable, reason, seconds = build_step(key, build_dir, task[0], slots)
            if not ok:
                fail_build(key, reason)
            elif task[0] == "verilate":
                log(f"VERILATED {key[1]} from {key[0]} ({seconds:.0f} s)")
                put(("compile", key))
            else:
                log(f"BUILT {key[1]} from {key[0]} ({seconds:.0f} s on {slots} jobs)")
                for entry in keys[key]:
                    put(("run", entry, executable))
        else:
            result = run(task[1], task[2], build_dir, timeout)
            entry, passed, code, _, _, log_file, seconds = result
            with condition:
                runs.append(result)
            log(f"{'PASS' if passed else 'FAIL'} {entry[0]} seed {entry[1]} ({seconds:.0f} s)"
                + ("" if passed else f": exit {code}, log {log_file}"))

    # Verilate the testbenches with the most runs first, since the top level builds longest
    order = sorted(keys, key=lambda k: -len(keys[k]))
    log(f"coverage: {len(order)} testbenches and {sum(len(g) for g in keys.values())} runs "
        f"on {jobs} jobs, up to {threads} jobs a compile")
    for key in order:
        put(("verilate", key))
    workers = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    return runs


def read_log(log_file):
    if not os.path.exists(log_file):
        return False, {}
    text = open(log_file, errors="replace").read()
    passed = (re.search(r"^TEST PASSED", text, re.M) is not None
              and re.search(r"^TEST FAILED", text, re.M) is None)
    covers = {}
    for name, count in re.findall(r"^cover (\S+): (\d+)", text, re.M):
        covers[name] = max(covers.get(name, 0), int(count))
    return passed, covers


def read_run(entry, build_dir):
    run_dir = os.path.join(build_dir, "runs", f"{entry[0]}.{entry[1]}")
    log_file = os.path.join(run_dir, "sim.log")
    data = os.path.join(run_dir, "coverage.dat")
    passed, covers = read_log(log_file)
    return (entry, passed, "unknown" if not passed else 0, data if os.path.exists(data) else None,
            covers, log_file, 0.0)


def read_points(path, points, exclusions):
    """Add the counts of one data file, summed over instances."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                name, _, value = item.partition("\x02")
                fields[name] = value
            file_name = fields.get("f", "")
            kind = fields.get("t", "")
            if not file_name.startswith("rtl/") or kind not in ("line", "branch"):
                continue
            lines = []
            for span in fields.get("S", fields.get("l", "0")).split(","):
                low, _, high = span.partition("-")
                lines.extend(range(int(low), int(high or low) + 1))
            if excluded(exclusions, file_name, lines):
                continue
            ident = (file_name, kind, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S"))
            point = points.setdefault(ident, [0, lines])
            point[0] += int(count)


def figures(points):
    """Per file: covered and total source lines, covered and total branch arms."""
    files = {}
    line_state = {}
    for (file_name, kind, line, _, comment, _), (count, lines) in points.items():
        entry = files.setdefault(file_name, {"lines": [0, 0], "branches": [0, 0],
                                             "missed_lines": set(), "missed_branches": []})
        if kind == "branch":
            entry["branches"][1] += 1
            if count > 0:
                entry["branches"][0] += 1
            else:
                entry["missed_branches"].append((int(line), comment))
        else:
            for number in lines:
                # A line counts as covered only when every block that holds it ran
                state = line_state.setdefault((file_name, number), True)
                line_state[(file_name, number)] = state and count > 0
    for (file_name, number), hit in line_state.items():
        entry = files[file_name]
        entry["lines"][1] += 1
        if hit:
            entry["lines"][0] += 1
        else:
            entry["missed_lines"].add(number)
    return files


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def required_points(doc):
    """Cover points and the tests that require them, from the test plan table."""
    text = open(doc).read()
    found = re.search(r"^Cover points\n[-=~^]{3,}\n", text, re.M)
    if not found:
        raise SystemExit(f"coverage: no section 'Cover points' in {doc}")
    section = text[found.end():]

    # End the section at the next heading, a title line underlined with punctuation
    heading = re.search(r"^\S[^\n]*\n[-=~^]{3,}\n", section, re.M)
    if heading:
        section = section[:heading.start()]
    required = []
    rows = re.findall(r"\*\s+-\s+(.+?)\n\s+-\s+(.+?)\n", section)
    for points, tests in rows[1:]:
        names = []
        for test in tests.split(","):
            # Expand a numbered range such as top_zero_rows0 to top_zero_rows7
            span = re.fullmatch(r"\s*(\w*?)(\d+) to (\w*?)(\d+)\s*", test)
            if span and span.group(1) == span.group(3):
                names.extend(f"{span.group(1)}{n}" for n in range(int(span.group(2)), int(span.group(4)) + 1))
            else:
                names.append(test.strip())
        # Split off a minimum count in parentheses, such as low_conf_cols (9)
        for point in re.split(r",\s*", points.strip()):
            match = re.fullmatch(r"([\w.]+)\s*(?:\((\d+)[^)]*\))?", point.strip())
            if not match:
                raise SystemExit(f"coverage: cannot read the cover point '{point}' of the test plan")
            required.append((match.group(1), int(match.group(2) or 1), names))
    return required


def contribution(hits, runs, required):
    """Table of what each run adds: its points, those no other run hits, and its cover-point rows."""
    seconds = {entry: time_taken for entry, _, _, _, _, _, time_taken in runs}
    counts = {}
    for points in hits.values():
        for ident in points:
            counts[ident] = counts.get(ident, 0) + 1
    rows = []
    for entry, points in sorted(hits.items(), key=lambda item: -seconds.get(item[0], 0)):
        alone = sum(1 for ident in points if counts[ident] == 1)
        plan = sum(1 for _, _, tests in required if entry[0] in tests)
        rows.append([entry[0], entry[1], f"{seconds.get(entry, 0):.0f}", len(points), alone, plan])
    text = ["Line and branch points of each merged run, the points that no other run hits, and the "
            "cover-point rows of the test plans that name its test"]
    text.append(table(rows, ["test", "seed", "run s", "points", "only here", "plan rows"]))
    return "\n".join(text)


def table(rows, header):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    lines = ["  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip()]
    lines.append("  ".join("-" * width for width in widths))
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--add-list", action="append", default=[],
                        help="further runs in the format of the test list, never left out by --skip; may repeat")
    parser.add_argument("--plan", action="append", default=[],
                        help="test plan whose 'Cover points' table is required; may repeat "
                             "(doc/verification.rst if none is given)")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.list"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--build", default=os.path.join(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")),
                                                        "coverage"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="builds and runs at once")
    parser.add_argument("--threads", type=int, default=2, help="most jobs of one C++ compile")
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--skip", default="", help="comma-separated test names or prefixes ending in *")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("SIM_TIMEOUT", "3600")))
    parser.add_argument("--report-only", action="store_true", help="reuse the runs of the last call")
    parser.add_argument("--test-logs", default=os.path.join(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")),
                                                            "sim"),
                        help="logs of make test, read for the cover points of the tests left out")
    args = parser.parse_args()

    started = time.time()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    exclusions = read_exclusions(args.exclusions)
    known = read_known(args.known)
    entries = read_list(args.list)
    added = []
    for path in args.add_list:
        added += read_list(path)
    listed = {entry[0] for entry in entries + added}
    if args.only:
        entries = [e for e in entries if e[0] in args.only.split(",")]
        added = [e for e in added if e[0] in args.only.split(",")]
    # Leave out the runs that match --skip, and take a further list's runs of a test in their place
    added_names = {entry[0] for entry in added}
    left_out = [e for e in entries if skip_test(e, args.skip)]
    entries = [e for e in entries if not skip_test(e, args.skip)]
    skipped_entries = [e for e in left_out if e[0] not in added_names]
    kept = {e[0] for e in entries}
    skipped = sorted({e[0] if e[0] not in kept else f"{e[0]} seed {e[1]}" for e in skipped_entries})
    if skipped:
        log("coverage: leaving out " + ", ".join(skipped) + f", whose cover points come from {args.test_logs}")
    if added:
        log(f"coverage: {len(added)} runs from {', '.join(args.add_list)}: "
            + ", ".join(sorted(added_names)))
    for entry in added:
        if entry not in entries:
            entries.append(entry)
    if not entries:
        log("coverage: no tests selected")
        return 1
    start_digest = source_digest()
    version = source_version()
    log(f"coverage: sources of {version}")
    keys = {}
    for entry in entries:
        keys.setdefault(build_key(entry[0]), []).append(entry)
    problems = []

    # Build each testbench and run its tests as soon as it is built
    runs = []
    if args.report_only:
        for key, group in keys.items():
            for entry in group:
                runs.append(read_run(entry, build_dir))
    else:
        runs = schedule(keys, build_dir, args.jobs, args.threads, args.timeout, problems)

    # Refuse data from a tree that changed while it was built and run
    if not args.report_only and source_digest() != start_digest:
        problems.append("rtl/ or dv/ changed during the run, so builds may differ in their sources")

    # Keep the data of passing runs only, and report known issues without failing on them
    data_files = []
    known_failed = set()
    failed = set()
    for entry, passed, code, data, _, log_file, _ in sorted(runs):
        if not passed and entry[0] in known:
            known_failed.add(entry[0])
            log(f"KNOWN {entry[0]} seed {entry[1]}: {known[entry[0]]} (exit {code}, log {log_file})")
        elif not passed:
            failed.add(entry[0])
            problems.append(f"{entry[0]} seed {entry[1]}: test failed (exit {code}, log {log_file})")
        elif data is None:
            problems.append(f"{entry[0]} seed {entry[1]}: no coverage data")
        else:
            data_files.append((entry, data))
    if not data_files:
        log("coverage: no coverage data to merge")
        for problem in problems:
            log(f"problem: {problem}")
        log("COVERAGE FAILED")
        return 1

    # Merge and annotate with verilator_coverage
    merged = os.path.join(build_dir, "merged.dat")
    annotated = os.path.join(build_dir, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--write", merged, *[d for _, d in data_files]], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged], cwd=ROOT,
                   check=True, stdout=subprocess.DEVNULL)
    log(f"coverage: merged {len(data_files)} runs into {merged}")

    # Count per file from the merged data and from each kind of testbench
    points = {}
    read_points(merged, points, exclusions)
    by_source = {"unit": {}, "top": {}}
    hits = {}
    for entry, data in data_files:
        read_points(data, by_source["top" if TOP_TESTS.match(entry[0]) else "unit"], exclusions)
        own = {}
        read_points(data, own, exclusions)
        hits[entry] = {ident for ident, (count, _) in own.items() if count > 0}
    merged_files = figures(points)
    source_files = {name: figures(p) for name, p in by_source.items()}

    rtl_files = []
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for name in names:
            if name.endswith(".v"):
                rtl_files.append(os.path.relpath(os.path.join(folder, name), ROOT))
    rtl_files.sort(key=lambda f: (unit_of(f), f))

    # Files without procedural code in the elaborated design carry no point
    instrumented = instrumented_files(build_dir)
    file_rows = []
    no_data = set()
    unit_totals = {}
    missed = []
    for file_name in rtl_files:
        unit = unit_of(file_name)
        if excluded(exclusions, file_name, [1]):
            file_rows.append([unit, file_name, "excluded", "", "", "", ""])
            continue
        entry = merged_files.get(file_name)
        if entry is None and file_name not in instrumented:
            file_rows.append([unit, file_name, "no points", "", "", "", "none"])
            continue
        if entry is None:
            file_rows.append([unit, file_name, "no data", "", "", "", "MISS"])
            problems.append(f"{file_name}: no coverage points in any passing run")
            no_data.add(unit)
            continue
        totals = unit_totals.setdefault(unit, {"lines": [0, 0], "branches": [0, 0],
                                               "unit": [[0, 0], [0, 0]], "top": [[0, 0], [0, 0]]})
        for kind in ("lines", "branches"):
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        for source in ("unit", "top"):
            other = source_files[source].get(file_name)
            if other:
                for index, kind in enumerate(("lines", "branches")):
                    totals[source][index][0] += other[kind][0]
                    totals[source][index][1] += other[kind][1]
        met = percent(entry["lines"]) >= TARGET and percent(entry["branches"]) >= TARGET
        file_rows.append([unit, file_name,
                          f"{entry['lines'][0]}/{entry['lines'][1]}", f"{percent(entry['lines']):.1f}",
                          f"{entry['branches'][0]}/{entry['branches'][1]}", f"{percent(entry['branches']):.1f}",
                          "met" if met else "MISS"])
        if entry["missed_lines"] or entry["missed_branches"]:
            branch_text = ", ".join(f"{line} {comment}" for line, comment in sorted(entry["missed_branches"]))
            missed.append(f"{file_name}\n  lines: {ranges(entry['missed_lines']) or 'none'}"
                          f"\n  branch arms: {branch_text or 'none'}")

    unit_rows = []
    all_lines = [0, 0]
    all_branches = [0, 0]
    misses = []
    for unit in no_data - set(unit_totals):
        misses.append(unit)
        unit_rows.append([unit, "-", "-", "-", "-", "-", "-", "no data"])
    for unit, totals in unit_totals.items():
        line_pct = percent(totals["lines"])
        branch_pct = percent(totals["branches"])
        met = line_pct >= TARGET and branch_pct >= TARGET and unit not in no_data
        if not met:
            misses.append(unit)
        for index in range(2):
            all_lines[index] += totals["lines"][index]
            all_branches[index] += totals["branches"][index]
        unit_rows.append([unit, f"{line_pct:.1f}", f"{branch_pct:.1f}",
                          f"{percent(totals['unit'][0]):.1f}" if totals["unit"][0][1] else "-",
                          f"{percent(totals['unit'][1]):.1f}" if totals["unit"][1][1] else "-",
                          f"{percent(totals['top'][0]):.1f}" if totals["top"][0][1] else "-",
                          f"{percent(totals['top'][1]):.1f}" if totals["top"][1][1] else "-",
                          "met" if met else "MISS"])
    total_met = percent(all_lines) >= TARGET and percent(all_branches) >= TARGET and not no_data
    unit_order = [name for name, _ in UNITS]
    unit_rows.sort(key=lambda row: unit_order.index(row[0]) if row[0] in unit_order else len(unit_order))
    unit_rows.append(["all", f"{percent(all_lines):.1f}", f"{percent(all_branches):.1f}", "", "", "", "",
                      "met" if total_met else "MISS"])

    # Collect the cover points printed by the top-level tests, keeping the largest count of a test's seeds
    cover_totals = {}
    cover_by_test = {}
    for entry, passed, _, _, covers, _, _ in runs:
        if not passed:
            continue
        counts = cover_by_test.setdefault(entry[0], {})
        for name, count in covers.items():
            cover_totals[name] = cover_totals.get(name, 0) + count
            counts[name] = max(counts.get(name, 0), count)
    top_ran = any(TOP_TESTS.match(entry[0]) for entry, passed, *_ in runs if passed)

    # Take the cover points of the tests left out from their runs in make test, which must have passed
    required = []
    for plan in args.plan or [os.path.join(ROOT, "doc", "verification.rst")]:
        required += required_points(plan)
    planned = {test for _, _, tests in required for test in tests}
    from_logs = set()
    for test, seed, *_ in skipped_entries:
        if test not in planned:
            continue
        log_file = os.path.join(args.test_logs, f"{test}.{seed}", "sim.log")
        passed, covers = read_log(log_file)
        if not passed:
            if test not in known:
                failed.add(test)
                problems.append(f"{test} seed {seed}: no passing run in {log_file}")
            else:
                known_failed.add(test)
            continue
        from_logs.add(test)
        counts = cover_by_test.setdefault(test, {})
        for name, count in covers.items():
            counts[name] = max(counts.get(name, 0), count)
    failed_logs = {test for test, *_ in skipped_entries if test in failed}
    for test in failed_logs:
        cover_by_test.pop(test, None)
    cover_rows = []
    for point, minimum, tests in required:
        for test in tests:
            if test not in listed:
                problems.append(f"cover point {point} is required by {test}, which is not in the test list")
                continue
            if test in cover_by_test:
                count = cover_by_test[test].get(point, 0)
                state = "hit" if count >= minimum else "MISS"
                if test in from_logs:
                    count = f"{count} (make test)"
            elif test in known_failed:
                count, state = "-", "known failure"
            elif test in failed:
                count, state = "-", "test failed"
            else:
                count, state = "-", "not run"
            cover_rows.append([point, test, count, state])
            if state not in ("hit", "known failure"):
                problems.append(f"cover point {point} in {test}: {state}")
    if not top_ran:
        problems.append("no top-level test ran, so no cover point was collected")

    # Write and print the report
    report = []
    report.append(f"Coverage of rtl/ from {len(data_files)} passing runs, target {TARGET:.0f}% "
                  "of lines and of branch arms")
    report.append(f"Sources: {version}")
    seeds = {}
    for entry, _ in data_files:
        seeds.setdefault(entry[0], []).append(str(entry[1]))
    report.append("Runs merged: " + ", ".join(f"{name} ({' '.join(seeds[name])})" for name in seeds))
    if not args.report_only:
        peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024
        report.append(f"Wall time: {time.time() - started:.0f} s on {args.jobs} jobs, "
                      f"up to {min(args.threads, args.jobs)} jobs a compile, largest process {peak:.0f} MB")
    report.append("")
    report.append(table(file_rows, ["unit", "file", "lines", "%", "branches", "%", "target"]))
    report.append("")
    report.append(table(unit_rows, ["unit", "line %", "branch %", "unit tb line", "unit tb branch",
                                    "top line", "top branch", "target"]))
    report.append("")
    if cover_rows:
        report.append(table(cover_rows, ["cover point", "required by", "count", "state"]))
        report.append("")
    if cover_totals:
        report.append("All cover points, summed over the passing top-level runs")
        report.append(table([[name, count] for name, count in sorted(cover_totals.items())], ["point", "count"]))
        report.append("")
    report.append(contribution(hits, runs, required))
    report.append("")
    report.append("Uncovered lines and branch arms (annotated sources in " + annotated + ")")
    report.extend(missed)
    report.append("")
    for name in sorted(known_failed):
        report.append(f"known failure, not merged: {name}: {known[name]}")
    for problem in problems:
        report.append(f"problem: {problem}")
    if misses:
        report.append("target missed by: " + ", ".join(misses))
    text = "\n".join(report)
    with open(os.path.join(build_dir, "report.txt"), "w") as handle:
        handle.write(text + "\n")
    log(text)

    if problems or misses or not total_met:
        log("COVERAGE FAILED")
        return 1
    log("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
