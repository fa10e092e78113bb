"""Checks the testbench output of one case against the transmitted values.

DIR/axis.txt    cycle tdata_hex tuser_hex tlast, one line per transfer; cycle
                counts adc.hex lines
DIR/counters.txt  register name and value per line, read at the end
DIR/reads_out.txt  clock address value of the timed register reads (iwmodel.noise)
"""
import argparse
import os
import re
import sys

import numpy as np

from . import case as cases
from . import waveform as wf

OUT_ONE = 512
LATENCY_CLOCKS = 6 * cases.CLOCKS_PER_SYMBOL


def signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def read_axis(path):
    rows = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 4:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            rows.append((int(parts[0]), int(parts[1], 16), int(parts[2], 16), int(parts[3])))
    return rows


def read_counters(path):
    counters = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 2:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            counters[parts[0]] = int(parts[1], 0)
    return counters


def carrier_counter(counters, cid, words):
    """Sum of the counters of one carrier whose name holds one of the words."""
    total = 0
    for name, value in counters.items():
        lower = name.lower()
        if not re.search(rf"(^|[^0-9])c(arrier)?_?{cid}([^0-9]|$)|\[{cid}\]|_{cid}$", lower):
            continue
        if any(word in lower for word in words):
            total += value
    return total


class Symbol:
    def __init__(self, rows):
        cycle, _, user, _ = rows[0]
        self.cycle = cycle
        self.end_cycle = rows[-1][0]
        self.carrier = user & 3
        self.frame = (user >> 2) & 0xFF
        self.index = (user >> 10) & 0xFF
        self.gap = bool((user >> 29) & 1)
        self.errors = []
        data = np.array([r[1] for r in rows], dtype=np.int64)
        users = np.array([r[2] for r in rows], dtype=np.int64)
        lasts = np.array([r[3] for r in rows])
        i = data & 0xFFF
        q = (data >> 12) & 0xFFF
        i = np.where(i >= 2048, i - 4096, i)
        q = np.where(q >= 2048, q - 4096, q)
        self.values = (i + 1j * q) / OUT_ONE
        self.reliability = (data >> 24) & 0xFF
        self.v = (users >> 18) & 0x3FF
        self.pilot = ((users >> 28) & 1).astype(bool)
        if len(rows) != wf.NUM_ACTIVE:
            self.errors.append(f"{len(rows)} transfers")
        elif not np.array_equal(self.v, wf.V[wf.ACTIVE]):
            self.errors.append("v order")
        if lasts[-1] != 1 or lasts[:-1].any():
            self.errors.append("tlast placement")
        if np.any((users & 0x3FFFF) != (user & 0x3FFFF)) or np.any((users >> 29) != (user >> 29)):
            self.errors.append("tags change within symbol")


def split_symbols(rows):
    symbols, start = [], 0
    for n, row in enumerate(rows):
        if row[3] or n - start + 1 == wf.NUM_ACTIVE:
            symbols.append(Symbol(rows[start:n + 1]))
            start = n + 1
    if start < len(rows):
        # the run ends while the last symbol streams, so its tail is never seen
        print(f"MEASURED transfers_of_symbol_cut_by_end_of_run {len(rows) - start}")
    return symbols


def load_segments(expected, cid):
    segs = []
    s = 0
    while f"c{cid}s{s}_n_data" in expected:
        p = f"c{cid}s{s}_"
        if int(expected[p + "enable"]):
            segs.append({
                "n_data": int(expected[p + "n_data"]),
                "values": expected[p + "values"],
                "pilot": expected[p + "pilot"],
                "frame_start": expected[p + "frame_start"],
                "clock_from": int(expected[p + "clock_from"]),
                "clock_to": int(expected[p + "clock_to"]),
                "same_signal": bool(int(expected.get(p + "same_signal", 0))),
                "first_frame": int(expected[p + "first_frame"]) if p + "first_frame" in expected else None,
            })
        s += 1
    return segs


def error_power(symbol, seg, frame):
    ref = seg["values"][frame, symbol.index]
    data = ~seg["pilot"][symbol.index]
    return np.sum(np.abs(symbol.values[data] - ref[data]) ** 2) / np.sum(np.abs(ref[data]) ** 2)


