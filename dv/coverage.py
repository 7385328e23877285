#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import subprocess
import sys

WAIVER_LINE = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?\s*$')
FIGURE_LINE = re.compile(r"^\s+(\w+)\s*:\s*[0-9.]+%\s*\(\s*(\d+)/\s*(\d+)\)$")
MODULE_LINE = re.compile(r"^module\s+(\w+)", re.MULTILINE)
UNITS = ("tag", "qctx", "tdn", "dmq", "rst", "evt", "csr", "eru")
# units held to a lower minimum, as (unit, kind): (minimum, reason)
EXCEPTED = {}
TOOL_TIMEOUT = 1800


class Failure(Exception):
    pass


def tool(*words):
    command = ["verilator_coverage", *words]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TOOL_TIMEOUT, check=False)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise Failure(f"{' '.join(command)}: {error}") from error
    if result.returncode != 0:
        raise Failure(f"{' '.join(command)} ended with {result.returncode}: {result.stderr.strip()[-400:]}")
    return result.stdout


def list_files(path):
    folder, files = os.path.dirname(path), []
    with open(path, encoding="utf-8") as handle:
        for words in (line.split() for line in handle):
            if words[:1] == ["-F"]:
                files += list_files(os.path.normpath(os.path.join(folder, words[1])))
            elif words and not words[0].startswith(("-", "+")):
                files.append(os.path.normpath(os.path.join(folder, words[0])))
    return files


# assertions and their helpers, between `ifndef SYNTHESIS and its `endif
def checker_lines(path):
    lines, stack = set(), []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split() or [""]
            if words[0] in ("`ifdef", "`ifndef"):
                stack.append(words[0] == "`ifndef" if words[1:2] == ["SYNTHESIS"] else None)
            elif words[0] == "`else" and stack and stack[-1] is not None:
                stack[-1] = not stack[-1]
            if any(stack):
                lines.add(number)
            if words[0] == "`endif" and stack:
                stack.pop()
    return lines


# a reason covers the exclusions right below it, up to a blank line
def read_waivers(path):
    waivers, reason = [], []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            line = text.strip()
            if line.startswith("//"):
                reason.append(line[2:].strip())
                continue
            if not line or line == "`verilator_config":
                reason = []
                continue
            match = WAIVER_LINE.match(line)
            if not match or not reason:
                raise Failure(f"{path}:{number}: not a coverage_off line with -file, -lines and a reason above")
            waivers.append({"where": f"{path}:{number}", "file": match.group(1), "first": int(match.group(2)),
                            "last": int(match.group(3) or match.group(2)), "points": 0, "hit": 0})
    return waivers


def read_bin_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            name, _, reason = text.split("#", 1)[0].strip().partition(" ")
            if name and not reason.strip():
                raise Failure(f"{path}:{number}: exclusion of {name} without a reason")
            if name:
                exclusions.append({"where": f"{path}:{number}", "pattern": name, "reason": reason.strip(),
                                   "bins": 0, "hit": 0})
    return exclusions


