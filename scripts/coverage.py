#!/usr/bin/env python3
"""Coverage merge and summary"""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from mutants_draw import ROOT, UNITS

BUILD = ROOT / "build" / "coverage"
TARGET = 90.0

# Files outside rtl/ that the testbenches compile, and why they are not counted
EXCLUDED = {
    "dv/": "testbench tops and harnesses, not part of the design",
    "syn/macros/": "simulation models of the ASAP7 macros, not part of the design",
    "formal/": "property checkers bound into the common parts for the proofs",
}

# RTL files left out of the figures, each reported on its own line
EXCLUDED_FILES = {
    "rtl/isz_rue_recip_rom.sv": "generated reciprocal table with one case line per entry, so its "
                                "lines count table entries read, not logic run",
    "rtl/isz_timer_wheel_store.sv": "six RAM wrapper instances and no statement, so it has no line "
                                    "or branch to count",
    "rtl/isz_rx_ack.sv": "a package whose decide function isz_rx_proc calls, and Verilator counts "
                         "no line or branch inside package functions, so the ACK decision is not "
                         "measured",
    "rtl/isz_rx_recv.sv": "a package whose decide function isz_rx_proc calls, and Verilator counts "
                          "no line or branch inside package functions, so the receive decision is "
                          "not measured",
}

# Test plan, whose cover point table names every point that must be hit
PLAN = ROOT / "doc" / "test_plan.rst"
PLAN_TABLE = "Cover points"
KNOWN_TABLE = "Cover points not hit"
COVER_DIR = "dv/cover/"


def plan_table(text, title):
    """Return the rows of the list-table with this title, each a list of cell texts."""
    rows = []
    inside = False
    for line in text.splitlines():
        if line.startswith(".. list-table::"):
            inside = line.split("::", 1)[1].strip() == title
            continue
        if not inside:
            continue
        if line and not line.startswith(" "):
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows and not stripped.startswith(":"):
            rows[-1][-1] += " " + stripped
    return rows


def plan_points():
    """Return the plan's cover points with their expected tests, and its known issues."""
    if not PLAN.exists():
        return None, None
    text = PLAN.read_text()
    points = {}
    for row in plan_table(text, PLAN_TABLE):
        name = row[0].strip("` ")
        if name.startswith("cover_"):
            points[name] = row[-1]
    known = {}
    for row in plan_table(text, KNOWN_TABLE):
        name = row[0].strip("` ")
        if name.startswith("cover_"):
            known[name] = row[-1] if len(row) > 1 else ""
    return points, known


# Lists whose files a unit owns, first match wins, the rest are top-level glue
UNIT_ORDER = ["common", "ctx_store", "timer_wheel", "rue", "txn", "rx_proc", "loss", "tx_sched",
              "regs"]


def unit_map():
    """Return the unit of each RTL file, as a path relative to the repository."""
    owner = {}
    for name in UNIT_ORDER:
        unit = UNITS[name]
        if "files" in unit:
            files = [f"rtl/{file}" for file in unit["files"]]
        else:
            files = []
            for line in (ROOT / "rtl" / unit["list"]).read_text().splitlines():
                line = line.split("//")[0].strip()
                if not line or line.startswith(("+", "-")):
                    continue
                if name != "common" and line.startswith("common/"):
                    continue
                files.append(f"rtl/{line}")
        for file in files:
            owner.setdefault(file, name)
    return owner