def best_frame(symbol, seg):
    if symbol.index >= seg["n_data"] or len(symbol.values) != wf.NUM_ACTIVE:
        return None, np.inf
    errors = [error_power(symbol, seg, f) for f in range(len(seg["values"]))]
    frame = int(np.argmin(errors))
    return frame, errors[frame]


def seg_noiseless(seg):
    return seg.get("snr_db") is None and not seg.get("sco_ppm")


def symbol_end_clock(seg, frame, index, sco_ppm):
    length = wf.SYM_LEN * cases.adc_per_sample(sco_ppm)
    return (seg["frame_start"][frame] + (index + 3) * length) / 4


# a window sample leaves the framer 4,132 clocks after it reaches the synchronizer; the front
# end adds its latency, and the window may sit up to one step of 40 samples early
FRAMER_CLOCKS = 4132
FRONT_END_CLOCKS_MAX = cases.CLOCKS_PER_SYMBOL // 4
WINDOW_EARLY_CLOCKS = 40 * wf.OVERSAMPLE // 4


def window_clock(seg, frame, index, sco_ppm):
    first = (index + 2) * wf.SYM_LEN + wf.CP_LEN - 16
    return (seg["frame_start"][frame] + first * cases.adc_per_sample(sco_ppm)) / 4


def in_flight_bounds(seg, last, clock, sco_ppm):
    """Old data symbols after the last delivered one that had surely, and that may have, left
    the framer by a restart at clock, so that the restart must discard and count them."""
    if last is None:
        return 0, None
    sure = possible = 0
    frame, index = last
    while True:
        index += 1
        if index == seg["n_data"]:
            frame, index = frame + 1, 0
        if frame >= len(seg["values"]):
            break
        leave = window_clock(seg, frame, index, sco_ppm) + FRAMER_CLOCKS
        if leave - WINDOW_EARLY_CLOCKS > clock:
            break
        possible += 1
        sure += leave + FRONT_END_CLOCKS_MAX <= clock
    return sure, possible


class CarrierResult:
    def __init__(self):
        self.lost = 0
        self.delivered = 0
        self.err = 0.0
        self.ref = 0.0
        self.failures = []
        self.skips = []
        self.gaps = 0
        self.beyond = 0
        self.symbol_evm = []
        self.aligned = []
        self.switch_gaps = []


