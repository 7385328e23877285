#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<=!>])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1", "+ 2"),
    (r"- 1", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]
CONTROL = re.compile(r"valid|ready|state|phase|_req|_ack|done|start|busy|hold|silent|fence|clear|grant")


def candidates(path):
    lines = []
    in_check = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//", 1)[0]
            if "`ifndef SYNTHESIS" in code:
                in_check = True
            if in_check:
                if "`endif" in code:
                    in_check = False
                continue
            if re.search(r"^\s*(input|output|logic|localparam|parameter|typedef|import|module|end)", code):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS) and ("=" in code or "?" in code or "if" in code):
                lines.append(number)
    return lines


def mutate(text, pattern, replacement):
    code, sep, comment = text.partition("//")
    new = re.sub(pattern, replacement, code, count=1)
    return None if new == code else new + sep + comment


def ran_and_failed(log):
    # a kill is a failure seen while the test ran, never a build error or a time-out
    if not os.path.exists(log):
        return False
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if re.search(r": error:", text) and not re.search(r"^\s+Time: \d+", text, re.MULTILINE):
        return False
    return bool(re.search(r"^(FAIL \S+|\s+Time: \d+)", text, re.MULTILINE))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        return [row for row in csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w", encoding="utf-8", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    path = f"rtl/{args.unit}.sv"
    pool = [str(n) for n in candidates(path) if (path, str(n)) not in taken]
    picked = subprocess.run(
        ["shuf", "-n", str(len(pool)), f"--random-source={args.random_source}"],
        input="\n".join(pool) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()
    with open(path, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    added = 0
    for number in picked:
        if added == args.count:
            break
        old = text[int(number) - 1]
        for pattern, replacement in OPERATORS:
            new = mutate(old, pattern, replacement)
            if new is not None:
                break
        else:
            continue
        kind = "control" if CONTROL.search(old) else "data"
        rows.append({"id": f"m{len(rows) + 1:02d}", "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "old": old.strip(), "new": new.strip(), "test": args.test})
        added += 1
    write_table(rows)
    print(f"{added} rows added for {args.unit}")


def run(args):
    rows = [row for row in read_table() if not args.id or row["id"] in args.id]
    if not rows:
        sys.exit("no mutant selected")
    survivors = []
    for row in rows:
        copy = os.path.join("build/mutants", row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
        target = os.path.join(copy, row["file"])
        with open(target, encoding="utf-8") as handle:
            text = handle.read().splitlines(keepends=True)
        number = int(row["line"]) - 1
        if number >= len(text) or text[number].strip() != row["old"]:
            print(f"GONE {row['id']}: line {row['line']} of {row['file']} no longer holds the drawn text")
            survivors.append(row["id"])
            continue
        indent = text[number][: len(text[number]) - len(text[number].lstrip())]
        text[number] = indent + row["new"] + "\n"
        with open(target, "w", encoding="utf-8") as handle:
            handle.writelines(text)
        result = subprocess.run(["make", "-s", "test", f"TEST={row['test']}", f"SEED={args.seed}"],
                                cwd=copy, capture_output=True, text=True)
        log = result.stdout + result.stderr
        with open(os.path.join(copy, "mutant.log"), "w", encoding="utf-8") as handle:
            handle.write(log)
        if result.returncode == 0:
            print(f"SURVIVED {row['id']} ({row['test']})")
            survivors.append(row["id"])
        elif ran_and_failed(os.path.join(copy, "build/test", row["test"], "sim.log")):
            print(f"KILLED {row['id']} ({row['test']})")
        else:
            print(f"ERROR {row['id']}: the run did not end in a test failure, see {copy}/mutant.log")
            survivors.append(row["id"])
    print(f"{len(rows) - len(survivors)} passed, {len(survivors)} failed")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser(description="Draws and runs one-line RTL mutants.")
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("draw")
    one.add_argument("unit")
    one.add_argument("count", type=int)
    one.add_argument("test")
    one.add_argument("--random-source", default="dv/mutants/mutate.py")
    two = sub.add_parser("run")
    two.add_argument("id", nargs="*")
    two.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
