#!/usr/bin/env python3
"""Mutant runs"""

import argparse
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutants_draw import ROOT, TABLE, read_table, write_table

BUILD = ROOT / "build" / "mutants"

# Results that a row may keep in the table while its fault survives
ACCEPTED_SURVIVORS = ("equivalent", "waived")


def locate(row, lines):
    """Return the index of the row's line, following it if it moved, or None when it is gone."""
    index = int(row["line"].rsplit(":", 1)[1]) - 1
    text = [" ".join(line.split()) for line in lines]
    if index < len(text) and text[index] == row["old"]:
        return index
    if text.count(row["old"]) == 1:
        return text.index(row["old"])
    return None


def first_failures(log):
    """Return the cocotb tests that failed, from a test log."""
    names = re.findall(r"(\S+)\s+FAIL\s+[\d.]+", log)
    return list(dict.fromkeys(name.split(".")[-1] for name in names))


def run_row(row, timeout, keep):
    """Apply one fault to a copy of rtl/ and run its test, returning the outcome."""
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")

    # Find the old text, then plant the fault
    path = row["line"].rsplit(":", 1)[0]
    copy = work / path
    lines = copy.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return {"result": "line gone", "note": "the old text is no longer in the file"}
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    copy.write_text("".join(lines))
    outcome = {"line": f"{path}:{index + 1}"}

    # Run the row's test on the copy, in a build folder of its own
    env = dict(os.environ, ISZ_RTL_DIR=str(work / "rtl"), ISZ_BUILD_DIR=str(work / "build"))
    if shutil.which("ccache"):
        cache = str(ROOT / "build" / "ccache")
        env.update(OBJCACHE="ccache", CCACHE_DIR=cache, CCACHE_NOHASHDIR="1")
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-x", "-q", "--tb=short",
               *shlex.split(row["test"])]
    start = time.monotonic()
    with open(work / "test.log", "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    outcome["seconds"] = round(time.monotonic() - start)
    text = (work / "test.log").read_text(errors="replace")
    if not keep:
        shutil.rmtree(work / "build", ignore_errors=True)

    # Sort the outcome, where a build error or a wall-clock time-out is never a kill
    failed = first_failures(text)
    if status is None:
        outcome.update(result="timeout", note=f"stopped after {timeout} s")
    elif status == 0:
        outcome.update(result="survived")
    elif re.search(r"in run\n\s+runner\.build\(", text):
        outcome.update(result="no-build", note="the copy did not build")
    elif status != 1:
        outcome.update(result="error", note=f"pytest exit status {status}")
    elif failed:
        more = f" and {len(failed) - 1} more" if len(failed) > 1 else ""
        outcome.update(result="killed", note=f"failed {failed[0]}{more}")
    else:
        outcome.update(result="killed", note="test failed")
    return outcome


def expected(row, outcome):
    """Return whether an outcome agrees with the table."""
    if outcome["result"] == "killed":
        return True
    return outcome["result"] == "survived" and row["result"].startswith(ACCEPTED_SURVIVORS)


def report(row, outcome):
    verdict = "as expected" if expected(row, outcome) else "NOT KILLED"
    note = f", {outcome['note']}" if outcome.get("note") else ""
    seconds = outcome.get("seconds", 0)
    print(f"mutants: {row['id']} {outcome['result']} in {seconds} s, {verdict}{note}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table")
    parser.add_argument("--enabled", type=Path, help="file listing the units whose rows run")
    parser.add_argument("--units", help="comma-separated units whose rows run")
    parser.add_argument("--ids", help="comma-separated rows to run")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per row in s")
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    parser.add_argument("--keep", action="store_true", help="keep each row's build folder")
    args = parser.parse_args()

    # Pick the rows
    rows = read_table(args.table)
    units = set()
    if args.enabled:
        listed = [line.split("#")[0].strip() for line in args.enabled.read_text().splitlines()]
        units |= set(filter(None, listed))
    if args.units:
        units |= set(args.units.split(","))
    ids = set(args.ids.split(",")) if args.ids else set()
    chosen = [row for row in rows if row["unit"] in units or row["id"] in ids]
    if not chosen:
        print("mutants: no rows chosen, so nothing was checked")
        sys.exit(1)
    names = ", ".join(sorted(units)) or "none"
    print(f"mutants: {len(chosen)} of {len(rows)} rows, units {names}, {args.jobs} at a time",
          flush=True)

    # Run the rows, reporting each as it finishes
    BUILD.mkdir(parents=True, exist_ok=True)
    outcomes = {}

    def job(row):
        print(f"mutants: {row['id']} {row['line']}: running {row['test']}", flush=True)
        outcomes[row["id"]] = run_row(row, args.timeout, args.keep)
        report(row, outcomes[row["id"]])

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(job, chosen))
    (BUILD / "results.json").write_text(json.dumps(outcomes, indent=2) + "\n")

    # Write the results into the table, keeping the fault's kind and operator in the note
    if args.update:
        for row in rows:
            outcome = outcomes.get(row["id"])
            if outcome and not row["result"].startswith(ACCEPTED_SURVIVORS):
                row["result"] = outcome["result"]
                row["line"] = outcome.get("line", row["line"])
                note = [part.strip() for part in row["note"].split(",")[:2]]
                row["note"] = ", ".join(note + ([outcome["note"]] if outcome.get("note") else []))
        write_table(rows, args.table)
        print(f"mutants: results written to {args.table}")

    # Summarize
    counts = {}
    for outcome in outcomes.values():
        counts[outcome["result"]] = counts.get(outcome["result"], 0) + 1
    wrong = [row["id"] for row in chosen if not expected(row, outcomes[row["id"]])]
    seconds = [outcome.get("seconds", 0) for outcome in outcomes.values()]
    print(f"mutants: {sum(seconds)} s of runs, longest {max(seconds)} s")
    if wrong:
        print(f"mutants: not killed: {', '.join(wrong)}")
    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    print(f"mutants: {summary}, {len(chosen) - len(wrong)} of {len(chosen)} rows as expected")
    sys.exit(1 if wrong else 0)


if __name__ == "__main__":
    main()
