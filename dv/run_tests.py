#!/usr/bin/env python3
import argparse
import atexit
import concurrent.futures
import contextlib
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading
import time

SIZES = ("NUM_TAGS", "NUM_IOQ", "NUM_DMA", "NUM_VF")
PASS_LINE = re.compile(r"^PASS\b", re.MULTILINE)
FIGURE_LINE = re.compile(r"^FIGURE (\S+) (-?[0-9]+(?:\.[0-9]+)?) (\S+)$")
BOUNDS = {"max": "at most", "min": "at least", "within": "within"}


class Slots:
    """Job slots of the make that started the runner, or of a jobserver of its
    own with JOBS slots. The makes of the builds take their compile jobs from
    it too, so that test, coverage and their builds share one limit."""

    def __init__(self, jobs):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            self.fifo = os.open(match.group(1), os.O_RDWR)
        else:
            folder = tempfile.mkdtemp(prefix="slots")
            atexit.register(shutil.rmtree, folder, True)
            os.mkfifo(os.path.join(folder, "fifo"))
            self.fifo = os.open(os.path.join(folder, "fifo"), os.O_RDWR)
            os.write(self.fifo, b"+" * (jobs - 1))
            os.environ["MAKEFLAGS"] = f"-j{jobs} --jobserver-auth=fifo:{os.path.join(folder, 'fifo')}"
        self.own = threading.Lock()

    # the runner's own slot first, as every client of a jobserver has one
    @contextlib.contextmanager
    def taken(self):
        if self.own.acquire(blocking=False):
            try:
                yield
            finally:
                self.own.release()
            return
        token = os.read(self.fifo, 1)
        try:
            yield
        finally:
            os.write(self.fifo, token)


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3:
                sys.exit(f"{path}:{number}: a test needs a name, a top and its sources")
            tests.append(
                {"name": words[0], "top": words[1], "sources": words[2].split(","), "options": words[3:]}
            )
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"{path}: names used twice: {' '.join(duplicates)}")
    return tests


# a test's own seed=N option overrides SEED for that entry
def seed_of(test, default):
    for option in test["options"]:
        key, _, value = option.partition("=")
        if key == "seed":
            return int(value)
    return default


def read_targets(path):
    """Figures that a test must print, each with its bound from the requirements or none."""
    targets = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) == 3 and words[2] == "-":
                bound = None
            elif len(words) == 4 and words[2] in BOUNDS:
                try:
                    bound = (words[2], float(words[3]))
                except ValueError:
                    sys.exit(f"{path}:{number}: '{words[3]}' is not a number")
            else:
                sys.exit(f"{path}:{number}: a line needs a test, a figure and a bound "
                         "('max N', 'min N', 'within N' or '-')")
            targets.setdefault(words[0], {})[words[1]] = bound
    return targets


def meets(value, bound):
    kind, limit = bound
    if kind == "max":
        return value <= limit
    if kind == "min":
        return value >= limit
    return abs(value) <= limit


def gather_figures(test, text):
    """Reads the FIGURE lines of a log; returns why the test fails on them, or ''."""
    test["figures"] = []
    problems = []
    seen = set()
    for line in text.splitlines():
        if not line.startswith("FIGURE"):
            continue
        match = FIGURE_LINE.match(line.rstrip())
        if not match:
            problems.append(f"unreadable figure line '{line.strip()}'")
            continue
        name, value, unit = match.groups()
        if name in seen:
            problems.append(f"figure {name} printed twice")
            continue
        seen.add(name)
        test["figures"].append((name, value, unit))
        bound = test["targets"].get(name)
        if bound and not meets(float(value), bound):
            problems.append(f"{name} is {value} {unit}, the requirement is {BOUNDS[bound[0]]} {bound[1]:g}")
    missing = [name for name in test["targets"] if name not in seen]
    if missing:
        problems.append(f"figures not printed: {' '.join(missing)}")
    return "; ".join(problems)


def sizes_of(test, args):
    sizes = dict(zip(SIZES, args.sizes))
    for option in test["options"]:
        key, _, value = option.partition("=")
        if key in SIZES:
            sizes[key] = value
    return "/".join(sizes[key] for key in SIZES if key in sizes)


def print_figures(tests, results, args):
    """The figures of the run as a Markdown table, with the test that measured each."""
    passed = {name: ok for name, ok, _, _ in results}
    rows = []
    for test in tests:
        for name, value, unit in test.get("figures", []):
            bound = test["targets"].get(name)
            requirement = f"{BOUNDS[bound[0]]} {bound[1]:g} {unit}" if bound else ""
            where = test["name"] if passed[test["name"]] else f"{test['name']} (failed)"
            rows.append((where, sizes_of(test, args), name, f"{value} {unit}", requirement))
    if not rows:
        return
    print(f"\nfigures of seed {args.seed} (sizes as tags/queues/engines)\n")
    print("| test | sizes | figure | measured | requirement |")
    print("| --- | --- | --- | --- | --- |")
    for row in rows:
        print("| " + " | ".join(row) + " |")