def check_carrier(cid, symbols, segs, sco_ppm, clocks):
    res = CarrierResult()
    seg_index = 0
    pos = None
    first_tag = None
    for sym in symbols:
        res.delivered += 1
        res.gaps += sym.gap
        for err in sym.errors:
            res.failures.append(f"symbol at cycle {sym.cycle}: {err}")
        seg = segs[seg_index]
        expected_pos = None
        if pos is not None:
            frame, index = pos
            index += 1
            if index == seg["n_data"]:
                frame, index = frame + 1, 0
            expected_pos = (frame, index)

        # a retune moves on to the next transmitted signal; a receiver that runs on past the end
        # of a signal without restarting is still on it, even after a restart's clock
        beyond = expected_pos is not None and expected_pos[0] >= len(seg["values"])
        if seg_index + 1 < len(segs) and sym.cycle >= segs[seg_index + 1]["clock_from"] \
                and not (beyond and segs[seg_index + 1]["same_signal"]):
            nxt = segs[seg_index + 1]
            frame_next, err_next = best_frame(sym, nxt)
            err_cur = np.inf
            if expected_pos and expected_pos[0] < len(seg["values"]) and sym.index == expected_pos[1]:
                err_cur = error_power(sym, seg, expected_pos[0])
            if err_next < err_cur:
                sure, possible = in_flight_bounds(seg, pos, nxt["clock_from"], sco_ppm)
                seg_index += 1
                seg = nxt
                pos = None
                expected_pos = None
                res.switch_gaps.append((sym.cycle, sym.gap, sure, possible))

        if pos is None:
            frame, err = best_frame(sym, seg)
            # a case that fixes the first detected frame keeps a ruined symbol from misaligning the rest
            if frame is not None and seg_index == 0 and seg.get("first_frame") is not None:
                frame = seg["first_frame"] + sym.frame
            if frame is None:
                res.failures.append(f"cannot align symbol at cycle {sym.cycle}")
                continue
            first_tag = (sym.frame - frame) % 256
            if sym.frame != 0:
                res.failures.append(f"first frame counter {sym.frame}, expected 0")
            if sym.index != 0 and seg_index == 0:
                # symbols refused at the output before the first delivery count as lost and
                # must be flagged on the first one that is delivered
                if sym.gap:
                    res.skips.append((sym.cycle, sym.index, sym.gap))
                    res.lost += sym.index
                else:
                    res.failures.append(f"first delivered data index {sym.index}, expected 0")
            pos = (frame, sym.index)
        else:
            frame = (sym.frame - first_tag) % 256
            while frame < expected_pos[0] - 128:
                frame += 256
            pos = (frame, sym.index)
            skipped = count_between(expected_pos, pos, seg["n_data"])
            if skipped < 0:
                res.failures.append(f"symbol at cycle {sym.cycle} out of order "
                                    f"(frame {pos[0]} index {pos[1]}, expected {expected_pos})")
                pos = expected_pos
                continue
            if skipped:
                res.skips.append((sym.cycle, skipped, sym.gap))
                res.lost += skipped
                if not sym.gap:
                    res.failures.append(f"{skipped} symbols missing before cycle {sym.cycle} "
                                        "without gap flag")
            elif sym.gap and seg_index == 0:
                res.failures.append(f"gap flag at cycle {sym.cycle} without a missing symbol")
        frame, index = pos
        if index >= seg["n_data"]:
            res.failures.append(f"symbol at cycle {sym.cycle} has data index {index}")
            continue
        if frame >= len(seg["values"]):
            # the framer runs on in track after the transmission ends
            res.beyond += 1
            continue
        if not np.array_equal(sym.pilot, seg["pilot"][index]):
            res.failures.append(f"pilot flags wrong at cycle {sym.cycle}")
        ref = seg["values"][frame, index]
        data = ~seg["pilot"][index]
        err = np.sum(np.abs(sym.values[data] - ref[data]) ** 2)
        power = np.sum(np.abs(ref[data]) ** 2)
        res.err += err
        res.ref += power
        res.symbol_evm.append((10 * np.log10(max(err, 1e-30) / power), sym.frame, sym.index,
                               sym.cycle))
        res.aligned.append((seg_index, frame, index, sym.values))

    # symbols of the last signal that should have left before the end
    if pos is not None and seg_index == len(segs) - 1:
        seg = segs[seg_index]
        frame, index = pos
        while True:
            index += 1
            if index == seg["n_data"]:
                frame, index = frame + 1, 0
            if frame >= len(seg["values"]):
                break
            if symbol_end_clock(seg, frame, index, sco_ppm) + LATENCY_CLOCKS > clocks:
                break
            res.lost += 1
            res.skips.append((None, 1, False))
    elif pos is None:
        res.failures.append("no symbol delivered")
    return res


SNAPSHOT_FIELDS = ("frames", "delivered", "out_drop", "fft_drop", "discard", "slip", "lock_loss",
                   "rsearch_fail", "in_flight", "int_offset", "frac_offset")

# the fractional estimate on S is unambiguous within one spacing, so the bin shift lies within
# one spacing of the carrier offset
BIN_SHIFT_TOLERANCE = 1.01


def read_snapshots(path):
    snapshots = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 2 + len(SNAPSHOT_FIELDS):
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            values = [int(v) for v in parts]
            snapshots[values[0]] = dict(zip(SNAPSHOT_FIELDS, values[2:]), cycle=values[1])
    return snapshots


def effective_offset(seg):
    """Carrier offset in spacings as the receiver's clock sees it.

    A sampling clock offset scales every frequency of the transmitter, centre included, so it
    adds -centre * offset to the carrier offset.
    """
    scale = 1 + seg.get("sco_ppm", 0.0) * 1e-6
    received = (seg["center_hz"] + seg["cfo_spacings"] * wf.SPACING) / scale
    tuned = wf.center_word(seg["center_hz"]) * wf.FS_ADC / 2 ** 32
    return (received - tuned) / wf.SPACING


