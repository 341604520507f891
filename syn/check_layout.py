#!/usr/bin/env python3
"""Sign-off figures of one OpenROAD flow layout run, from its own reports and logs."""

import argparse
import json
import os
import re
import sys


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def section(report, title):
    """Text of one section of a report_metrics file, or None."""
    match = re.search(r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?=\n=+\n|\Z)", report, re.M | re.S)
    return match.group(1) if match else None


def worst_paths(text):
    """Check, start, end, corner and slack of each path in a report_checks
    section, which gives the worst path of every path group."""
    paths = []
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]:
        fields = {}
        for key, pattern in (("start", r"^Startpoint: (\S+)"), ("end", r"^Endpoint: (\S+)"),
                             ("corner", r"^Corner: (\S+)"), ("slack", r"^\s*(-?[\d.]+)\s+slack")):
            match = re.search(pattern, block, re.M)
            if match:
                fields[key] = match.group(1)
        check = re.search(r"\((recovery|removal) check against", block)
        fields["check"] = check.group(1) if check else None
        if len(fields) == 5:
            paths.append(fields)
    return paths


def run_minutes(logs):
    """Sum of the elapsed times that the flow's steps print at their end."""
    total = 0.0
    try:
        names = os.listdir(logs)
    except OSError:
        return None
    for name in names:
        if not name.endswith(".log"):
            continue
        for stamp in re.findall(r"Elapsed time: ([\d:.]+)", read(os.path.join(logs, name)) or ""):
            seconds = 0.0
            for part in stamp.split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
    return total / 60


