#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import functools
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import PASS_LINE, SIZES, read_list, seed_of  # noqa: E402

UNITS = ("tag", "qctx", "tdn", "dmq", "rst", "evt", "csr", "eru")
CODE_TYPES = ("line", "branch")
# Verilator files the arms of else-if chains and case items as line points, so
# branches are told by the kind of point instead
BRANCH_KINDS = ("if", "else", "elsif", "case", "cond_then", "cond_else")
COVER_TYPES = ("user", "covergroup")
WAIVER_LINE = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?\s*$')

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "-Wno-fatal", "-o", "sim",
]


class Build:
    def __init__(self, name, top, sources, defines):
        self.name = name
        self.top = top
        self.sources = sources
        self.defines = defines
        self.tests = []
        self.ok = False
        self.seconds = 0.0


def sizes_of(test, default_sizes):
    sizes = dict(zip(SIZES, default_sizes))
    for option in test["options"]:
        key, _, value = option.partition("=")
        if key in SIZES:
            sizes[key] = value
    return sizes


def split_options(test, default_sizes):
    defines, plusargs = [], []
    for option in test["options"]:
        key = option.partition("=")[0]
        # Verilator can start only the whole model from random values, the testbench
        # included, and the testbenches expect their own signals to start at zero.
        # A random_init test therefore runs from zero here, on its own seed.
        if key in SIZES or key in ("random_init", "known_issue", "seed"):
            continue
        if option.startswith("-D"):
            defines.append(option)
        elif option.startswith("+"):
            plusargs.append(option)
        else:
            raise ValueError(f"{test['name']}: unknown option {option}")
    defines += [f"-DSQS_{key}={value}" for key, value in sizes_of(test, default_sizes).items()]
    return defines, plusargs


def group_builds(tests, default_sizes):
    builds = {}
    for test in tests:
        defines, plusargs = split_options(test, default_sizes)
        key = (test["top"], tuple(test["sources"]), tuple(defines))
        if key not in builds:
            words = [test["top"]] + [define[2:].replace("SQS_NUM_", "").replace("=", "") for define in defines]
            name = re.sub(r"[^A-Za-z0-9]+", "_", "_".join(words)).lower()
            taken = {build.name for build in builds.values()}
            suffix = 2
            while name in taken:
                name = f"{name}_{suffix}"
                suffix += 1
            builds[key] = Build(name, test["top"], test["sources"], defines)
        builds[key].tests.append((test, plusargs))
    return list(builds.values())


def list_files(path, seen=None):
    seen = set() if seen is None else seen
    folder = os.path.dirname(path)
    files = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("//", 1)[0].split("#", 1)[0].split()
            if not words or words[0].startswith(("+", "-D")):
                continue
            if words[0] in ("-F", "-f"):
                nested = os.path.normpath(os.path.join(folder, words[1]))
                if nested not in seen:
                    seen.add(nested)
                    files += list_files(nested, seen)
            elif not words[0].startswith("-"):
                files.append(os.path.normpath(os.path.join(folder, words[0])))
    return files


# largest first: most source files, then the most tags and queues
def build_weight(build):
    files = sum(len(list_files(source)) if source.endswith(".f") else 1 for source in build.sources)
    sizes = [int(define.partition("=")[2]) for define in build.defines if define.startswith("-DSQS_NUM_")]
    return files, sizes


def run_logged(command, log, cwd, timeout):
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(shlex.join(command) + "\n\n")
        handle.flush()
        try:
            return subprocess.run(
                command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, timeout=timeout, check=False,
            ).returncode
        except subprocess.TimeoutExpired:
            return None