def split_options(test, args):
    """The compile part (sources, defines, start values) and the run part (plusargs) of a test."""
    seed = seed_of(test, args.seed)
    sizes = dict(zip(SIZES, args.sizes))
    compile_part, run_part = [], []
    for option in test["options"]:
        key, _, value = option.partition("=")
        if key in SIZES:
            sizes[key] = value
        elif key == "random_init":
            fields = {"top": test["top"], "seed": seed, "module": value}
            compile_part += shlex.split(os.environ.get("SIM_RANDOM_INIT", "").format(**fields))
        elif key in ("known_issue", "known_issue_verilator", "seed"):
            pass
        elif option.startswith("-D"):
            compile_part.append(option)
        elif option.startswith("+"):
            run_part.append(option)
        else:
            raise ValueError(f"unknown option {option}")
    sources = []
    for source in test["sources"]:
        path = os.path.join(args.root, source)
        sources += ["-F", path] if source.endswith(".f") else [path]
    compile_part = sources + compile_part + [f"-DSQS_{key}={value}" for key, value in sizes.items()]
    return compile_part, run_part + [f"+seed={seed}"]


def command_for(test, args, build=None):
    compile_part, run_part = split_options(test, args)
    fields = {"top": test["top"], "seed": seed_of(test, args.seed), "build": build}
    command = shlex.split(os.environ["SIM_RUN"].format(**fields))
    return command + run_part if build else command + compile_part + run_part


def run_logged(command, log, cwd, timeout):
    """Exit code of a command, its output in log; None after a time-out."""
    with open(log, "w", encoding="utf-8") as handle:
        try:
            return subprocess.run(
                command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, timeout=timeout, check=False,
            ).returncode
        except subprocess.TimeoutExpired:
            return None


def run(test, args, build=None):
    folder = os.path.join(args.out, test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    log = os.path.join(folder, "sim.log")
    try:
        command = command_for(test, args, build)
    except ValueError as error:
        return test["name"], False, str(error), 0.0
    with open(os.path.join(folder, "command"), "w", encoding="utf-8") as handle:
        handle.write(shlex.join(command) + "\n")
    with args.slots.taken():
        start = time.monotonic()
        code = run_logged(command, log, folder, args.timeout)
        seconds = time.monotonic() - start
    if code is None:
        return test["name"], False, f"timed out after {args.timeout} s", seconds
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    problem = gather_figures(test, text)
    if code != 0:
        return test["name"], False, f"exit code {code}, see {log}", seconds
    if not PASS_LINE.search(text):
        return test["name"], False, f"no PASS line, see {log}", seconds
    if problem:
        return test["name"], False, f"{problem}, see {log}", seconds
    return test["name"], True, "", seconds


def source_bytes(path):
    """Size of a source, or of every file that a list names, lists within it included."""
    if not path.endswith(".f"):
        return os.path.getsize(path)
    folder, total = os.path.dirname(path), 0
    with open(path, encoding="utf-8") as handle:
        for words in (line.split() for line in handle):
            if words[:1] == ["-F"]:
                total += source_bytes(os.path.join(folder, words[1]))
            elif words and not words[0].startswith(("-", "+")):
                total += source_bytes(os.path.join(folder, words[0]))
    return total


def group_builds(tests, args):
    """Tests that differ only in their plusargs and seed share one build."""
    groups = {}
    for test in tests:
        compile_part = tuple(split_options(test, args)[0])
        groups.setdefault((test["top"], compile_part), []).append(test)
    builds = []
    for (top, compile_part), group in groups.items():
        words = [top] + [word.partition("=")[2] or word for word in compile_part if word.startswith("-D")]
        name = re.sub(r"[^A-Za-z0-9]+", "_", "_".join(words)).lower()
        taken, base, count = {build["name"] for build in builds}, name, 2
        while name in taken:
            name, count = f"{base}_{count}", count + 1
        sizes = [int(word.partition("=")[2]) for word in compile_part if word.startswith("-DSQS_NUM_")]
        source = sum(source_bytes(os.path.join(args.root, path)) for path in group[0]["sources"])
        builds.append({"name": name, "top": top, "compile": list(compile_part), "tests": group,
                       "weight": (source, sizes, len(group))})
    # The largest sources and sizes first, so that the small builds and their
    # tests fill the time that those take.
    return sorted(builds, key=lambda build: build["weight"], reverse=True)


def build_and_queue(build, args, runner):
    folder = os.path.join(args.builds, build["name"])
    os.makedirs(folder, exist_ok=True)
    fields = {"top": build["top"], "build": folder}
    command = shlex.split(os.environ["SIM_BUILD"].format(**fields)) + build["compile"]
    command += [word for top, _, word in map(lambda item: item.partition("="), args.build_option)
                if top == build["top"]]
    log = os.path.join(folder, "build.log")
    with args.slots.taken():
        start = time.monotonic()
        code = run_logged(command, log, folder, args.build_timeout)
        seconds = time.monotonic() - start
    state = "built" if code == 0 else "timed out" if code is None else f"FAILED ({code})"
    print(f"{state} {build['name']} ({seconds:.0f} s, {len(build['tests'])} tests)", flush=True)
    if code != 0:
        reason = f"build {build['name']} {state}, see {log}"
        return [runner.submit(lambda test: (test["name"], False, reason, 0.0), test) for test in build["tests"]]
    return [runner.submit(run, test, args, folder) for test in build["tests"]]


def run_all(tests, args):
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runner:
        if not os.environ.get("SIM_BUILD"):
            futures = [runner.submit(run, test, args) for test in tests]
        else:
            builds = group_builds(tests, args)
            print(f"{len(tests)} tests in {len(builds)} builds", flush=True)
            with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.build_slots)) as builder:
                queued = [builder.submit(build_and_queue, build, args, runner) for build in builds]
            futures = [future for batch in queued for future in batch.result()]
        done = {future.result()[0]: future.result() for future in futures}
    return [done[test["name"]] for test in tests]


