#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path


def fail(message):
    print(f"layout report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def corner_figures(text):
    figures = {}
    pattern = re.compile(r"corner (WC|BC) (max|min) worst_slack (-?[\d.]+) tns (-?[\d.]+) failing (\d+)$")
    for line in text.splitlines():
        if not line.strip():
            continue
        clock = re.match(r"clock (\S+) period ([\d.]+)$", line)
        corner = pattern.match(line)
        if clock:
            figures["period"] = float(clock.group(2))
        elif corner:
            key = (corner.group(1), corner.group(2))
            figures[key] = (float(corner.group(3)), float(corner.group(4)), int(corner.group(5)))
        else:
            fail(f"unparsed line in the corner report: {line}")
    for key in ["period", ("WC", "max"), ("BC", "min"), ("WC", "min"), ("BC", "max")]:
        if key not in figures:
            fail(f"the corner report lacks {key}")
    return figures


def drc_count(text):
    # the router writes one block per violation, each opened by its type
    count = 0
    for line in text.splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace() and not line.startswith("violation type:"):
            fail(f"unparsed line in the DRC report: {line}")
    return count


def main():
    if len(sys.argv) not in (2, 3):
        fail("usage: report.py FLOW_FOLDER [DESIGN]")
    flow = Path(sys.argv[1])
    design = sys.argv[2] if len(sys.argv) == 3 else "fly_top"
    reports = flow / "reports/asap7" / design / "base"
    logs = flow / "logs/asap7" / design / "base"

    corners = corner_figures(read(reports / "6_corners.rpt"))
    drc = drc_count(read(reports / "5_route_drc.rpt"))
    route = json.loads(read(logs / "5_2_route.json"))
    if route.get("detailedroute__route__drc_errors") != drc:
        fail("the DRC report and the router's count disagree")
    wiring = re.fullmatch(r"wiring faults (\d+)\n?", read(reports / "5_route_wiring.rpt"))
    if not wiring:
        fail("unparsed wiring report")
    faults = int(wiring.group(1))
    metrics = json.loads(read(logs / "6_report.json"))
    names = {
        "stdcells": "finish__design__instance__count__stdcell",
        "taps": "finish__design__instance__count__class:tap_cell",
        "macros": "finish__design__instance__count__macros",
        "area": "finish__design__instance__area",
        "utilization": "finish__design__instance__utilization",
    }
    for name, key in names.items():
        if key not in metrics:
            fail(f"6_report.json lacks {key}")

    cells = metrics[names["stdcells"]] - metrics[names["taps"]] + metrics[names["macros"]]
    setup_slack, setup_tns, setup_failing = corners[("WC", "max")]
    hold_slack, hold_tns, hold_failing = corners[("BC", "min")]
    slow_hold = corners[("WC", "min")]
    fast_setup = corners[("BC", "max")]
    rows = [
        ("clock period (ps)", f"{corners['period']:.0f}"),
        ("setup WNS, slow corner (ps)", f"{min(setup_slack, 0):.2f} (worst slack {setup_slack:.2f})"),
        ("setup TNS, slow corner (ps)", f"{setup_tns:.2f} ({setup_failing} failing endpoints)"),
        ("hold WNS, fast corner (ps)", f"{min(hold_slack, 0):.2f} (worst slack {hold_slack:.2f})"),
        ("hold TNS, fast corner (ps)", f"{hold_tns:.2f} ({hold_failing} failing endpoints)"),
        ("hold worst slack, slow corner (ps)", f"{slow_hold[0]:.2f}"),
        ("setup worst slack, fast corner (ps)", f"{fast_setup[0]:.2f}"),
        ("cells without fill and taps", f"{cells} ({metrics[names['macros']]} of them macros)"),
        ("cell area (um2)", f"{metrics[names['area']]:.1f}"),
        ("utilization", f"{100 * metrics[names['utilization']]:.1f} %"),
        ("routed DRC violations", f"{drc}"),
        ("wiring faults (opens, dead ends)", f"{faults}"),
    ]
    for label, value in rows:
        print(f"{label:38s} {value}")

    met = min(setup_slack, hold_slack, slow_hold[0], fast_setup[0]) >= 0 and drc == 0 and faults == 0
    print("layout: " + ("timing met at both corners, no DRC violation or open" if met else "NOT MET"))
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
