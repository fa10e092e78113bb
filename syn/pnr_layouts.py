#!/usr/bin/env python3
"""The layouts of make pnr: the list of layouts, one line looked up, and the run of a selection."""
import argparse
import os
import re
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor

from units import UNITS

WORD = re.compile(r"^\w+$")


class ListError(Exception):
    pass


def read_list(path):
    """Layouts in list order, each as (name, unit, top, parameters)."""
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        raise ListError(f"no layout list {path} ({error.strerror})")
    layouts = []
    names = set()
    for number, line in enumerate(text.splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        where = f"{path} line {number}"
        if len(fields) < 3:
            raise ListError(f"{where} has no name, unit and top")
        name, unit, top, params = fields[0], fields[1], fields[2], fields[3:]
        if not WORD.match(name) or not WORD.match(top):
            raise ListError(f"{where} has a name or top that is not a single word")
        if unit not in UNITS:
            raise ListError(f"{where} names {unit}, which is not a unit")
        if len(params) % 2 or not all(WORD.match(param) for param in params[::2]):
            raise ListError(f"{where} has parameters that are not name and value pairs")
        if name in names:
            raise ListError(f"{where} repeats the layout name {name}")
        names.add(name)
        layouts.append((name, unit, top, " ".join(params)))
    return layouts


def line(args):
    try:
        layouts = read_list(args.list)
    except ListError as error:
        print(f"ERROR {error}", file=sys.stderr)
        return 1
    for name, unit, top, params in layouts:
        if name == args.name:
            print(name, unit, top, params)
            return 0
    print(f"ERROR no layout {args.name} in {args.list}", file=sys.stderr)
    return 1


RESULT = re.compile(r"^RESULT (\S+) (PASS|FAIL)\b ?(.*)$")


def verdict(name, status, output):
    """PASS only on a clean exit with every result line of the layout passing."""
    results = [found.groups() for found in map(RESULT.match, output) if found]
    own = [(passed, reason) for label, passed, reason in results if label == f"pnr-{name}"]
    failed = [reason for passed, reason in own if passed == "FAIL"]
    if failed:
        return "FAIL", failed[-1]
    ended = f"signal {-status}" if status < 0 else f"exit status {status}"
    if not own:
        return "FAIL", f"no result line, {ended}"
    if status != 0:
        return "FAIL", f"{ended} after a passing result"
    return "PASS", own[-1][1]


def run(args):
    try:
        layouts = read_list(args.list)
    except ListError as error:
        print(f"RESULT pnr FAIL {error}")
        return 1
    if not args.jobs.isdigit() or int(args.jobs) < 1:
        print(f"RESULT pnr FAIL PNR_JOBS={args.jobs} is not a number of jobs")
        return 1
    jobs = int(args.jobs)
    if args.unit and args.unit not in UNITS:
        print(f"RESULT pnr FAIL PNR_UNIT={args.unit} is not a unit")
        return 1

    selected = [layout for layout in layouts
                if (not args.unit or layout[1] == args.unit)
                and (not args.layout or layout[0] == args.layout)]
    scope = " ".join(filter(None, (args.unit and f"unit {args.unit}",
                                   args.layout and f"layout {args.layout}")))
    if not selected:
        print(f"RESULT pnr FAIL no layout of {scope or 'any unit'} in {args.list}")
        return 1

    cores = max(1, len(os.sched_getaffinity(0)) // jobs)
    lock = threading.Lock()

    # each layout is a make of its own, which writes its lines to its log as they come
    def lay_out(layout):
        name, unit, top, params = layout
        command = [args.make, "--no-print-directory", "pnr-layout", f"PNR_LAYOUT={name}",
                   f"PNR_LIST={args.list}", f"PNR_CORES={cores}"]
        log = os.path.join(args.logs, f"{name}_pnr.log")
        output = []
        with lock:
            print(f"pnr layout {name} started, unit {unit}, top {top}"
                  f"{', parameters ' + params if params else ''}, {cores} cores, log {log}",
                  flush=True)
        try:
            with open(log, "w", encoding="utf-8") as handle, \
                    subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                     text=True, errors="replace") as process:
                for text in process.stdout:
                    handle.write(text)
                    handle.flush()
                    output.append(text.rstrip("\n"))
                    if text.startswith(("MEASURED ", "RESULT ")):
                        with lock:
                            print(text, end="", flush=True)
                status = process.wait()
        except OSError as error:
            return "FAIL", f"make did not run ({error})"
        passed, reason = verdict(name, status, output)
        if passed == "FAIL" and not any(RESULT.match(text) for text in output):
            with lock:
                print("\n".join(output[-20:]), flush=True)
        return passed, reason

    os.makedirs(args.logs, exist_ok=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lay_out, selected))

    # summary, in list order
    failed = []
    for (name, unit, top, _), (passed, reason) in zip(selected, outcomes):
        print(f"MEASURED pnr layout {name} unit {unit} top {top} {passed} {reason}")
        if passed == "FAIL":
            failed.append(name)
    # what of each unit the layouts that ran cover: the unit whole, or modules below it
    whole, part = [], []
    for unit in args.units.split():
        own = [layout for layout in selected if layout[1] == unit]
        if not own:
            continue
        if any(top == f"iw_{unit}" and not params for _, _, top, params in own):
            print(f"MEASURED pnr unit {unit} laid out whole")
            whole.append(unit)
        else:
            tops = ", ".join(f"{top}{' (' + params + ')' if params else ''}"
                             for _, _, top, params in own)
            print(f"MEASURED pnr unit {unit} laid out in part, only {tops}")
            part.append(unit)
    problems = []
    if failed:
        problems.append(f"{len(failed)} of {len(selected)} layouts failed ({', '.join(failed)})")
    if not scope:
        covered = {layout[1] for layout in layouts}
        missing = [unit for unit in args.units.split() if unit not in covered]
        if missing:
            problems.append(f"no layout of unit {', '.join(missing)} in {args.list}")
    if problems:
        print(f"RESULT pnr FAIL {', '.join(problems)}")
        return 1
    count = f"{len(selected)} layout{'s' if len(selected) > 1 else ''}"
    cover = "; units whole: " + (", ".join(whole) or "none")
    if part:
        cover += "; units in part (the modules above): " + ", ".join(part)
    print(f"RESULT pnr PASS {count}{f', {scope} only' if scope else ''}{cover}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("line")
    command.add_argument("list")
    command.add_argument("name")
    command = commands.add_parser("run")
    command.add_argument("list")
    command.add_argument("--unit", default="")
    command.add_argument("--layout", default="")
    command.add_argument("--jobs", default="2")
    command.add_argument("--units", required=True)
    command.add_argument("--logs", required=True)
    command.add_argument("--make", default="make")
    args = parser.parse_args()
    return {"line": line, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
