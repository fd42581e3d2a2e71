#!/usr/bin/env python3
"""Run every mutant of the table against its test, each in its own copy of the sources."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.csv"
EQUIV = HERE / "equiv"
MAX_WAIVERS = 2
SIM_STARTED = "cocotb.initialize"

# What a test needs of the repository; dv/mutants itself stays out.
COPIED = ["rtl", "dv", "pytest.ini"]
IGNORED = shutil.ignore_patterns("__pycache__", "*.pyc", ".pytest_cache", "mutants")


def read_table(path):
    with open(path, newline="") as handle:
        header = []
        lines = []
        for line in handle:
            (header if line.startswith("#") else lines).append(line)
    return header, list(csv.DictReader(lines))


def write_table(path, header, rows, columns):
    with open(path, "w", newline="") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, fieldnames=columns, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def proof_file(row):
    return EQUIV / f"m{int(row['id']):03d}.eqy"


def accepted_survivor(row):
    """A survivor passes only with a proof of equivalence or a waiver, each with a reason."""
    note = row["note"].strip()
    match = re.match(r"(equivalent|waived):\s*(\S.*)", note)
    if not match or (match.group(1) == "equivalent" and not proof_file(row).exists()):
        return None
    return match.group(1)


def flat_list(rtl, name):
    """Absolute paths of a file list under rtl/, nested lists expanded."""
    files = []
    for line in (rtl / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files += [path for path in flat_list(rtl, line[3:].strip()) if path not in files]
        elif line and not line.startswith(("+", "-")) and str(rtl / line) not in files:
            files.append(str(rtl / line))
    return files


def make_wrapper(mask_file, rtl):
    """A wrapper around the module that mask_file names, with one output replaced.

    The mask file starts with '// wrap <module> <output>' and one '// port <declaration>'
    line for each port that takes the output's place; the rest is the wrapper body, which
    sees the original output as <output>_raw."""
    lines = mask_file.read_text().splitlines()
    top, port = re.match(r"// wrap (\w+) (\w+)", lines[0]).groups()
    ports = [line[len("// port "):] for line in lines[1:] if line.startswith("// port ")]
    body = [line for line in lines[1:] if not line.startswith("// port ")]
    source = next(path.read_text() for path in rtl.rglob("*.sv")
                  if re.search(rf"^module {top}\b", path.read_text(), re.M))
    header = re.search(rf"^module {top}\b(.*?)^\);", source, re.M | re.S).group(1)
    declared = re.search(rf"^(\s*)output\s+(.*?)\s+{port}\s*(,?)\s*$", header, re.M)
    indent, port_type, comma = declared.groups()
    replacement = "\n".join(f"{indent}{text}," for text in ports)
    if not comma:
        replacement = replacement[:-1]
    header = header[:declared.start()] + "\n" + replacement + header[declared.end():]
    params = re.findall(r"^\s*parameter\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=", header, re.M)
    overrides = f"#({', '.join(f'.{name}({name})' for name in params)}) " if params else ""
    return "\n".join([f"module {top}_masked{header});", "", f"  {port_type} {port}_raw;", "",
                      f"  {top} {overrides}u_dut (", "      .*,", f"      .{port}({port}_raw)",
                      "  );"] + body + ["", "endmodule", ""])


def prove(row, snap, build, jobs):
    """Run the row's equivalence proof: the original against the mutant copy. Returns (ok, log)."""
    folder = build / "equiv" / f"m{int(row['id']):03d}"
    folder.mkdir(parents=True, exist_ok=True)
    note = prepare_tree(snap, build / f"m{int(row['id']):03d}" / "repo", row)
    if note == "line gone":
        return False, "line gone"
    gate = build / f"m{int(row['id']):03d}" / "repo" / "rtl"

    mask = proof_file(row).with_name(proof_file(row).stem + "_mask.svh")
    if mask.exists():
        (folder / "wrapper.sv").write_text(make_wrapper(mask, snap / "rtl"))

    def expand(match):
        side, name = match.group(1), match.group(2)
        if side == "wrapper":
            return str(folder / "wrapper.sv")
        return " ".join(flat_list(snap / "rtl" if side == "gold" else gate, name))

    config = re.sub(r"\{(gold|gate|wrapper)(?::([^}]+))?\}", expand, proof_file(row).read_text())
    (folder / "proof.eqy").write_text(config)
    log = folder / "eqy.log"
    with open(log, "w") as handle:
        code = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(folder / "work"),
                               str(folder / "proof.eqy")], cwd=folder, stdout=handle,
                              stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp")).returncode
    ok = code == 0 and "Successfully proved designs equivalent" in log.read_text(errors="replace")
    return ok, str(log)


