#!/usr/bin/env python3
"""Layout results of the units, one row each."""

import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_LINE = re.compile(r"\s(-?\d+(?:\.\d+)?)\s+\((MET|VIOLATED)\)\s*$")


class ReportError(Exception):
    pass


def read_corners(path):
    """Worst slack and failing endpoints of each corner and check."""
    if not path.is_file():
        raise ReportError(f"no corner report {path}")
    worst = {}
    failing = {}
    unrouted = None
    section = None
    ended = False
    for line in path.read_text().splitlines():
        if line.startswith("@@"):
            words = line[2:].split()
            if words[0] in ("worst", "failing") and len(words) == 3:
                section = (words[0], words[1], words[2])
                store = worst if words[0] == "worst" else failing
                store.setdefault((words[1], words[2]), [])
            elif words[0] == "unrouted_nets" and len(words) == 2:
                unrouted = int(words[1])
                section = None
            elif words[0] == "end":
                ended = True
                section = None
            else:
                raise ReportError(f"unknown line in {path}: {line}")
            continue
        if section is None:
            continue
        match = PATH_LINE.search(line)
        if match:
            store = worst if section[0] == "worst" else failing
            store[section[1:]].append(float(match.group(1)))
        elif "(MET)" in line or "(VIOLATED)" in line:
            raise ReportError(f"cannot read the slack in {path}: {line}")
    if not ended or unrouted is None:
        raise ReportError(f"corner report {path} is cut short")
    figures = {}
    for corner in CORNERS:
        for check in CHECKS:
            key = (corner, check)
            if not worst.get(key):
                raise ReportError(f"no {check} path at {corner} in {path}")
            if key not in failing:
                raise ReportError(f"no failing list of {check} at {corner} in {path}")
            figures[key] = (min(worst[key]), len(failing[key]))
    return figures, unrouted


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"no metrics file {path}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"no equivalence summary {path}")
    fields = dict(line.split(None, 1) for line in path.read_text().splitlines() if line.strip())
    if fields.get("netlist", "").strip() != "routed":
        raise ReportError(f"{path} is not the proof of a routed netlist")
    if "exit_code" not in fields:
        raise ReportError(f"no exit code in {path}")
    return int(fields["exit_code"])


def unit_row(build_dir, equiv_dir, unit):
    base = build_dir / "pnr" / unit
    reports = base / "reports" / PLATFORM / unit / "base"
    logs = base / "logs" / PLATFORM / unit / "base"
    row = {"unit": unit, "problems": []}

    # Read the figures, any gap fails the unit
    try:
        figures, unrouted = read_corners(reports / "6_corners.rpt")
        row["figures"] = figures
        row["unrouted"] = unrouted
        row["drc"] = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
        final = logs / "6_report.json"
        row["cells"] = int(read_metric(final, "finish__design__instance__count__stdcell"))
        row["macros"] = int(read_metric(final, "finish__design__instance__count__macros"))
        row["area"] = float(read_metric(final, "finish__design__instance__area"))
        row["equivalence"] = read_equivalence(equiv_dir / unit / "summary.txt")
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        row["problems"].append(str(error))
        return row

    # Judge them
    if row["drc"]:
        row["problems"].append(f"{row['drc']} routing violations")
    if row["unrouted"]:
        row["problems"].append(f"{row['unrouted']} nets not routed")
    for (corner, check), (slack, count) in row["figures"].items():
        if slack < 0 or count:
            row["problems"].append(f"{check} at {corner}: slack {slack:.1f} ps, {count} failing endpoints")
    if row["equivalence"] != 0:
        row["problems"].append(f"routed netlist not proved equal (exit {row['equivalence']})")
    return row


def table(rows):
    header = ["Unit", "Cells", "Macros", "Route DRC", "WC setup", "WC hold",
              "BC setup", "BC hold", "Area (um2)", "Equivalent", "Result"]
    lines = [header]

    # Fill the rows
    for row in rows:
        result = "pass" if not row["problems"] else "FAIL"
        if "figures" not in row or "equivalence" not in row:
            lines.append([row["unit"]] + ["-"] * 9 + [result])
            continue
        slacks = [f"{row['figures'][(corner, check)][0]:.1f}"
                  for corner in CORNERS for check in CHECKS]
        lines.append([row["unit"], str(row["cells"]), str(row["macros"]), str(row["drc"])]
                     + slacks
                     + [f"{row['area']:.1f}", "yes" if row["equivalence"] == 0 else "no", result])

    # Align the columns
    widths = [max(len(line[column]) for line in lines) for column in range(len(header))]
    text = []
    for index, line in enumerate(lines):
        text.append("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
        if index == 0:
            text.append("  ".join("-" * width for width in widths))
    return "\n".join(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--build-dir", default="build", type=pathlib.Path)
    parser.add_argument("--equiv-dir", required=True, type=pathlib.Path,
                        help="folder of the routed-netlist proofs, one summary.txt per unit")
    parser.add_argument("--output", type=pathlib.Path, help="also write the table here")
    args = parser.parse_args()

    # Read every unit
    rows = []
    for unit in args.units:
        print(f"pnr_report: reading {unit}", file=sys.stderr)
        rows.append(unit_row(args.build_dir, args.equiv_dir, unit))

    # Print the table and the reasons for each failure
    text = table(rows)
    text += "\n\nSlacks are in ps, the worst over all path groups of the corner.\n"
    for row in rows:
        for problem in row["problems"]:
            text += f"{row['unit']}: {problem}\n"
    print(text, end="")
    if args.output:
        args.output.parent.mkdir(parents=True, exist_ok=True)
        args.output.write_text(text)
    return 1 if any(row["problems"] for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
