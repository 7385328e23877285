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


def number(text, source):
    try:
        return float(text)
    except ValueError:
        raise Missing(f"{source}: {text!r} is not a number") from None


def unit_of(endpoint):
    cell = endpoint.rsplit("/", 1)[0]
    parts = re.split(r"[./]", cell, maxsplit=1)
    return parts[0] if len(parts) > 1 else "(top)"


def estimate_slack(note):
    # FLOW-040 says "met with N ps to spare" or "missed by N ps"
    match = re.search(r"the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps", note)
    if not match:
        raise Missing(f"synth.log: FLOW-040 gives no slack: {note!r}")
    period, verdict, amount = float(match.group(1)), match.group(2), float(match.group(3))
    return period, amount if verdict == "met with" else -amount


# Cells of the flat netlist are grouped by the first part of their instance
# name, and the sums must give the totals of the results report.
def unit_usage(folder, usage, cells, registers, area):
    per_cell = {}
    for match in re.finditer(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)\s*$", usage, re.MULTILINE):
        if match.group(3) != "cells":
            per_cell[match.group(3)] = float(match.group(2)) / int(match.group(1))
    netlists = [name for name in os.listdir(folder) if name.endswith(".v")]
    if len(netlists) != 1:
        raise Missing(f"{folder}: expected one netlist, found {len(netlists)}")
    netlist = read(folder, netlists[0])
    units = {}
    for match in re.finditer(r"^\s*(\S+)\s+\\?(\S+)\s*\(", netlist, re.MULTILINE):
        cell, name = match.group(1), match.group(2)
        if cell not in per_cell:
            continue
        parts = re.split(r"[./]", name, maxsplit=1)
        unit = parts[0] if len(parts) > 1 else "(top)"
        count, flops, unit_area = units.get(unit, (0, 0, 0.0))
        units[unit] = (count + 1, flops + ("DFF" in cell), unit_area + per_cell[cell])
    total = [sum(values[index] for values in units.values()) for index in range(3)]
    if total[0] != cells or total[1] != registers or abs(total[2] - area) > 0.01 * area:
        raise Missing(f"{netlists[0]}: units sum to {total[0]} cells, {total[1]} registers and "
                      f"{total[2]:.1f} um2, the results report to {cells}, {registers} and {area:.1f}")
    return units


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: synth_report.py FOLDER [MACRO ..]")
    by_unit = sys.argv[1] == "--by-unit"
    arguments = sys.argv[2:] if by_unit else sys.argv[1:]
    if not arguments:
        sys.exit("usage: synth_report.py [--by-unit] FOLDER [MACRO ..]")
    folder = arguments[0]
    macros = arguments[1:]
    lines = []
    try:
        results = read(folder, "results.rpt")
        cells = int(field(results, r"^cells\s+(\d+)", "results.rpt"))
        registers = int(field(results, r"^registers\s+(\d+)", "results.rpt"))
        area = number(field(results, r"^area\s+(\S+)", "results.rpt"), "results.rpt")
        slack = number(field(results, r"^worst slack\s+(\S+)", "results.rpt"), "results.rpt")
        tns = number(field(results, r"^total negative slack\s+(\S+)", "results.rpt"), "results.rpt")

        log = read(folder, "synth.log")
        note = field(log, r"\[FLOW-040\] (.*)$", "synth.log")
        period, layout_slack = estimate_slack(note)
        latest = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]", log)
        if not latest:
            raise Missing("synth.log: no FLOW-046 line names the latest path")
        relaxed = "[FLOW-042]" in log

        # a macro that is not instanced has no row, but the table itself must be there
        usage = read(folder, "cells.rpt")
        usage_cells = int(field(usage, r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", "cells.rpt"))
        if usage_cells != cells:
            raise Missing(f"cells.rpt counts {usage_cells} cells, results.rpt {cells}")
        macro_rows = []
        for macro in macros:
            match = re.search(rf"^\s*(\d+)\s+([\d.]+)\s+{re.escape(macro)}\s*$", usage, re.MULTILINE)
            count, macro_area = (int(match.group(1)), float(match.group(2))) if match else (0, 0.0)
            macro_rows.append((macro, count, macro_area))

        units = unit_usage(folder, usage, cells, registers, area)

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

    verdict = "met" if layout_slack >= 0 and not relaxed else "MISSED"
    lines.append(f"clock {period:.0f} ps {verdict}: worst setup slack {layout_slack:.0f} ps after layout repair (estimate)")
    if relaxed:
        lines.append("the clock was out of reach and synthesis aimed at a longer period (FLOW-042)")
    lines.append(f"latest path (estimate): {latest.group(1)} -> {latest.group(2)}")
    lines.append(f"cells: {cells}, registers: {registers}, area: {area:.1f} um2")
    for macro, count, macro_area in macro_rows:
        lines.append(f"macro {macro}: {count}, area {macro_area:.1f} um2")
    lines.append(f"netlist as written, ideal clock, trees unbuffered: worst {slack:.1f} ps, total negative {tns:.1f} ps")
    # a flat netlist names its registers by unit, and its other cells only
    # when the units were kept apart
    if by_unit:
        lines.append("cells, registers and area by unit:")
        for unit, (count, flops, unit_area) in sorted(units.items(), key=lambda item: -item[1][2]):
            lines.append(f"  {unit:<16} {count:>8} cells {flops:>7} registers {unit_area:>11.1f} um2")
    else:
        lines.append("registers by unit:")
        for unit, (count, flops, unit_area) in sorted(units.items(), key=lambda item: -item[1][1]):
            if flops:
                lines.append(f"  {unit:<16} {flops:>7} registers")
    lines.append("worst path by unit, netlist as written:")
    for unit, (value, endpoint, start) in sorted(worst.items(), key=lambda item: item[1][0]):
        lines.append(f"  {unit:<16} {value:>10.1f} ps  {start} -> {endpoint}")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 0 if verdict == "met" else 2


if __name__ == "__main__":
    sys.exit(main())
