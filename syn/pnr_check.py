#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# pnr_check.py : sign-off figures of one routed unit
# ---------------------------------------------------------------------------
import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2780.0
CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def figure(text, pattern, where):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        fail(f"no '{pattern}' in {where}")
    return match.group(1)


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_check.py WORK_HOME UNIT")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"

    # Router violations, from the detailed router's metrics
    route = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in route:
        fail(f"no router violation count in {logs / '5_2_route.json'}")
    drc = int(route["detailedroute__route__drc_errors"])

    # Flow's own final timing section
    finish = read(reports / "6_finish.rpt")
    section = figure(finish, r"^(finish report_worst_slack\n-+\n.*)$", "6_finish.rpt")
    flow_slack = float(figure(section, r"^worst slack max (\S+)", "6_finish.rpt"))

    # Routing and both corners
    signoff = read(reports / "sk_signoff.txt")
    period = float(figure(signoff, r"^clock_period_ps (\S+)", "sk_signoff.txt"))
    unrouted = int(figure(signoff, r"^unrouted_nets (\d+)", "sk_signoff.txt"))
    cells = int(figure(signoff, r"^cells (\d+)", "sk_signoff.txt"))
    macros = int(figure(signoff, r"^macros (\d+)", "sk_signoff.txt"))
    slacks = {}
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slacks[check, corner] = float(
                figure(signoff, rf"^{check}_slack_ps {corner} (\S+)", "sk_signoff.txt"))

    print(f"{unit}: cells {cells}, macros {macros}, unrouted nets {unrouted}, "
          f"router violations {drc}, flow worst slack {flow_slack}")
    for (check, corner), slack in slacks.items():
        print(f"{unit}: {check} slack {corner} {slack:.1f} ps")

    errors = []
    if abs(period - CLOCK_PERIOD_PS) > 0.5:
        errors.append(f"clock period {period} ps")
    if unrouted != 0:
        errors.append(f"{unrouted} unrouted nets")
    if drc != 0:
        errors.append(f"{drc} router violations")
    if flow_slack < 0:
        errors.append(f"flow worst slack {flow_slack}")
    errors += [f"{check} slack {corner} {slack:.1f} ps" for (check, corner), slack in slacks.items()
               if slack < 0]
    if errors:
        fail(f"{unit}: " + ", ".join(errors))
    print(f"PASS {unit}")


if __name__ == "__main__":
    main()