def parse_point(line):
    """Return the fields and count of one coverage point line, or None."""
    match = re.match(r"C '(.*)' (\d+)\s*$", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, int(match.group(2))


def source_lines(fields):
    """Return the source lines a point stands for."""
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests-status", type=int, default=0, help="exit status of the test run")
    parser.add_argument("--build", type=Path, default=BUILD, help="folder of the coverage builds")
    args = parser.parse_args()
    build = args.build.resolve()

    # Merge every run's data file
    runs = sorted(path for path in build.glob("**/coverage/*.dat"))
    if not runs:
        print("coverage: no coverage data in build/coverage, so nothing was measured")
        sys.exit(1)
    if not shutil.which("verilator_coverage"):
        print("coverage: verilator_coverage is not installed")
        sys.exit(1)
    merged = build / "merged.dat"
    print(f"coverage: merging {len(runs)} data files")
    for command in (["verilator_coverage", "--write", str(merged), *map(str, runs)],
                    ["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            print(f"coverage: {command[1]} of verilator_coverage failed")
            sys.exit(1)

    # Note which runs hit each plan cover point
    hit_by = defaultdict(set)
    for run in runs:
        case = run.stem.rsplit("-", 1)[0]
        for text in run.read_text(errors="replace").splitlines():
            if "v_user" not in text or COVER_DIR not in text:
                continue
            point = parse_point(text)
            if point and point[1] > 0 and relative(point[0].get("f", "")).startswith(COVER_DIR):
                hit_by[point[0].get("o", point[0].get("n"))].add(case)

    # Sum each point over instances and builds
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    excluded = defaultdict(int)
    covers = defaultdict(int)
    excluded_lines = defaultdict(int)
    plan_hits = defaultdict(int)
    unparsed = 0
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C "):
            continue
        point = parse_point(text)
        if point is None:
            unparsed += 1
            continue
        fields, count = point
        path = relative(fields.get("f", ""))
        kind = fields.get("t", "")
        if path.startswith(COVER_DIR) and (kind == "user" or fields.get("page", "").startswith("v_user")):
            plan_hits[fields.get("o", fields.get("n"))] += count
        if not path.startswith("rtl/"):
            prefix = next((p for p in EXCLUDED if path.startswith(p)), path)
            excluded[prefix] += 1
            continue
        if path in EXCLUDED_FILES and kind in ("line", "branch"):
            for number in source_lines(fields):
                excluded_lines[(path, number)] += count
            continue
        if kind not in ("line", "branch"):
            if kind == "user" or fields.get("page", "").startswith("v_user"):
                covers[(path, fields.get("l"), fields.get("o", fields.get("n")))] += count
            continue
        for number in source_lines(fields):
            line_hits[(path, number)] += count
        if kind == "branch":
            branch_hits[(path, fields.get("l"), fields.get("n"), fields.get("o"))] += count
    if unparsed:
        print(f"coverage: {unparsed} lines of {merged} could not be read")
        sys.exit(1)

    # Sum by unit
    owner = unit_map()
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in line_hits.items():
        unit = owner.get(path, "transport")
        totals[unit][0] += count > 0
        totals[unit][1] += 1
    for (path, *_), count in branch_hits.items():
        unit = owner.get(path, "transport")
        totals[unit][2] += count > 0
        totals[unit][3] += 1
    lines_hit = sum(t[0] for t in totals.values())
    lines_all = sum(t[1] for t in totals.values())
    branches_hit = sum(t[2] for t in totals.values())
    branches_all = sum(t[3] for t in totals.values())

    # Report
    report = [f"{'unit':<12} {'lines':>17} {'branches':>17}"]
    for unit in sorted(totals, key=lambda u: (UNIT_ORDER + ["transport"]).index(u)):
        hit, total, bhit, btotal = totals[unit]
        report.append(f"{unit:<12} {hit:>6}/{total:<6} {percent(hit, total):5.1f}%"
                      f" {bhit:>6}/{btotal:<6} {percent(bhit, btotal):5.1f}%")
    report.append(f"{'all':<12} {lines_hit:>6}/{lines_all:<6} {percent(lines_hit, lines_all):5.1f}%"
                  f" {branches_hit:>6}/{branches_all:<6} {percent(branches_hit, branches_all):5.1f}%")
    covered = sum(count > 0 for count in covers.values())
    report.append(f"{'cover':<12} {covered:>6}/{len(covers):<6} cover properties hit")
    for (path, line, name), count in sorted(covers.items()):
        report.append(f"  {path}:{line} {name}: {count} hits")
    points, known = plan_points()
    plan_missed = []
    plan_unmeasured = []
    if points is None:
        report.append(f"test plan: {PLAN.relative_to(ROOT)} is missing, so no cover point was checked")
    else:
        hit_points = sum(plan_hits.get(name, 0) > 0 for name in points)
        report.append(f"{'plan':<12} {hit_points:>6}/{len(points):<6} test plan cover points hit")
        for name, test in points.items():
            if name not in plan_hits:
                state = "not measured"
                plan_unmeasured.append(name)
            elif plan_hits[name] == 0:
                state = "known issue, not hit" if name in known else "not hit"
                if name not in known:
                    plan_missed.append(name)
            else:
                state = f"{plan_hits[name]} hits"
            report.append(f"  {name:<28} {state:<22} expected in {test.replace('`', '')}")
            if hit_by.get(name):
                report.append(f"  {'':<28} hit by {', '.join(sorted(hit_by[name]))}")
        for name in sorted(set(plan_hits) - set(points)):
            report.append(f"  {name:<28} {plan_hits[name]} hits, not in the test plan")
        for name in sorted(set(known) - set(points)):
            report.append(f"  {name:<28} listed as a known issue but not in the cover point table")
    report.append("")
    report.append("Not counted:")
    for prefix, reason in EXCLUDED.items():
        report.append(f"  {prefix:<14} {reason} ({excluded.get(prefix, 0)} points)")
    for path, reason in EXCLUDED_FILES.items():
        counts = [count for (file, _), count in excluded_lines.items() if file == path]
        run = f"{sum(c > 0 for c in counts)} of {len(counts)} lines run" if counts else "no points"
        report.append(f"  {path}: {reason} ({run})")
    others = {p: n for p, n in excluded.items() if p not in EXCLUDED}
    for path, count in sorted(others.items()):
        report.append(f"  {path:<14} outside rtl/ ({count} points)")
    seen = {path for path, _ in line_hits} | {path for path, _ in excluded_lines}
    unseen = [str(path.relative_to(ROOT)) for path in sorted((ROOT / "rtl").glob("**/*.sv"))
              if str(path.relative_to(ROOT)) not in seen | set(EXCLUDED_FILES)
              and not path.name.endswith("_pkg.sv")]
    if unseen:
        report.append("RTL files with no statement run in any test build (not in the figures):")
        report += [f"  {path}" for path in unseen]
    report.append(f"Target: {TARGET:.0f}% of lines and of branches in rtl/")
    report.append(f"Data: {len(runs)} runs, test status {args.tests_status}")
    (build / "summary.txt").write_text("\n".join(report) + "\n")
    for line in report:
        print(f"coverage: {line}" if line else "coverage:")

    # Decide
    line_percent = percent(lines_hit, lines_all)
    branch_percent = percent(branches_hit, branches_all)
    missed = [name for (_, _, name), count in covers.items() if count == 0]
    met = (line_percent >= TARGET and branch_percent >= TARGET and not unseen and not missed
           and points is not None and not plan_missed and not plan_unmeasured)
    if unseen:
        print(f"coverage: {len(unseen)} RTL files were not measured")
    if missed:
        print(f"coverage: cover properties never hit: {', '.join(missed)}")
    if plan_unmeasured:
        print(f"coverage: test plan cover points with no data: {', '.join(plan_unmeasured)}")
    if plan_missed:
        print(f"coverage: test plan cover points never hit: {', '.join(plan_missed)}")
    plan = (f", plan cover points {sum(plan_hits.get(name, 0) > 0 for name in points)} of {len(points)}"
            f" hit ({len(known)} known issues)" if points is not None else ", no test plan")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, target {TARGET:.0f}%{plan},"
          f" {'met' if met else 'not met'}")
    if args.tests_status != 0:
        print(f"coverage: the test run ended with status {args.tests_status}")
    sys.exit(0 if met and args.tests_status == 0 else 1)


if __name__ == "__main__":
    main()
