"""Sign-off summary of one routed unit, or of a netlist's two-corner timing alone."""

import argparse
import csv
import re
import sys
from pathlib import Path


def route_violations(work, unit):
    report = work / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    if not report.exists():
        return None
    return len(re.findall(r"violation type", report.read_text()))


def cell_count(work, unit):
    log = work / "logs" / "asap7" / unit / "base" / "2_1_floorplan.log"
    if not log.exists():
        return None
    found = re.findall(r"(?:Number of instances|instance count)\D*(\d+)", log.read_text(), re.I)
    return int(found[0]) if found else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", type=Path, help="the unit's layout folder; none for a netlist")
    parser.add_argument("--timing", type=Path, required=True)
    args = parser.parse_args()

    rows = {row["check"]: row for row in csv.DictReader(args.timing.open(), delimiter="\t")}
    layout = args.work is not None
    violations = route_violations(args.work, args.unit) if layout else None
    failures = []

    # A missing report or slack counts as a failure, never as a pass
    if layout and violations is None:
        failures.append("no router DRC report")
    elif layout and violations > 0:
        failures.append(f"{violations} router DRC violations")
    for check in ("setup", "hold"):
        slack = rows.get(check, {}).get("worst_slack_ps", "none")
        try:
            if float(slack) < 0:
                failures.append(f"{check} slack {slack} ps")
        except ValueError:
            failures.append(f"no {check} slack")
    for check in ("ports_without_delay", "wiring_faults") if layout else ("ports_without_delay",):
        count = rows.get(check, {}).get("failing_ends", "-")
        if not count.isdigit():
            failures.append(f"{check} not counted")
        elif int(count) > 0:
            failures.append(f"{count} {check.replace('_', ' ')}")

    print(f"unit\t{args.unit}")
    if layout:
        print(f"netlist_cells\t{cell_count(args.work, args.unit)}")
        print(f"router_drc_violations\t{violations}")
    for check, corner in (("setup", "WC"), ("hold", "BC")):
        row = rows.get(check, {})
        print(f"{check}_{corner}_worst_slack_ps\t{row.get('worst_slack_ps')}\t"
              f"failing_ends\t{row.get('failing_ends')}")
    if layout:
        print(f"wiring_faults\t{rows.get('wiring_faults', {}).get('failing_ends')}")
    print(f"ports_without_delay\t{rows.get('ports_without_delay', {}).get('failing_ends')}")
    if failures:
        print(f"{args.unit} fails sign-off: " + ", ".join(failures), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
