"""Build and run a cocotb testbench on Verilator from pytest."""

import os
from pathlib import Path

from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
RTL = REPO / "rtl"


def build_root() -> Path:
    return Path(os.environ.get("CPS_BUILD_DIR", REPO / "build"))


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
    if coverage or os.environ.get("CPS_COVERAGE"):
        args += ["--coverage-line", "--coverage-user"]
    args += extra_args or []
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_dir=str(build_dir),
        build_args=args,
        timescale=timescale,
        always=False,
    )
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(test_dir),
        build_dir=str(build_dir),
        results_xml=str(build_dir / f"{test_module}.xml"),
    )
