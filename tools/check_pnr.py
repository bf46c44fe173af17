#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

# Judges one run of the layout flow: the exit status, the slack of each corner, open nets,
# the router's DRC count and the design-rule checks of the final report. A missing file or
# value, or a line of the corner report that is not understood, fails the run.
CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^(\w+) (setup|hold) worst (-?[\d.]+|INF|-INF) total (-?[\d.]+)$")
OPEN_LINE = re.compile(r"^open nets (\d+)$")
FINISH_COUNTS = {
    "setup_violation_count": "setup violation count",
    "hold_violation_count": "hold violation count",
    "max_slew_violation_count": "max slew violation count",
    "max_fanout_violation_count": "max fanout violation count",
    "max_cap_violation_count": "max cap violation count",
}


def finish_sections(text):
    sections = {}
    parts = re.split(r"^=+\n", text, flags=re.M)
    for part in parts:
        lines = part.split("\n")
        if len(lines) > 2 and lines[1].startswith("-----"):
            sections[lines[0].strip()] = "\n".join(lines[2:]).strip()
    return sections


def main():
    run = Path(sys.argv[1])
    top = sys.argv[2]
    reports = run / "reports" / "asap7" / top / "base"
    logs = run / "logs" / "asap7" / top / "base"
    failures = []
    figures = {}

    rc_path = run / "rc"
    if not rc_path.is_file() or rc_path.read_text().strip() != "0":
        failures.append("the flow did not end with exit 0")

    # slack by corner and open nets
    corners_path = reports / "6_corners.rpt"
    seen = set()
    if not corners_path.is_file():
        failures.append("no corner report")
    else:
        for line in corners_path.read_text().splitlines():
            corner = CORNER_LINE.match(line)
            opened = OPEN_LINE.match(line)
            if corner:
                name, check, worst, total = corner.groups()
                seen.add((name, check))
                figures[f"{name} {check}"] = worst
                if worst.startswith("-") or float(total) < 0:
                    failures.append(f"negative {check} slack at {name}: {worst}")
            elif opened:
                seen.add("open")
                if int(opened.group(1)) != 0:
                    failures.append(f"{opened.group(1)} open nets")
            else:
                failures.append(f"unparsed line: {line}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in seen:
                failures.append(f"no {check} slack for {corner}")
    if "open" not in seen:
        failures.append("no count of open nets")

    # router DRC
    drc_path = reports / "5_route_drc.rpt"
    route_path = logs / "5_2_route.json"
    if not drc_path.is_file():
        failures.append("no router DRC report")
    elif drc_path.read_text().strip():
        failures.append("the router DRC report lists violations")
    if not route_path.is_file():
        failures.append("no routing metrics")
    else:
        route = json.loads(route_path.read_text())
        count = route.get("detailedroute__route__drc_errors")
        if count is None:
            failures.append("no DRC count in the routing metrics")
        elif count != 0:
            failures.append(f"{count} router DRC violations")

    # final report
    finish_path = reports / "6_finish.rpt"
    if not finish_path.is_file():
        failures.append("no final report")
    else:
        sections = finish_sections(finish_path.read_text())
        for name, label in FINISH_COUNTS.items():
            count = re.fullmatch(label + r" (\d+)", sections.get(f"finish {name}", ""))
            if not count:
                failures.append(f"no {name} in the final report")
            elif int(count.group(1)) != 0:
                failures.append(f"{name} is {count.group(1)}")
        latest = sections.get("finish report_checks -path_delay max", "")
        start = re.search(r"^Startpoint: (\S+)", latest, flags=re.M)
        end = re.search(r"^Endpoint: (\S+)", latest, flags=re.M)
        if not start or not end:
            failures.append("no latest path in the final report")
        else:
            figures["latest path"] = f"{start.group(1)} to {end.group(1)}"

    metrics_path = logs / "6_report.json"
    if not metrics_path.is_file():
        failures.append("no final metrics")
    else:
        metrics = json.loads(metrics_path.read_text())
        for key, label in (("finish__design__instance__count__stdcell", "cells"),
                           ("finish__design__instance__count__macros", "macros"),
                           ("finish__design__instance__area", "area")):
            if key not in metrics:
                failures.append(f"no {label} in the final metrics")
            else:
                figures[label] = metrics[key]

    for label, value in figures.items():
        print(f"  {label}: {value}")
    for failure in failures:
        print(f"  {failure}")
    print(f"{top} layout: {'FAIL' if failures else 'PASS'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