def check_snapshot(cid, snap, expected, carrier, targets):
    """Counters once the carrier's transmission has ended, against the model's counts."""
    failures = []
    print(f"MEASURED counters_at_end_of_transmission carrier {cid} " +
          " ".join(f"{key} {snap[key]}" for key in SNAPSHOT_FIELDS))
    low = int(expected[f"c{cid}_frames_low"])
    high = int(expected[f"c{cid}_frames_high"])
    if not low <= snap["frames"] <= high:
        failures.append(f"CNT_FRAMES {snap['frames']}, model {low} to {high}")
    for key in ("fft_drop", "lock_loss", "rsearch_fail"):
        if snap[key]:
            failures.append(f"CNT_{key.upper()} {snap[key]}, model 0")
    low = int(expected[f"c{cid}_slips_low"])
    high = int(expected[f"c{cid}_slips_high"])
    print(f"MEASURED slips carrier {cid} {snap['slip']} (clock offset {float(expected[f'c{cid}_slip_drift']):.2f}, "
          f"channel delay {float(expected[f'c{cid}_slip_channel']):.2f} per acquisition)")
    if not low <= snap["slip"] <= high:
        failures.append(f"CNT_SLIP {snap['slip']}, model {low} to {high}")
    cfo = effective_offset(carrier.get("retune") or carrier)
    if abs(snap["int_offset"] - cfo) > BIN_SHIFT_TOLERANCE:
        failures.append(f"INT_OFFSET {snap['int_offset']} for a carrier offset of {cfo:.3f} spacings")
    if not carrier.get("retune") and not carrier.get("restart") and snap["discard"]:
        failures.append(f"CNT_DISCARD {snap['discard']} without a restart")
    if not targets.get("drops_expected") and targets.get("lost_symbols_max", None) == 0 \
            and snap["out_drop"]:
        failures.append(f"CNT_OUT_DROP {snap['out_drop']} within the specified stall pattern")
    return failures


def every_symbol_failures(cid, symbol_evm, limit):
    """Data symbols above a per-symbol limit that holds on any channel, the worst first."""
    above = sorted((e for e in symbol_evm if e[0] > limit), reverse=True)
    print(f"MEASURED symbols_above_limit carrier {cid} {len(above)} of {len(symbol_evm)} "
          f"(limit {limit} dB)" + "".join(f", frame {f} D{m} {evm:.2f}" for evm, f, m, _ in above[:8]))
    if not above:
        return []
    evm, frame, index, _ = above[0]
    return [f"{len(above)} data symbols above {limit} dB on any channel, worst {evm:.2f} dB at "
            f"frame {frame} data index {index}"]


def float_outputs(expected, cid):
    """Equalized symbols of the double-precision receiver by (frame, data index), with their
    segment, or None where gen did not store them."""
    keys = expected.get(f"c{cid}_float_keys")
    values = expected.get(f"c{cid}_float_values")
    if keys is None or values is None:
        return None
    outputs = {}
    for (seg_index, frame, index), row in zip(keys.reshape(-1, 3), values):
        outputs.setdefault((int(frame), int(index)), []).append((int(seg_index), row))
    return outputs


def design_error(res, segs, outputs):
    """Power of the design's output minus the double-precision receiver's over the data
    resource elements of every delivered symbol, relative to the transmitted power, and the
    delivered symbols that the receiver has no output for."""
    err = power = 0.0
    unmatched = []
    for seg_index, frame, index, values in res.aligned:
        found = outputs.get((frame, index), [])
        rows = [row for s, row in found if s == seg_index] or [row for _, row in found]
        if not rows:
            unmatched.append((frame, index))
            continue
        seg = segs[seg_index]
        data = ~seg["pilot"][index]
        err += np.sum(np.abs(values[data] - rows[-1][data]) ** 2)
        power += np.sum(np.abs(seg["values"][frame, index][data]) ** 2)
    if power == 0:
        return np.inf, unmatched
    return 10 * np.log10(max(err, 1e-30) / power), unmatched


