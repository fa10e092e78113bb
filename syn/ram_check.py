#!/usr/bin/env python3
"""Memories and storage left in flops over 4,096 bits, against the list of arrays allowed there.

Two inputs are read. The flow's mem.json files give the memories of each netlist. The storage
report is the design as Yosys elaborated it before flattening (syn/elab.tcl), with every memory
outside the RAM wrappers mapped to flops, in which each flop is classified by what drives it.
"""
import argparse
import collections
import json
import os
import re
import sys

FLOP_BITS = 4096
LIST_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "flop_arrays.txt")

# flops the classification understands; any other storage cell is reported and fails
FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce"}
STATE = {"$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff", "$dlatch", "$adlatch", "$dlatchsr",
         "$sr", "$memrd", "$memrd_v2", "$memwr", "$memwr_v2", "$meminit", "$meminit_v2", "$mem",
         "$fsm", "$anyinit", "$anyseq", "$anyconst", "$allseq", "$allconst"}
# cells that pass data bits through, traced bit by bit back to the flops that store them
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not"}
VARIABLE_SHIFTS = {"$shl", "$shr", "$sshl", "$sshr", "$shift", "$shiftx"}
RAM_WRAPPERS = ("iw_ram_1p", "iw_ram_2p")


def read_list(path):
    """Listed arrays: unit, module, name, entries, width, bits and the reason, one a line."""
    arrays = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 6)
            if (len(fields) < 7 or not all(field.isdigit() for field in fields[3:6])
                    or int(fields[3]) * int(fields[4]) != int(fields[5])):
                raise SystemExit(f"RESULT synth-rams FAIL {path}:{number} needs unit, module,"
                                 " name, entries, width, bits (entries times width) and a reason")
            unit, module, name, entries, width, bits, reason = fields
            arrays.append({"unit": unit, "module": module, "name": name,
                           "entries": int(entries), "width": int(width), "bits": int(bits),
                           "reason": reason.strip(), "found": []})
    return arrays


def base_name(module):
    """iw_ddc_hb2$iw_ofdm_rx.u_ddc.u_hb2 is iw_ddc_hb2 wherever the unit sits."""
    return module.lstrip("\\").split("$")[0]


