#!/usr/bin/env python3
"""Short gate-level cases of iw_eq and iw_fft, and the comparison of netlist and RTL traces."""
import argparse
import os
import sys

import numpy as np

ROOT = os.environ.get("IW_ROOT", os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "fft"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import fft_case  # noqa: E402

NUM_ACTIVE = 768
DC_INDEX = 384
# bin_t from the top: valid, the tag, v and the bin
TAG_FIELDS = [("carrier", 2), ("epoch", 4), ("kind", 2), ("frame", 8), ("data_index", 8), ("win_offset", 16),
              ("bin_shift", 5), ("uncorrected", 1), ("first", 1), ("last", 1)]
TAG_BITS = sum(width for _, width in TAG_FIELDS)
BIN_BITS = 1 + TAG_BITS + 11 + 32
CONTINUAL = [9, 81, 129, 177, 228, 276, 324, 363, 405, 444, 492, 540, 591, 639, 687, 759]


# iw_eq: jobs of one data symbol each, with the values of the eq unit test

def pilot_of(v, m):
    return int(v % 12 == 1 + 3 * (m % 4) or v in CONTINUAL)


def eq_lines(rng):
    epochs = [0, 0, 0, 1]
    idle = dict(valid=0, carrier=0, epoch=0, first=0, last=0, frame=0, data_index=0, v=0, pilot=0,
                y_re=0, y_im=0, h_re=0, h_im=0, noise=0)
    clocks = []

    def clock(re, gap=0):
        clocks.append((re, gap))

    for _ in range(20):
        clock(idle)
    # a gap flag for carrier 2 ahead of its first symbol
    clock(idle, gap=1 << 2)

    # carrier 3's job carries a stale epoch and is not admitted
    jobs = [(0, 0, 0, 0, 0), (2, 0, 7, 5, 10), (3, 0, 1, 2, 0), (1, 0, 255, 251, 0), (0, 0, 0, 1, 0),
            (1, 0, 255, 252, 0), (1, 0, 0, 0, 0)]
    for carrier, epoch, frame, data_index, gappy in jobs:
        for n in range(NUM_ACTIVE):
            while gappy and rng.integers(0, 100) < gappy:
                clock(idle)
            v = n if n < DC_INDEX else n + 1
            amp_h = 0 if n % 97 == 5 else (32767 if n % 53 == 7 else 1 << int(rng.integers(4, 15)))
            amp_y = 1 << int(rng.integers(6, 16))
            noise_exp = int(rng.integers(0, 32))
            noise = 0 if n % 101 == 3 else int(rng.integers(0, 1 << 32)) >> (31 - noise_exp)
            clock(dict(valid=1, carrier=carrier, epoch=epoch, first=int(n == 0),
                       last=int(n == NUM_ACTIVE - 1), frame=frame, data_index=data_index, v=v,
                       pilot=pilot_of(v, data_index),
                       y_re=int(rng.integers(-(amp_y - 1), amp_y)),
                       y_im=int(rng.integers(-(amp_y - 1), amp_y)),
                       h_re=int(rng.integers(-amp_h, amp_h + 1)),
                       h_im=int(rng.integers(-amp_h, amp_h + 1)), noise=noise))
    for _ in range(2600):
        clock(idle)

    # ready at 80 percent, with one stall of 256 clocks and a long ready run to drain
    ready = (rng.integers(0, 100, len(clocks)) < 80).astype(int)
    ready[1200:1456] = 0
    ready[2000:3600] = 0
    ready[-1800:] = 1
    lines = []
    for (re, gap), rdy in zip(clocks, ready):
        fields = [re[k] for k in ("valid", "carrier", "epoch", "first", "last", "frame", "data_index",
                                  "v", "pilot", "y_re", "y_im", "h_re", "h_im")]
        lines.append(" ".join(str(f) for f in fields) + f" {re['noise']:08x} {gap} {rdy} " +
                     " ".join(str(e) for e in epochs))
    return lines


# iw_fft: two pairs of carriers at two clocks per sample, one restart, and a bin shift on each
# carrier

def fft_stim(rng):
    stim = fft_case.Stim()
    n = fft_case.N
    stim.shift(1, 1, 3)
    stim.shift(1, 3, -5)
    stim.shift(1, 0, -16)
    stim.shift(1, 2, 15)
    stim.restart(20, 0, 1)
    last = stim.symbol(1, 40, 2, fft_case.KIND_D, 0, (4 << 8) | 2, 17, fft_case.ofdm(rng, 2000))
    last = max(last, stim.symbol(3, 41, 2, fft_case.KIND_R, 0, (9 << 8) | 0, -3,
                                 fft_case.tone(rng, 1000, 100)))
    # carrier 0 in the epoch of its restart, and carrier 2 at full scale
    start = last + 1
    last = max(last, stim.symbol(0, start, 2, fft_case.KIND_S, 1, (10 << 8) | 0, 5,
                                 fft_case.ofdm(rng, 2000)))
    last = max(last, stim.symbol(2, start + 1, 2, fft_case.KIND_D, 0, (10 << 8) | 1, -40,
                                 fft_case.uniform(rng, 32767)))
    # the four transforms run back to back behind the last sample
    end = last + fft_case.READY_DELAY + fft_case.START_DELAY + fft_case.LATENCY + 2 * n + 200
    return stim, end


# comparison

UNITS = {
    # trace fields, fields compared in every clock (the input tready as well, so that both runs
    # are seen to take the same stimulus), payload fields qualified by valid, and the fewest
    # transfers that make a run (two whole symbols)
    "eq": (["clock", "tready", "tvalid", "tdata", "tuser", "tlast", "admit", "drop", "delivered"],
           ["tvalid", "tready", "admit", "drop", "delivered"], ["tdata", "tuser", "tlast"], 2 * NUM_ACTIVE),
    "fft": (["clock", "valid", "bin", "drop", "drop_data"],
            ["valid", "drop", "drop_data"], ["bin"], 4 * fft_case.BINS),
}


def tag_field(word, name):
    shift = BIN_BITS - 1 - TAG_BITS
    for field, width in reversed(TAG_FIELDS):
        if field == name:
            return (word >> shift) & ((1 << width) - 1)
        shift += width
    raise KeyError(name)


def unknown(text):
    return any(ch in "xXzZ" for ch in text)


def read_trace(path, names):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != len(names):
                raise ValueError(f"{path}:{number}: unparsed line {line.strip()!r}")
            rows.append(dict(zip(names, fields)))
    return rows


def compare(unit, rtl_path, gate_path):
    names, controls, payload, min_transfers = UNITS[unit]
    valid = controls[0]
    failures = []
    rtl = read_trace(rtl_path, names)
    gate = read_trace(gate_path, names)
    if not rtl:
        failures.append("empty RTL trace")
    if len(rtl) != len(gate):
        failures.append(f"RTL ran {len(rtl)} clocks, netlist {len(gate)}")
    valid_clocks = 0
    transfers = 0
    mismatches = 0
    unknowns = 0
    last_flags = 0
    carriers = set()
    gap_flags = 0
    pilot_flags = 0
    # fft: bins since the last tag.first, and whole symbols, per carrier
    run = [0] * fft_case.CARRIERS
    symbols = [0] * fft_case.CARRIERS
    if unit == "fft" and rtl and len(rtl[0]["bin"]) != (BIN_BITS + 3) // 4:
        failures.append(f"bin_o traced as {len(rtl[0]['bin'])} hex digits, the case reads {BIN_BITS} bits")
    for expected, got in zip(rtl, gate):
        clock = expected["clock"]
        if got["clock"] != clock:
            failures.append(f"clock {clock} against {got['clock']}")
            break
        checked = list(controls)
        if unit == "eq":
            # tlast is checked for unknown bits in every clock, compared only with tvalid
            if unknown(got["tlast"]):
                unknowns += 1
                failures.append(f"clock {clock}: tlast unknown")
        if expected[valid] == "1":
            checked += payload
            valid_clocks += 1
            if unit == "fft":
                word = int(expected["bin"], 16)
                carrier = tag_field(word, "carrier")
                carriers.add(carrier)
                run[carrier] = 1 if tag_field(word, "first") else run[carrier] + 1
                if tag_field(word, "last") and run[carrier] == fft_case.BINS:
                    symbols[carrier] += 1
            elif expected["tready"] == "1":
                transfers += 1
                user = int(expected["tuser"], 16)
                carriers.add(user & 3)
                pilot_flags += (user >> 28) & 1
                gap_flags += (user >> 29) & 1
                last_flags += expected["tlast"] == "1"
        for name in checked:
            if unknown(expected[name]):
                failures.append(f"clock {clock}: RTL {name} unknown")
            if unknown(got[name]):
                unknowns += 1
            if got[name] != expected[name]:
                mismatches += 1
                failures.append(f"clock {clock}: {name} {got[name]} against RTL {expected[name]}")
    print(f"MEASURED gate-{unit} clocks compared {min(len(rtl), len(gate))}")
    if unit == "eq":
        print(f"MEASURED gate-eq valid clocks compared {valid_clocks}, transfers {transfers} "
              f"(carriers {sorted(carriers)}, tlast {last_flags}, pilot {pilot_flags}, gap {gap_flags})")
    else:
        transfers = valid_clocks
        print(f"MEASURED gate-fft bins compared {valid_clocks} (carriers {sorted(carriers)}, whole symbols "
              f"per carrier {symbols})")
        for carrier, count in enumerate(symbols):
            if count == 0:
                failures.append(f"no whole symbol of carrier {carrier} compared")
    print(f"MEASURED gate-{unit} mismatching fields {mismatches}, unknown fields {unknowns}")
    if transfers < min_transfers:
        failures.append(f"{transfers} transfers, fewer than {min_transfers}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("unit", choices=sorted(UNITS))
    gen.add_argument("--out", required=True)
    gen.add_argument("--seed", type=int, default=1)
    cmp_parser = sub.add_parser("compare")
    cmp_parser.add_argument("unit", choices=sorted(UNITS))
    cmp_parser.add_argument("rtl")
    cmp_parser.add_argument("gate")
    args = parser.parse_args()

    if args.command == "gen":
        rng = np.random.default_rng(args.seed)
        if args.unit == "eq":
            lines = eq_lines(rng)
            with open(args.out, "w", encoding="utf-8") as handle:
                handle.write("\n".join(lines) + "\n")
            print(f"gate-eq case: {len(lines)} clocks")
        else:
            stim, end = fft_stim(rng)
            stim.write(args.out, end)
            print(f"gate-fft case: {end} clocks")
        return 0

    try:
        failures = compare(args.unit, args.rtl, args.gate)
    except (OSError, ValueError) as error:
        failures = [str(error)]
    for failure in failures[:20]:
        print(f"gate-{args.unit}: {failure}")
    print(f"RESULT gate-{args.unit} {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