def replay_phase_failures(folder):
    """The double-precision receiver takes its samples where the design forms them only if the
    testbench starts the replay in the clock phase that the receiver assumes."""
    from . import float_rx
    path = os.path.join(folder, "sim.log")
    try:
        with open(path, encoding="ascii", errors="replace") as handle:
            found = [line.split()[2] for line in handle if line.startswith("MEASURED adc_first_clock ")]
    except OSError:
        return [f"cannot read {path} for the clock of the first adc.hex line"]
    if len(found) != 1 or not found[0].isdigit():
        return ["no single MEASURED adc_first_clock line in sim.log"]
    clock = int(found[0])
    if clock % 4 != float_rx.ADC_FIRST_CLOCK_PHASE:
        return [f"first adc.hex line taken in clock {clock}, the double-precision receiver "
                f"assumes clock phase {float_rx.ADC_FIRST_CLOCK_PHASE} modulo 4"]
    return []


def count_between(a, b, n_data):
    return (b[0] * n_data + b[1]) - (a[0] * n_data + a[1])


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args(argv)
    from . import fade
    try:
        faded = fade.has_fade(cases.load(args.case))
    except (OSError, ValueError, KeyError):
        faded = False
    if faded:
        return fade.check_case(args.case, args.dir)
    ok = True
    try:
        expected = dict(np.load(os.path.join(args.dir, "expected.npz")))
        case = cases.load(args.case)
        rows = read_axis(os.path.join(args.dir, "axis.txt"))
        counters = read_counters(os.path.join(args.dir, "counters.txt"))
        snapshot_path = os.path.join(args.dir, "snapshot_counters.txt")
        snapshots = read_snapshots(snapshot_path) if os.path.exists(snapshot_path) else {}
    except (OSError, ValueError, KeyError) as exc:
        print(f"RESULT check FAIL cannot read inputs: {exc}")
        return 1
    case_targets = case["targets"]
    clocks = int(expected["clocks"])
    judged = ("float_margin_db", "design_error_db_max")
    if any(key in {**case_targets, **c.get("targets", {})} for c in case["carriers"] for key in judged):
        for failure in replay_phase_failures(args.dir):
            print(f"RESULT replay_phase FAIL {failure}")
            ok = False
    worst = None
    totals = {"carriers": 0, "lost": 0, "evm": -np.inf}
    symbols = split_symbols(rows)
    by_carrier = {}
    for sym in symbols:
        by_carrier.setdefault(sym.carrier, []).append(sym)
    ids = [c["id"] for c in case["carriers"] if c["enable"] or c.get("retune")]
    for cid in sorted(by_carrier):
        if cid not in ids:
            print(f"RESULT carrier {cid} FAIL {len(by_carrier[cid])} symbols from a disabled carrier")
            ok = False
    for carrier in case["carriers"]:
        cid = carrier["id"]
        targets = {**case_targets, **carrier.get("targets", {})}
        segs = load_segments(expected, cid)
        if not segs:
            continue
        res = check_carrier(cid, by_carrier.get(cid, []), segs, carrier["sco_ppm"], clocks)
        drops = carrier_counter(counters, cid, ("drop", "discard"))
        evm = 10 * np.log10(res.err / res.ref) if res.ref > 0 and res.err > 0 else -np.inf
        if res.ref == 0:
            evm = np.inf
        print(f"MEASURED symbols_delivered carrier {cid} {res.delivered}")
        print(f"MEASURED lost_symbols carrier {cid} {res.lost}")
        print(f"MEASURED gap_flags carrier {cid} {res.gaps}")
        print(f"MEASURED symbols_after_transmission carrier {cid} {res.beyond}")
        print(f"MEASURED drop_counters carrier {cid} {drops}")
        print(f"MEASURED evm_db carrier {cid} {evm:.2f}")
        totals["carriers"] += 1
        totals["lost"] += res.lost
        totals["evm"] = max(totals["evm"], evm)
        failures = list(res.failures)
        if "evm_db_max" in targets and not evm <= targets["evm_db_max"]:
            failures.append(f"EVM {evm:.2f} dB above {targets['evm_db_max']} dB")

        # the first three data symbols lean on R's pilots and the R-to-D0 measurement
        if res.symbol_evm:
            powers = {}
            for sym_evm, _, index, _ in res.symbol_evm:
                powers.setdefault(min(index, 3), []).append(10 ** (sym_evm / 10))
            print(f"MEASURED evm_db_by_data_index carrier {cid} " + " ".join(
                f"{'D' + str(m) if m < 3 else 'rest'} {10 * np.log10(np.mean(v)):.2f}"
                for m, v in sorted(powers.items())))

        # every data symbol meets the noiseless target where nothing but the design limits it; on
        # the two-ray channel the double-precision receiver misses it in the first symbols itself
        if res.symbol_evm:
            sym_evm, frame, index, cycle = max(res.symbol_evm)
            print(f"MEASURED worst_symbol_evm_db carrier {cid} {sym_evm:.2f} "
                  f"(frame {frame}, data index {index}, cycle {cycle})")
            if worst is None or sym_evm > worst[0]:
                worst = (sym_evm, cid, frame, index)
            noiseless = all(seg_noiseless(s) and not s.get("channel")
                            for s in [carrier] + [carrier.get("retune") or {}])
            if "evm_db_max" in targets and noiseless and not sym_evm <= targets["evm_db_max"]:
                failed = [e for e in res.symbol_evm if e[0] > targets["evm_db_max"]]
                failures.append(f"{len(failed)} data symbols above {targets['evm_db_max']} dB, "
                                f"worst {sym_evm:.2f} dB at frame {frame} data index {index}")

        if "every_symbol_evm_db_max" in targets and res.symbol_evm:
            failures += every_symbol_failures(cid, res.symbol_evm, targets["every_symbol_evm_db_max"])

        if cid in snapshots:
            failures += check_snapshot(cid, snapshots[cid], expected, carrier, targets)
        elif f"c{cid}_snapshot_clock" in expected:
            failures.append("no counter snapshot in snapshot_counters.txt")
        # a retune or restart discards and counts the old symbols in flight
        for cycle, gap, sure, possible in res.switch_gaps:
            snap = snapshots.get(cid)
            if snap is None:
                continue
            discard = snap["discard"]
            dropped = discard + snap["out_drop"] + snap["fft_drop"]
            print(f"MEASURED discard_at_restart carrier {cid} {discard} (old symbols in flight "
                  f"{sure} to {possible if possible is not None else 'unknown'})")
            if bool(gap) != (discard > 0):
                failures.append(f"first symbol after the restart (cycle {cycle}) has gap {int(gap)} "
                                f"with CNT_DISCARD {discard}")
            if dropped < sure:
                failures.append(f"{sure} old symbols in flight at the restart, CNT_DISCARD {discard} "
                                f"and drops {dropped - discard}")
            if possible is not None and discard > possible:
                failures.append(f"CNT_DISCARD {discard} above the {possible} old symbols that can "
                                "be in flight at the restart")
        key = f"c{cid}_ideal_evm_db"
        if "ideal_margin_db" in targets:
            if key not in expected:
                failures.append("no ideal-receiver EVM in expected.npz")
            else:
                floor = float(expected[key])
                print(f"MEASURED evm_vs_ideal_db carrier {cid} {evm - floor:.2f}")
                if not evm <= floor + targets["ideal_margin_db"]:
                    failures.append(f"EVM {evm:.2f} dB more than {targets['ideal_margin_db']} dB "
                                    f"above the ideal receiver's {floor:.2f} dB")
        key = f"c{cid}_float_evm_db"
        if "float_margin_db" in targets:
            if key not in expected:
                failures.append("no double-precision reference EVM in expected.npz")
            elif not np.isfinite(float(expected[key])):
                failures.append("the double-precision receiver delivered no symbol to compare with")
            else:
                ref = float(expected[key])
                print(f"MEASURED evm_vs_float_db carrier {cid} {evm - ref:.2f}")
                if not evm <= ref + targets["float_margin_db"]:
                    failures.append(f"EVM {evm:.2f} dB more than {targets['float_margin_db']} dB "
                                    f"above the double-precision {ref:.2f} dB")
        # without channel noise the design's own error is held to the stages' share of the noise
        # budget, and the noiseless target to the carrier and every symbol where it applies
        if "design_error_db_max" in targets:
            limit = targets["design_error_db_max"]
            outputs = float_outputs(expected, cid)
            if outputs is None:
                failures.append("no double-precision receiver output in expected.npz")
            elif not res.aligned:
                failures.append("no delivered data symbol to compare with the double-precision receiver")
            else:
                own, unmatched = design_error(res, segs, outputs)
                worst_symbol = max(res.symbol_evm)[0]
                target = targets.get("evm_db_max")
                applied = "" if target is None else f" (target {target})"
                print(f"MEASURED noiseless_rule carrier {cid} evm {evm:.2f}{applied} worst_symbol "
                      f"{worst_symbol:.2f}{applied} design_error {own:.2f} (limit {limit}) over "
                      f"{len(res.aligned) - len(unmatched)} of {len(res.aligned)} symbols")
                if unmatched:
                    failures.append(f"{len(unmatched)} delivered symbols without a double-precision "
                                    f"output, first frame {unmatched[0][0]} data index {unmatched[0][1]}")
                if not own <= limit:
                    failures.append(f"design error {own:.2f} dB above {limit} dB")
        references = [float(expected[k]) for k in (f"c{cid}_float_evm_db", f"c{cid}_ideal_evm_db")
                      if k in expected]
        if len(references) == 2:
            print(f"MEASURED evm_references_db carrier {cid} design {evm:.2f} double "
                  f"{references[0]:.2f} ideal {references[1]:.2f}")
        if targets.get("drops_expected"):
            if res.lost and not drops:
                failures.append(f"{res.lost} symbols missing but drop counters are zero")
        elif "lost_symbols_max" in targets and res.lost > targets["lost_symbols_max"]:
            failures.append(f"{res.lost} lost symbols")
        if res.lost and not drops:
            failures.append("symbols missing with zero drop and discard counters")
        if res.gaps and not drops:
            failures.append("gap flags with zero drop and discard counters")
        for cycle, count, gap in res.skips[:10]:
            where = "at end of run" if cycle is None else f"before cycle {cycle}"
            print(f"  carrier {cid}: {count} missing {where}, gap flag {int(gap)}")
        verdict = "PASS" if not failures else "FAIL"
        print(f"RESULT carrier {cid} {verdict}" + ("" if not failures else ": " + "; ".join(failures[:5])))
        ok &= not failures
    # throughput over the span of the delivered stream
    if len(rows) > 1:
        span = (rows[-1][0] - rows[0][0]) / 76.8e6
        frames = sum(counters.get(f"c{c['id']}_cnt_frames", 0) * (c["n_data"] + 2)
                     for c in case["carriers"] if c["enable"])
        print(f"MEASURED delivered_data_re_rate {len(rows) / span / 1e6:.2f} M RE/s over {span * 1e3:.2f} ms")
        print(f"MEASURED grid_re_rate_from_frame_counters {frames * 768 / span / 1e6:.2f} M RE/s")
    if totals["carriers"]:
        limit = case_targets.get("lost_symbols_max")
        print(f"MEASURED lost_symbols_total {totals['lost']}"
              + ("" if limit is None else f" (target {limit})"))
        print(f"MEASURED evm_db_worst_carrier {totals['evm']:.2f}"
              + ("" if "evm_db_max" not in case_targets else f" (target {case_targets['evm_db_max']})"))
    if worst is not None:
        print(f"MEASURED worst_symbol_evm_db {worst[0]:.2f} carrier {worst[1]} frame {worst[2]} "
              f"data index {worst[3]}")
    if "noise_check" in case:
        from . import noise
        failures = noise.check(case, args.dir, expected, symbols)
        print("RESULT noise_var " + ("PASS" if not failures else "FAIL: " + "; ".join(failures)))
        ok &= not failures
    if case_targets.get("drops_expected") and not any(
            carrier_counter(counters, c["id"], ("drop",)) for c in case["carriers"]):
        print("RESULT drops FAIL: overflow case produced no drop")
        ok = False
    print(f"RESULT check {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