def last_step(logs):
    """Name of the flow's latest step log, and whether that step has ended.
    A running step writes its log under a .tmp.log name."""
    try:
        names = sorted(name for name in os.listdir(logs) if re.match(r"\d_\d_\w+(\.tmp)?\.log$", name))
    except OSError:
        return None, False
    if not names:
        return None, False
    ended = "Elapsed time:" in (read(os.path.join(logs, names[-1])) or "")
    return names[-1].split(".")[0], ended


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", help="the run's reports folder (reports/PLATFORM/DESIGN/VARIANT)")
    parser.add_argument("logs", help="the run's logs folder (logs/PLATFORM/DESIGN/VARIANT)")
    parser.add_argument("--corner", action="append", default=[], metavar="NAME=FILE",
                        help="syn/layout_timing.tcl output of the routed netlist at one corner")
    parser.add_argument("--sdc", help="the SDC that the layout was timed with (6_final.sdc)")
    args = parser.parse_args(argv)

    failures = []

    def check(name, passed, detail):
        print(f"{'PASS' if passed else 'FAIL'}: {name} ({detail})")
        if not passed:
            failures.append(name)

    # Routing
    route_log = read(os.path.join(args.logs, "5_2_route.log"))
    if route_log is None:
        check("routed", False, "no 5_2_route.log")
    else:
        counts = re.findall(r"Number of violations = (\d+)", route_log)
        complete = "Complete detail routing." in route_log
        unrouted = re.search(r"unrouted nets|Net \S+ is not routed", route_log)
        check("routed", complete and not unrouted,
              "detail routing " + ("complete" if complete else "not complete") +
              (", unrouted nets reported" if unrouted else ""))
        check("router DRC", bool(counts) and counts[-1] == "0",
              f"{counts[-1]} violations after the last iteration" if counts else "no violation count in the log")

    drc_report = read(os.path.join(args.reports, "5_route_drc.rpt"))
    if drc_report is None:
        check("router DRC report", False, "no 5_route_drc.rpt")
    else:
        markers = len(re.findall(r"^\s*violation type", drc_report, re.M))
        check("router DRC report", markers == 0, f"{markers} markers in 5_route_drc.rpt")

    route_metrics = read(os.path.join(args.logs, "5_2_route.json"))
    drc_errors = json.loads(route_metrics).get("detailedroute__route__drc_errors") if route_metrics else None
    check("router DRC metric", drc_errors == 0,
          f"detailedroute__route__drc_errors {drc_errors}" if route_metrics else "no 5_2_route.json")

    # Timing. The flow reports the worst slack over both corners, so setup
    # is judged at least as hard as at the slow corner and hold at least as
    # hard as at the fast corner.
    finish = read(os.path.join(args.reports, "6_finish.rpt"))
    if finish is None:
        check("finish report", False, "no 6_finish.rpt")
    else:
        text = section(finish, "report_worst_slack") or ""
        match = re.search(r"worst slack max (\S+)", text)
        check("setup slack", bool(match) and float(match.group(1)) >= 0,
              f"worst slack max {match.group(1)} ps" if match else "no report_worst_slack section")
        for kind in ("setup", "hold"):
            text = section(finish, f"{kind}_violation_count") or ""
            match = re.search(rf"{kind} violation count (\d+)", text)
            check(f"{kind} violations", bool(match) and match.group(1) == "0",
                  f"{match.group(1)} endpoints" if match else f"no {kind}_violation_count section")

    # Each corner alone, from OpenSTA on the routed netlist and its
    # parasitics. Recovery and removal may go untimed only in a netlist with
    # no asynchronous pin, or where the run's own SDC makes rst_n a false
    # path, as it does for the reset synchronizer.
    sdc = read(args.sdc) if args.sdc else None
    reset_false_path = bool(sdc and re.search(r"set_false_path\\?\s+-from \[get_ports \{?rst_n\}?\]", sdc))
    if sdc is None:
        check("layout SDC", False, f"no {args.sdc}" if args.sdc else "no --sdc given")
    for corner in args.corner:
        name, _, path = corner.partition("=")
        text = read(path) or ""
        pins = re.search(r"^asynchronous pins (\d+)$", text, re.M)
        for kind in ("setup", "hold", "recovery", "removal"):
            match = re.search(rf"^worst slack {kind} (-?\d+(?:\.\d+)?|none)(?: at (\S+))?$", text, re.M)
            if not match:
                check(f"{kind} slack at {name}", False, f"no figure in {path}")
            # A slack printed as -0.0 is still negative
            elif match.group(1) != "none":
                check(f"{kind} slack at {name}", not match.group(1).startswith("-"),
                      f"{match.group(1)} ps at {match.group(2)}")
            elif kind in ("setup", "hold"):
                check(f"{kind} slack at {name}", False, "no path timed")
            elif pins and pins.group(1) == "0":
                check(f"{kind} slack at {name}", True, "untimed, the netlist has no asynchronous pin")
            elif reset_false_path:
                check(f"{kind} slack at {name}", True, "untimed, rst_n is a false path in the layout SDC")
            else:
                check(f"{kind} slack at {name}", False,
                      f"no path timed to {pins.group(1) + ' ' if pins else ''}asynchronous pins")

    metrics = read(os.path.join(args.logs, "6_report.json"))
    values = json.loads(metrics) if metrics else {}
    for kind in ("setup", "hold"):
        key = f"finish__timing__{kind}__ws"
        value = values.get(key)
        check(f"{kind} slack metric", isinstance(value, (int, float)) and value >= 0,
              f"{key} {value}" if metrics else "no 6_report.json")

    # Figures for the results table, not checked
    synth_stat = read(os.path.join(args.reports, "synth_stat.txt")) or ""
    counts = re.findall(r"^\s*(\d+)\s.*cells$", synth_stat, re.M)
    if counts:
        print(f"INFO: {counts[-1]} cells after synthesis")
    if values:
        print(f"INFO: {values.get('finish__design__instance__count__stdcell')} standard cells "
              f"with tap and tie cells, "
              f"{values.get('finish__design__instance__count__macros')} macros, "
              f"area {values.get('finish__design__instance__area')} um2, "
              f"utilization {values.get('finish__design__instance__utilization')}")
    for kind, delay in (("setup", "max"), ("hold", "min")):
        for path in worst_paths(section(finish or "", f"report_checks -path_delay {delay}") or ""):
            print(f"INFO: worst {path['check'] or kind} path at corner {path['corner']}, "
                  f"slack {path['slack']} ps, from {path['start']} to {path['end']}")
    minutes = run_minutes(args.logs)
    if minutes:
        print(f"INFO: {minutes:.0f} minutes in the flow's steps")

    # An unfinished run is named by the step it reached
    if finish is None:
        step, ended = last_step(args.logs)
        print(f"INFO: no finish report, last step {step or 'none'}" +
              (" ended" if ended else " not ended" if step else ""))

    print(f"layout check: {len(failures)} failed" + (f" ({', '.join(failures)})" if failures else ""))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
