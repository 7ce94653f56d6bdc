#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout table rows from the unit runs of make pnr
# =============================================================================

import json
import re
import sys
from pathlib import Path

STEPS = [
    ("1_synth", "synthesis"),
    ("2_1_floorplan", "floorplan"),
    ("2_2_floorplan_macro", "macro placement"),
    ("2_3_floorplan_tapcell", "tap cells"),
    ("2_4_floorplan_pdn", "power grid"),
    ("3_1_place_gp_skip_io", "global placement"),
    ("3_2_place_iop", "pin placement"),
    ("3_3_place_gp", "global placement"),
    ("3_4_place_resized", "resizing"),
    ("3_5_place_dp", "detailed placement"),
    ("4_1_cts", "clock tree synthesis"),
    ("5_1_grt", "global routing"),
    ("5_2_route", "detailed routing"),
    ("5_3_fillcell", "fill cells"),
    ("6_report", "final report"),
]

CORNER_LINE = re.compile(r"^(setup_slack_WC|hold_slack_BC|setup_slack_BC|hold_slack_WC|routed)\s+(-?[0-9.]+)$")


class ReportError(Exception):
    pass


def stopped_step(logs):
    # The first step without its metrics file is where the run stopped
    for stem, name in STEPS:
        if not (logs / f"{stem}.json").is_file() and stem != "5_3_fillcell":
            return name
    return "none"


def metric(metrics, key, source):
    if key not in metrics:
        raise ReportError(f"{source}: no {key}")
    return metrics[key]


def load_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{path}: {error}") from error


def corner_values(path):
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error
    values = {}
    for line in lines:
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        values[match.group(1)] = float(match.group(2))
    for key in ("setup_slack_WC", "hold_slack_BC", "routed"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return values


def unit_row(work, label):
    flow = next((work / "logs" / "asap7").glob("*/base"), None)
    reports = next((work / "reports" / "asap7").glob("*/base"), None)
    if flow is None or reports is None:
        raise ReportError(f"{work}: no flow logs or reports")
    try:
        commit = (work / "commit").read_text().strip()
    except OSError as error:
        raise ReportError(f"{work}: {error}") from error

    # Final metrics, router DRC count and per-corner slack
    final = load_json(flow / "6_report.json")
    route = load_json(flow / "5_2_route.json")
    corners = corner_values(reports / "6_corners.rpt")
    source = flow / "6_report.json"
    cells = metric(final, "finish__design__instance__count__stdcell", source)
    macros = metric(final, "finish__design__instance__count__macros", source)
    area = metric(final, "finish__design__instance__area", source)
    utilization = metric(final, "finish__design__instance__utilization", source)
    drc = metric(route, "detailedroute__route__drc_errors", flow / "5_2_route.json")

    setup = corners["setup_slack_WC"]
    hold = corners["hold_slack_BC"]
    routed = corners["routed"] == 1
    passed = routed and drc == 0 and setup >= 0 and hold >= 0
    return (f"| `{label}` | {cells:,} | {macros} | {area:,.0f} | {100 * utilization:.1f} % "
            f"| {setup:,.0f} ps | {hold:,.0f} ps | {drc} | {'yes' if routed else 'no'} "
            f"| {'pass' if passed else 'fail'} | {commit} |"), passed


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py RUN_FOLDER UNIT...")
        return 2
    run_home = Path(sys.argv[1])
    print("| Unit | Cells | Macros | Area (um2) | Utilization | Worst setup slack, slow "
          "| Worst hold slack, fast | DRC | Routed | Result | Commit |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")

    status = 0
    for label in sys.argv[2:]:
        work = run_home / label
        try:
            row, passed = unit_row(work, label)
        except ReportError as error:
            logs = next((work / "logs" / "asap7").glob("*/base"), work)
            print(f"| `{label}` | | | | | | | | no | stopped in {stopped_step(logs)} | |")
            print(f"pnr_report: {label}: {error}", file=sys.stderr)
            status = 1
            continue
        print(row)
        if not passed:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
