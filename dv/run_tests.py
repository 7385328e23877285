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

SIZES = ("NUM_TAGS", "NUM_IOQ", "NUM_DMA")
PASS_LINE = re.compile(r"^PASS\b", re.MULTILINE)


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
    if code != 0:
        return test["name"], False, f"exit code {code}, see {log}", seconds
    if not PASS_LINE.search(text):
        return test["name"], False, f"no PASS line, see {log}", seconds
    return test["name"], True, "", seconds


def main():
    parser = argparse.ArgumentParser(description="Runs the tests of a test list.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--test", action="append", default=[], help="run only these tests")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sizes", nargs=3, default=["1024", "64", "4"], metavar=SIZES)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    args = parser.parse_args()

    root = os.getcwd()
    args.out = os.path.abspath(args.out)
    tests = read_list(args.list)
    if args.test:
        unknown = sorted(set(args.test) - {test["name"] for test in tests})
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(unknown)}")
        tests = [test for test in tests if test["name"] in args.test]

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
    return 0 if results and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
