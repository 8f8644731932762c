"""Harness build and run"""

import fcntl
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parents[1]


def top_sources():
    """The transport's file list, else every RTL file with the packages first."""
    from common import runner

    rtl = runner.RTL
    listed = rtl / "isz_transport.f"
    if listed.exists():
        sources = runner.read_filelist("isz_transport.f")
    else:
        packages = [rtl / "isz_pkg.sv"] + sorted(p for p in rtl.glob("*_pkg.sv") if p.name != "isz_pkg.sv")
        common = runner.read_filelist("common.f")
        others = sorted(p for p in rtl.glob("isz_*.sv") if not p.name.endswith("_pkg.sv"))
        sources = [str(p) for p in packages] + common + [str(p) for p in others]
    return sources + cover_sources()


def cover_sources():
    """The cover point modules and their binds, for the top-level builds only."""
    listed = TOP_DIR.parent / "cover" / "cover.f"
    return [str(listed.parent / line.strip()) for line in listed.read_text().splitlines() if line.strip()]


def run_harness(test_module, toplevel, build_name, testcase, conns, full_size=False):
    """Build one harness in its own folder and run one cocotb test of test_module on it."""
    from common import runner

    build = runner.BUILD / build_name
    build.mkdir(parents=True, exist_ok=True)
    with open(build.parent / f"{build_name}.lock", "w") as lock:
        # Cases of one build run one at a time, because they share its folder
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.run(
            toplevel,
            test_module,
            top_sources() + [str(TOP_DIR / f"{toplevel}.sv")],
            build_name,
            parameters={"FULL_SIZE": 1} if full_size else {},
            testcase=testcase,
            test_dir=str(TOP_DIR),
            extra_env={"ISZ_CONNS": str(conns)},
        )


def known_issue(table, name, reason_key=None):
    """Mark a case of a module's known-issue table as an expected failure of its checks.

    The mark covers a failed check only, so a build error or a crash of the case still fails.
    """
    key = name if reason_key is None else reason_key
    if key not in table:
        return name
    return pytest.param(name, marks=pytest.mark.xfail(strict=False, raises=AssertionError,
                                                      reason=table[key]))