def number(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def check_memories(paths, arrays, label):
    """Every memory of the flow with a write port over the limit is listed with its size."""
    rams = roms = 0
    failed = False
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            design = json.load(handle)
        for module_name, module in design["modules"].items():
            for cell_name, cell in module["cells"].items():
                if cell["type"] != "$mem_v2":
                    continue
                params = cell["parameters"]
                size = number(params["SIZE"])
                width = number(params["WIDTH"])
                if number(params["WR_PORTS"]) == 0:
                    roms += 1
                    continue
                rams += 1
                if size * width <= FLOP_BITS:
                    continue
                memory = cell_name.lstrip("\\")
                listed = [array for array in arrays if array["module"] == base_name(module_name)
                          and array["name"] == memory and array["bits"] == size * width]
                if listed:
                    print(f"MEASURED {label} flop memory {module_name} {memory} {size}x{width},"
                          f" {number(params['RD_PORTS'])} read ports, listed")
                    continue
                source = cell["attributes"].get("src", cell_name)
                print(f"ERROR memory over {FLOP_BITS} bits left to flops and not listed:"
                      f" {module_name} {memory} {size}x{width} {source}")
                failed = True
    print(f"MEASURED {label} flop memories {rams}, constant tables {roms}")
    return failed


class Module:
    """Flops of one elaborated module and the bits their data inputs are built from."""

    def __init__(self, name, module, design_modules):
        self.name = name
        self.cells = module["cells"]
        self.ports = module.get("ports", {})
        self.unclassified = []
        self.rams = []
        self.driver = {}
        for cell_name, cell in self.cells.items():
            kind = cell["type"]
            if kind in STATE or (kind == "$mem_v2" and base_name(name) not in RAM_WRAPPERS):
                self.unclassified.append(f"{kind} {cell_name}")
            elif kind == "$mem_v2":
                self.rams.append((cell_name, cell))
            elif not kind.startswith("$") and kind not in design_modules:
                self.unclassified.append(f"instance {cell_name} of {kind}, not elaborated")
            for port, direction in cell.get("port_directions", {}).items():
                if direction == "output":
                    for index, bit in enumerate(cell["connections"][port]):
                        if isinstance(bit, int):
                            self.driver[bit] = (cell_name, port, index)

        # the name and position of each bit, public names first and registers before ports
        self.bit_name = {}
        names = sorted(module["netnames"].items(),
                       key=lambda item: (item[0].startswith("$"), item[0] in self.ports,
                                         not item[0].endswith("_q"), item[0]))
        for net_name, net in names:
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int) and bit not in self.bit_name:
                    self.bit_name[bit] = (net_name, index)

        self.flop_bits = {}
        for cell_name, cell in self.cells.items():
            if cell["type"] not in FLOPS:
                continue
            connections = cell["connections"]
            enable = None
            if "EN" in connections:
                enable = (connections["EN"][0], number(cell["parameters"]["EN_POLARITY"]))
            for bit, data in zip(connections["Q"], connections["D"]):
                net_name, index = self.bit_name.get(bit, (cell_name, 0))
                group, entry = split_name(net_name)
                self.flop_bits[bit] = {"cell": cell_name, "d": data, "enable": enable,
                                       "group": group, "entry": entry, "index": index}
        self.memo = {}

    def sources(self, bit):
        """The bits a traced cell passes to this one, and what kind of path it is."""
        cell_name, port, index = self.driver[bit]
        cell = self.cells[cell_name]
        kind = cell["type"]
        connections = cell["connections"]
        if kind in ("$mux", "$bwmux"):
            return [connections["A"][index], connections["B"][index]], \
                {"masked"} if kind == "$bwmux" else set()
        if kind == "$pmux":
            width = len(connections["Y"])
            cases = len(connections["B"]) // width
            return [connections["A"][index]] + \
                [connections["B"][case * width + index] for case in range(cases)], set()
        if kind == "$demux":
            return [connections["A"][index % len(connections["A"])]], {"decoded"}
        if kind == "$bmux":
            width = len(connections["Y"])
            return [connections["A"][word * width + index]
                    for word in range(len(connections["A"]) // width)], set()
        if kind in BITWISE:
            result = []
            for operand in ("A", "B"):
                if operand not in connections:
                    continue
                bits = connections[operand]
                if index < len(bits):
                    result.append(bits[index])
                elif number(cell["parameters"].get(f"{operand}_SIGNED", 0)) and bits:
                    result.append(bits[-1])
            return result, set()
        return None, None

    def leaves(self, root):
        """Flop outputs and other signals that a bit is built from through muxes and bit logic."""
        stack = [(root, False)]
        while stack:
            bit, expanded = stack.pop()
            if not isinstance(bit, int):
                continue
            if bit in self.memo and self.memo[bit] is not None:
                continue
            if not expanded:
                if bit in self.flop_bits:
                    self.memo[bit] = (frozenset([("q", bit)]), frozenset())
                    continue
                if bit not in self.driver:
                    self.memo[bit] = (frozenset([("d", bit)]), frozenset())
                    continue
                cell = self.cells[self.driver[bit][0]]
                if cell["type"] in VARIABLE_SHIFTS and not all(
                        isinstance(shift, str) for shift in cell["connections"]["B"]):
                    self.memo[bit] = (frozenset([("d", bit)]), frozenset(["shifted"]))
                    continue
                inputs, _ = self.sources(bit)
                if inputs is None:
                    self.memo[bit] = (frozenset([("d", bit)]), frozenset())
                    continue
                self.memo[bit] = None
                stack.append((bit, True))
                for source in inputs:
                    if isinstance(source, int):
                        if source in self.memo and self.memo[source] is None:
                            self.memo[bit] = (frozenset(), frozenset(["loop"]))
                            break
                        if source not in self.memo:
                            stack.append((source, False))
            else:
                inputs, flags = self.sources(bit)
                found = set()
                for source in inputs:
                    if isinstance(source, int):
                        source_leaves, source_flags = self.memo[source]
                        found |= source_leaves
                        flags |= source_flags
                self.memo[bit] = (frozenset(found), frozenset(flags))
        if not isinstance(root, int):
            return frozenset(), frozenset()
        return self.memo[root]

    def classify(self):
        """Storage groups of the module: bits moved along a group, and bits written by address."""
        traced = {}
        for bit, flop in self.flop_bits.items():
            found, flags = self.leaves(flop["d"])
            if "loop" in flags:
                self.unclassified.append(f"loop into {flop['group']} bit {flop['index']}")
            traced[bit] = (found, flags)

        # a bit moved from another bit of its own group is a shift, and so is the head of a line
        shift = set()
        for bit, flop in self.flop_bits.items():
            for kind, source in traced[bit][0]:
                if (kind == "q" and source != bit
                        and self.flop_bits[source]["group"] == flop["group"]):
                    shift.add(bit)
                    shift.add(source)

        # A bit that holds its value and takes data that other holding bits take under another
        # write condition, or through a decoder, a bit mask or a variable shift, is written by
        # address.
        def data_leaves(bit):
            group = self.flop_bits[bit]["group"]
            return [leaf for leaf in traced[bit][0]
                    if not (leaf[0] == "q" and self.flop_bits[leaf[1]]["group"] == group)]

        holding = {}
        for bit, flop in self.flop_bits.items():
            if bit in shift:
                continue
            if flop["enable"] is not None:
                holding[bit] = flop["enable"]
            elif ("q", bit) in traced[bit][0]:
                holding[bit] = ("own", bit)
        conditions = collections.defaultdict(set)
        for bit, condition in holding.items():
            for leaf in data_leaves(bit):
                conditions[leaf].add(condition)
        address = set()
        for bit in holding:
            if traced[bit][1] & {"decoded", "masked", "shifted"} or any(
                    len(conditions[leaf]) > 1 for leaf in data_leaves(bit)):
                address.add(bit)

        groups = {}
        for bit, flop in self.flop_bits.items():
            kind = "shift" if bit in shift else "address" if bit in address else None
            if kind is None:
                continue
            group = groups.setdefault(flop["group"], {"bits": 0, "kinds": set(), "entries": set(),
                                                      "conditions": set(), "strides": []})
            group["bits"] += 1
            group["kinds"].add(kind)
            if flop["entry"]:
                group["entries"].add(flop["entry"])
            if kind == "address":
                group["conditions"].add(holding[bit])
                group.setdefault("leaves", {})[bit] = data_leaves(bit)
            for leaf_kind, source in traced[bit][0]:
                if (leaf_kind == "q" and source != bit
                        and self.flop_bits[source]["group"] == flop["group"]
                        and self.flop_bits[source]["entry"] == flop["entry"]):
                    group["strides"].append(abs(flop["index"] - self.flop_bits[source]["index"]))
        for name, cell in self.rams:
            params = cell["parameters"]
            size, width = number(params["SIZE"]), number(params["WIDTH"])
            if size * width <= FLOP_BITS:
                groups[name.lstrip("\\")] = {"bits": size * width, "kinds": {"ram"},
                                             "shape": (size, width)}
        for group in groups.values():
            if "shape" not in group:
                group["shape"] = shape(group)
        return groups

    def macro_rams(self):
        result = []
        for name, cell in self.rams:
            params = cell["parameters"]
            size, width = number(params["SIZE"]), number(params["WIDTH"])
            if size * width > FLOP_BITS:
                result.append((name.lstrip("\\"), size, width))
        return result


def split_name(net_name):
    """line_q[3] is entry 3 of line_q, g_tap[2].word_q entry 2 of g_tap[].word_q."""
    entry = tuple(re.findall(r"\[(\d+)\]", net_name))
    return re.sub(r"\[\d+\]", "[]", net_name.lstrip("\\")).removesuffix("[]"), entry


def shape(group):
    """Entries and width: words of an array, the step of a shift line or the write conditions."""
    bits = group["bits"]
    if len(group["entries"]) > 1:
        entries = len(group["entries"])
    elif group["strides"]:
        stride = collections.Counter(group["strides"]).most_common(1)[0][0]
        entries = bits // stride if stride and bits % stride == 0 else 1
    elif group.get("leaves"):
        # entries of one word take the same data bit
        sharing = collections.Counter(leaf for leaves in group["leaves"].values()
                                      for leaf in leaves)
        counts = collections.Counter(max((sharing[leaf] for leaf in leaves), default=1)
                                     for leaves in group["leaves"].values())
        entries = counts.most_common(1)[0][0]
    else:
        entries = 1
    if bits % entries:
        entries = 1
    return entries, bits // entries


def check_storage(path, arrays, label, unit, report_path):
    """Each module's storage in flops is within the limit, or every group of it is listed."""
    with open(path, encoding="utf-8") as handle:
        design = json.load(handle)["modules"]
    failed = False
    modules_seen = set()
    totals = collections.Counter()
    macros = 0
    report = []
    for module_name in sorted(design):
        module = Module(module_name, design[module_name], design)
        modules_seen.add(base_name(module_name))
        groups = module.classify()
        macros += len(module.macro_rams())
        for text in module.unclassified:
            print(f"ERROR storage not classified in {module_name}: {text}")
            failed = True
        total = sum(group["bits"] for group in groups.values())
        for group in groups.values():
            for kind in group["kinds"]:
                totals[kind] += group["bits"] if len(group["kinds"]) == 1 else 0
            if len(group["kinds"]) > 1:
                totals["mixed"] += group["bits"]
        totals["flops"] += len(module.flop_bits)
        report.append(f"{module_name} {len(module.flop_bits)} flop bits, {total} in storage")
        for name, group in sorted(groups.items(), key=lambda item: -item[1]["bits"]):
            entries, width = group["shape"]
            report.append(f"  {name} {entries}x{width} {group['bits']} bits"
                          f" {'+'.join(sorted(group['kinds']))}")
        for name, size, width in module.macro_rams():
            report.append(f"  {name} {size}x{width} RAM wrapper, macros with IW_SRAM_MACROS")

        over = total > FLOP_BITS
        if over:
            print(f"MEASURED {label} storage over {FLOP_BITS} bits in {module_name}:"
                  f" {total} bits in {len(groups)} groups")
        for name, group in sorted(groups.items()):
            entries, width = group["shape"]
            listed = [array for array in arrays
                      if array["module"] == base_name(module_name) and array["name"] == name]
            matching = [array for array in listed if array["bits"] == group["bits"]]
            for array in matching:
                array["found"].append(f"{module_name} as {entries}x{width}")
            if listed and not matching:
                print(f"ERROR listed {base_name(module_name)} {name} has {group['bits']} bits"
                      f" ({entries}x{width}) in {module_name}, listed with"
                      f" {', '.join(str(array['bits']) for array in listed)}")
                failed = True
            elif over and not listed:
                print(f"ERROR storage in flops not listed: {module_name} {name} {entries}x{width},"
                      f" {group['bits']} bits, {'+'.join(sorted(group['kinds']))}, of a module"
                      f" with {total} bits")
                failed = True

    with open(report_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print(f"MEASURED {label} storage {len(design)} modules, {totals['flops']} flop bits, in"
          f" storage {totals['shift']} shifted, {totals['address']} written by address,"
          f" {totals['mixed']} both, {totals['ram']} in small RAM wrappers; {macros} RAM wrappers"
          f" over {FLOP_BITS} bits left to macros; groups in {report_path}")
    for array in arrays:
        if unit and array["unit"] != unit:
            continue
        if array["found"]:
            print(f"MEASURED {label} flop array listed and found: {array['unit']}"
                  f" {array['module']} {array['name']} {array['bits']} bits in"
                  f" {', '.join(array['found'])}")
        elif unit and array["module"] not in modules_seen:
            print(f"MEASURED {label} flop array {array['module']} {array['name']} not checked,"
                  " its module is not in this design")
        else:
            print(f"ERROR listed array {array['module']} {array['name']} not found")
            failed = True
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", help="check only the listed arrays of this unit")
    parser.add_argument("--label", default="synth", help="name on the result lines")
    parser.add_argument("--storage", help="elaborated design of syn/elab.tcl, as JSON")
    parser.add_argument("designs", nargs="*", help="mem.json of the flow, one per netlist")
    args = parser.parse_args()
    if not args.storage and not args.designs:
        parser.error("nothing to check")
    arrays = read_list(LIST_FILE)
    for array in arrays:
        print(f"MEASURED {args.label} flop array listed: {array['unit']} {array['module']}"
              f" {array['name']} {array['entries']}x{array['width']} {array['bits']} bits,"
              f" {array['reason']}")
    failed = False
    try:
        if args.designs:
            failed |= check_memories(args.designs, arrays, args.label)
        if args.storage:
            report = os.path.splitext(args.storage)[0] + "_groups.txt"
            failed |= check_storage(args.storage, arrays, args.label, args.unit, report)
    except (OSError, KeyError, ValueError) as error:
        print(f"ERROR {type(error).__name__}: {error}")
        failed = True
    print(f"RESULT {args.label}-rams {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
