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
sys.path.insert(0, os.path.join(ROOT, "scripts"))
from run_tests import Processors  # noqa: E402

EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")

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
    "crx_in":    ("rtl/imt_crx_in", "crx_fir"),
    "crx_fir":   ("rtl/imt_crx_fir", "crx_fir"),
    "crx_nco":   ("rtl/imt_crx_nco", "crx_nco"),
    "crx_bps":   ("rtl/imt_crx_bps", "crx_bps"),
    "crx_pilot": ("rtl/imt_crx_pilot", "crx_pilot"),
    "crx_acq":   ("rtl/imt_crx_acq", "crx_pilot"),
    "crx_adapt": ("rtl/imt_crx_adapt", "crx_adapt"),
    "crx_demap": ("rtl/imt_crx_demap", "crx_demap"),
    "crx_regs":  ("rtl/imt_crx_regs", "crx_regs"),
}

# Unit tests from the longest, so that the short ones fill in around them
SLOW_TESTS = ["framer", "siso", "iter_ctl", "cond"]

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
    next_id = max([int(r["id"][len(args.id_prefix):]) for r in rows] + [0]) + 1
    taken = {(r["file"], r["line"]) for r in rows}
    for unit in args.units.split(","):
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        for kind in ("control", "data"):
            lines = [f"{p}:{n}" for p, n, k in pool if k == kind]
            want = args.control if kind == "control" else args.data
            for item in shuf(lines, want, args.seed + next_id):
                path, number = item.rsplit(":", 1)
                with open(os.path.join(ROOT, path)) as handle:
                    lines = handle.readlines()
                text = lines[int(number) - 1].rstrip("\n")
                new = mutate(text)
                if new is None:
                    continue
                rows.append({"id": f"{args.id_prefix}{next_id:02d}", "unit": unit, "kind": kind,
                             "file": path, "line": number, "old": text.strip(),
                             "new": new.strip(), "test": UNITS[unit][1],
                             "anchor": anchor_of(lines, int(number), text.strip())})
                next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "unit", "kind", "file", "line",
                                                    "old", "new", "test", "anchor"], delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"table holds {len(rows)} mutants")


def old_text_places(root, row):
    """Line numbers of the file that hold the row's old text.

    A row whose old text stands on several lines carries an anchor, the text of a line
    above it that stands once in the file, and its line is the first copy below that.
    """
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [text.strip() for text in handle]
    places = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
    anchor = row.get("anchor") or ""
    if not anchor:
        return places
    anchors = [i + 1 for i, text in enumerate(lines) if text == anchor]
    if len(anchors) != 1:
        return []
    below = [place for place in places if place > anchors[0]]
    return below[:1]


def anchor_of(lines, number, old):
    """Text of the nearest line above that stands once in the file, for a repeated old text."""
    texts = [text.strip() for text in lines]
    if texts.count(old) < 2:
        return ""
    for index in range(number - 2, -1, -1):
        if texts[index] and texts.count(texts[index]) == 1:
            return texts[index]
    return ""


