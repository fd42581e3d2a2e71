#!/usr/bin/env python3
"""Line and branch coverage of rtl/, and the checkers' cover properties, from merged Verilator data."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TARGET = 90.0


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def repo_path(name):
    """Data of another checkout would count lines that are not ours, so it fails the report."""
    try:
        return Path(name).resolve().relative_to(REPO).as_posix()
    except ValueError:
        fail(f"coverage data of {name}, outside {REPO}")


def read_lines(path):
    """Hit count of every line of every file, from verilator_coverage's lcov file."""
    lines = defaultdict(dict)
    name = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = raw.partition(":")
        if tag == "SF":
            name = repo_path(value)
        elif tag == "DA":
            line, count = value.split(",")[:2]
            lines[name][int(line)] = lines[name].get(int(line), 0) + int(count)
        elif tag in ("TN", "BRDA", "BRF", "BRH", "LF", "LH") or raw == "end_of_record":
            pass
        else:
            fail(f"{path}:{number}: unparsed line {raw!r}")
    return lines


def read_points(path):
    """Branch arms and user cover points, each summed over the builds and instances that hold it."""
    branches = defaultdict(dict)
    covers = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in path.read_text().splitlines():
        if raw.startswith("#"):
            continue
        match = pattern.match(raw)
        if not match:
            fail(f"{path}: unparsed line {raw[:80]!r}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        name = repo_path(fields["f"])
        count = int(match.group(2))
        if fields.get("t") == "branch":
            key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + count
        elif fields.get("t") == "user":
            key = (name, int(fields["l"]), fields.get("o", ""))
            covers[key] = covers.get(key, 0) + count
    return branches, covers


def read_exclusions(path):
    """Rows of FILE_GLOB | LINES | REASON, where LINES is a regex or FIRST_REGEX ... LAST_REGEX."""
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 3 or not all(parts):
            fail(f"{path}:{number}: expected FILE_GLOB | LINES | REASON")
        ends = [re.compile(end) for end in parts[1].split(" ... ")]
        if len(ends) > 2:
            fail(f"{path}:{number}: a range has one first and one last pattern")
        rows.append((number, parts[0], ends, parts[2]))
    return rows


def matching_lines(source, ends):
    """Numbers of the lines that match, or of every line from a first match to the next last match."""
    found = set()
    first = None
    for number, text in enumerate(source, 1):
        if len(ends) == 1:
            if ends[0].search(text):
                found.add(number)
        elif first is None and ends[0].search(text):
            first = number
        elif first is not None and ends[1].search(text):
            found.update(range(first, number + 1))
            first = None
    return found


def read_known_misses(path):
    """The line and branch figures and the cover points that the coverage row of the Targets table
    gives as known misses, or None without such a row."""
    text = path.read_text()
    targets = text.split("\nTargets\n", 1)
    if len(targets) != 2:
        fail(f"{path} has no Targets section")
    section = re.split(r"\n\S[^\n]*\n-{3,}\n", targets[1], maxsplit=1)[0]
    for row in re.split(r"\n   \* - ", section):
        cells = re.split(r"\n     - ", row)
        if "``make coverage``" not in cells[-1]:
            continue
        if len(cells) != 4:
            fail(f"{path}: the make coverage row does not have the table's four cells")
        line = re.search(r"([\d.]+)% of lines", cells[2])
        branch = re.search(r"([\d.]+)% of branches", cells[2])
        if not (line and branch):
            fail(f"{path}: the make coverage row gives no 'N% of lines' and 'N% of branches'")
        points = set(re.findall(r"``(rtl/chk/[\w./]+:\d+)``", cells[2]))
        return float(line.group(1)), float(branch.group(1)), points
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    return f"{percent(hit, total):5.1f}%" if total else "     -"


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "."


def merge(sim_dir, out_dir):
    """Merge the data of every run. Each results file must have its run's data file beside it."""
    results = sorted(sim_dir.rglob("*.xml"))
    if not results:
        fail(f"no test results under {sim_dir}; run make test with CPS_COVERAGE=1 first")
    missing = [str(path) for path in results if not (path.parent / "coverage.dat").is_file()]
    if missing:
        fail(f"runs without a coverage.dat: {', '.join(missing)}")
    data = sorted({str(path.parent / "coverage.dat") for path in results})
    out_dir.mkdir(parents=True, exist_ok=True)
    info = out_dir / "merged.info"
    merged = out_dir / "merged.dat"
    for command in (["verilator_coverage", "--write", str(merged), "--write-info", str(info)] + data,
                    ["verilator_coverage", "--annotate", str(out_dir / "annotated"), str(merged)]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            fail(f"{command[0]} failed")
    print(f"{len(data)} data files merged into {merged}, annotated sources in {out_dir / 'annotated'}")
    return info, merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sim_dir", type=Path, help="the coverage builds and runs of make test")
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True)
    args = parser.parse_args()

    info, merged = merge(args.sim_dir, args.out_dir)
    lines = read_lines(info)
    branches, points = read_points(merged)
    exclusions = read_exclusions(args.exclusions)
    rtl = sorted(name for name in set(lines) | set(branches)
                 if name.startswith("rtl/") and not name.startswith("rtl/chk/"))
    if not rtl:
        fail(f"{info} holds no line of rtl/")

    # Exclusions by source text, so that they follow the line when the file changes
    used = defaultdict(int)
    excluded = defaultdict(set)
    for name in rtl:
        source = (REPO / name).read_text().splitlines()
        for number, glob, ends, _ in exclusions:
            if fnmatch.fnmatch(name, glob):
                found = matching_lines(source, ends) & set(lines[name])
                excluded[name] |= found
                used[number] += len(found)
    stale = [number for number, *_ in exclusions if not used[number]]
    if stale:
        fail(f"exclusion rows that match no covered line: {', '.join(map(str, stale))}")

    # Totals per unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for name in rtl:
        kept = {line: count for line, count in lines[name].items() if line not in excluded[name]}
        arms = {key: count for key, count in branches[name].items() if key[0] not in excluded[name]}
        for unit in (unit_of(name), "all"):
            total = totals[unit]
            total[0] += sum(1 for count in kept.values() if count)
            total[1] += len(kept)
            total[2] += sum(1 for count in arms.values() if count)
            total[3] += len(arms)
        missed += [f"{name}:{line}" for line, count in sorted(kept.items()) if not count]

    print(f"{'unit':8} {'lines':>20} {'branches':>20}")
    for unit in sorted(totals, key=lambda unit: (unit == "all", unit)):
        hit, total, arm_hit, arm_total = totals[unit]
        print(f"{unit:8} {hit:6} of {total:<6} {shown(hit, total)} {arm_hit:6} of {arm_total:<6} "
              f"{shown(arm_hit, arm_total)}")
    excluded_count = sum(len(found) for found in excluded.values())
    (args.out_dir / "missed.txt").write_text("".join(f"{place}\n" for place in missed))
    print(f"{excluded_count} lines excluded by {len(exclusions)} rows of {args.exclusions.name}, "
          f"{len(missed)} lines never run (listed in {args.out_dir / 'missed.txt'})")

    # Cover properties of the checkers and testbenches
    known = read_known_misses(args.known)
    known_points = known[2] if known else set()
    unhit = []
    print(f"\n{'cover point':60} hits")
    for (name, line, label), count in sorted(points.items()):
        if name.startswith("rtl/") and not name.startswith("rtl/chk/"):
            continue
        place = f"{name}:{line}"
        print(f"{place + ' ' + label:60} {count}{' (known miss)' if place in known_points else ''}")
        if not count and place not in known_points:
            unhit.append(place)
        if count and place in known_points:
            print(f"{place} was hit, so the known issues can drop it")

    # Target, or the known figure written in the known issues
    all_lines = round(percent(*totals["all"][:2]), 1)
    all_branches = round(percent(*totals["all"][2:]), 1)
    problems = []
    places = {f"{name}:{line}" for name, line, _ in points}
    if known_points - places:
        problems.append(f"known misses that name no cover point: {', '.join(sorted(known_points - places))}")
    if unhit:
        problems.append(f"cover points never hit: {', '.join(unhit)}")
    if all_lines >= TARGET and all_branches >= TARGET:
        if known is not None:
            print(f"\nthe {TARGET:.0f}% target is met, so the make coverage row of {args.known} can drop "
                  f"its figures")
    else:
        if known is None:
            problems.append(f"{all_lines}% of lines and {all_branches}% of branches miss the {TARGET:.0f}% "
                            f"target, and {args.known} lists no known miss")
        elif all_lines < known[0] or all_branches < known[1]:
            problems.append(f"{all_lines}% of lines and {all_branches}% of branches are below the known "
                            f"{known[0]}% and {known[1]}%")
        else:
            print(f"\nknown miss of the {TARGET:.0f}% target: {all_lines}% of lines and {all_branches}% of "
                  f"branches (known {known[0]}% and {known[1]}%)")
    if problems:
        fail("; ".join(problems))


if __name__ == "__main__":
    main()
