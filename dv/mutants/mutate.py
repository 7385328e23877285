#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys
import tempfile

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
            if "i_rst_n" in code:
                continue
            if any(mutate(code, pattern, replacement) for pattern, replacement in OPERATORS):
                lines.append(number)
    return lines


ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w\.\[\]:'\s+-]+?(?:<=|(?<![=!<>])=(?!=)))(.*)$")


def mutate(text, pattern, replacement):
    # only the right-hand side of an assignment is mutated
    code, sep, comment = text.partition("//")
    match = ASSIGN.match(code)
    head, body = (match.group(1), match.group(2)) if match else ("", code)
    new = re.sub(pattern, replacement, body, count=1)
    return None if new == body else head + new + sep + comment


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
    files = sorted(glob.glob(f"rtl/{args.unit}.sv") + glob.glob(f"rtl/{args.unit}_*.sv"))
    texts = {}
    pools = {"control": [], "data": []}
    for path in files:
        with open(path, encoding="utf-8") as handle:
            texts[path] = handle.read().splitlines()
        for number in candidates(path):
            if (path, str(number)) in taken:
                continue
            kind = "control" if CONTROL.search(texts[path][number - 1]) else "data"
            pools[kind].append(f"{path}:{number}")
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    added = 0
    for kind in ("control", "data"):
        picked = subprocess.run(
            ["shuf", f"--random-source={args.random_source}"],
            input="\n".join(pools[kind]) + "\n", capture_output=True, text=True, check=True,
        ).stdout.split()
        count = 0
        for entry in picked:
            if count == wanted[kind]:
                break
            path, number = entry.rsplit(":", 1)
            old = texts[path][int(number) - 1]
            for pattern, replacement in OPERATORS:
                new = mutate(old, pattern, replacement)
                if new is not None:
                    break
            else:
                continue
            # a removed row leaves a gap, so number on from the highest id
            number_next = max((int(row["id"][1:]) for row in rows), default=0) + 1
            rows.append({"id": f"m{number_next:02d}", "unit": args.unit, "file": path, "line": number,
                         "kind": kind, "old": old.strip(), "new": new.strip(), "test": args.test})
            count += 1
            added += 1
    write_table(rows)
    print(f"{added} rows added for {args.unit}")


EQUIVALENT = "equivalent:"
WAIVED = "waived:"
PENDING = "pending:"
MAX_WAIVED = 2


def run(args):
    table = read_table()
    waived = [row["id"] for row in table if row["test"].startswith(WAIVED)]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed: {' '.join(waived)}")
    rows = [row for row in table if not args.id or row["id"] in args.id]
    if not rows:
        sys.exit("no mutant selected")
    for row in rows:
        if row["test"].startswith(WAIVED):
            print(f"WAIVED {row['id']}: {row['test'][len(WAIVED):].strip()}", flush=True)
        elif row["test"].startswith(PENDING):
            print(f"PENDING {row['id']}: {row['test'][len(PENDING):].strip()}", flush=True)
    checked = [row for row in rows if not row["test"].startswith((WAIVED, PENDING))]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args), checked))
    survivors = [row_id for row_id, killed in outcomes if not killed]
    skipped = len(rows) - len(checked)
    print(f"{len(checked) - len(survivors)} passed, {len(survivors)} failed"
          + (f", {skipped} skipped" if skipped else ""))
    return 1 if survivors else 0


def apply(row, copy):
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(copy, row["file"])
    with open(target, encoding="utf-8") as handle:
        text = handle.read().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(text) or text[number].strip() != row["old"]:
        # the line may have moved; a unique match of the drawn text still counts
        matches = [index for index, line in enumerate(text) if line.strip() == row["old"]]
        number = matches[0] if len(matches) == 1 else -1
    if number < 0:
        return False
    indent = text[number][: len(text[number]) - len(text[number].lstrip())]
    text[number] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(text)
    return True


def run_one(row, args):
    copy = os.path.join("build/mutants", row["id"])
    if not apply(row, copy):
        print(f"GONE {row['id']}: {row['file']} no longer holds the drawn line", flush=True)
        return row["id"], False
    if row["test"].startswith(EQUIVALENT):
        return prove(row, copy)
    result = subprocess.run(["make", "-s", "test", f"TEST={row['test']}", f"SEED={args.seed}", "JOBS=1"],
                            cwd=copy, capture_output=True, text=True)
    with open(os.path.join(copy, "mutant.log"), "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0:
        print(f"SURVIVED {row['id']} ({row['test']})", flush=True)
        return row["id"], False
    if ran_and_failed(os.path.join(copy, "build/test", row["test"], "sim.log")):
        print(f"KILLED {row['id']} ({row['test']})", flush=True)
        return row["id"], True
    print(f"ERROR {row['id']}: the run did not end in a test failure, see {copy}/mutant.log", flush=True)
    return row["id"], False


# The proof script reads the true design from rtl/ and the mutant from its copy,
# both relative to the top of the tree, so it runs from here. A row may name
# several scripts, one for each size, and every one of them must pass.
def prove(row, copy):
    scripts = row["test"][len(EQUIVALENT):].split()
    environment = dict(os.environ, TMPDIR=tempfile.gettempdir())
    output = ""
    proved = bool(scripts)
    for script in scripts:
        name = "eqy" if len(scripts) == 1 else "eqy_" + os.path.splitext(os.path.basename(script))[0]
        result = subprocess.run(["eqy", "-f", "-j", "1", "-d", os.path.join(copy, name), script],
                                capture_output=True, text=True, env=environment)
        output += result.stdout + result.stderr
        if result.returncode != 0 or not re.search(r"DONE \(PASS", result.stdout + result.stderr):
            proved = False
            break
    with open(os.path.join(copy, "mutant.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if proved:
        print(f"EQUIVALENT {row['id']} ({' '.join(scripts)})", flush=True)
        return row["id"], True
    print(f"NOT PROVED {row['id']} ({' '.join(scripts)}), see {copy}/mutant.log", flush=True)
    return row["id"], False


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
    two.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
