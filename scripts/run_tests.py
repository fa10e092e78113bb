#!/usr/bin/env python3
"""Runs make targets as tests and prints one summary line.

A target listed in the known-issues file as a failing test is still run and
reported, but its failure does not fail the run.
"""
import argparse
import os
import re
import subprocess
import sys
import time


def known_failures(path):
    names = set()
    if not os.path.exists(path):
        sys.exit(f"known-issues file {path} missing")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.search(r"``make (\S+)``.*\bfails\b", line)
            if match:
                names.add(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    if not args.targets:
        print("no test targets")
        print("0 passed, 1 failed")
        return 1
    known = known_failures(args.known)
    root = os.environ.get("IW_ROOT", os.getcwd())
    passed, failed, known_failed = [], [], []
    for target in args.targets:
        start = time.time()
        log = os.path.join(root, "build", "logs", target + ".log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        with open(log, "w", encoding="utf-8") as out:
            try:
                rc = subprocess.run(["make", "-C", root, "--no-print-directory", target],
                                    stdout=out, stderr=subprocess.STDOUT,
                                    timeout=args.timeout, check=False).returncode
            except subprocess.TimeoutExpired:
                rc = "timeout"
        with open(log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        for line in text.splitlines():
            if line.startswith(("RESULT", "TARGET", "MEASURED")):
                print(f"  {target}: {line}")
        seconds = time.time() - start
        if rc == 0:
            passed.append(target)
            print(f"PASS {target} ({seconds:.0f} s)")
        elif target in known:
            known_failed.append(target)
            print(f"KNOWN-FAIL {target} rc={rc} ({seconds:.0f} s), listed in known issues")
        else:
            failed.append(target)
            print(f"FAIL {target} rc={rc} ({seconds:.0f} s), log {log}")
            print("\n".join(text.splitlines()[-30:]))
    print(f"known failures (listed, not counted): {len(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