def patch_line(root, row):
    """Apply the row to the copy under root and return the line changed, or a reason."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return "LINE_GONE"
    with open(path) as handle:
        lines = handle.readlines()
    # Follow the line if edits above it moved it, but never guess among several copies of its text
    places = old_text_places(root, row)
    if not places:
        return "LINE_GONE"
    if len(places) > 1:
        return "LINE_AMBIGUOUS"
    number = places[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return number


def apply_copy(row, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for item in ("rtl", "dv", "tools", "scripts"):
        shutil.copytree(os.path.join(ROOT, item), os.path.join(work, item))
    return patch_line(work, row)


def run_row(row, runner, build, processors):
    work = os.path.join(build, "mutants", row["id"])
    applied = apply_copy(row, work)
    if isinstance(applied, str):
        return row, applied, None
    cpu = processors.take()
    try:
        proc = subprocess.run(processors.pinned(cpu, [os.path.join(ROOT, runner), work, row["test"]]),
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    finally:
        processors.give(cpu)
    verdict = proc.stdout.strip().splitlines()[-1] if proc.stdout.strip() else "NO_RESULT"
    return row, verdict.split()[0], applied


def read_notes(path):
    """Read lines of an id and its text, such as a waiver reason or a proof file."""
    notes = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, text = line.strip().partition(" ")
                    notes[ident] = text.strip()
    return notes


def read_rows(table):
    with open(table) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def run(args):
    rows = read_rows(args.table)
    enabled = set()
    with open(args.units_file) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                enabled.add(line)
    waived = read_notes(args.waivers)
    # A proof counts only while its file is there, and make equiv reruns it
    equivalent = {ident: proof for ident, proof in read_notes(args.equivalent).items()
                  if os.path.exists(os.path.join(ROOT, proof))}
    rows = [r for r in rows if r["unit"] in enabled]
    build = os.environ.get("BUILD_DIR", os.path.join(ROOT, "build"))
    print(f"mutants: {len(rows)} rows of units {', '.join(sorted(enabled))}")
    # Deliberate test bugs run beside the table, each on its own copy
    bugs = []
    for table in args.bugs or []:
        bugs += read_rows(table)
    if bugs:
        print(f"mutants: {len(bugs)} deliberate test bugs from {', '.join(args.bugs)}")
    counts = dict.fromkeys(("killed", "equivalent", "waived", "survived", "undecided", "other"), 0)

    # Run the table and the test bugs in one pool, the units with the longest tests first
    processors = Processors(args.jobs)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    order = sorted(rows + bugs, key=lambda r: SLOW_TESTS.index(r["test"]) if r["test"] in SLOW_TESTS
                   else len(SLOW_TESTS))
    futures = {id(r): pool.submit(run_row, r, args.runner, build, processors) for r in order}
    for row, verdict, applied in (futures[id(r)].result() for r in rows):
        note = ""
        if applied is not None and str(applied) != row["line"]:
            print(f"{row['id']} stale line {row['line']}, old text applied at line {applied}")
        if verdict == "KILLED":
            counts["killed"] += 1
        elif verdict == "SURVIVED" and row["id"] in equivalent:
            verdict, note = "EQUIVALENT", equivalent[row["id"]]
            counts["equivalent"] += 1
        elif verdict == "SURVIVED" and row["id"] in waived:
            verdict, note = "WAIVED", waived[row["id"]]
            counts["waived"] += 1
        elif verdict == "SURVIVED":
            counts["survived"] += 1
        elif verdict in ("NOT_BUILT", "LINE_GONE"):
            counts["other"] += 1
        else:
            # A wall-clock time-out or a run without a verdict decides nothing
            counts["undecided"] += 1
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict} {note}".rstrip(),
              flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, "
          f"{counts['undecided']} undecided, {counts['other']} gone or not built")

    # A test bug must be caught by its test: no proof or waiver stands in for that
    missed = 0
    with pool:
        for row, verdict, applied in (futures[id(r)].result() for r in bugs):
            if applied is not None and str(applied) != row["line"]:
                print(f"{row['id']} stale line {row['line']}, old text applied at line {applied}")
            caught = verdict == "KILLED"
            missed += not caught
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{'CAUGHT' if caught else 'MISSED ' + verdict}", flush=True)
    if bugs:
        print(f"mutants: {len(bugs) - missed} of {len(bugs)} deliberate test bugs caught")
    if args.ci and (counts["survived"] or counts["undecided"] or missed):
        return 1
    return 0


def equiv(args):
    # Pair each table with its list of proofs, the FEC's list by default
    lists = args.equivalent or [EQUIVALENT]
    if len(lists) != len(args.table):
        raise SystemExit("equiv: give one --equivalent for each --table, or one table and none")
    rows = {}
    proofs = {}
    for table, listed in zip(args.table, lists):
        rows.update({r["id"]: r for r in read_rows(table)})
        proofs.update(read_notes(listed))
    if args.ids:
        proofs = {ident: proofs[ident] for ident in args.ids.split(",")}
    build = os.path.join(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")), "equiv")
    os.makedirs(build, exist_ok=True)
    passed = failed = 0

    # Lay out the real RTL as gold and the mutated copy as gate for every proof
    ready = []
    for ident, proof in sorted(proofs.items()):
        source = os.path.join(ROOT, proof)
        work = os.path.join(build, ident)
        print(f"equiv: {ident} {proof}", flush=True)
        if os.path.exists(work):
            shutil.rmtree(work)
        for side in ("gold", "gate"):
            shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, side, "rtl"))
        if ident not in rows or not os.path.exists(source):
            print(f"{ident} ERROR no row or no proof")
            failed += 1
            continue
        applied = patch_line(os.path.join(work, "gate"), rows[ident])
        if isinstance(applied, str):
            print(f"{ident} {applied}")
            failed += applied == "LINE_AMBIGUOUS"
            continue
        if str(applied) != rows[ident]["line"]:
            print(f"{ident} stale line {rows[ident]['line']}, old text applied at line {applied}")
        for name in os.listdir(os.path.dirname(source)):
            if name.endswith((".eqy", ".sby", ".sv", ".v")):
                shutil.copy(os.path.join(os.path.dirname(source), name), work)
        ready.append((ident, os.path.basename(proof)))

    # Run every proof under one make, so that the partitions of all proofs share the job
    # slots and the single-threaded steps of one proof overlap the partitions of another.
    # The proof with the most logic starts first.
    order = sorted(ready, key=lambda item: -sum(os.path.getsize(os.path.join(build, item[0], "gold", "rtl", f))
                                                 for f in proof_sources(os.path.join(build, item[0], item[1]))))
    makefile = os.path.join(build, "proofs.mk")
    with open(makefile, "w") as handle:
        handle.write(".PHONY: all " + " ".join(ident for ident, _ in order) + "\n")
        handle.write("all: " + " ".join(ident for ident, _ in order) + "\n")
        for ident, name in order:
            command = f"eqy -f {name}" if name.endswith(".eqy") else f"sby -f {name}"
            handle.write(f"{ident}:\n\t@echo 'equiv: {ident} started'\n"
                         f"\t+@cd {ident} && {{ {command} > proof.log 2>&1; echo $$? > proof.rc; }}\n"
                         f"\t@echo 'equiv: {ident} ended'\n")
    if order:
        subprocess.run(["make", "--no-print-directory", "-j", str(args.jobs), "-C", build, "-f", makefile],
                       check=False)

    # Count only a pass
    for ident, name in order:
        work = os.path.join(build, ident)
        stem = os.path.splitext(name)[0]
        rc_file = os.path.join(work, "proof.rc")
        code = open(rc_file).read().strip() if os.path.exists(rc_file) else "none"
        result = "UNDECIDED"
        for status in ("PASS", "FAIL"):
            if os.path.exists(os.path.join(work, stem, status)):
                result = status
        if result == "PASS" and code == "0":
            print(f"{ident} PROVED")
            passed += 1
        else:
            print(f"{ident} {'NOT_EQUIVALENT' if result == 'FAIL' else 'UNDECIDED'} "
                  f"(exit {code}), see {work}/proof.log")
            failed += 1
    print(f"equiv: {passed} of {len(proofs)} proofs pass, {failed} fail")
    return 1 if failed else 0


def proof_sources(path):
    """RTL files that a proof script reads from its gold copy."""
    text = open(path).read()
    return sorted(set(re.findall(r"gold/rtl/([\w/]+\.v)", text)))


def check_lines(args):
    """Compare each row's line number with the lines that hold its old text."""
    stale = ambiguous = gone = moved = 0
    for table in args.table:
        print(f"check-lines: {table}")
        # Keep the table's own line endings, which the csv writer makes CRLF
        with open(table, newline="") as handle:
            text = handle.read().splitlines(keepends=True)
        header = text[0].rstrip("\r\n").split("\t")
        line_column = header.index("line")
        for index, raw in enumerate(text[1:], 1):
            if not raw.strip():
                continue
            body = raw.rstrip("\r\n")
            ending = raw[len(body):]
            fields = body.split("\t")
            row = dict(zip(header, fields))
            places = old_text_places(ROOT, row)
            where = ", ".join(str(place) for place in places)

            # Report a text that is gone or not unique, because its line number cannot be refreshed
            if not places and row.get("anchor"):
                print(f"{row['id']} GONE anchor not once in {row['file']} or no old text below it")
                gone += 1
                continue
            if not places:
                print(f"{row['id']} GONE old text not in {row['file']}")
                gone += 1
                continue
            if len(places) > 1:
                state = "at the table's line" if int(row["line"]) in places else "not at the table's line"
                print(f"{row['id']} AMBIGUOUS old text on lines {where} of {row['file']}, {state} {row['line']}, "
                      "and no anchor")
                ambiguous += 1
                continue
            if str(places[0]) == row["line"]:
                print(f"{row['id']} ok {row['file']}:{row['line']}")
                continue

            # Refresh a moved line in place and keep every other byte of the row
            if args.update:
                fields[line_column] = str(places[0])
                text[index] = "\t".join(fields) + ending
                print(f"{row['id']} MOVED {row['file']}:{row['line']} to line {places[0]}, updated")
                moved += 1
            else:
                print(f"{row['id']} STALE {row['file']}:{row['line']}, old text on line {places[0]}")
                stale += 1
        if args.update and moved:
            with open(table, "w", newline="") as handle:
                handle.writelines(text)
    print(f"check-lines: {moved} updated, {stale} stale, {ambiguous} ambiguous, {gone} gone")
    return 1 if stale or ambiguous or gone else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--table", required=True)
    d.add_argument("--units", required=True)
    d.add_argument("--control", type=int, default=2)
    d.add_argument("--data", type=int, default=2)
    d.add_argument("--seed", type=int, default=7)
    d.add_argument("--id-prefix", default="M", help="letter of the table's row ids")
    r = sub.add_parser("run")
    r.add_argument("--table", required=True)
    r.add_argument("--runner", required=True)
    r.add_argument("--units-file", default=os.path.join(ROOT, "dv", "mutants", "ci_units.txt"))
    r.add_argument("--waivers", default=os.path.join(ROOT, "dv", "mutants", "waivers.txt"))
    r.add_argument("--equivalent", default=EQUIVALENT)
    r.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    r.add_argument("--ci", action="store_true")
    r.add_argument("--bugs", action="append",
                   help="table of deliberate test bugs, each run against its test; may repeat")
    e = sub.add_parser("equiv")
    e.add_argument("--table", action="append", required=True, help="mutant table; may repeat")
    e.add_argument("--equivalent", action="append",
                   help="list of the table's proofs, one for each --table (dv/mutants/equivalent.txt "
                        "for a single table if omitted)")
    e.add_argument("--ids", help="comma-separated ids, all listed ones if omitted")
    e.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    c = sub.add_parser("check-lines", help="fail on a row whose line does not hold its old text")
    c.add_argument("--table", action="append", required=True, help="table to check; may repeat")
    c.add_argument("--update", action="store_true",
                   help="rewrite the line number of a row whose old text moved and is unique")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv, "check-lines": check_lines}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
