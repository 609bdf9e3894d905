#!/usr/bin/env python3
"""Table of the layout runs named on the command line, or of every run of
syn/pnr_runs.txt, read from the flow's reports."""
import json
import math
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
CORNERS = ("WC", "BC")
PORT_SIDES = ("from inputs", "to outputs")


class ReportError(Exception):
    pass


def runs(names):
    table = {}
    for line in (ROOT / "syn/pnr_runs.txt").read_text().splitlines():
        line = line.split("#")[0].split()
        if line:
            table[line[0]] = line[1]
    unknown = [name for name in names if name not in table]
    if unknown:
        raise SystemExit(f"not in syn/pnr_runs.txt: {' '.join(unknown)}")
    return [(name, table[name]) for name in (names or table)]


def metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path.relative_to(ROOT)}")
    return json.loads(path.read_text())


def metric(table, key, path):
    if key not in table:
        raise ReportError(f"no {key} in {path.name}")
    return table[key]


def final_report(path):
    if not path.is_file():
        raise ReportError(f"missing {path.relative_to(ROOT)}")
    slacks, ports, nets = {}, {}, None
    for line in path.read_text().splitlines():
        slack = re.fullmatch(r"(\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)", line.strip())
        port = re.fullmatch(r"(\w+) hold (from inputs|to outputs) wns (-?[\d.]+|none)", line.strip())
        routed = re.fullmatch(r"nets routed (\d+) of (\d+)", line.strip())
        if slack:
            corner, check, wns, tns = slack.groups()
            slacks[corner, check] = (float(wns), float(tns))
        elif port:
            corner, side, wns = port.groups()
            if wns == "none":
                raise ReportError(f"no timed path {side} at {corner} in {path.name}")
            ports[corner, side] = float(wns)
        elif routed:
            nets = int(routed.group(1)), int(routed.group(2))
        else:
            raise ReportError(f"cannot parse '{line}' in {path.name}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"no {corner} {check} line in {path.name}")
        for side in PORT_SIDES:
            if (corner, side) not in ports:
                raise ReportError(f"no {corner} hold {side} line in {path.name}")
    if nets is None:
        raise ReportError(f"no routed nets line in {path.name}")
    return slacks, ports, nets


def resources(path):
    if not path.is_file():
        raise ReportError(f"missing {path.relative_to(ROOT)}")
    text = path.read_text()
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not elapsed or not memory:
        raise ReportError(f"no run time or peak memory in {path.name}")
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = 60 * seconds + float(part)
    return f"{seconds / 60:.0f} min", f"{int(memory.group(1)) / 1024 ** 2:.1f} GB"


def row(run):
    logs = ROOT / "build/pnr" / run / "logs/asap7/zvj" / run
    reports = ROOT / "build/pnr" / run / "reports/asap7/zvj" / run
    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    slacks, ports, (nets, signal_nets) = final_report(reports / "zvj_final.rpt")
    minutes, memory = resources(ROOT / "build/pnr" / run / "time.log")
    cells = metric(finish, "finish__design__instance__count__stdcell", logs / "6_report.json")
    macros = metric(finish, "finish__design__instance__count__macros", logs / "6_report.json")
    area = metric(finish, "finish__design__instance__area", logs / "6_report.json")
    util = metric(finish, "finish__design__instance__utilization", logs / "6_report.json")
    drc = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    cells_text = f"{cells}" + (f" + {macros} macros" if macros else "")
    util_text = f"{100 * util:.1f} %" if util < 0.1 else f"{100 * util:.0f} %"
    timing = [f"{slacks[c, k][i]:.1f}" for c in CORNERS for k in ("setup", "hold") for i in (0, 1)]
    timing += [f"{ports[c, side]:.1f}" for c in CORNERS for side in PORT_SIDES]
    # A slack printed as -0.0 is negative by less than the printed digit.
    passed = drc == 0 and nets == signal_nets and all(
        math.copysign(1.0, slacks[c, k][0]) > 0 for c in CORNERS for k in ("setup", "hold"))
    return [cells_text, f"{area:.0f}", util_text, f"{nets} of {signal_nets}", str(drc), *timing,
            minutes, memory, "pass" if passed else "FAIL"]


def main():
    header = ["run", "top", "cells", "area um2", "util", "routed nets", "DRC"]
    header += [f"{c} {k} {m}" for c in CORNERS for k in ("setup", "hold") for m in ("WNS", "TNS")]
    header += [f"{c} hold {side} WNS" for c in CORNERS for side in PORT_SIDES]
    header += ["run time", "peak memory", "result"]
    rows, status = [], 0
    for run, top in runs(sys.argv[1:]):
        try:
            rows.append([run, top, *row(run)])
        except (ReportError, json.JSONDecodeError) as error:
            rows.append([run, top, f"ERROR {error}"])
            status = 1
    print("| " + " | ".join(header) + " |")
    print("|" + " --- |" * len(header))
    for cells in rows:
        print("| " + " | ".join(cells) + " |")
    if any(cells[-1] == "FAIL" for cells in rows):
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
