#!/usr/bin/env python3
# ==============================================================================
# layout_table.py : README layout rows from make pnr reports
# ==============================================================================

import argparse
import re
import sys
from pathlib import Path

HEADER = "| Unit laid out by `make pnr UNIT=...` |"

PATTERNS = {
    "slack": re.compile(r"^slack (WC|BC) setup +(-?[\d.]+) ps +hold +(-?[\d.]+) ps$"),
    "cells": re.compile(r"^cells (\d+) +area ([\d.]+) um2 +utilization ([\d.]+) %$"),
    "parameters": re.compile(r"^parameters (.+)$"),
    "open": re.compile(r"^open nets (\d+)$"),
    "drc": re.compile(r"^router drc (\d+)$"),
    "result": re.compile(r"^final result: (\w+)"),
}


def slack(value):
    return f"{float(value):+,.1f} ps"


def read_unit(log):
    found = {"slack": {}}
    for line in log.read_text().splitlines():
        for key, pattern in PATTERNS.items():
            match = pattern.match(line.strip())
            if not match:
                continue
            if key == "slack":
                found["slack"][match[1]] = (match[2], match[3])
            else:
                found[key] = match.groups()
    missing = [key for key in PATTERNS if key not in found and key != "parameters"]
    missing += [corner for corner in ("WC", "BC") if corner not in found["slack"]]
    if missing:
        raise ValueError(f"{log}: no {', '.join(missing)} line")

    cells, area, utilization = found["cells"]
    size = found["parameters"][0] if "parameters" in found else "full"
    wc, bc = found["slack"]["WC"], found["slack"]["BC"]
    cells_text = [
        size,
        f"{int(cells):,}",
        f"{float(area):,.1f}",
        f"{float(utilization):.1f}%",
        found["open"][0],
        found["drc"][0],
        slack(wc[0]),
        slack(wc[1]),
        slack(bc[0]),
        slack(bc[1]),
        found["result"][0],
    ]
    return cells_text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build", help="folder that holds pnr/UNIT")
    parser.add_argument("--readme", help="README whose layout table gets the rows")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = {}
    for unit in args.units:
        log = Path(args.build, "pnr", unit, "logs", "asap7", unit, "base", "slack_final.log")
        if not log.exists():
            sys.exit(f"{log}: missing")
        rows[unit] = f"| {unit} | " + " | ".join(read_unit(log)) + " |"

    if not args.readme:
        print("\n".join(rows.values()))
        return

    lines = Path(args.readme).read_text().splitlines()
    try:
        start = next(index for index, line in enumerate(lines) if line.startswith(HEADER))
    except StopIteration:
        sys.exit(f"{args.readme}: no layout table")
    end = start + 2
    while end < len(lines) and lines[end].startswith("|"):
        end += 1

    table = {line.split("|")[1].strip(): line for line in lines[start + 2:end]}
    table.update(rows)
    lines[start + 2:end] = table.values()
    Path(args.readme).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
