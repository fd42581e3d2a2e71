"""Build and run a cocotb testbench from pytest, on Verilator or on the simulator CPS_SIM names."""

import os
import shlex
import shutil
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.config
import find_libpython
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
RTL = REPO / "rtl"
CHECKERS = "cps_chk.f"


def coverage_enabled() -> bool:
    return os.environ.get("CPS_COVERAGE", "") not in ("", "0")


def build_root() -> Path:
    """Builds with coverage go to a folder of their own, so that a switch never reuses the other
    kind of build."""
    root = Path(os.environ.get("CPS_BUILD_DIR", REPO / "build"))
    return root / "cov" if coverage_enabled() else root


def read_filelist(name: str) -> list[Path]:
    """Expand an rtl/*.f file list (paths relative to rtl/, -f nesting allowed)."""
    files: list[Path] = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += read_filelist(line[3:].strip())
        elif not line.startswith("+") and not line.startswith("-"):
            files.append(RTL / line)
    return files


def run(
    toplevel: str,
    sources: list[Path],
    test_module: str,
    test_dir: Path,
    parameters: dict | None = None,
    build_name: str | None = None,
    coverage: bool = False,
    extra_args: list[str] | None = None,
    timescale: tuple[str, str] = ("1ns", "1ps"),
) -> None:
    simulator = os.environ.get("CPS_SIM", "verilator")
    if simulator != "verilator":
        run_with_checkers(simulator, toplevel, sources, test_module, test_dir, parameters,
                          build_name, extra_args, timescale)
        return

    build_dir = build_root() / "sim" / (build_name or toplevel)
    args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-WIDTHEXPAND",
        "-Wno-WIDTHTRUNC",
        "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM",
        "-Wno-PINCONNECTEMPTY",
        "-Wno-MULTIDRIVEN",
        "-Wno-UNOPTFLAT",
        "-O2",
    ]
    coverage = coverage or coverage_enabled()
    if coverage:
        args += ["--coverage-line", "--coverage-user"]
    args += extra_args or []
    runner = get_runner("verilator")
    # Verilator compiles its fast-path C++ at -Os. For these models -O1 compiles in about half
    # the time and simulates no slower, and the build is most of a short test's run. The make
    # that the runner starts takes the override from MAKEFLAGS; the outer make's jobserver is
    # left out of it because the runner gives its own job count.
    outer_makeflags = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O1"
    try:
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            build_dir=str(build_dir),
            build_args=args,
            timescale=timescale,
            always=False,
        )
    finally:
        if outer_makeflags is None:
            os.environ.pop("MAKEFLAGS")
        else:
            os.environ["MAKEFLAGS"] = outer_makeflags
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(test_dir),
        build_dir=str(build_dir),
        results_xml=str(build_dir / f"{test_module}.xml"),
        plusargs=[f"+verilator+coverage+file+{build_dir / 'coverage.dat'}"] if coverage else [],
    )


def simulator_script(simulator: str) -> list[str]:
    """The command that runs a cocotb testbench on the named simulator, kept in tools/."""
    command = os.environ.get("CPS_SIM_SCRIPT")
    if command:
        return shlex.split(command)
    return [str(REPO / "tools" / f"cocotb_{simulator}.sh")]


def unique_paths(paths: list[Path]) -> list[Path]:
    seen: set[Path] = set()
    kept: list[Path] = []
    for path in paths:
        resolved = Path(path).resolve()
        if resolved not in seen:
            seen.add(resolved)
            kept.append(resolved)
    return kept


def read_results(results: Path) -> tuple[int, list[str]]:
    """Number of tests and the names of those that failed, from a cocotb results file."""
    total = 0
    failed: list[str] = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        total += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(f"{case.get('classname')}.{case.get('name')}")
    return total, failed


def run_with_checkers(
    simulator: str,
    toplevel: str,
    sources: list[Path],
    test_module: str,
    test_dir: Path,
    parameters: dict | None,
    build_name: str | None,
    extra_args: list[str] | None,
    timescale: tuple[str, str],
) -> None:
    """Run the cocotb test with every bound checker of the design.

    Checkers whose bind target is not in the testbench are left out by the simulator. A run
    fails on a failed cocotb test, on a non-zero exit (a failed assertion or $error) and on a
    missing results file."""
    build_dir = build_root() / "sim" / f"{build_name or toplevel}_{simulator}"
    build_dir.mkdir(parents=True, exist_ok=True)

    # Only defines and include folders carry over from Verilator's arguments
    options = [arg for arg in extra_args or [] if arg.startswith(("+define+", "+incdir+"))]
    files = unique_paths(list(sources) + read_filelist(CHECKERS))
    file_list = build_dir / "files.f"
    file_list.write_text("\n".join(options + [str(path) for path in files]) + "\n")

    results = build_dir / f"{test_module}.xml"
    results.unlink(missing_ok=True)
    log = build_dir / f"{test_module}.log"

    env = dict(os.environ)
    python_path = [str(Path(test_dir).resolve()), str(REPO)] + sys.path
    if env.get("PYTHONPATH"):
        python_path.append(env["PYTHONPATH"])
    env.update(
        COCOTB_TEST_MODULES=test_module,
        COCOTB_TOPLEVEL=toplevel,
        TOPLEVEL_LANG="verilog",
        COCOTB_RESULTS_FILE=str(results),
        PYGPI_PYTHON_BIN=sys.executable,
        PYTHONPATH=os.pathsep.join(python_path),
    )
    if "GPI_USERS" not in env:
        env["GPI_USERS"] = ";".join([find_libpython.find_libpython(),
                                     cocotb_tools.config.pygpi_entry_point()])

    script = simulator_script(simulator)
    assert shutil.which(script[0]), f"no script {script[0]} runs cocotb on {simulator}"
    command = script + [str(file_list), toplevel, "/".join(timescale)]
    command += [f"{name}={value}" for name, value in (parameters or {}).items()]

    # Copy the output to the log and to pytest, which shows it when the test fails
    with open(log, "w") as log_file:
        process = subprocess.Popen(command, cwd=build_dir, env=env, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace")
        for line in process.stdout:
            sys.stdout.write(line)
            log_file.write(line)
        exit_code = process.wait()

    problems = []
    if exit_code != 0:
        problems.append(f"the simulator exited with {exit_code} (failed assertion, $error or broken run)")
    if not results.is_file():
        problems.append(f"no results file {results}")
    else:
        total, failed = read_results(results)
        if total == 0:
            problems.append("no cocotb test ran")
        if failed:
            problems.append(f"{len(failed)} of {total} cocotb tests failed: {', '.join(failed)}")
    assert not problems, f"{toplevel} on {simulator}: " + "; ".join(problems) + f" (log in {log})"
