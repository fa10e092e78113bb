#!/usr/bin/env python3
"""Fails when a memory with a write port over 4,096 bits is left to flops."""
import json
import sys

FLOP_BITS = 4096


def main():
    with open(sys.argv[1], encoding="utf-8") as handle:
        design = json.load(handle)
    rams = roms = 0
    oversized = []
    for module_name, module in design["modules"].items():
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
            if size * width > FLOP_BITS:
                source = cell["attributes"].get("src", cell_name)
                oversized.append(f"{module_name} {size}x{width} {source}")
    print(f"MEASURED synth flop memories {rams}, constant tables {roms}")
    for line in oversized:
        print(f"ERROR memory over {FLOP_BITS} bits left to flops: {line}")
    if oversized:
        print("RESULT synth-rams FAIL")
        return 1
    print("RESULT synth-rams PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
