#!/usr/bin/env python3
"""One-line RTL faults: draw rows into the table, or run the table's rows.

draw: picks lines of one unit with shuf, half of them control lines, and gives
each the first operator of the fixed list that applies. Rows are appended,
never rewritten.
run: applies each row of the named units to a copy of the tree and runs the
row's test there; the fault is killed when that test fails.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", ">"),
    (">=", "<"),
    ("&&", "||"),
    ("||", "&&"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|first|last|enable|restart|epoch|count|full|empty|ptr)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|input|output|typedef|logic|end|begin|\)|\()")


def candidates(unit, kind, only=None):
    rows = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        if only and name not in only:
            continue
        path = os.path.join(folder, name)
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.match(text) or "assert" in text or "IW_" in text or "rst_ni" in text:
                    continue
                body = text.split("//")[0]
                if mutate(text) is None:
                    continue
                is_control = bool(CONTROL.search(body))
                if (kind == "control") == is_control:
                    rows.append(f"{path}:{number}")
    return rows


ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[A-Za-z_][\w\[\]\.:+\-*' ()]*?\s(?:<=|=)\s)")


def mutate(text):
    body = text.split("//")[0].rstrip("\n")
    match = ASSIGN.match(body)
    head = match.group(1) if match else ""
    tail = body[len(head):]
    for old, new in OPERATORS:
        if old in tail:
            return body, head + tail.replace(old, new, 1)
    return None


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8", newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save(rows):
    with open(TABLE, "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    for kind, count in (("control", args.control), ("data", args.count - args.control)):
        pool = [c for c in candidates(args.unit, kind, args.file)
                if tuple(c.split(":")) not in taken]
        shuffled = subprocess.run(["shuf"], input="\n".join(pool), capture_output=True,
                                  text=True, check=True).stdout.split()
        picked = 0
        for entry in shuffled:
            if picked == count:
                break
            path, number = entry.split(":")
            with open(path, encoding="utf-8") as handle:
                text = handle.readlines()[int(number) - 1]
            change = mutate(text)
            if change is None:
                continue
            rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                         "kind": kind, "old": change[0].strip(), "new": change[1].strip(),
                         "test": args.test, "waiver": ""})
            next_id += 1
            picked += 1
        if picked < count:
            sys.exit(f"only {picked} {kind} lines found in {args.unit}")
    save(rows)


def apply_row(lines, row):
    """The lines with the row's fault applied, or None when its line no longer holds the text."""
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return None
    changed = list(lines)
    changed[index] = changed[index].replace(row["old"], row["new"], 1)
    return changed


def run_one(root, row, timeout):
    work = os.path.join(root, "build", "mutants")
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    # links are copied as links, so a link to a build folder is never copied whole
    shutil.copytree(root, copy, symlinks=True, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = apply_row(handle.readlines(), row)
    # a moved line is not searched for, because a nearby twin of its text would be mutated instead
    if lines is None:
        return False, f"{row['id']} line gone: {row['file']}:{row['line']}"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    env = dict(os.environ, IW_ROOT=copy, BUILD=os.path.join(copy, "build"),
               VENV=os.path.join(root, "build", "venv"))
    try:
        result = subprocess.run(["make", "-C", copy, "--no-print-directory", row["test"]],
                                env=env, capture_output=True, text=True, check=False,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"{row['id']} timed out in {row['test']}, so it is not killed"
    log = result.stdout + result.stderr
    with open(os.path.join(work, row["id"] + ".log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    caught = re.search(r"^RESULT .*FAIL|Assertion failed|watchdog", log, re.M | re.I)
    if result.returncode != 0 and caught:
        return True, f"{row['id']} killed by {row['test']}"
    if result.returncode != 0:
        return False, f"{row['id']} did not build or its test did not run, so it is not killed"
    if row["waiver"].startswith("equivalent"):
        return True, f"{row['id']} survived, proved {row['waiver']}"
    if row["waiver"]:
        return True, f"{row['id']} survived, waived: {row['waiver']}"
    return False, f"{row['id']} SURVIVED {row['test']}"


def run(args):
    rows = [row for row in load() if row["unit"] in args.units]
    if not rows:
        print("no mutant rows for these units")
        print("0 passed, 1 failed")
        return 1
    root = os.getcwd()
    os.makedirs(os.path.join(root, "build", "mutants"), exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(root, row, args.timeout), rows))
    for _, line in results:
        print(line)
    killed = sum(1 for ok, _ in results if ok)
    print(f"{killed} passed, {len(rows) - killed} failed")
    return 0 if killed == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    one = sub.add_parser("draw")
    one.add_argument("--unit", required=True)
    one.add_argument("--count", type=int, required=True)
    one.add_argument("--control", type=int, required=True)
    one.add_argument("--test", required=True)
    # draws on logic that changed since the table was written name its files
    one.add_argument("--file", action="append", help="draw only from this file of the unit")
    two = sub.add_parser("run")
    two.add_argument("--timeout", type=int, default=900)
    two.add_argument("--jobs", type=int, default=4)
    two.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
