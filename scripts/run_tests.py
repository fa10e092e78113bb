#!/usr/bin/env python3
"""Runs make targets as tests and prints one summary line.

A target listed in the known-issues file as a failing test is still run and
reported, but its failure does not fail the run.
"""
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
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


def run_target(root, logs, target, timeout):
    """Runs one target in its own process group, so a time-out ends its tools too.

    The processor time is that of make and every tool it waited for.
    """
    start = time.time()
    log = os.path.join(logs, target + ".log")
    with open(log, "w", encoding="utf-8") as out:
        process = subprocess.Popen(["make", "-C", root, "--no-print-directory", target],
                                   stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        rc, cpu = None, 0.0
        while rc is None:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid == process.pid:
                rc = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = rc
            elif time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                rc = "timeout"
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = -signal.SIGKILL
            else:
                time.sleep(0.5)
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if rc == "timeout":
        text += f"\ntarget stopped after the time limit of {timeout} s\n"
    text += f"\nMEASURED processor time {cpu:.0f} s\n"
    return rc, text, time.time() - start, log


def previous_seconds(logs, target):
    try:
        with open(os.path.join(logs, target + ".time"), encoding="utf-8") as handle:
            return float(handle.read())
    except (OSError, ValueError):
        return float("inf")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--timeout", type=int, default=1800, help="limit of each target in s")
    parser.add_argument("--jobs", type=int, default=1, help="targets run at once")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    if not args.targets:
        print("no test targets")
        print("0 passed, 1 failed")
        return 1
    known = known_failures(args.known)
    root = os.environ.get("IW_ROOT", os.getcwd())
    logs = os.path.join(os.environ.get("BUILD", os.path.join(root, "build")), "logs")
    os.makedirs(logs, exist_ok=True)
    passed, failed, known_failed = [], [], []
    lock = threading.Lock()

    # the longest targets of the last run start first, new ones before all
    order = args.targets
    if args.jobs > 1:
        order = sorted(args.targets, key=lambda t: -previous_seconds(logs, t))

    def report(target, rc, text, seconds, log):
        with lock:
            for line in text.splitlines():
                if line.startswith(("RESULT", "TARGET", "MEASURED")):
                    print(f"  {target}: {line}")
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
            sys.stdout.flush()
            with open(os.path.join(logs, target + ".time"), "w", encoding="utf-8") as handle:
                handle.write(f"{seconds:.0f}\n")

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_target, root, logs, t, args.timeout): t for t in order}
        for future in concurrent.futures.as_completed(futures):
            report(futures[future], *future.result())
    if args.jobs > 1:
        print(f"wall time {time.time() - start:.0f} s with {args.jobs} targets at once")
    print(f"known failures (listed, not counted): {len(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