def main():
    parser = argparse.ArgumentParser(description="Runs the tests of a test list.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--test", action="append", default=[], help="run only these tests (patterns)")
    parser.add_argument("--skip", action="append", default=[], help="leave these tests out (patterns)")
    parser.add_argument("--only-sizes", action="append", default=[], metavar="TAGS:IOQ:DMA")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sizes", nargs=3, default=["1024", "64", "4"], metavar=SIZES[:3])
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="job slots without a make jobserver")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--targets", help="figures each test must print, with their bounds")
    parser.add_argument("--builds", help="folder of the shared builds, when SIM_BUILD is set")
    parser.add_argument("--build-slots", type=int, default=2, help="builds at a time")
    parser.add_argument("--build-option", action="append", default=[], metavar="TOP=WORD",
                        help="one more build option for the builds of a top")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    args = parser.parse_args()

    args.root = os.getcwd()
    args.out = os.path.abspath(args.out)
    args.builds = os.path.abspath(args.builds or os.path.join(args.out, "build"))
    tests = read_list(args.list)
    names = [test["name"] for test in tests]
    unknown = [pattern for pattern in args.test + args.skip if not fnmatch.filter(names, pattern)]
    if unknown:
        sys.exit(f"not in {args.list}: {' '.join(unknown)}")
    targets = read_targets(args.targets) if args.targets else {}
    unknown = sorted(set(targets) - set(names))
    if unknown:
        sys.exit(f"{args.targets} names tests not in {args.list}: {' '.join(unknown)}")

    def matches(test, patterns):
        return any(fnmatch.fnmatchcase(test["name"], pattern) for pattern in patterns)

    tests = [test for test in tests if (not args.test or matches(test, args.test)) and not matches(test, args.skip)]
    if args.only_sizes:
        tests = [test for test in tests if sizes_of(test, args).replace("/", ":") in args.only_sizes]
    for test in tests:
        test["targets"] = targets.get(test["name"], {})

    os.makedirs(args.out, exist_ok=True)
    args.slots = Slots(max(1, args.jobs))
    results = run_all(tests, args)
    with open(os.path.join(args.out, "results.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{name} {'pass' if passed else 'fail'} {seconds:.1f}\n"
                          for name, passed, _, seconds in results)

    # a test marked known_issue is listed in the README's known issues; its failure is
    # reported but does not fail the run, and a pass is reported so the mark can go;
    # known_issue_verilator does the same in the shared builds of the coverage run only
    marks = {"known_issue"} | ({"known_issue_verilator"} if os.environ.get("SIM_BUILD") else set())
    known = {test["name"] for test in tests if marks & set(test["options"])}
    failed = 0
    for name, passed, reason, seconds in results:
        if name in known:
            word = "PASS (marked known_issue)" if passed else "KNOWN-ISSUE"
        else:
            word = "PASS" if passed else "FAIL"
            failed += 0 if passed else 1
        print(f"{word} {name} ({seconds:.1f} s){'' if passed else ': ' + reason}")
    passed = sum(1 for result in results if result[1])
    print(f"{len(known & {r[0] for r in results if not r[1]})} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    print_figures(tests, results, args)
    return 0 if results and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
