#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

SIZES = ("NUM_TAGS", "NUM_IOQ", "NUM_DMA", "NUM_VF")
PASS_LINE = re.compile(r"^PASS\b", re.MULTILINE)
FIGURE_LINE = re.compile(r"^FIGURE (\S+) (-?[0-9]+(?:\.[0-9]+)?) (\S+)$")
BOUNDS = {"max": "at most", "min": "at least", "within": "within"}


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


def command_for(test, args, root):
    seed = seed_of(test, args.seed)
    fields = {"top": test["top"], "seed": seed}
    command = shlex.split(os.environ["SIM_RUN"].format(**fields))
    sizes = dict(zip(SIZES, args.sizes))
    extra = []
    for option in test["options"]:
        key, _, value = option.partition("=")
        if key in SIZES:
            sizes[key] = value
        elif key == "random_init":
            fields["module"] = value
            extra += shlex.split(os.environ["SIM_RANDOM_INIT"].format(**fields))
        elif key in ("known_issue", "seed"):
            pass
        elif option.startswith(("-D", "+")):
            extra.append(option)
        else:
            raise ValueError(f"unknown option {option}")
    for source in test["sources"]:
        path = os.path.join(root, source)
        command += ["-F", path] if source.endswith(".f") else [path]
    command += [f"-DSQS_{key}={value}" for key, value in sizes.items()]
    command += extra + [f"+seed={seed}"]
    return command


def run(test, args, root):
    folder = os.path.join(args.out, test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    log = os.path.join(folder, "sim.log")
    try:
        command = command_for(test, args, root)
    except ValueError as error:
        return test["name"], False, str(error), 0.0
    with open(os.path.join(folder, "command"), "w", encoding="utf-8") as handle:
        handle.write(shlex.join(command) + "\n")
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            code = subprocess.run(
                command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, timeout=args.timeout, check=False,
            ).returncode
        except subprocess.TimeoutExpired:
            return test["name"], False, f"timed out after {args.timeout} s", args.timeout
    seconds = time.monotonic() - start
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


def main():
    parser = argparse.ArgumentParser(description="Runs the tests of a test list.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--test", action="append", default=[], help="run only these tests")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sizes", nargs=3, default=["1024", "64", "4"], metavar=SIZES[:3])
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--targets", help="figures each test must print, with their bounds")
    args = parser.parse_args()

    root = os.getcwd()
    args.out = os.path.abspath(args.out)
    tests = read_list(args.list)
    listed = {test["name"] for test in tests}
    if args.test:
        unknown = sorted(set(args.test) - {test["name"] for test in tests})
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(unknown)}")
        tests = [test for test in tests if test["name"] in args.test]
    targets = read_targets(args.targets) if args.targets else {}
    unknown = sorted(set(targets) - listed)
    if unknown:
        sys.exit(f"{args.targets} names tests not in {args.list}: {' '.join(unknown)}")
    for test in tests:
        test["targets"] = targets.get(test["name"], {})

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda test: run(test, args, root), tests))

    # a test marked known_issue is listed in the README's known issues; its failure is
    # reported but does not fail the run, and a pass is reported so the mark can go
    known = {test["name"] for test in tests if "known_issue" in test["options"]}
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