def build_one(build, args):
    # the folder is kept between runs, so an unchanged build only relinks
    folder = os.path.join(args.out, "build", build.name)
    os.makedirs(folder, exist_ok=True)
    sim = os.path.join(folder, "sim")
    if os.path.exists(sim):
        os.remove(sim)
    command = VERILATOR + ["-j", str(args.build_jobs), "--Mdir", folder, "--top-module", build.top]
    for source in build.sources:
        command += ["-F", source] if source.endswith(".f") else [source]
    command += build.defines
    start = time.monotonic()
    code = run_logged(command, os.path.join(folder, "build.log"), args.root, args.build_timeout)
    build.seconds = time.monotonic() - start
    build.ok = code == 0 and os.path.isfile(sim)
    return build


def run_one(build, test, plusargs, args):
    folder = os.path.join(args.out, "run", test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    seed = seed_of(test, args.seed)
    command = [os.path.join(args.out, "build", build.name, "sim")] + plusargs
    command += [f"+seed={seed}", f"+verilator+seed+{max(1, seed)}", "+verilator+coverage+file+coverage.dat"]
    log = os.path.join(folder, "sim.log")
    start = time.monotonic()
    code = run_logged(command, log, folder, args.timeout)
    seconds = time.monotonic() - start
    if code is None:
        return test["name"], False, f"timed out after {args.timeout} s", seconds
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if code != 0:
        return test["name"], False, f"exit code {code}, see {log}", seconds
    if not PASS_LINE.search(text):
        return test["name"], False, f"no PASS line, see {log}", seconds
    if not os.path.isfile(os.path.join(folder, "coverage.dat")):
        return test["name"], False, "no coverage.dat written", seconds
    return test["name"], True, "", seconds


def run_all(builds, args):
    # The largest build comes first and takes every core, and the small ones
    # compile beside it, so that the tests of the small builds are done by the
    # time the large one is.
    results = []
    with concurrent.futures.ThreadPoolExecutor(2) as builder, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as runner:
        pending = {builder.submit(build_one, build, args) for build in builds}
        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                value = future.result()
                if isinstance(value, Build):
                    build = value
                    state = "built" if build.ok else "FAILED to build"
                    print(f"{state} {build.name} ({build.seconds:.0f} s, {len(build.tests)} tests)", flush=True)
                    build.tests.sort(key=lambda item: args.durations.get(item[0]["name"], 0.0), reverse=True)
                    for test, plusargs in build.tests:
                        if build.ok:
                            pending.add(runner.submit(run_one, build, test, plusargs, args))
                        else:
                            log = os.path.join(args.out, "build", build.name, "build.log")
                            results.append((test["name"], False, f"build {build.name} failed, see {log}", 0.0))
                    continue
                name, passed, reason, seconds = value
                print(f"{'PASS' if passed else 'FAIL'} {name} ({seconds:.1f} s){'' if passed else ': ' + reason}",
                      flush=True)
                results.append(value)
    return results


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = {}
            for item in key.split("\001"):
                name, _, value = item.partition("\002")
                if name:
                    fields[name] = value
            fields["f"] = os.path.normpath(fields.get("f", ""))
            points.append((fields, int(count)))
    return points


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# assertions and their helpers, between `ifndef SYNTHESIS and its `endif
def checker_lines(path):
    lines, stack = set(), []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            word = words[0] if words else ""
            if word in ("`ifdef", "`ifndef"):
                synthesis = len(words) > 1 and words[1] == "SYNTHESIS"
                stack.append(word == "`ifndef" if synthesis else None)
            elif word == "`else" and stack and stack[-1] is not None:
                stack[-1] = not stack[-1]
            if any(stack):
                lines.add(number)
            if word == "`endif" and stack:
                stack.pop()
    return lines


def digests(paths):
    result = {}
    for path in paths:
        with open(path, "rb") as handle:
            result[path] = hashlib.sha1(handle.read()).hexdigest()
    return result


def has_logic(path):
    checker = checker_lines(path)
    with open(path, encoding="utf-8", errors="replace") as handle:
        return any(re.match(r"\s*always", text) for number, text in enumerate(handle, 1)
                   if number not in checker)


def read_waivers(path):
    waivers, reason, problems = [], [], []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            line = text.strip()
            if line.startswith("//"):
                reason.append(line[2:].strip())
                continue
            # a reason covers the exclusions right below it, up to a blank line
            if not line or line.startswith("`verilator_config"):
                reason = []
                continue
            match = WAIVER_LINE.match(line)
            if not match:
                problems.append(f"{path}:{number}: not a coverage_off line with -file and -lines")
            elif not reason:
                problems.append(f"{path}:{number}: exclusion without a reason on the lines above")
            else:
                first = int(match.group(2))
                last = int(match.group(3) or first)
                waivers.append({"where": f"{path}:{number}", "file": match.group(1), "first": first,
                                "last": last, "reason": " ".join(reason), "points": 0, "hit": 0})
    return waivers, problems


# cover bins left out, one a line: the bin's name (cg.point.bin, with * and ?), then the reason
def read_bin_exclusions(path):
    exclusions, problems = [], []
    if not os.path.isfile(path):
        return exclusions, [f"{path}: not found"]
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            line = text.split("#", 1)[0].strip()
            if not line:
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                problems.append(f"{path}:{number}: exclusion of {name} without a reason")
                continue
            exclusions.append({"where": f"{path}:{number}", "pattern": name, "reason": reason.strip(),
                               "bins": 0, "hit": 0})
    return exclusions, problems


def waiver_for(waivers, path, lines):
    for waiver in waivers:
        inside = all(waiver["first"] <= line <= waiver["last"] for line in lines)
        if inside and fnmatch.fnmatch(path, waiver["file"]):
            return waiver
    return None


def unit_of(path):
    words = os.path.splitext(os.path.basename(path))[0].split("_")
    if len(words) > 1 and words[0] == "sqs" and words[1] in UNITS:
        return "sqs_" + words[1]
    return "common"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    spans, numbers = [], sorted(numbers)
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def analyse(points, rtl_files, waivers):
    lines, branches, checker = {}, {}, {}
    covers = []
    for path in rtl_files:
        lines[path], branches[path] = {}, {}
        checker[path] = checker_lines(path)
    dropped = 0
    for fields, count in points:
        kind, path = fields.get("t"), fields["f"]
        if kind in COVER_TYPES:
            if fields.get("bin_type") not in ("ignore", "illegal"):
                covers.append((fields, count))
            continue
        if kind not in CODE_TYPES or path not in lines:
            continue
        start = int(fields.get("l", 0))
        if start in checker[path]:
            dropped += 1
            continue
        span = span_lines(fields) or {start}
        waiver = waiver_for(waivers, path, span)
        if waiver:
            waiver["path"] = path
            waiver["points"] += 1
            waiver["hit"] += count > 0
            continue
        for line in span:
            if line in checker[path] or waiver_for(waivers, path, [line]):
                continue
            lines[path][line] = lines[path].get(line, False) or count > 0
        if fields.get("o") in BRANCH_KINDS:
            key = (start, fields.get("n"), fields.get("o"))
            branches[path][key] = branches[path].get(key, False) or count > 0
    return lines, branches, covers, dropped


# greedy order of the passed tests by the lines and branches each adds to those before it
def rank(results, rtl_files, args):
    sets, seconds = {}, {}
    for name, passed, _, duration in results:
        if not passed:
            continue
        path = os.path.join(args.out, "run", name, "coverage.dat")
        lines, branches, _, _ = analyse(read_points(path), rtl_files, [])
        keys = {("line", path, line) for path in lines for line, hit in lines[path].items() if hit}
        keys |= {("branch", path, key) for path in branches for key, hit in branches[path].items() if hit}
        sets[name], seconds[name] = keys, duration
    out, seen = [], set()
    while sets:
        name = max(sorted(sets), key=lambda test: len(sets[test] - seen))
        new = sets.pop(name) - seen
        added = [sum(1 for key in new if key[0] == kind) for kind in CODE_TYPES]
        out.append(f"{name:<28} {added[0]:>6} {added[1]:>6} {seconds[name]:8.1f}")
        seen |= new
    header = f"{'test':<28} {'+lines':>6} {'+brnch':>6} {'seconds':>8}"
    return [header] + out


@functools.lru_cache(maxsize=None)
def source_lines(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def source_text(path, line):
    text = source_lines(path)
    return text[line - 1].strip() if 0 < line <= len(text) else ""


def report(lines, branches, covers, dropped, waivers, exclusions):
    out = []
    table = []
    totals = [0, 0, 0, 0]
    by_unit = {}
    for path in sorted(lines):
        line_hit = sum(lines[path].values())
        branch_hit = sum(branches[path].values())
        row = [line_hit, len(lines[path]), branch_hit, len(branches[path])]
        unit = by_unit.setdefault(unit_of(path), [0, 0, 0, 0])
        for index, value in enumerate(row):
            unit[index] += value
            totals[index] += value
        table.append((path, row))

    def cell(hit, total):
        share = f"{percent(hit, total):6.1f}%" if total else "      -"
        return f"{share} {hit:>5}/{total:<5}"

    def fmt(name, row):
        return f"{name:<28} {cell(row[0], row[1])} {cell(row[2], row[3])}"

    header = f"{'':<28} {'lines':>19} {'branches':>19}"
    out += [header]
    out += [fmt(path, row) for path, row in table if row[1] or row[3]]
    out += ["", header]
    out += [fmt(unit, by_unit[unit]) for unit in sorted(by_unit)]
    out += [fmt("total", totals), ""]
    empty = [path for path, row in table if not row[1] and not row[3]]
    if empty:
        out.append(f"no coverage points in: {' '.join(empty)}")
    out.append(f"checker code (`ifndef SYNTHESIS) left out: {dropped} points")
    for waiver in waivers:
        path = waiver.get("path", waiver["file"])
        where = f"{waiver['first']}" if waiver["first"] == waiver["last"] else f"{waiver['first']}-{waiver['last']}"
        text = source_text(path, waiver["first"]) if "path" in waiver else ""
        out.append(f"excluded {path}:{where} ({waiver['points']} points): {text}")

    out += cover_report(covers, exclusions)
    missed = []
    for path in sorted(lines):
        for first, last in ranges(line for line, hit in lines[path].items() if not hit):
            where = f"{first}" if first == last else f"{first}-{last}"
            missed.append(f"{path}:{where} line: {source_text(path, first)}")
        for (start, _, kind), hit in sorted(branches[path].items(), key=lambda item: item[0][0]):
            if not hit:
                missed.append(f"{path}:{start} {kind}: {source_text(path, start)}")
    return out, totals, missed


def bin_name(fields):
    return fields.get("h") or f"{fields.get('f')}:{fields.get('l')} {fields.get('o', '')}"


# a bin's name is covergroup.point.bin, and the point is the first two parts
def point_of(name):
    return ".".join(name.split(".")[:2])


def merge_bins(covers, exclusions):
    bins = {}
    for fields, count in covers:
        name = bin_name(fields)
        bins[name] = bins.get(name, 0) + count
    excluded = {}
    for name, count in bins.items():
        for exclusion in exclusions:
            if fnmatch.fnmatchcase(name, exclusion["pattern"]):
                exclusion["bins"] += 1
                exclusion["hit"] += count > 0
                excluded[name] = exclusion
                break
    return bins, excluded


def cover_report(covers, exclusions):
    bins, excluded = merge_bins(covers, exclusions)
    points = {}
    for name, count in bins.items():
        row = points.setdefault(point_of(name), [0, 0, 0])
        if name in excluded:
            row[2] += 1
        else:
            row[0] += count > 0
            row[1] += 1
    out = ["", f"{'cover point':<40} {'hit':>5} {'of':>5} {'excluded':>9}"]
    for point in sorted(points):
        hit, total, left_out = points[point]
        out.append(f"{point:<40} {hit:>5} {total:>5} {left_out:>9}")
    hit = sum(row[0] for row in points.values())
    total = sum(row[1] for row in points.values())
    out.append(f"cover bins: {hit} of {total} hit ({percent(hit, total):.1f}%), {len(excluded)} excluded")
    for name in sorted(bins):
        if bins[name] == 0 and name not in excluded:
            out.append(f"  not hit: {name}")
    for name in sorted(excluded):
        out.append(f"  excluded: {name} ({excluded[name]['reason']})")
    return out


def read_durations(path):
    durations = {}
    if os.path.isfile(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    durations[words[0]] = float(words[1])
    return durations


def measure(args, rtl_files):
    tests = read_list(args.list)
    names = [test["name"] for test in tests]
    unknown = [pattern for pattern in args.test + args.skip if not fnmatch.filter(names, pattern)]
    if unknown:
        sys.exit(f"not in {args.list}: {' '.join(unknown)}")

    def matches(test, patterns):
        return any(fnmatch.fnmatchcase(test["name"], pattern) for pattern in patterns)

    if args.test:
        tests = [test for test in tests if matches(test, args.test)]
    tests = [test for test in tests if not matches(test, args.skip)]
    if args.only_sizes:
        tests = [test for test in tests
                 if ":".join(sizes_of(test, args.sizes).values()) in args.only_sizes]
    try:
        builds = group_builds(tests, args.sizes)
    except ValueError as error:
        sys.exit(str(error))
    builds.sort(key=build_weight, reverse=True)

    os.makedirs(args.out, exist_ok=True)
    with open(args.sources_file, "w", encoding="utf-8") as handle:
        handle.writelines(f"{digest} {path}\n" for path, digest in digests(rtl_files).items())
    shutil.rmtree(os.path.join(args.out, "run"), ignore_errors=True)
    print(f"coverage: {len(tests)} tests in {len(builds)} builds", flush=True)
    results = run_all(builds, args)

    # a known issue fails as in make test, without failing the target
    known = {test["name"] for test in tests if "known_issue" in test["options"]}
    for name, passed, _, _ in results:
        if name in known:
            print(f"known issue {name}: {'passed, the mark can go' if passed else 'failed as listed'}")
    args.durations.update({name: seconds for name, passed, _, seconds in results if passed})
    with open(args.durations_file, "w", encoding="utf-8") as handle:
        handle.writelines(f"{name} {seconds:.1f}\n" for name, seconds in sorted(args.durations.items()))

    dats = sorted(os.path.join(args.out, "run", name, "coverage.dat") for name, passed, _, _ in results if passed)
    if not dats:
        sys.exit("coverage: no test passed, nothing to merge")
    merge_log = os.path.join(args.out, "merge.log")
    if run_logged(["verilator_coverage", "--write", args.merged] + dats, merge_log, args.root, None) != 0:
        sys.exit(f"coverage: merge failed, see {merge_log}")
    annotated = os.path.join(args.out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    run_logged(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", args.merged],
               os.path.join(args.out, "annotate.log"), args.root, None)
    return [f"{name}: {reason}" for name, passed, reason, _ in results if not passed and name not in known]


def check(lines, totals, waivers, rtl_files, covers, exclusions, args):
    problems = []
    bins, excluded = merge_bins(covers, [dict(exclusion, bins=0, hit=0) for exclusion in exclusions])
    if not bins:
        problems.append("no cover points in the coverage data")
    missed = sorted(name for name, count in bins.items() if count == 0 and name not in excluded)
    if missed:
        problems.append(f"{len(missed)} cover bins neither hit nor excluded (listed above)")
    for exclusion in exclusions:
        if exclusion["bins"] == 0:
            problems.append(f"{exclusion['where']}: exclusion matches no cover bin")
        if exclusion["hit"]:
            problems.append(f"{exclusion['where']}: excluded bin {exclusion['pattern']} was hit")
    for waiver in waivers:
        if waiver["points"] == 0:
            problems.append(f"{waiver['where']}: exclusion matches no coverage point")
        if waiver["hit"]:
            problems.append(f"{waiver['where']}: excluded as unreachable, but reached")
    if os.path.isfile(args.sources_file):
        with open(args.sources_file, encoding="utf-8") as handle:
            measured = dict(reversed(line.split()) for line in handle if line.strip())
        now = digests(rtl_files)
        changed = sorted(path for path in rtl_files if measured.get(path) != now[path])
        if changed:
            problems.append(f"changed since the tests were built, lines may not match: {' '.join(changed)}")
    for path in rtl_files:
        if not lines[path] and has_logic(path):
            problems.append(f"{path} holds logic but no test reached it")
    for name, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if percent(hit, total) < args.min:
            problems.append(f"{name} coverage {percent(hit, total):.1f}% is below {args.min:g}%")
    return problems


def main():
    parser = argparse.ArgumentParser(description="Measures line and branch coverage of the RTL in Verilator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--rtl", default="rtl/sqs_eru.f", help="file list of the measured RTL")
    parser.add_argument("--waivers", default="rtl/lint/coverage.vlt")
    parser.add_argument("--bin-exclusions", default="dv/cov/excluded_bins.txt",
                        help="cover bins left out, each with its reason")
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--test", action="append", default=[], help="run only these tests (patterns)")
    parser.add_argument("--skip", action="append", default=[], help="leave these tests out (patterns)")
    parser.add_argument("--only-sizes", action="append", default=[], metavar="TAGS:IOQ:DMA",
                        help="run only the tests at these sizes")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sizes", nargs=3, default=["1024", "64", "4"], metavar=SIZES[:3])
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-jobs", type=int, default=0, help="compile jobs of one build, 0 for --jobs")
    parser.add_argument("--min", type=float, default=90.0, help="required line and branch coverage, %%")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    parser.add_argument("--report-only", action="store_true", help="report the last run again")
    parser.add_argument("--rank", action="store_true", help="order the tests by what each adds, in rank.txt")
    args = parser.parse_args()
    args.root = os.getcwd()
    args.out = os.path.abspath(args.out)
    args.build_jobs = args.build_jobs or args.jobs
    args.merged = os.path.join(args.out, "merged.dat")
    args.sources_file = os.path.join(args.out, "sources.txt")
    args.durations_file = os.path.join(args.out, "durations.txt")
    args.durations = read_durations(args.durations_file)
    start = time.monotonic()

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            sys.exit(f"coverage: {tool} not found")
    waivers, problems = read_waivers(args.waivers)
    exclusions, bin_problems = read_bin_exclusions(args.bin_exclusions)
    problems += bin_problems
    rtl_files = [path for path in list_files(args.rtl) if path.endswith((".sv", ".v"))]
    if not args.report_only:
        problems += measure(args, rtl_files)

    if args.rank:
        names = sorted(os.listdir(os.path.join(args.out, "run")))
        results = [(name, os.path.isfile(os.path.join(args.out, "run", name, "coverage.dat")), "",
                    args.durations.get(name, 0.0)) for name in names]
        with open(os.path.join(args.out, "rank.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(rank(results, rtl_files, args)) + "\n")
    lines, branches, covers, dropped = analyse(read_points(args.merged), rtl_files, waivers)
    out, totals, missed = report(lines, branches, covers, dropped, waivers, exclusions)
    problems = check(lines, totals, waivers, rtl_files, covers, exclusions, args) + problems

    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    print("\n".join(out))
    print(f"uncovered lines and branches: {os.path.join(args.out, 'uncovered.txt')}")
    print(f"coverage: {time.monotonic() - start:.0f} s")
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
