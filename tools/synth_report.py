#!/usr/bin/env python3
import os
import re
import sys


class Missing(Exception):
    pass


def read(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise Missing(f"{path} is missing or empty")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def field(text, pattern, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"{source}: no line matches {pattern!r}")
    return match.group(1)


def unit_of(endpoint):
    cell = endpoint.split("/", 1)[0]
    return cell.split(".", 1)[0] if "." in cell else "(top)"


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: synth_report.py FOLDER [MACRO ..]")
    folder = sys.argv[1]
    macros = sys.argv[2:]
    lines = []
    try:
        results = read(folder, "results.rpt")
        cells = int(field(results, r"^cells\s+(\d+)", "results.rpt"))
        registers = int(field(results, r"^registers\s+(\d+)", "results.rpt"))
        area = float(field(results, r"^area\s+([\d.]+)", "results.rpt"))
        slack = field(results, r"^worst slack\s+(\S+)", "results.rpt")
        tns = field(results, r"^total negative slack\s+(\S+)", "results.rpt")

        log = read(folder, "synth.log")
        estimate = field(log, r"\[FLOW-040\] (.*)$", "synth.log")

        usage = read(folder, "cells.rpt")
        macro_rows = []
        for macro in macros:
            match = re.search(rf"^\s*(\d+)\s+([\d.]+)\s+{re.escape(macro)}\s*$", usage, re.MULTILINE)
            count, macro_area = (int(match.group(1)), float(match.group(2))) if match else (0, 0.0)
            macro_rows.append((macro, count, macro_area))

        endpoints = read(folder, "endpoints.rpt")
        worst = {}
        for match in re.finditer(r"^Endpoint (\S+), slack ([-\d.]+)(?:, from (\S+))?", endpoints, re.MULTILINE):
            endpoint, value, start = match.group(1), float(match.group(2)), match.group(3) or "-"
            unit = unit_of(endpoint)
            if unit not in worst or value < worst[unit][0]:
                worst[unit] = (value, endpoint, start)
        if not worst:
            raise Missing("endpoints.rpt: no endpoint")
    except Missing as error:
        print(f"synthesis report: {error}", file=sys.stderr)
        return 1

    lines.append(f"estimate after layout repair: {estimate}")
    lines.append(f"worst setup slack of the netlist as written: {slack} ps (total negative {tns} ps)")
    lines.append(f"cells: {cells}, registers: {registers}, area: {area:.1f} um2")
    for macro, count, macro_area in macro_rows:
        lines.append(f"macro {macro}: {count}, area {macro_area:.1f} um2")
    lines.append("worst path by unit, netlist as written (wide fan-outs unbuffered until layout):")
    for unit, (value, endpoint, start) in sorted(worst.items(), key=lambda item: item[1][0]):
        lines.append(f"  {unit:<16} {value:>10.1f} ps  {start} -> {endpoint}")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
