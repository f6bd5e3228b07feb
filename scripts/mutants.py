#!/usr/bin/env python3
"""Planted-fault (mutant) table: draw once, then run each mutant on a copy."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Unit name, its RTL files (by prefix) and the unit test that must catch its mutants
UNITS = {
    "siso":     ("rtl/imt_siso", "siso"),
    "framer":   ("rtl/imt_rx_framer", "framer"),
    "cond":     ("rtl/imt_llr_cond", "cond"),
    "blk_buf":  ("rtl/imt_blk_", "blk_buf"),
    "iter_ctl": ("rtl/imt_iter_", "iter_ctl"),
    "out":      ("rtl/imt_out", "out"),
    "regs":     ("rtl/imt_regs", "regs"),
    "tx":       ("rtl/imt_tx", "tx"),
}

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![-<>=!])>(?![>=])", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(r"state|valid|_en\b|enable|count|cnt|start|lock|ready|sob|eob|pass|slot|"
                           r"ctx|busy|done|hold|step|miss|epoch|rst|wr_|rd_|sel")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire|reg|module|endmodule|"
                  r"integer|genvar|\.|\)|\(|assert|end\b|begin\b|else\s*$|for\s*\()")
# Replication counts and loop bounds only change widths or hang, so they are skipped
SKIP_ANYWHERE = re.compile(r"\{\{|\{\(")


def unit_files(prefix):
    folder, stem = os.path.split(prefix)
    names = sorted(n for n in os.listdir(os.path.join(ROOT, folder))
                   if n.startswith(stem) and n.endswith(".v"))
    return [os.path.join(folder, n) for n in names]


def candidates(unit):
    prefix, _ = UNITS[unit]
    found = []
    for path in unit_files(prefix):
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0]
                if not code.strip() or SKIP.match(code) or SKIP_ANYWHERE.search(code):
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        found.append((path, number, kind))
                        break
    return found


def shuf(lines, count, seed):
    """Pick lines with shuf, seeded so the draw can be repeated."""
    source = os.path.join(ROOT, "dv", "mutants", "draw_seed.txt")
    with open(source, "w") as handle:
        handle.write((str(seed) * 4096)[:65536])
    proc = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                          input="\n".join(lines) + "\n", text=True,
                          stdout=subprocess.PIPE, check=True)
    os.remove(source)
    return [l for l in proc.stdout.splitlines() if l]


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + sep + comment
    return None


def draw(args):
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    next_id = len(rows) + 1
    taken = {(r["file"], r["line"]) for r in rows}
    for unit in args.units.split(","):
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        for kind in ("control", "data"):
            lines = [f"{p}:{n}" for p, n, k in pool if k == kind]
            want = args.control if kind == "control" else args.data
            for item in shuf(lines, want, args.seed + next_id):
                path, number = item.rsplit(":", 1)
                with open(os.path.join(ROOT, path)) as handle:
                    text = handle.readlines()[int(number) - 1].rstrip("\n")
                new = mutate(text)
                if new is None:
                    continue
                rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind,
                             "file": path, "line": number, "old": text.strip(),
                             "new": new.strip(), "test": UNITS[unit][1]})
                next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "unit", "kind", "file", "line",
                                                    "old", "new", "test"], delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"table holds {len(rows)} mutants")


def apply_copy(row, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for item in ("rtl", "dv", "tools", "scripts"):
        shutil.copytree(os.path.join(ROOT, item), os.path.join(work, item))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_row(row, runner, build):
    work = os.path.join(build, "mutants", row["id"])
    if not apply_copy(row, work):
        return row, "LINE_GONE"
    proc = subprocess.run([os.path.join(ROOT, runner), work, row["test"]],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    verdict = proc.stdout.strip().splitlines()[-1] if proc.stdout.strip() else "NO_RESULT"
    return row, verdict.split()[0]


def run(args):
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = set()
    with open(args.units_file) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                enabled.add(line)
    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, reason = line.strip().partition(" ")
                    waived[ident] = reason
    rows = [r for r in rows if r["unit"] in enabled]
    build = os.environ.get("BUILD_DIR", os.path.join(ROOT, "build"))
    print(f"mutants: {len(rows)} rows of units {', '.join(sorted(enabled))}")
    killed = survived = other = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda r: run_row(r, args.runner, build), rows):
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}", flush=True)
            if verdict == "KILLED":
                killed += 1
            elif verdict == "SURVIVED" and row["id"] in waived:
                print(f"  waived: {waived[row['id']]}")
                other += 1
            elif verdict == "SURVIVED":
                survived += 1
            else:
                other += 1
    print(f"mutants: {killed} killed, {survived} survived, {other} waived, gone or not built")
    if args.ci and survived:
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--table", required=True)
    d.add_argument("--units", required=True)
    d.add_argument("--control", type=int, default=2)
    d.add_argument("--data", type=int, default=2)
    d.add_argument("--seed", type=int, default=7)
    r = sub.add_parser("run")
    r.add_argument("--table", required=True)
    r.add_argument("--runner", required=True)
    r.add_argument("--units-file", default=os.path.join(ROOT, "dv", "mutants", "ci_units.txt"))
    r.add_argument("--waivers", default=os.path.join(ROOT, "dv", "mutants", "waivers.txt"))
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    r.add_argument("--ci", action="store_true")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
