#!/usr/bin/env python3
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_pairs(path, problems):
    values = {}
    if not path.is_file():
        problems.append(f"{path} is missing")
        return values
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) >= 2:
            values[" ".join(words[:-1])] = words[-1]
    return values


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: check_reports.py UNIT REPORTS_DIR LOGS_DIR EQUIVALENCE_FILE")
    unit = sys.argv[1]
    reports = Path(sys.argv[2])
    logs = Path(sys.argv[3])
    equivalence_file = Path(sys.argv[4])
    problems = []

    corners_file = reports / "6_corners.rpt"
    corners = read_pairs(corners_file, problems)
    figures = {}
    for key in [f"{corner} {check} worst_slack" for corner in CORNERS for check in ("setup", "hold")] + [
        "signal_nets",
        "unrouted_nets",
        "standard_cells",
        "standard_cell_area",
        "macros",
        "macro_area",
    ]:
        if key in corners:
            try:
                figures[key] = float(corners[key])
            except ValueError:
                problems.append(f"6_corners.rpt gives {key} as {corners[key]}")
        elif corners_file.is_file():
            problems.append(f"6_corners.rpt has no {key}")

    route_metrics = logs / "5_2_route.json"
    if route_metrics.is_file():
        drc = json.loads(route_metrics.read_text()).get("detailedroute__route__drc_errors")
        if drc is None:
            problems.append("5_2_route.json has no detailedroute__route__drc_errors")
        else:
            figures["drc"] = float(drc)
    else:
        problems.append(f"{route_metrics} is missing")

    equivalence = read_pairs(equivalence_file, problems).get("equivalence")
    if equivalence is None and equivalence_file.is_file():
        problems.append(f"{equivalence_file} gives no verdict")

    # targets
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures.get(f"{corner} {check} worst_slack")
            if slack is not None and slack < 0:
                problems.append(f"{check} slack at {corner} is {slack:.2f} ps")
    if figures.get("drc", 0) > 0:
        problems.append(f"{figures['drc']:.0f} router DRC violations")
    if figures.get("unrouted_nets", 0) > 0:
        problems.append(f"{figures['unrouted_nets']:.0f} nets are not routed")
    if figures.get("signal_nets") == 0:
        problems.append("no signal net was found")
    if equivalence is not None and equivalence != "equivalent":
        problems.append(f"equivalence: {equivalence}")

    def show(key, digits=0):
        value = figures.get(key)
        return "-" if value is None else f"{value:.{digits}f}"

    area = None
    if "standard_cell_area" in figures and "macro_area" in figures:
        area = figures["standard_cell_area"] + figures["macro_area"]
    print(
        f"{unit:<12} cells {show('standard_cells')} macros {show('macros')} "
        f"area {'-' if area is None else f'{area:.0f}'} um2 "
        f"setup WC {show('WC setup worst_slack', 1)} BC {show('BC setup worst_slack', 1)} "
        f"hold WC {show('WC hold worst_slack', 1)} BC {show('BC hold worst_slack', 1)} ps "
        f"drc {show('drc')} unrouted {show('unrouted_nets')} "
        f"equivalence {equivalence or '-'}"
    )
    for problem in problems:
        print(f"  {unit}: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
