#!/usr/bin/env python3
# Layout sign-off checks

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def read_metrics(path):
    if not path.is_file():
        fail(f"{path} is missing")
    try:
        return json.loads(path.read_text(encoding="utf-8"))
    except json.JSONDecodeError as error:
        fail(f"{path} does not parse: {error}")


def metric(metrics, key, source):
    value = metrics.get(key)
    if not isinstance(value, (int, float)):
        fail(f"{source.name} has no number for {key}")
    return value


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_pnr.py RUN_DIR DESIGN")
    run = Path(sys.argv[1])
    design = sys.argv[2]
    logs = run / "logs/asap7" / design / "base"
    reports = run / "reports/asap7" / design / "base"
    results = run / "results/asap7" / design / "base"
    rows = []

    # Read the routing and final metrics
    route_json = logs / "5_2_route.json"
    final_json = logs / "6_report.json"
    route = read_metrics(route_json)
    final = read_metrics(final_json)

    # Check the routing
    drc = metric(route, "detailedroute__route__drc_errors", route_json)
    rows.append(("router DRC violations", drc, drc == 0))
    nets = metric(route, "detailedroute__route__net", route_json)
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        fail(f"{route_log} is missing")
    unrouted = "unrouted nets" in route_log.read_text(encoding="utf-8", errors="replace")
    rows.append((f"unrouted nets of {nets}", "some" if unrouted else "none", not unrouted))
    drc_report = reports / "5_route_drc.rpt"
    if drc_report.is_file() and drc_report.read_text(encoding="utf-8").strip():
        rows.append(("entries in 5_route_drc.rpt", "some", False))

    # Check the timing over both corners
    for kind in ("setup", "hold"):
        slack = metric(final, f"finish__timing__{kind}__ws", final_json)
        rows.append((f"worst {kind} slack, WC and BC (ps)", f"{slack:.1f}", slack >= 0))

    # Check that the final timing read the Liberty files of both corners
    final_log = logs / "6_report.log"
    if not final_log.is_file():
        fail(f"{final_log} is missing")
    log_text = final_log.read_text(encoding="utf-8", errors="replace")
    for corner in CORNERS:
        if not re.search(rf"read_liberty -corner {corner} ", log_text):
            fail(f"{final_log.name} read no Liberty file for corner {corner}")

    # Check separate minimum and maximum delays on the ports
    sdc = results / "6_final.sdc"
    if not sdc.is_file():
        fail(f"{sdc} is missing")
    sdc_text = sdc.read_text(encoding="utf-8")
    for command in ("set_input_delay", "set_output_delay"):
        for bound in ("-min", "-max"):
            found = re.search(rf"^{command}\b.*\s{bound}\s", sdc_text, re.MULTILINE)
            rows.append((f"{command} {bound}", "present" if found else "missing", bool(found)))
    finish_report = reports / "6_finish.rpt"
    if not finish_report.is_file():
        fail(f"{finish_report} is missing")
    unconstrained = re.search(
        r"report_checks -unconstrained\n-+\n(.*?)\n=+", finish_report.read_text(encoding="utf-8"),
        re.DOTALL)
    if not unconstrained:
        fail(f"{finish_report.name} has no unconstrained path section")
    # The section shows the worst path even when it is constrained
    section = unconstrained.group(1)
    unconstrained_none = "No paths found" in section or (
        "Path Group: unconstrained" not in section and "is unconstrained" not in section)
    rows.append(("unconstrained paths", "none" if unconstrained_none else "some",
                 unconstrained_none))

    # Report the cell count and the result
    cells = metric(final, "finish__design__instance__count__stdcell", final_json)
    area = metric(final, "finish__design__instance__area__stdcell", final_json)
    macros = metric(final, "finish__design__instance__count__macros", final_json)
    print(f"{design}: {cells} cells, {area:.1f} um2 of standard cells, {macros} macros")
    for name, value, passed in rows:
        print(f"  {name:40s} {value!s:>10s}  {'pass' if passed else 'FAIL'}")
    if not all(passed for _, _, passed in rows):
        fail(f"{design} does not close")
    print(f"PASS: {design} is routed and meets timing at WC and BC")


if __name__ == "__main__":
    main()
