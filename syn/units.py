#!/usr/bin/env python3
"""Unit file lists, input hashes, parameter check and netlist link of the bottom-up make synth."""
import argparse
import glob
import hashlib
import json
import os
import re
import subprocess
import sys

UNITS = ("fe", "ddc", "sync", "fft", "chest", "eq", "csr")

# files of syn/ that the synthesis of a unit reads
SYN_INPUTS = ("config.mk", "constraint.sdc", "keep.tcl")

# flow scripts of the synthesis step
FLOW_INPUTS = (
    "scripts/synth.tcl",
    "scripts/synth_preamble.tcl",
    "scripts/synth_canonicalize.tcl",
    "scripts/synth_stdcells.tcl",
    "scripts/util.tcl",
    "scripts/abc_speed.script",
    "platforms/common/lcu_kogge_stone.v",
    "platforms/ihp-sg13g2/config.mk",
)


def unit_flist(top_list, unit):
    """The top's file list without the other units' lists and without the top itself."""
    lines = []
    with open(top_list, encoding="utf-8") as handle:
        for line in handle:
            other = re.match(r"^-f\s+\S*/iw_(\w+)\.f\s*$", line)
            if other and other.group(1) != unit:
                continue
            if re.search(r"/iw_ofdm_rx\.sv\s*$", line):
                continue
            lines.append(line)
    return "".join(lines)


def expand(flist, root):
    """Source files of a file list and its nested lists, in order, with include folders."""
    files, incdirs = [], []
    with open(flist, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip().replace("${IW_ROOT}", root)
            if not line:
                continue
            if line.startswith("+incdir+"):
                incdirs.append(line[len("+incdir+"):])
            elif line.startswith("-f "):
                nested, nested_dirs = expand(line[3:].strip(), root)
                files += nested
                incdirs += nested_dirs
            else:
                files.append(line)
    return files, incdirs


def digest(args):
    root = os.path.abspath(args.src)
    files, incdirs = expand(args.flist, root)
    for folder in dict.fromkeys(incdirs):
        files += sorted(glob.glob(os.path.join(folder, "*.svh")))
    hasher = hashlib.sha256()

    def add(name, data):
        hasher.update(f"{name} {len(data)}\n".encode())
        hasher.update(data)

    for path in files:
        with open(path, "rb") as handle:
            add(os.path.relpath(path, root), handle.read())
    syn_dir = os.path.dirname(os.path.abspath(__file__))
    syn_files = [os.path.join(syn_dir, name) for name in SYN_INPUTS]
    syn_files += sorted(glob.glob(os.path.join(syn_dir, "*.v")))
    for path in syn_files:
        with open(path, "rb") as handle:
            add("syn/" + os.path.basename(path), handle.read())
    flow = os.environ["FLOW_HOME"]
    for name in FLOW_INPUTS:
        with open(os.path.join(flow, name), "rb") as handle:
            add("flow/" + name, handle.read())
    version = subprocess.run(["yosys", "-V"], capture_output=True, text=True, check=True).stdout
    add("yosys", version.encode())
    add("top", f"{args.top} {args.params}".encode())
    print(hasher.hexdigest())
    return 0


def params(args):
    """Every unit instance of the top has the parameter values of a default instance."""
    with open(args.json, encoding="utf-8") as handle:
        modules = json.load(handle)["modules"]
    top = modules[args.top]["cells"]
    defaults = modules[args.defaults]["cells"]
    failed = False
    for unit in UNITS:
        name = f"u_{unit}"
        if name not in top or name not in defaults:
            print(f"ERROR unit instance {name} not found in {args.top}")
            failed = True
            continue
        if top[name]["type"] != f"iw_{unit}":
            print(f"ERROR {name} is a {top[name]['type']}, not iw_{unit}")
            failed = True
            continue
        actual = top[name]["parameters"]
        default = defaults[name]["parameters"]
        changed = sorted(key for key in set(actual) | set(default)
                         if actual.get(key) != default.get(key))
        if changed:
            print(f"ERROR {name} overrides {', '.join(changed)}; the unit netlist has the defaults")
            failed = True
        else:
            print(f"MEASURED synth {name} iw_{unit} with its default parameters"
                  f" ({len(actual)} compared)")
    print(f"RESULT synth-params {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


def usage(args):
    """Run time and peak memory from a /usr/bin/time -v report."""
    fields = {}
    try:
        with open(args.report, encoding="utf-8") as handle:
            for line in handle:
                key, _, value = line.strip().rpartition(": ")
                fields[key] = value
        wall = fields["Elapsed (wall clock) time (h:mm:ss or m:ss)"]
        peak = int(fields["Maximum resident set size (kbytes)"])
    except (OSError, KeyError, ValueError):
        print(f"RESULT {args.label} FAIL no run time or peak memory in {args.report}")
        return 1
    print(f"MEASURED {args.label} run time {wall}, peak memory {peak / 1048576:.2f} GB")
    return 0


MODULE = re.compile(r"^module\s+(\S+)\s*\(", re.M)


def link(args):
    """The top's netlist with its unit black boxes, followed by the unit netlists."""
    for path in [args.top_netlist] + args.units:
        if not os.path.isfile(path):
            print(f"RESULT synth-link FAIL no netlist {path}")
            return 1
    with open(args.top_netlist, encoding="utf-8") as handle:
        top = handle.read()

    # black-box instances carry the unit's parameters, which the unit netlists have fixed
    top, count = re.subn(r"^(\s*)(iw_(?:%s)) #\(.*?^\s*\) (u_\w+) \(" % "|".join(UNITS),
                         r"\1\2 \3 (", top, flags=re.M | re.S)
    texts = [top]
    for path in args.units:
        with open(path, encoding="utf-8") as handle:
            texts.append(handle.read())
    seen = {}
    failed = False
    for path, text in zip([args.top_netlist] + args.units, texts):
        for name in MODULE.findall(text):
            if name in seen:
                print(f"ERROR module {name} in {path} and in {seen[name]}")
                failed = True
            seen[name] = path
    for unit in UNITS:
        if f"iw_{unit}" not in seen:
            print(f"ERROR no netlist module iw_{unit}")
            failed = True
        if not re.search(r"^\s*iw_%s u_%s \(" % (unit, unit), top, re.M):
            print(f"ERROR no instance u_{unit} of iw_{unit} in the top netlist")
            failed = True
    if failed:
        print("RESULT synth-link FAIL")
        return 1
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(texts))
    print(f"MEASURED synth link {len(seen)} modules from {len(texts)} netlists,"
          f" parameters taken off {count} unit instances")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("flist")
    command.add_argument("top_list")
    command.add_argument("unit")
    command = commands.add_parser("hash")
    command.add_argument("--src", required=True)
    command.add_argument("--flist", required=True)
    command.add_argument("--top", required=True)
    command.add_argument("--params", default="")
    command = commands.add_parser("params")
    command.add_argument("json")
    command.add_argument("--top", default="iw_ofdm_rx")
    command.add_argument("--defaults", default="iw_unit_defaults")
    command = commands.add_parser("usage")
    command.add_argument("report")
    command.add_argument("label")
    command = commands.add_parser("link")
    command.add_argument("output")
    command.add_argument("top_netlist")
    command.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.command == "flist":
        sys.stdout.write(unit_flist(args.top_list, args.unit))
        return 0
    return {"hash": digest, "params": params, "usage": usage, "link": link}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
