#!/usr/bin/env python3
"""Read one unit's layout reports and fail on a missing figure or any violation."""
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(unit, message):
    print(f"pnr: FAIL: {unit}: {message}", file=sys.stderr)
    sys.exit(1)


def load_json(unit, path):
    if not path.is_file():
        fail(unit, f"missing report {path}")
    return json.loads(path.read_text())


def metric(unit, metrics, key):
    if key not in metrics:
        fail(unit, f"no {key} in the flow's metrics")
    return float(metrics[key])


def main():
    build = Path(sys.argv[1])
    unit = sys.argv[2]
    flow = build / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"

    # Per-corner timing, unrouted nets and antennas from corners.tcl
    corners_report = reports / "sme_corners.rpt"
    if not corners_report.is_file():
        fail(unit, f"missing report {corners_report}")
    values = {}
    ended = False
    for line in corners_report.read_text().splitlines():
        words = line.split()
        if words == ["end"]:
            ended = True
        elif len(words) == 4 and words[0] == "corner":
            values[(words[1], words[2])] = float(words[3])
        elif len(words) == 3 and words[0] in ("nets", "antenna"):
            values[(words[0], words[1])] = int(words[2])
        else:
            fail(unit, f"unparsed line in {corners_report}: {line}")
    if not ended:
        fail(unit, f"{corners_report} is incomplete")
    needed = [(corner, kind) for corner in CORNERS for kind in ("setup_ws", "hold_ws")]
    needed += [("nets", "signal"), ("nets", "unrouted"), ("antenna", "violations")]
    for key in needed:
        if key not in values:
            fail(unit, f"no {' '.join(key)} in {corners_report}")

    # Router DRC count, area and utilisation from the flow's metrics
    route = load_json(unit, logs / "5_2_route.json")
    final = load_json(unit, logs / "6_report.json")
    drc = int(metric(unit, route, "detailedroute__route__drc_errors"))
    cells = int(metric(unit, final, "finish__design__instance__count__stdcell"))
    macros = int(metric(unit, final, "finish__design__instance__count__macros"))
    area = metric(unit, final, "finish__design__instance__area")
    utilisation = metric(unit, final, "finish__design__instance__utilization")
    runtime_file = build / "runtime_s"
    runtime = int(runtime_file.read_text()) if runtime_file.is_file() else -1

    print(f"unit {unit}")
    print(f"cells {cells} macros {macros} area_um2 {area:.1f} utilisation {100 * utilisation:.1f} %")
    for corner in CORNERS:
        print(f"{corner} setup_ws_ps {values[(corner, 'setup_ws')]:.1f} hold_ws_ps {values[(corner, 'hold_ws')]:.1f}")
    print(f"signal_nets {values[('nets', 'signal')]} unrouted {values[('nets', 'unrouted')]}")
    print(f"drc {drc} antenna {values[('antenna', 'violations')]}")
    print(f"runtime_min {runtime / 60:.0f}")

    problems = []
    for corner in CORNERS:
        for kind in ("setup_ws", "hold_ws"):
            if values[(corner, kind)] < 0:
                problems.append(f"negative {kind} at {corner}")
    if values[("nets", "unrouted")] != 0:
        problems.append("unrouted nets")
    if drc != 0:
        problems.append("router DRC violations")
    if values[("antenna", "violations")] != 0:
        problems.append("antenna violations")
    if problems:
        fail(unit, ", ".join(problems))
    print(f"pnr: PASS: {unit}")


if __name__ == "__main__":
    main()
