#!/usr/bin/env python3
"""Equivalence run of one mutant row against the unmutated RTL with eqy.

The row is applied to a copy of its file exactly as scripts/mutants.py applies
it, the eqy template gets the paths, and the run passes only on eqy's
"DONE (PASS". Anything else, including a missing tool or a changed line, fails.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--row", required=True)
    parser.add_argument("--eqy", required=True, help="template with @ROOT@ and @GATE@")
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1500)
    args = parser.parse_args()
    name = f"equiv_{args.row.lower()}"
    root = os.environ.get("IW_ROOT", os.getcwd())

    with open(os.path.join(root, "dv/mutants/mutants.tsv"), encoding="utf-8", newline="") as handle:
        rows = [r for r in csv.DictReader(handle, delimiter="\t") if r["id"] == args.row]
    if len(rows) != 1:
        print(f"RESULT {name} FAIL (row {args.row} not in the mutant table)")
        return 1
    row = rows[0]

    shutil.rmtree(args.work, ignore_errors=True)
    gate_dir = os.path.join(args.work, "gate")
    os.makedirs(gate_dir)
    sys.path.insert(0, os.path.join(root, "scripts"))
    from mutants import apply_row  # pylint: disable=import-outside-toplevel

    with open(os.path.join(root, row["file"]), encoding="utf-8") as handle:
        lines = apply_row(handle.readlines(), row)
    if lines is None:
        print(f"RESULT {name} FAIL (line {row['file']}:{row['line']} no longer holds the row's text)")
        return 1
    gate = os.path.join(gate_dir, os.path.basename(row["file"]))
    with open(gate, "w", encoding="utf-8") as handle:
        handle.writelines(lines)

    with open(args.eqy, encoding="utf-8") as handle:
        text = handle.read().replace("@ROOT@", root).replace("@GATE@", gate)
    config = os.path.join(args.work, f"{args.row}.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(text)

    if shutil.which("eqy") is None:
        print(f"RESULT {name} FAIL (eqy not found)")
        return 1
    start = time.time()
    try:
        result = subprocess.run(["eqy", "-f", config, "-d", os.path.join(args.work, "run"), "-j",
                                 str(args.jobs)], capture_output=True, text=True, check=False,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"RESULT {name} FAIL (eqy timed out after {args.timeout} s)")
        return 1
    log = result.stdout + result.stderr
    with open(os.path.join(args.work, "eqy.log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    proved = len(re.findall(r"Successfully proved equivalence of partition", log))
    failed = re.findall(r"Failed to prove equivalence of partition (\S+)", log)
    print(f"MEASURED {name} partitions proved: {proved}, not proved: {len(failed)}, "
          f"time {time.time() - start:.0f} s")
    for part in failed[:10]:
        print(f"  not proved: {part}")
    passed = result.returncode == 0 and "DONE (PASS" in log and not failed
    print(f"RESULT {name} {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
