import argparse
import json
import os
import re
import sys


def read_json(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--cfg", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--status", type=int, required=True)
    parser.add_argument("--minutes", type=int, required=True)
    args = parser.parse_args()

    logs = os.path.join(args.work, "logs", "ihp-sg13g2", args.unit, "base")
    reports = os.path.join(args.work, "reports", "ihp-sg13g2", args.unit, "base")
    problems = []
    if args.status != 0:
        problems.append(f"flow exit {args.status}, see {args.work}/flow.log")

    # size after synthesis
    floorplan = read_json(os.path.join(logs, "2_1_floorplan.json")) or {}
    cells = floorplan.get("floorplan__design__instance__count__stdcell")
    macros = floorplan.get("floorplan__design__instance__count__macros")
    if cells is None:
        problems.append("no synthesis cell count")

    # routing
    route = read_json(os.path.join(logs, "5_2_route.json"))
    drc = None
    routed = "no"
    if route is None:
        problems.append("no detailed route metrics")
    else:
        drc = route.get("detailedroute__route__drc_errors")
        if drc is None:
            problems.append("no DRC count")
        elif drc != 0:
            problems.append(f"{drc} router DRC violations")
    route_log = os.path.join(logs, "5_2_route.log")
    finish_log = os.path.join(logs, "6_report.log")
    if os.path.isfile(route_log) and os.path.isfile(finish_log):
        with open(route_log, errors="replace") as handle:
            text = handle.read()
        if "Design has unrouted nets" in text or "Elapsed time" not in text:
            problems.append("unrouted nets")
        else:
            routed = "yes"
    else:
        problems.append("routing or final report did not finish")

    # slack per corner, written by corners.tcl in the final report step
    slack = {}
    corners = os.path.join(reports, "6_corners.rpt")
    if os.path.isfile(corners):
        with open(corners) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 3 and fields[0] in ("setup", "hold"):
                    if fields[2] == "none":
                        slack[(fields[0], fields[1])] = None
                    elif re.fullmatch(r"-?[0-9.]+", fields[2]):
                        slack[(fields[0], fields[1])] = (float(fields[2]), fields[3:5])
                    else:
                        problems.append(f"unparsed line in 6_corners.rpt: {line.strip()}")
    else:
        problems.append("no corner report")

    figures = {}
    for check, corner in (("setup", "slow"), ("hold", "fast"), ("setup", "fast"), ("hold", "slow")):
        if (check, corner) not in slack:
            problems.append(f"no {check} slack at the {corner} corner")
            continue
        value = slack[(check, corner)]
        if value is None:
            problems.append(f"no timed {check} path at the {corner} corner")
            continue
        figures[(check, corner)] = value[0]
        if value[0] < 0:
            start, end = (value[1] + ["?", "?"])[:2]
            problems.append(f"{check} {value[0]:+.3f} ns at the {corner} corner, {start} to {end}")

    def show(value, unit=""):
        if value is None:
            return "missing"
        if isinstance(value, float):
            return f"{value:+.3f} ns"
        return f"{value}{unit}"

    size = "full" if args.cfg == "full" else f"reduced {args.cfg}"
    verdict = "FAIL" if problems else "PASS"
    print(f"CHECK pnr-{args.unit} {verdict} (routed {routed}, DRC {show(drc)}, "
          f"setup WNS slow {show(figures.get(('setup', 'slow')))}, "
          f"hold WNS fast {show(figures.get(('hold', 'fast')))})")
    print(f"pnr {args.unit}: {size}, {show(cells)} cells, {show(macros)} macros, "
          f"setup WNS fast {show(figures.get(('setup', 'fast')))}, "
          f"hold WNS slow {show(figures.get(('hold', 'slow')))}, {args.minutes} min")
    for problem in problems:
        print(f"pnr {args.unit}: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
