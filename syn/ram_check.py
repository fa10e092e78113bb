#!/usr/bin/env python3
"""Fails when a memory with a write port over 4,096 bits is left to flops, unless it is listed."""
import argparse
import json
import os
import sys

FLOP_BITS = 4096
LIST_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "flop_arrays.txt")


def read_list(path):
    """Listed arrays: unit, module, memory, bits and the reason, one a line."""
    arrays = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 4)
            if len(fields) < 5 or not fields[3].isdigit():
                raise SystemExit(f"RESULT synth-rams FAIL {path}:{number} needs unit, module,"
                                 " memory, bits and a reason")
            unit, module, memory, bits, reason = fields
            arrays.append({"unit": unit, "module": module, "memory": memory, "bits": int(bits),
                           "reason": reason.strip(), "found": []})
    return arrays


def base_name(module):
    """iw_ddc_hb2$iw_ofdm_rx.u_ddc.u_hb2 is iw_ddc_hb2 wherever the unit sits."""
    return module.lstrip("\\").split("$")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", help="check only the listed arrays of this unit")
    parser.add_argument("designs", nargs="+", help="mem.json of the flow, one per netlist")
    args = parser.parse_args()
    arrays = read_list(LIST_FILE)
    if args.unit:
        arrays = [array for array in arrays if array["unit"] == args.unit]

    rams = roms = 0
    oversized = []
    modules_seen = set()
    for path in args.designs:
        with open(path, encoding="utf-8") as handle:
            design = json.load(handle)
        for module_name, module in design["modules"].items():
            modules_seen.add(base_name(module_name))
            for cell_name, cell in module["cells"].items():
                if cell["type"] != "$mem_v2":
                    continue
                params = cell["parameters"]
                size = int(params["SIZE"], 2)
                width = int(params["WIDTH"], 2)
                if int(params["WR_PORTS"], 2) == 0:
                    roms += 1
                    continue
                rams += 1
                if size * width <= FLOP_BITS:
                    continue
                memory = cell_name.lstrip("\\")
                listed = [array for array in arrays
                          if array["module"] == base_name(module_name) and array["memory"] == memory]
                if listed:
                    listed[0]["found"].append((module_name, size, width,
                                               int(params["RD_PORTS"], 2)))
                    continue
                source = cell["attributes"].get("src", cell_name)
                oversized.append(f"{module_name} {memory} {size}x{width} {source}")

    failed = bool(oversized)
    print(f"MEASURED synth flop memories {rams}, constant tables {roms}")
    for array in arrays:
        print(f"MEASURED synth flop array listed: {array['unit']} {array['module']}"
              f" {array['memory']} {array['bits']} bits, {array['reason']}")
        if not array["found"]:
            if args.unit and array["module"] not in modules_seen:
                print(f"MEASURED synth flop array {array['module']} {array['memory']}"
                      " not checked, its module is not in this netlist")
                continue
            print(f"ERROR listed array {array['module']} {array['memory']} not found")
            failed = True
        for module_name, size, width, read_ports in array["found"]:
            if size * width != array["bits"]:
                print(f"ERROR listed array {array['module']} {array['memory']} has"
                      f" {size * width} bits ({size}x{width}) in {module_name},"
                      f" listed with {array['bits']}")
                failed = True
            else:
                print(f"MEASURED synth flop array found in {module_name}, {size}x{width},"
                      f" {read_ports} read ports")
    for line in oversized:
        print(f"ERROR memory over {FLOP_BITS} bits left to flops and not listed: {line}")
    print(f"RESULT synth-rams {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
