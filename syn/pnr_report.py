#!/usr/bin/env python3
"""Print the layout table of each unit from the flow's reports.

Exits 1 if a report is missing or a figure can't be read, and 2 if a unit
misses its sign-off limits.
"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

# setup and hold at the slow and fast corners, in the order of the table
SLACKS = (
    ("setup_slack_WC", "WC setup (ps)", "setup at WC"),
    ("hold_slack_WC", "WC hold (ps)", "hold at WC"),
    ("setup_slack_BC", "BC setup (ps)", "setup at BC"),
    ("hold_slack_BC", "BC hold (ps)", "hold at BC"),
)

# The timer gives a huge slack where a check has no path, which would
# read as met. Anything beyond a few periods is taken as no figure.
SLACK_LIMIT = 10000.0


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"unreadable {path}: {error}") from error
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def read_signoff(path):
    figures = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) (-?[0-9]+(?:\.[0-9]+)?)", line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        key = match.group(1)
        if key in figures:
            raise ReportError(f"{key} twice in {path}")
        figures[key] = float(match.group(2))
    for key, _, _ in SLACKS:
        if key not in figures:
            raise ReportError(f"no {key} in {path}")
        if abs(figures[key]) >= SLACK_LIMIT:
            raise ReportError(f"no timed path for {key} in {path}: {figures[key]}")
    if "unrouted_nets" not in figures:
        raise ReportError(f"no unrouted_nets in {path}")
    return figures


def port_names(netlist, unit):
    """Bit names of the unit's ports, clock excluded, from the final netlist."""
    text = read_text(netlist)
    match = re.search(rf"^module {unit}\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not match:
        raise ReportError(f"no module {unit} in {netlist}")
    ports = {}
    for direction, width, names in re.findall(
        r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);", match.group(2), re.M
    ):
        for name in names.split(","):
            name = name.strip()
            if width:
                high, low = (int(bound) for bound in width[1:-1].split(":"))
                for bit in range(min(high, low), max(high, low) + 1):
                    ports[f"{name}[{bit}]"] = direction
            else:
                ports[name] = direction
    if not ports:
        raise ReportError(f"no ports read from {netlist}")
    return ports


def ports_lacking_delays(sdc, netlist, unit):
    text = read_text(sdc)
    clocks = set(re.findall(r"create_clock .*\[get_ports \{([^}]+)\}\]", text))
    if not clocks:
        raise ReportError(f"no clock in {sdc}")
    delays = set()
    for kind, bound, name in re.findall(
        r"^set_(input|output)_delay \S+ -clock \[get_clocks [^\]]*\] -(min|max) .*\[get_ports \{([^}]+)\}\]",
        text,
        re.M,
    ):
        delays.add((kind, bound, name.strip()))
    lacking = []
    for name, direction in port_names(netlist, unit).items():
        if name in clocks:
            continue
        for bound in ("min", "max"):
            if (direction, bound, name) not in delays:
                lacking.append(f"{name} {bound}")
    return lacking


def count_drc(report, metrics):
    text = read_text(report)
    listed = len(re.findall(r"^\s*violation type:", text, re.M))
    counted = read_metric(metrics, "detailedroute__route__drc_errors")
    return max(listed, int(counted))


def unit_row(build, unit):
    base = build / unit
    results = base / "results" / PLATFORM / unit / VARIANT
    reports = base / "reports" / PLATFORM / unit / VARIANT
    logs = base / "logs" / PLATFORM / unit / VARIANT
    final = logs / "6_report.json"

    cells = read_metric(final, "finish__design__instance__count__stdcell")
    cells += read_metric(final, "finish__design__instance__count__macros")
    area = read_metric(final, "finish__design__instance__area")
    utilization = read_metric(final, "finish__design__instance__utilization")
    signoff = read_signoff(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    lacking = ports_lacking_delays(results / "6_final.sdc", results / "6_final.v", unit)

    return {
        "unit": unit,
        "cells": int(cells),
        "area": area,
        "utilization": 100 * utilization,
        "slacks": [signoff[key] for key, _, _ in SLACKS],
        "drc": drc,
        "unrouted": int(signoff["unrouted_nets"]),
        "lacking": lacking,
    }


def misses(row):
    found = [check for (_, _, check), slack in zip(SLACKS, row["slacks"]) if slack < 0]
    if row["drc"] > 0:
        found.append("router DRC")
    if row["unrouted"] > 0:
        found.append("unrouted nets")
    if row["lacking"]:
        found.append(f"{len(row['lacking'])} port delays missing, first {row['lacking'][0]}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=Path, required=True, help="folder of the unit layouts")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "cells", "area (um2)", "util (%)", *(title for _, title, _ in SLACKS), "DRC", "unrouted", "result")
    line = "{:<12} {:>9} {:>11} {:>9} {:>14} {:>13} {:>14} {:>13} {:>5} {:>9}  {}"
    print(line.format(*header))
    status = 0
    for unit in args.units:
        try:
            row = unit_row(args.build, unit)
        except ReportError as error:
            print(f"{unit:<12} failed: {error}")
            status = 1
            continue
        found = misses(row)
        print(
            line.format(
                unit,
                f"{row['cells']:,}",
                f"{row['area']:,.0f}",
                f"{row['utilization']:.0f}",
                *(f"{slack:.0f}" for slack in row["slacks"]),
                row["drc"],
                row["unrouted"],
                "met" if not found else "missed: " + ", ".join(found),
            )
        )
        if found and status == 0:
            status = 2
    return status


if __name__ == "__main__":
    sys.exit(main())
