#!/usr/bin/env python3
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FINISH_SECTIONS = (
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_checks -path_delay min",
    "finish report_checks -path_delay max",
    "finish setup_violation_count",
    "finish hold_violation_count",
)


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text(errors="replace")


def field(pattern, text, where):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise Missing(f"no '{pattern}' in {where}")
    return found[-1]


def slack(text, name):
    if text == "none":
        raise Missing(f"no figure for {name}")
    value = float(text)
    if not math.isfinite(value):
        raise ValueError(f"{name} is {text}")
    return value


def reset_release(signoff):
    figures = {}
    clear_pins = int(field(r"^clear_pins (\d+)$", signoff, "signoff.rpt"))
    figures["clear and set pins"] = clear_pins

    # Only the reset synchronizer may take an untimed clear, from rst_ni
    untimed = int(field(r"^untimed_clear_pins (\d+)$", signoff, "signoff.rpt"))
    names = re.findall(r"^untimed_clear_pin (\S+)$", signoff, re.M)
    allowed = [name for name in names if re.match(r"u_rst_sync[./]", name)]
    figures["untimed clear pins"] = untimed - len(allowed)

    for corner in CORNERS:
        for kind in ("recovery", "removal"):
            value = field(rf"^{kind}_slack {corner} (\S+)$", signoff, "signoff.rpt")
            key = f"{kind} slack {corner} (ps)"
            if clear_pins == 0:
                if value != "none":
                    raise Missing(f"{kind} slack at {corner} given without a clear pin")
                figures[key] = "none, no clear or set pin"
            else:
                figures[key] = slack(value, key)
    return figures


def collect(work, name):
    logs = work / "logs/asap7" / name / "base"
    reports = work / "reports/asap7" / name / "base"
    results = work / "results/asap7" / name / "base"
    figures = {}

    # FINAL LAYOUT
    for result in ("6_final.gds", "6_final.v", "6_final.def", "6_final.spef"):
        if not (results / result).is_file():
            raise Missing(f"{results / result} is missing")

    # FINISH REPORT
    finish = read(reports / "6_finish.rpt")
    for section in FINISH_SECTIONS:
        if section not in finish:
            raise Missing(f"section '{section}' not in 6_finish.rpt")
    figures["setup violations"] = int(field(r"^setup violation count (\d+)", finish, "6_finish.rpt"))
    figures["hold violations"] = int(field(r"^hold violation count (\d+)", finish, "6_finish.rpt"))

    # DETAILED ROUTE
    route_log = read(logs / "5_2_route.log")
    if "DRT-0198" not in route_log:
        raise Missing("detailed routing did not report completion (DRT-0198)")
    figures["router DRC violations"] = int(field(r"Number of violations = (\d+)", route_log, "5_2_route.log"))
    route_metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in route_metrics:
        raise Missing("no DRC count in 5_2_route.json")
    figures["router DRC errors, metrics"] = int(route_metrics["detailedroute__route__drc_errors"])
    drc_report = read(reports / "5_route_drc.rpt")
    figures["DRC report entries"] = len(re.findall(r"^\s*violation type", drc_report, re.M))

    # SIGN-OFF TIMING AND OPEN NETS
    signoff = read(reports / "signoff.rpt")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = field(rf"^{kind}_slack {corner} (\S+)$", signoff, "signoff.rpt")
            key = f"{kind} slack {corner} (ps)"
            figures[key] = slack(value, key)
    figures.update(reset_release(signoff))
    figures["signal nets"] = int(field(r"^signal_nets (\d+)$", signoff, "signoff.rpt"))
    figures["open nets"] = int(field(r"^open_nets (\d+)$", signoff, "signoff.rpt"))

    metrics = json.loads(read(logs / "6_report.json"))
    for key in ("finish__design__instance__count__stdcell", "finish__design__instance__count__macros"):
        if key not in metrics:
            raise Missing(f"no {key} in 6_report.json")
    figures["standard cells"] = int(metrics["finish__design__instance__count__stdcell"])
    figures["macros"] = int(metrics["finish__design__instance__count__macros"])
    return figures


def failures(figures):
    zero = ("setup violations", "hold violations", "router DRC violations",
            "router DRC errors, metrics", "DRC report entries", "open nets",
            "untimed clear pins")
    failed = [name for name in zero if figures[name] != 0]
    failed += [name for name in figures
               if "slack" in name and isinstance(figures[name], float) and figures[name] < 0]
    if figures["signal nets"] == 0:
        failed.append("signal nets")
    return failed


def main():
    if len(sys.argv) != 3:
        print(f"usage: {sys.argv[0]} WORK_DIR PIECE", file=sys.stderr)
        return 2
    work, name = Path(sys.argv[1]), sys.argv[2]
    try:
        figures = collect(work, name)
    except (Missing, ValueError, json.JSONDecodeError) as error:
        print(f"pnr {name}: FAIL, {error}")
        return 1

    failed = failures(figures)
    for key, value in figures.items():
        mark = "  <- fails" if key in failed else ""
        print(f"  {key:28} {value}{mark}")
    print(f"pnr {name}: {'FAIL' if failed else 'pass'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