def read_points(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise Failure(f"{path}:{number}: unreadable coverage line")
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
            yield fields, int(match.group(2))


def merge(args):
    with open(os.path.join(args.runs, "results.txt"), encoding="utf-8") as handle:
        passed = [line.split()[0] for line in handle if line.split()[1:2] == ["pass"]]
    if not passed:
        raise Failure("no test passed, nothing to merge")
    files = [os.path.join(args.runs, name, "coverage.dat") for name in passed]
    missing = [path for path in files if not os.path.isfile(path)]
    if missing:
        raise Failure(f"passed without coverage data: {' '.join(missing)}")
    merged = os.path.join(args.out, "merged.dat")
    tool("--write", merged, *files)
    return merged, len(files)


# Points of the measured RTL go to rtl.dat, named by their module rather than
# their instance or parameter set (Verilator's __ suffix), so that the tool
# merges every instance, top and size of one module. Checker code and the
# exclusions are left out, and cover bins kept here.
def split_points(merged, rtl_files, waivers, out):
    checker = {path: checker_lines(path) for path in rtl_files}
    bins, kept = {}, {}
    for fields, count in read_points(merged):
        kind, path = fields.get("t"), os.path.relpath(fields.get("f", ""))
        if kind in ("covergroup", "user"):
            if fields.get("bin_type") not in ("ignore", "illegal"):
                name = fields.get("h") or f"{path}:{fields.get('l')}"
                bins[name] = bins.get(name, 0) + count
            continue
        if path not in checker or int(fields["l"]) in checker[path]:
            continue
        span = set()
        for part in filter(None, fields.get("S", fields["l"]).split(",")):
            first, _, last = part.partition("-")
            span.update(range(int(first), int(last or first) + 1))
        waiver = next((waiver for waiver in waivers if fnmatch.fnmatch(path, waiver["file"])
                       and all(waiver["first"] <= line <= waiver["last"] for line in span)), None)
        if waiver:
            waiver["points"] += 1
            waiver["hit"] += count > 0
            continue
        kind_page, _, module = fields["page"].rpartition("/")
        module = module.split("__")[0]
        fields.update(f=path, page=f"{kind_page}/{module}", h=module)
        key = "\001" + "\001".join(f"{name}\002{value}" for name, value in fields.items())
        kept.setdefault(key, [0, path, int(fields["l"]), fields.get("o", "")])[0] += count
    with open(os.path.join(out, "rtl.dat"), "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        handle.writelines(f"C '{key}' {point[0]}\n" for key, point in kept.items())
    return bins, kept


# the tool's summary and its figures by design unit, every line read
def read_report(text):
    totals, modules, section, current = {}, {}, None, None
    for line in text.splitlines():
        match = FIGURE_LINE.match(line)
        if line.endswith("Summary:"):
            section, current = line, None
        elif match and section == "Coverage Summary:":
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        elif match and current is not None:
            current[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        elif section and re.match(r"^  \S+$", line):
            current = modules.setdefault(line.strip(), {}) if section.startswith("Design Unit") else {}
        else:
            raise Failure(f"unparsed line of the coverage report: '{line}'")
    for kind in ("line", "branch"):
        if kind not in totals:
            raise Failure(f"no {kind} figure in the coverage report")
    if not modules:
        raise Failure("no figures by design unit in the coverage report")
    return totals, modules


# the queue manager's modules by their own unit, sched_pick with sched
def unit_of(module):
    words = module.split("_")
    if words[:2] == ["sqs", "vqm"]:
        return "_".join(words[:3])
    return f"sqs_{words[1]}" if words[0] == "sqs" and words[1:2] and words[1] in UNITS else "common"


# every unit of the measured RTL but the top of Squaresail-ERU, which holds
# only instances and has no coverage point
def rtl_units(rtl_files):
    units = set()
    for path in rtl_files:
        with open(path, encoding="utf-8", errors="replace") as handle:
            units.update(unit_of(name) for name in MODULE_LINE.findall(handle.read()))
    return units - {"sqs_eru"}


def cover_bins(bins, exclusions):
    out, problems, points = [], [], {}
    for name, count in sorted(bins.items()):
        exclusion = next((item for item in exclusions if fnmatch.fnmatchcase(name, item["pattern"])), None)
        row = points.setdefault(".".join(name.split(".")[:2]), [0, 0, 0])
        if exclusion:
            exclusion["bins"] += 1
            exclusion["hit"] += count > 0
            row[2] += 1
            out.append(f"  excluded: {name} ({exclusion['reason']})")
        else:
            row[0] += count > 0
            row[1] += 1
            if not count:
                out.append(f"  not hit: {name}")
    hit, total = sum(row[0] for row in points.values()), sum(row[1] for row in points.values())
    table = [f"{'cover point':<48} {'hit':>5} {'of':>5} {'excluded':>9}"]
    table += [f"{point:<48} {row[0]:>5} {row[1]:>5} {row[2]:>9}" for point, row in sorted(points.items())]
    table.append(f"cover bins: {hit} of {total} hit, {sum(row[2] for row in points.values())} excluded")
    if not bins:
        problems.append("no cover bins in the coverage data")
    if hit < total:
        problems.append(f"{total - hit} cover bins neither hit nor excluded")
    for item in exclusions:
        if not item["bins"]:
            problems.append(f"{item['where']}: exclusion matches no cover bin")
        if item["hit"]:
            problems.append(f"{item['where']}: excluded bin {item['pattern']} was hit")
    return table + out, problems


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(args):
    rtl_files = sorted({path for rtl in args.rtl for path in list_files(rtl) if path.endswith((".sv", ".v"))})
    waivers = read_waivers(args.waivers)
    exclusions = read_bin_exclusions(args.bin_exclusions)
    merged, count = merge(args)
    bins, kept = split_points(merged, rtl_files, waivers, args.out)
    rtl = os.path.join(args.out, "rtl.dat")
    totals, modules = read_report(tool("--report", "summary,hier", "--levels", "1", rtl))
    tool("--annotate", os.path.join(args.out, "annotated"), "--annotate-min", "1", rtl)

    units = {unit: [0, 0, 0, 0] for unit in rtl_units(rtl_files)}
    for module, figures in modules.items():
        row = units.setdefault(unit_of(module), [0, 0, 0, 0])
        for index, kind in enumerate(("line", "branch")):
            hit, total = figures.get(kind, (0, 0))
            row[2 * index] += hit
            row[2 * index + 1] += total
    out = [f"coverage of {count} passed tests, merged in {merged}", "", f"{'unit':<10} {'lines':>22} {'branches':>22}"]
    rows = sorted(units.items()) + [("total", [*totals["line"], *totals["branch"]])]
    for unit, row in rows:
        cells = [f"{percent(row[i], row[i + 1]):6.1f} % ({row[i]} of {row[i + 1]})" for i in (0, 2)]
        out.append(f"{unit:<10} {cells[0]:>22} {cells[1]:>22}")
    for waiver in waivers:
        out.append(f"excluded {waiver['file']} lines {waiver['first']}-{waiver['last']}: {waiver['points']} points")

    checks = []
    for unit, row in rows:
        if not row[1] and not row[3]:
            checks.append(f"{unit} has no coverage point in the data")
        for index, kind in enumerate(("line", "branch")):
            figure = percent(row[2 * index], row[2 * index + 1])
            minimum, reason = EXCEPTED.get((unit, kind), (args.min, None))
            minimum = min(minimum, args.min)
            if minimum < args.min:
                out.append(f"excepted: {unit} {kind} coverage held to {minimum:g} %, {reason}")
                if figure >= args.min:
                    checks.append(f"{unit} {kind} coverage {figure:.1f} % meets {args.min:g} %, drop its exception")
            if row[2 * index + 1] and figure < minimum:
                checks.append(f"{unit} {kind} coverage {figure:.1f} % is below {minimum:g} %")

    table, problems = cover_bins(bins, exclusions)
    problems += checks
    out += [""] + table
    missed = sorted(point[1:] for point in kept.values() if not point[0])
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for path, line, kind in missed:
            with open(path, encoding="utf-8", errors="replace") as source:
                text = source.read().splitlines()[line - 1].strip()
            handle.write(f"{path}:{line} {kind}: {text}\n")
    for waiver in waivers:
        if not waiver["points"]:
            problems.append(f"{waiver['where']}: exclusion matches no coverage point")
        if waiver["hit"]:
            problems.append(f"{waiver['where']}: excluded as unreachable, but reached")
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))
    print(f"not reached: {len(missed)} points, listed in {os.path.join(args.out, 'uncovered.txt')}")
    return problems


def main():
    parser = argparse.ArgumentParser(description="Merges and checks the coverage of a test run in Verilator.")
    parser.add_argument("runs", help="folder of the test run, with results.txt")
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--rtl", nargs="+", default=["rtl/sqs_eru.f", "rtl/sqs_vqm.f"],
                        help="file lists of the measured RTL")
    parser.add_argument("--waivers", default="rtl/lint/coverage.vlt")
    parser.add_argument("--bin-exclusions", default="dv/cov/excluded_bins.txt")
    parser.add_argument("--min", type=float, default=90.0, help="required line and branch coverage, %%")
    args = parser.parse_args()
    try:
        problems = report(args)
    except (Failure, OSError, KeyError, ValueError) as error:
        problems = [str(error)]
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
