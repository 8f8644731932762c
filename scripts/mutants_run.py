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

from mutants_draw import ROOT, TABLE, UNITS, read_table, write_table

BUILD = ROOT / "build" / "mutants"

# Lines this far from their recorded place are still followed when their text repeats
MOVE_LIMIT = 20

# Results that a row keeps in the table while its fault survives
ACCEPTED_SURVIVORS = ("equivalent", "waived")

# Equivalence check of a module in rtl/ against its copy with the fault, in one partition
EQY = """\
[gold]
read_slang --top {module} -F {gold}
prep -top {module}

[gate]
read_slang --top {module} -F {gate}
prep -top {module}

[collect *]
group *

[strategy sat]
use sat
depth 5
"""


def locate(row, lines):
    """Return the index of the row's line, following it if it moved, or None when it is gone."""
    index = int(row["line"].rsplit(":", 1)[1]) - 1
    found = [k for k, line in enumerate(lines) if " ".join(line.split()) == row["old"]]
    near = sorted(found, key=lambda k: abs(k - index))
    if len(found) == 1 or (near and abs(near[0] - index) <= MOVE_LIMIT):
        return near[0]
    return None


def first_failures(log):
    """Return the cocotb tests that failed, in order, from a test log."""
    names = re.findall(r"cocotb\.regression\s+(\S+) failed", log)
    return list(dict.fromkeys(name.split(".")[-1] for name in names))


def run_test(command, env, log_path, timeout, cwd=ROOT):
    """Run a test until it ends, a cocotb test fails or the wall clock runs out."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        while True:
            try:
                return process.wait(timeout=2)
            except subprocess.TimeoutExpired:
                pass

            # Stop at the first failed test, which already decides the row
            stop = first_failures(log_path.read_text(errors="replace"))
            if stop or time.monotonic() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return 1 if stop else None


def plant(row):
    """Copy rtl/ for a row and apply its fault, returning the copy and the line used."""
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")

    # Find the old text, then plant the fault
    path = row["line"].rsplit(":", 1)[0]
    copy = work / path
    lines = copy.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return work, None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    copy.write_text("".join(lines))
    return work, f"{path}:{index + 1}"


def run_row(row, timeout, keep):
    """Apply one fault to a copy of rtl/ and run its test, returning the outcome."""
    work, line = plant(row)
    if line is None:
        return {"result": "line gone", "note": "the old text is no longer in the file"}
    outcome = {"line": line}

    # Run the row's test on the copy, in a build folder of its own
    env = dict(os.environ, ISZ_RTL_DIR=str(work / "rtl"), ISZ_BUILD_DIR=str(work / "build"))
    if shutil.which("ccache"):
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        env.update(OBJCACHE="ccache", CCACHE_NOHASHDIR="1")
    # Leave out the tests marked as known issues, which fail on rtl/ as well
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-x", "-q", "-s",
               "--tb=short", "-m", "not xfail", *shlex.split(row["test"])]
    start = time.monotonic()
    status = run_test(command, env, work / "test.log", timeout)
    outcome["seconds"] = round(time.monotonic() - start)
    text = (work / "test.log").read_text(errors="replace")
    if not keep:
        shutil.rmtree(work / "build", ignore_errors=True)

    # Sort the outcome, where a build error or a wall-clock time-out is never a kill
    failed = first_failures(text)
    assertion = re.search(r"Assertion failed in (\S+?):?\s", text)
    if status is None:
        outcome.update(result="timeout", note=f"stopped after {timeout} s")
    elif status == 0:
        outcome.update(result="survived")
    elif re.search(r"in run\n\s+runner\.build\(", text):
        outcome.update(result="no-build", note="the copy did not build")
    elif status != 1:
        outcome.update(result="error", note=f"pytest exit status {status}")
    elif failed:
        outcome.update(result="killed", note=f"failed {failed[0]}")
    elif assertion:
        outcome.update(result="killed", note=f"assertion {assertion.group(1).split('.')[-1]}")
    else:
        outcome.update(result="error", note="the test failed without a failed cocotb test or assertion")
    return outcome


def prove_row(row, timeout, jobs):
    """Check a fault with eqy against rtl/, at the default parameters of its module."""
    work, line = plant(row)
    if line is None:
        return {"result": "line gone", "note": "the old text is no longer in the file"}
    path = ROOT / line.rsplit(":", 1)[0]
    module = re.search(r"^module\s+(\w+)", path.read_text(), re.M).group(1)
    file_list = UNITS[row["unit"]]["list"]
    config = work / f"{row['id']}.eqy"
    config.write_text(EQY.format(module=module, gold=ROOT / "rtl" / file_list,
                                 gate=work / "rtl" / file_list))
    command = ["eqy", "-f", "-j", str(jobs), config.name]
    start = time.monotonic()
    status = run_test(command, dict(os.environ, TMPDIR="/tmp"), work / "eqy.log", timeout,
                      cwd=work)
    outcome = {"line": line, "seconds": round(time.monotonic() - start)}
    passed = status == 0 and "DONE (PASS" in (work / "eqy.log").read_text(errors="replace")
    if passed:
        outcome.update(result="equivalent", note=f"proved by eqy on {module}")
    else:
        outcome.update(result="not proved", note=f"eqy did not prove {module} equivalent")
    return outcome


def expected(row, outcome):
    """Return whether an outcome agrees with the table."""
    if outcome["result"] in ("killed", "equivalent"):
        return True
    return outcome["result"] == "survived" and row["result"].startswith("waived")


def report(row, outcome):
    verdict = "as expected" if expected(row, outcome) else "NOT AS EXPECTED"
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
    parser.add_argument("--prove", action="store_true",
                        help="check the rows with eqy instead of their tests")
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
        if args.prove or row["result"].startswith("equivalent"):
            print(f"mutants: {row['id']} {row['line']}: proving with eqy", flush=True)
            outcomes[row["id"]] = prove_row(row, args.timeout, 4)
        else:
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
            if not outcome:
                continue
            row["line"] = outcome.get("line", row["line"])
            if not (row["result"].startswith(ACCEPTED_SURVIVORS) and expected(row, outcome)):
                row["result"] = outcome["result"]
                row["note"] = row["note"].split(".")[0]
                if outcome.get("note"):
                    row["note"] += f". {outcome['note'][0].upper()}{outcome['note'][1:]}"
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
        print(f"mutants: not as expected: {', '.join(wrong)}")
    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    print(f"mutants: {summary}, {len(chosen) - len(wrong)} of {len(chosen)} rows as expected")
    sys.exit(1 if wrong else 0)


if __name__ == "__main__":
    main()
