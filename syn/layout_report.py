#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"{path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def match(pattern, text, source):
    found = re.search(pattern, text, re.MULTILINE)
    if not found:
        raise Missing(f"{source}: no line matches {pattern!r}")
    return found


def drc_count(path):
    # the router writes one "violation type" line per violation, and an empty file when clean
    text = read(path)
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        raise Missing(f"{path}: text but no violation line")
    return count


def main():
    parser = argparse.ArgumentParser(description="Reads the reports of one routed unit.")
    parser.add_argument("unit_folder", help="the unit's folder under build/pnr")
    parser.add_argument("unit")
    parser.add_argument("--size", required=True, help="NUM_TAGS:NUM_IOQ:NUM_DMA")
    parser.add_argument("--period", type=float, default=1875.0)
    args = parser.parse_args()

    folder = args.unit_folder
    flow = os.path.join(folder, "flow")
    reports = os.path.join(flow, "reports", "asap7", args.unit, "base")
    results = os.path.join(flow, "results", "asap7", args.unit, "base")
    figures = {"unit": args.unit, "size": args.size}
    problems = []
    try:
        synth = read(os.path.join(folder, "synth", "results.rpt"))
        figures["synth_cells"] = int(match(r"^cells\s+(\d+)", synth, "results.rpt").group(1))

        signoff_path = os.path.join(reports, "6_signoff.rpt")
        signoff = read(signoff_path)
        corners = {}
        for found in re.finditer(
            r"^corner (\S+) setup (\S+) hold (\S+) setup_tns (\S+) hold_tns (\S+)$", signoff, re.MULTILINE
        ):
            corners[found.group(1)] = {
                "setup": float(found.group(2)),
                "hold": float(found.group(3)),
                "setup_tns": float(found.group(4)),
                "hold_tns": float(found.group(5)),
            }
        for corner in ("WC", "BC"):
            if corner not in corners:
                raise Missing(f"{signoff_path}: no line for corner {corner}")
        figures["corners"] = corners
        cells = match(r"^cells (\d+) macros (\d+) area (\S+)$", signoff, signoff_path)
        figures["cells"] = int(cells.group(1))
        figures["macros"] = int(cells.group(2))
        figures["area"] = float(cells.group(3))
        nets = match(r"^nets (\d+) unrouted (\d+)$", signoff, signoff_path)
        figures["nets"] = int(nets.group(1))
        figures["unrouted"] = int(nets.group(2))

        figures["drc"] = drc_count(os.path.join(reports, "5_route_drc.rpt"))
        ports = read(os.path.join(reports, "6_port_delays.rpt")).strip()
        figures["ports_without_delay"] = ports.splitlines() if ports else []
        if not os.path.isfile(os.path.join(results, "6_final.gds")):
            raise Missing(f"{results}/6_final.gds is missing")
        figures["layout_seconds"] = int(read(os.path.join(folder, "layout.seconds")).strip())

        equiv = os.path.join(folder, "equiv")
        figures["equivalence_exit"] = int(read(os.path.join(equiv, "status")).strip())
        figures["equivalence_seconds"] = int(read(os.path.join(equiv, "seconds")).strip())
    except (Missing, ValueError) as error:
        print(f"layout report {args.unit}: {error}", file=sys.stderr)
        return 1

    for corner, slack in corners.items():
        if slack["setup"] < 0:
            problems.append(f"setup slack {slack['setup']:.1f} ps at {corner}")
        if slack["hold"] < 0:
            problems.append(f"hold slack {slack['hold']:.1f} ps at {corner}")
    if figures["unrouted"]:
        problems.append(f"{figures['unrouted']} nets unrouted")
    if figures["drc"]:
        problems.append(f"{figures['drc']} DRC violations")
    if figures["ports_without_delay"]:
        problems.append("ports without delay: " + " ".join(figures["ports_without_delay"]))
    if figures["equivalence_exit"] != 0:
        problems.append(f"equivalence not proved (exit {figures['equivalence_exit']})")

    lines = [
        f"{args.unit} at {args.size}: {figures['cells']} cells ({figures['synth_cells']} after synthesis), "
        f"{figures['macros']} macros, area {figures['area']:.1f} um2",
    ]
    for corner in ("WC", "BC"):
        slack = corners[corner]
        lines.append(
            f"  {corner}: setup {slack['setup']:.1f} ps, hold {slack['hold']:.1f} ps "
            f"(tns {slack['setup_tns']:.1f} / {slack['hold_tns']:.1f})"
        )
    lines.append(
        f"  nets {figures['nets']}, unrouted {figures['unrouted']}, DRC {figures['drc']}, "
        f"layout {figures['layout_seconds']} s"
    )
    lines.append(
        f"  equivalence exit {figures['equivalence_exit']} in {figures['equivalence_seconds']} s"
    )
    lines.append("  " + ("PASS" if not problems else "FAIL: " + "; ".join(problems)))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    with open(os.path.join(folder, "summary.json"), "w", encoding="utf-8") as handle:
        json.dump(figures, handle, indent=1)
    print(text, end="")
    return 0 if not problems else 2


if __name__ == "__main__":
    sys.exit(main())
