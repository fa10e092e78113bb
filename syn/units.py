#!/usr/bin/env python3
"""Unit file lists, input hashes of make synth and make pnr, parameter check and netlist link."""
import argparse
import glob
import hashlib
import json
import os
import re
import shutil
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

# what a layout reads besides its sources, hashed whole
LAYOUT_SYN_INPUTS = ("config.mk", "constraint.sdc", "keep.tcl", "pdn.tcl", "route_hold.tcl")
LAYOUT_FLOW_FOLDERS = ("scripts", "platforms/common", "platforms/ihp-sg13g2")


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


class Digest:
    """SHA-256 over named pieces of content, each with its name and length."""

    def __init__(self):
        self.hasher = hashlib.sha256()

    def add(self, name, data):
        self.hasher.update(f"{name} {len(data)}\n".encode())
        self.hasher.update(data)

    def add_file(self, name, path):
        with open(path, "rb") as handle:
            self.add(name, handle.read())

    def add_folder(self, name, folder):
        for parent, folders, files in os.walk(folder):
            folders[:] = sorted(entry for entry in folders if entry != "__pycache__")
            for entry in sorted(files):
                if entry.endswith(".pyc"):
                    continue
                path = os.path.join(parent, entry)
                self.add_file(os.path.join(name, os.path.relpath(path, folder)), path)

    def add_program(self, name, path):
        """A program, and where it is a script that execs another file, that file too."""
        self.add_file("program/" + name, path)
        with open(path, "rb") as handle:
            head = handle.read(4096)
        if head.startswith(b"#!"):
            targets = re.findall(rb"exec\s+(/\S+)", head)
            if not targets:
                raise ValueError(f"{path} is a script that execs no file by its full path")
            for target in targets:
                self.add_file("program/" + name + "/exec", target.decode())

    def add_version(self, command):
        self.add(command[0], subprocess.run(command, capture_output=True, text=True,
                                            check=True).stdout.encode())


def add_sources(digest, src, flist):
    root = os.path.abspath(src)
    files, incdirs = expand(flist, root)
    for folder in dict.fromkeys(incdirs):
        files += sorted(glob.glob(os.path.join(folder, "*.svh")))
    for path in files:
        digest.add_file(os.path.relpath(path, root), path)


def synth_digest(args):
    digest = Digest()
    add_sources(digest, args.src, args.flist)
    syn_dir = os.path.dirname(os.path.abspath(__file__))
    syn_files = [os.path.join(syn_dir, name) for name in SYN_INPUTS]
    syn_files += sorted(glob.glob(os.path.join(syn_dir, "*.v")))
    for path in syn_files:
        digest.add_file("syn/" + os.path.basename(path), path)
    flow = os.environ["FLOW_HOME"]
    for name in FLOW_INPUTS:
        digest.add_file("flow/" + name, os.path.join(flow, name))
    digest.add_version(["yosys", "-V"])
    digest.add("top", f"{args.top} {args.params}".encode())
    print(digest.hasher.hexdigest())
    return 0


def layout_digest(args):
    """Everything that a layout reads, for make pnr to reuse a finished one."""
    digest = Digest()
    add_sources(digest, args.src, args.flist)
    syn_dir = os.path.dirname(os.path.abspath(__file__))
    for name in LAYOUT_SYN_INPUTS:
        digest.add_file("syn/" + name, os.path.join(syn_dir, name))
    flow = os.environ["FLOW_HOME"]
    digest.add_file("flow/Makefile", os.path.join(flow, "Makefile"))
    for name in LAYOUT_FLOW_FOLDERS:
        digest.add_folder("flow/" + name, os.path.join(flow, name))
    sram = os.path.join(os.environ["PDK_ROOT"], "ihp-sg13g2", "libs.ref", "sg13g2_sram")
    for name in ("lef", "lib", "gds"):
        digest.add_folder("sram/" + name, os.path.join(sram, name))
    digest.add_version(["openroad", "-version"])
    digest.add_version(["yosys", "-V"])
    # the programs that the flow runs (found as the flow's variables.mk finds them) and the
    # Verilog front end that Yosys loads, as a version string may stay the same across builds
    tools = os.path.join(flow, "..", "tools", "install")
    for name, default in (("openroad", os.path.join(tools, "OpenROAD", "bin", "openroad")),
                          ("yosys", os.path.join(tools, "yosys", "bin", "yosys"))):
        path = os.environ.get(f"{name.upper()}_EXE") \
            or (shutil.which(name) if os.environ.get("IN_NIX_SHELL") else default)
        if not path or not os.path.isfile(path):
            raise FileNotFoundError(f"no {name} for the flow ({path})")
        digest.add_program(name, path)
    yosys_share = subprocess.run(["yosys-config", "--datdir"], capture_output=True, text=True,
                                 check=True).stdout.strip()
    digest.add_file("yosys/plugins/slang.so", os.path.join(yosys_share, "plugins", "slang.so"))
    # settings of syn/config.mk that the command line or the environment can override, the other
    # variables given on the command line, and every variable of the flow in the environment
    digest.add("settings", args.settings.encode())
    digest.add("command", args.command_vars.encode())
    with open(os.path.join(flow, "scripts", "variables.yaml"), encoding="utf-8") as handle:
        flow_vars = set(re.findall(r"^([A-Z][A-Z0-9_]*):", handle.read(), re.MULTILINE))
    for name in sorted(flow_vars & set(os.environ)):
        digest.add("env/" + name, os.environ[name].encode())
    digest.add("layout", f"{args.unit} {args.top} {args.params}".encode())
    print(digest.hasher.hexdigest())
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
    command = commands.add_parser("layout-hash")
    command.add_argument("--src", required=True)
    command.add_argument("--flist", required=True)
    command.add_argument("--unit", required=True, choices=UNITS)
    command.add_argument("--top", required=True)
    command.add_argument("--params", default="")
    command.add_argument("--settings", required=True)
    command.add_argument("--command-vars", required=True)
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
    return {"hash": synth_digest, "layout-hash": layout_digest, "params": params, "usage": usage, "link": link}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