# ---------------------------------------------------------------------------
# Source copies. Files are written only when their text changes, so Verilator
# and make see a rerun of the same mutant as up to date.
# ---------------------------------------------------------------------------

def sync_tree(source, target):
    for path in source.rglob("*"):
        rel = path.relative_to(source)
        if any(part in ("__pycache__", ".pytest_cache") for part in rel.parts) or path.is_dir():
            continue
        dest = target / rel
        if dest.exists() and dest.read_bytes() == path.read_bytes():
            continue
        dest.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(path, dest)


def snapshot(build):
    """One copy of the sources that every baseline and mutant starts from."""
    snap = build / "snapshot"
    for name in COPIED:
        source = REPO / name
        if source.is_dir():
            fresh = build / "snapshot.tmp" / name
            shutil.rmtree(fresh, ignore_errors=True)
            shutil.copytree(source, fresh, ignore=IGNORED)
            sync_tree(fresh, snap / name)
        else:
            (snap).mkdir(parents=True, exist_ok=True)
            if not (snap / name).exists() or (snap / name).read_bytes() != source.read_bytes():
                shutil.copy2(source, snap / name)
    shutil.rmtree(build / "snapshot.tmp", ignore_errors=True)
    return snap


def prepare_tree(snap, tree, mutant=None):
    """Copy of the snapshot in tree, with the mutant's line changed. Returns a note."""
    sync_tree(snap, tree)
    if mutant is None:
        return ""
    rtl_file = tree / "rtl" / mutant["file"]
    original = (snap / "rtl" / mutant["file"]).read_text().split("\n")
    number = int(mutant["line"])
    note = ""
    if not (0 < number <= len(original) and original[number - 1].strip() == mutant["old"]):
        found = [i + 1 for i, text in enumerate(original) if text.strip() == mutant["old"]]
        if len(found) != 1:
            return "line gone"
        note = f"line moved to {found[0]}"
        number = found[0]
    text = original[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    changed = list(original)
    changed[number - 1] = indent + mutant["new"]
    new_text = "\n".join(changed)
    if rtl_file.read_text() != new_text:
        rtl_file.write_text(new_text)
    return note


# ---------------------------------------------------------------------------
# Test runs
# ---------------------------------------------------------------------------

def run_test(tree, build_dir, test, log_path, timeout, env_extra):
    """Run one pytest node; returns (outcome, seconds) with outcome pass, fail, no sim or timeout."""
    env = dict(os.environ, CPS_BUILD_DIR=str(build_dir), PYTHONDONTWRITEBYTECODE="1", **env_extra)
    # The unit tests run on Verilator, whose build the compiler cache speeds up
    env.pop("CPS_SIM", None)
    for xml in build_dir.glob("sim/*/*.xml"):
        xml.unlink()
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-s", "-p", "no:cacheprovider", test]
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=tree, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    if code == 0:
        return "pass", seconds
    started = SIM_STARTED in log_path.read_text(errors="replace")
    return ("fail" if started else "no sim"), seconds


def first_failure(log_path):
    """The first line of the log that tells why the test failed."""
    pattern = re.compile(r"AssertionError.*|\S+ failed$|%Error.*|Assertion failed.*|did not converge.*|"
                         r"watchdog.*|Timeout.*", re.IGNORECASE)
    for line in log_path.read_text(errors="replace").splitlines():
        match = pattern.search(line)
        if match:
            return re.sub(r"\s+", " ", match.group(0)).strip()[:160]
    return ""


def node_name(test):
    return re.sub(r"[^\w]+", "_", test.split("::")[-1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants",
                        help="build folder for the copies, builds and logs")
    parser.add_argument("--units", nargs="*", default=None,
                        help="units whose share is in CI; their survivors fail the run")
    parser.add_argument("--ids", nargs="*", type=int, default=None, help="run these rows only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="mutants run at once")
    parser.add_argument("--timeout", type=float, default=600.0,
                        help="longest wall-clock limit of one build and test run, in seconds")
    parser.add_argument("--update-table", action="store_true",
                        help="write the results back into the result column of the table")
    parser.add_argument("--prove", action="store_true",
                        help="rerun the equivalence proofs of the chosen rows instead of the tests")
    args = parser.parse_args()

    header, rows = read_table(TABLE)
    columns = list(rows[0].keys()) if rows else []
    units = set(args.units) if args.units is not None else {row["unit"] for row in rows}
    chosen = [row for row in rows if row["unit"] in units and
              (args.ids is None or int(row["id"]) in args.ids)]
    problems = []

    waived = [row["id"] for row in rows if accepted_survivor(row) == "waived"]
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waivers (rows {', '.join(waived)}); at most {MAX_WAIVERS}")

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    snap = snapshot(build)
    env_extra = {}
    if shutil.which("ccache"):
        # Mutants of one test differ in a few generated files, so the
        # compiler cache turns most of each build into hits.
        env_extra = {"OBJCACHE": "ccache", "CCACHE_DIR": str(build / "ccache"),
                     "CCACHE_BASEDIR": str(build), "CCACHE_NOHASHDIR": "true",
                     "CCACHE_MAXSIZE": "5G"}

    if args.prove:
        failed = 0
        for row in chosen:
            if not proof_file(row).exists():
                continue
            ok, log = prove(row, snap, build, args.jobs)
            failed += not ok
            print(f"proof of row {row['id']}: {'equivalent' if ok else 'NOT PROVED'} ({log})", flush=True)
        return 1 if failed or problems else 0

    tests = sorted({row["test"] for row in chosen})
    results = {}
    baseline = {}
    started = time.monotonic()

    def run_baseline(test):
        folder = build / "base" / node_name(test)
        tree = folder / "repo"
        prepare_tree(snap, tree)
        return run_test(tree, folder / "build", test, folder / "run.log", args.timeout, env_extra)

    def run_mutant(row, limit):
        folder = build / f"m{int(row['id']):03d}"
        tree = folder / "repo"
        note = prepare_tree(snap, tree, row)
        if note == "line gone":
            return "line gone", note, 0.0
        outcome, seconds = run_test(tree, folder / "build", row["test"], folder / "run.log",
                                    limit, env_extra)
        result = {"pass": "survived", "fail": "killed", "no sim": "not built",
                  "timeout": "timed out"}[outcome]
        if outcome in ("fail", "no sim"):
            why = first_failure(folder / "run.log")
            note = "; ".join(part for part in (note, why) if part)
        return result, note, seconds

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {pool.submit(run_baseline, test): ("base", test) for test in tests}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, key = pending.pop(future)
                if kind == "base":
                    outcome, seconds = future.result()
                    baseline[key] = outcome
                    print(f"baseline {key}: {outcome} ({seconds:.0f} s)", flush=True)
                    # A mutant gets a few times what the clean build and run took
                    limit = min(args.timeout, 60 + 3 * seconds)
                    for row in chosen:
                        if row["test"] != key:
                            continue
                        if outcome == "pass":
                            pending[pool.submit(run_mutant, row, limit)] = ("mutant", row["id"])
                        else:
                            results[row["id"]] = ("not run", "test fails without the mutant", 0.0)
                else:
                    results[key] = future.result()
                    result, note, seconds = results[key]
                    print(f"mutant {key}: {result} ({seconds:.0f} s){' ' + note if note else ''}",
                          flush=True)

    # Table of results
    for test, outcome in baseline.items():
        if outcome != "pass":
            problems.append(f"{test} fails without any mutant ({outcome}); see "
                            f"{build / 'base' / node_name(test) / 'run.log'}")
    counts = {}
    reasons = {}
    for row in chosen:
        result, note, _ = results.get(row["id"], ("not run", "", 0.0))
        row["result"] = result
        reasons[row["id"]] = note
        status = result
        if result == "survived" and accepted_survivor(row):
            status = accepted_survivor(row)
        elif result != "killed":
            problems.append(f"row {row['id']} ({row['unit']}, {row['file']}:{row['line']}): "
                            f"{result}{', ' + note if note else ''}")
        counts.setdefault(row["unit"], {}).setdefault(status, 0)
        counts[row["unit"]][status] += 1

    write_table(build / "results.csv", header,
                [dict(row, why=reasons[row["id"]]) for row in chosen], columns + ["why"])
    if args.update_table:
        by_id = {row["id"]: row for row in chosen}
        for row in rows:
            if row["id"] in by_id:
                row["result"] = by_id[row["id"]]["result"]
        write_table(TABLE, header, rows, columns)

    print(f"\nmutants: {len(chosen)} run in {time.monotonic() - started:.0f} s")
    for unit in sorted(counts):
        parts = ", ".join(f"{count} {status}" for status, count in sorted(counts[unit].items()))
        print(f"  {unit:4} {parts}")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
