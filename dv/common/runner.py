"""Verilator build and cocotb run shared by every testbench."""

import os
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]

# Mutant runs point these at a patched copy of rtl/ and at their own build folder
RTL = Path(os.environ.get("ISZ_RTL_DIR", ROOT / "rtl")).resolve()
COVERAGE = os.environ.get("ISZ_COVERAGE", "0") == "1"
DEFAULT_BUILD = ROOT / "build" / "coverage" if COVERAGE else ROOT / "build"
BUILD = Path(os.environ.get("ISZ_BUILD_DIR", DEFAULT_BUILD)).resolve()

WARN_OFF = [
    "-Wno-fatal",
    "-Wno-WIDTHTRUNC",
    "-Wno-WIDTHEXPAND",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
]


# Exception types of a failed check, as cocotb names them in its results file
CHECK_FAILURES = {"AssertionError", "ModelError"}


def failed_checks_only(path):
    """True when the results file lists failed tests and every failure is a failed check."""
    try:
        root = ElementTree.parse(path).getroot()
    except (OSError, ElementTree.ParseError):
        return False
    kinds = [failure.get("type") for failure in root.iter("failure")]
    kinds += ["error" for _ in root.iter("error")]
    return bool(kinds) and all(kind in CHECK_FAILURES for kind in kinds)


def read_filelist(name):
    """Return the sources of an rtl/ file list, relative paths resolved from rtl/."""
    path = RTL / name
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        elif not line.startswith("+"):
            sources.append(str((path.parent / line).resolve()))
    return sources


def run(toplevel, test_module, sources, build_name, parameters=None, testcase=None,
        test_dir=None, defines=None, extra_build_args=None, seed=None, extra_env=None,
        plusargs=None):
    """Build `toplevel` with Verilator (assertions on) and run the cocotb tests in `test_module`."""
    build_dir = BUILD / build_name
    runner = get_runner("verilator")
    build_args = ["--assert", "--timing", "-O2", "--x-assign", "unique", "--x-initial", "unique"]
    build_args += WARN_OFF
    plusargs = ["+verilator+rand+reset+2"] + list(plusargs or [])

    # Count lines and branches, one data file per run for scripts/coverage.py to merge
    if COVERAGE:
        build_args += ["--coverage-line", "--coverage-user"]
        cases = testcase if isinstance(testcase, str) else "+".join(testcase or ["all"])
        data = build_dir / "coverage" / f"{cases}-{os.getpid()}.dat"
        data.parent.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    if extra_build_args:
        build_args += list(extra_build_args)
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        parameters=parameters or {},
        defines=defines or {},
        build_args=build_args,
        timescale=("1ns", "1ps"),
        always=False,
    )
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(Path(test_dir or ".").resolve())])}
    if extra_env:
        env.update(extra_env)
    # Keep results beside the build when builds are redirected, as testbenches may run in parallel
    results_xml = str(build_dir / "results.xml") if "ISZ_BUILD_DIR" in os.environ else None
    try:
        results = runner.test(
            hdl_toplevel=toplevel,
            test_module=test_module,
            testcase=testcase,
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            plusargs=plusargs,
            extra_env=env,
            results_xml=results_xml,
        )
    except SystemExit as stop:
        # Under pytest cocotb exits with code 1 when a test fails. Raise failed checks as an
        # assertion, so a known-issue mark covers them, and let a crash exit as before.
        path = (Path(results_xml) if results_xml
                else runner.test_dir / f"{runner.current_test_name}.result.xml")
        if stop.code == 1 and failed_checks_only(path):
            raise AssertionError(f"cocotb test(s) failed their checks in {test_module}") from None
        raise
    _, failed = get_results(results)
    assert failed == 0, f"{failed} cocotb test(s) failed in {test_module}"
