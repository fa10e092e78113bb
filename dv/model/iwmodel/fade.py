"""Carriers silent for whole frames ("fade": {"frame": k, "frames": n}) and their check.

python -m iwmodel.fade --out DIR --case CASE --seed SEED --count N writes N copies of CASE with
carrier offsets drawn from -4 to +4 spacings and prints their paths, for run_group.sh.
"""
import argparse
import json
import os
import sys

import numpy as np

from . import case as cases
from . import check
from . import waveform as wf

WATCH_FIELDS = check.SNAPSHOT_FIELDS + ("freq_loop", "time_loop", "status", "irq_status")
STATES = ("off", "search", "acquire", "track")
IRQ_LOCK_LOSS = 1
IRQ_CAUSE_STRIDE = 8

# FREQ_LOOP counts 2^-32 cycle per sample, and a spacing is 1/1,024 cycle per sample
LOOP_WORD_PER_SPACING = 2 ** 32 / wf.FFT_N
# TIME_LOOP is rho >>> 8, samples per symbol with 16 fraction bits
TIME_LOOP_ONE = 2 ** 16
FRAC_OFFSET_ONE = 2 ** 15

# a frame's reading is taken after the loops have taken the measurement of its last data symbol,
# which arrives at most four symbols after it, and before the first of the next frame, which
# arrives at least two symbols after that frame's D0
WATCH_DELAY_SYMBOLS = 4.5

OFFSET_RANGE = 4.0

# data jobs are triggered by the symbol three positions on
TRIGGER_LAG = 3


def fade_of(carrier):
    fade = carrier.get("fade")
    if not fade:
        return None
    return int(fade["frame"]), int(fade["frames"])


def has_fade(case):
    return any(fade_of(carrier) for carrier in case["carriers"])


def silence(x, seg, starts):
    """Zeroes the carrier's own contribution over its faded frames, in place."""
    fade = fade_of(seg)
    if fade is None:
        return
    first, count = fade
    if first + count > len(starts):
        raise ValueError(f"carrier {seg['id']}: fade past the last of {len(starts)} frames")
    begin = int(np.ceil(starts[first]))
    end = int(np.ceil(starts[first] + count * cases.frame_samples(seg)))
    x[begin:end] = 0.0


def frame_start(seg, frame):
    return seg["frame_start"][0] + frame * cases.frame_samples(seg)


def frame_end_clock(seg, frame):
    return frame_start(seg, frame + 1) / 4


def write_watch(out, case, expected):
    """Clocks at which the testbench reads a faded carrier's counters and loops, one per frame."""
    lines = []
    for carrier in case["carriers"]:
        if fade_of(carrier) is None:
            continue
        cid = carrier["id"]
        seg = {"frame_start": expected[f"c{cid}s0_frame_start"], **carrier}
        delay = WATCH_DELAY_SYMBOLS * cases.CLOCKS_PER_SYMBOL
        for frame in range(len(seg["frame_start"])):
            lines.append((int(frame_end_clock(seg, frame) + delay), cid))
        # the interrupt causes right after the counter snapshot
        lines.append((int(expected[f"c{cid}_snapshot_clock"]) + 1, cid))
    with open(os.path.join(out, "watch.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(f"{clock} {cid}\n" for clock, cid in sorted(lines)))


def read_watch(path):
    readings = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 2 + len(WATCH_FIELDS):
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            values = [int(v) for v in parts]
            readings.setdefault(values[0], []).append(dict(zip(WATCH_FIELDS, values[2:]), cycle=values[1]))
    return readings


def sequences(symbols, n_data):
    """Delivered symbols split into acquisitions; a new one starts in frame 0 as the stream
    checker of the testbench decides it."""
    found = []
    last = None
    for sym in symbols:
        fresh = last is None
        if not fresh:
            frame, index = last.frame, last.index + 1
            if index == n_data:
                frame, index = (frame + 1) % 256, 0
            jump = ((sym.frame - frame) % 256) * n_data + sym.index - index
            fresh = sym.frame == 0 and jump != 0 and (sym.index == 0 or last.frame != 0)
        if fresh:
            found.append([])
        found[-1].append(sym)
        last = sym
    return found


def symbol_end_clock(seg, frame, index):
    return (frame_start(seg, frame) + (index + 3) * cases.symbol_samples(seg)) / 4


def role(frame, fade, n_frames):
    first, count = fade
    if frame >= n_frames:
        return "after_transmission"
    if frame < first:
        return "before"
    if frame < first + count:
        return "silent"
    if frame == first + count:
        return "return"
    return "judged"


def snr_db(carrier, noise_lsb):
    """In-band SNR of a carrier against white converter noise over the whole Nyquist band."""
    if noise_lsb <= 0:
        return np.inf
    signal_power = (wf.ADC_FULL * 10 ** (carrier["level_dbfs"] / 20)) ** 2 / 2
    in_band = noise_lsb ** 2 * wf.NUM_ACTIVE * wf.SPACING / (wf.FS_ADC / 2)
    return 10 * np.log10(signal_power / in_band)


def db(err, power):
    return 10 * np.log10(max(err, 1e-30) / power)


class FadeCheck:
    def __init__(self, carrier, case, expected, symbols, snapshot, watch):
        self.carrier = carrier
        self.cid = carrier["id"]
        self.case = case
        self.targets = {**case["targets"], **carrier.get("targets", {})}
        self.fade = fade_of(carrier)
        segs = check.load_segments(expected, self.cid)
        self.seg = {**segs[0], "sco_ppm": carrier["sco_ppm"]}
        self.n_frames = len(self.seg["values"])
        self.n_data = self.seg["n_data"]
        self.symbols = symbols
        self.snapshot = snapshot
        self.watch = sorted(watch, key=lambda item: item["cycle"])
        self.float = check.float_outputs(expected, self.cid)
        self.failures = []
        self.records = []
        self.lost = 0

    def fail(self, text):
        self.failures.append(text)

    def align(self):
        """(sequence, sent frame) of every delivered symbol; the first acquisition by its best
        matching frame, a later one by the delivery latency of the first."""
        seqs = sequences(self.symbols, self.n_data)
        if not seqs:
            self.fail("no symbol delivered")
            return []
        aligned = []
        latency = None
        for number, seq in enumerate(seqs):
            head = seq[0]
            if head.frame != 0:
                self.fail(f"acquisition {number} starts in frame tag {head.frame}, not 0")
            best, err = check.best_frame(head, self.seg)
            if number == 0:
                if best is None:
                    self.fail(f"cannot align the first symbol at cycle {head.cycle}")
                    return []
                offset = best - head.frame
            else:
                candidates = range(self.n_frames + 8)
                start = min(candidates, key=lambda f: abs(
                    head.cycle - symbol_end_clock(self.seg, f, head.index) - latency))
                offset = start - head.frame
                print(f"MEASURED fade_acquisition carrier {self.cid} acquisition {number} first "
                      f"symbol D{head.index} of frame tag {head.frame} at cycle {head.cycle}, sent "
                      f"frame {start} by the latency of the first acquisition (best matching sent "
                      f"frame {best}, {db(err, 1.0):.2f} dB), gap {int(head.gap)}")
            previous = None
            for sym in seq:
                frame = sym.frame + offset
                if previous is not None:
                    while frame < previous - 128:
                        frame += 256
                aligned.append((number, frame, sym))
                previous = frame
            if number == 0:
                lags = [sym.cycle - symbol_end_clock(self.seg, f, sym.index)
                        for _, f, sym in aligned if f < self.n_frames]
                latency = float(np.median(lags))
                print(f"MEASURED fade_latency_clocks carrier {self.cid} {latency:.0f} (median from the "
                      "end of a data symbol to its first transfer, first acquisition)")
        return aligned

    def order(self, aligned):
        """Tags, order, whole symbols, pilot flags and gap flags within every acquisition."""
        lost = 0
        position = None
        for number, frame, sym in aligned:
            for err in sym.errors:
                self.fail(f"symbol at cycle {sym.cycle}: {err}")
            if sym.index >= self.n_data:
                self.fail(f"symbol at cycle {sym.cycle} has data index {sym.index}")
                continue
            here = frame * self.n_data + sym.index
            if position is None or position[0] != number:
                if number == 0 and sym.index != 0 and not sym.gap:
                    self.fail(f"first delivered symbol D{sym.index} without gap flag")
                lost += sym.index if number == 0 else 0
            else:
                skipped = here - position[1] - 1
                if skipped < 0:
                    self.fail(f"symbol at cycle {sym.cycle} out of order (frame {frame} D{sym.index})")
                elif skipped and not sym.gap:
                    self.fail(f"{skipped} symbols missing before cycle {sym.cycle} without gap flag")
                elif not skipped and sym.gap:
                    self.fail(f"gap flag at cycle {sym.cycle} (frame {frame} D{sym.index}) without a "
                              "missing symbol")
                lost += max(0, skipped)
            position = (number, here)
            if frame < self.n_frames and not np.array_equal(sym.pilot, self.seg["pilot"][sym.index]):
                self.fail(f"pilot flags wrong at cycle {sym.cycle}")
        return lost

    def evaluate(self, aligned):
        for number, frame, sym in aligned:
            if frame >= self.n_frames or sym.index >= self.n_data:
                continue
            evm = db(check.error_power(sym, self.seg, frame), 1.0)
            floated = None
            if self.float is not None:
                rows = self.float.get((frame, sym.index), [])
                if rows:
                    ref = self.seg["values"][frame, sym.index]
                    data = ~self.seg["pilot"][sym.index]
                    row = rows[-1][1]
                    floated = (np.sum(np.abs(row[data] - ref[data]) ** 2),
                               np.sum(np.abs(sym.values[data] - row[data]) ** 2),
                               np.sum(np.abs(ref[data]) ** 2))
            self.records.append({"seq": number, "frame": frame, "index": sym.index, "evm": evm,
                                 "cycle": sym.cycle, "gap": sym.gap, "float": floated,
                                 "role": role(frame, self.fade, self.n_frames)})

    def reading_after(self, frame):
        clock = frame_end_clock(self.seg, frame) + WATCH_DELAY_SYMBOLS * cases.CLOCKS_PER_SYMBOL
        later = [item for item in self.watch if item["cycle"] >= int(clock)]
        return later[0] if later else None

    def print_frames(self):
        limit = self.targets.get("evm_db_max")
        for frame in range(self.n_frames):
            rows = [r for r in self.records if r["frame"] == frame]
            text = f"MEASURED fade_frame carrier {self.cid} frame {frame} {role(frame, self.fade, self.n_frames)}"
            if rows:
                worst = max(rows, key=lambda r: r["evm"])
                above = sum(r["evm"] > limit for r in rows) if limit is not None else 0
                seqs = sorted({r["seq"] for r in rows})
                text += (f" symbols {len(rows)} of {self.n_data} (acquisition {','.join(map(str, seqs))})"
                         f" worst_evm_db {worst['evm']:+.2f} at D{worst['index']} above_limit {above}")
                floats = [db(r["float"][0], r["float"][2]) for r in rows if r["float"] is not None]
                if floats:
                    text += f" float_worst_db {max(floats):+.2f}"
            else:
                text += " symbols 0"
            reading = self.reading_after(frame)
            if reading is not None:
                text += (f" | clock {reading['cycle']}: lock_loss {reading['lock_loss']} "
                         f"rsearch_fail {reading['rsearch_fail']} frames {reading['frames']} "
                         f"freq_loop_spacings {reading['freq_loop'] / LOOP_WORD_PER_SPACING:+.4f} "
                         f"time_loop {reading['time_loop']} state {STATES[reading['status'] & 3]} "
                         f"slips {reading['slip']} discard {reading['discard']}")
            print(text)

    def loop_lines(self):
        first, count = self.fade
        before = self.reading_after(first - 1) if first > 0 else None
        after = self.reading_after(first + count - 1)
        if before is not None and after is not None:
            move = (after["freq_loop"] - before["freq_loop"]) / LOOP_WORD_PER_SPACING
            print(f"MEASURED fade_freq_loop_move carrier {self.cid} {move:+.4f} spacings over the silent "
                  f"frames ({before['freq_loop']} to {after['freq_loop']}), TIME_LOOP {before['time_loop']} "
                  f"to {after['time_loop']} ({after['time_loop'] / TIME_LOOP_ONE:+.4f} samples per symbol)")
        if self.snapshot is not None:
            snap = self.snapshot
            offset = check.effective_offset(self.carrier)
            target = offset - snap["int_offset"] - snap["frac_offset"] / FRAC_OFFSET_ONE
            print(f"MEASURED fade_loop_target carrier {self.cid} {target:+.4f} spacings (carrier offset "
                  f"{offset:+.4f} less INT_OFFSET {snap['int_offset']} and FRAC_OFFSET "
                  f"{snap['frac_offset']} of the last acquisition), the value FREQ_LOOP holds in lock")

    def counters(self, lost, acquisitions):
        snap = self.snapshot
        if snap is None:
            self.fail("no counter snapshot at the end of the transmission")
            return 0
        print(f"MEASURED counters_at_end_of_transmission carrier {self.cid} " +
              " ".join(f"{key} {snap[key]}" for key in check.SNAPSHOT_FIELDS))
        for key in ("fft_drop", "out_drop"):
            if snap[key]:
                self.fail(f"CNT_{key.upper()} {snap[key]}, model 0")
        offset = check.effective_offset(self.carrier)
        if abs(snap["int_offset"] - offset) > check.BIN_SHIFT_TOLERANCE:
            self.fail(f"INT_OFFSET {snap['int_offset']} for a carrier offset of {offset:.3f} spacings")
        if lost > snap["discard"] + snap["out_drop"] + snap["fft_drop"]:
            self.fail(f"{lost} symbols missing, CNT_DISCARD {snap['discard']} and drops "
                      f"{snap['out_drop'] + snap['fft_drop']}")
        if lost and self.targets.get("lost_symbols_max") == 0:
            self.fail(f"{lost} symbols missing within an acquisition")
        if not snap["lock_loss"] and snap["discard"]:
            self.fail(f"CNT_DISCARD {snap['discard']} without a loss of lock")
        starts = [(r["seq"], r["gap"]) for r in self.first_of_acquisitions()]
        flagged = sum(gap for seq, gap in starts if seq > 0)
        if snap["discard"] == 0 and flagged:
            self.fail("gap flag on the first symbol of a new acquisition with CNT_DISCARD 0")
        if snap["discard"] and acquisitions == 2 and not flagged:
            self.fail(f"no gap flag on the first symbol of the new acquisition with CNT_DISCARD "
                      f"{snap['discard']}")

        # frames of the faded carrier: every S that arrives in track passes, none in silence
        low = int(self.expected_frames[0]) - self.fade[1]
        high = int(self.expected_frames[1])
        if acquisitions > 1:
            low = 1
        if not low <= snap["frames"] <= high:
            self.fail(f"CNT_FRAMES {snap['frames']}, model {low} to {high}")
        return snap["lock_loss"]

    def first_of_acquisitions(self):
        seen = set()
        out = []
        for r in self.records:
            if r["seq"] not in seen:
                seen.add(r["seq"])
                out.append(r)
        return out

    def irq_lock_loss(self):
        """LOCK_LOSS cause of the carrier in the first reading after the snapshot; the cause is
        only set and never cleared during the run."""
        if self.snapshot is None:
            return None
        readings = [item for item in self.watch if item["cycle"] >= self.snapshot["cycle"]]
        if not readings:
            return None
        return bool((readings[0]["irq_status"] >> (IRQ_CAUSE_STRIDE * self.cid + IRQ_LOCK_LOSS)) & 1)

    def pre_fade(self):
        """Symbols before the fade against the per-symbol target and the double-precision
        receiver."""
        rows = [r for r in self.records if r["role"] == "before" and r["seq"] == 0]
        limit = self.targets.get("evm_db_max")
        if not rows:
            self.fail("no data symbol delivered before the fade")
            return
        above = [r for r in rows if limit is not None and r["evm"] > limit]
        if above:
            worst = max(above, key=lambda r: r["evm"])
            self.fail(f"{len(above)} data symbols before the fade above {limit} dB, worst "
                      f"{worst['evm']:+.2f} dB at frame {worst['frame']} D{worst['index']}")
        matched = [r for r in rows if r["float"] is not None]
        judged = ("design_error_db_max", "float_margin_db")
        if not any(key in self.targets for key in judged):
            return
        if len(matched) < len(rows):
            self.fail(f"{len(rows) - len(matched)} data symbols before the fade without a "
                      "double-precision output")
            return
        power = sum(r["float"][2] for r in rows)
        own = db(sum(r["float"][1] for r in rows), power)
        reference = db(sum(r["float"][0] for r in rows), power)
        evm = db(sum(10 ** (r["evm"] / 10) * r["float"][2] for r in rows), power)
        print(f"MEASURED fade_before carrier {self.cid} evm_db {evm:.2f} float_evm_db {reference:.2f} "
              f"design_error_db {own:.2f} over {len(rows)} symbols")
        if "design_error_db_max" in self.targets and not own <= self.targets["design_error_db_max"]:
            self.fail(f"design error before the fade {own:.2f} dB above "
                      f"{self.targets['design_error_db_max']} dB")
        if "float_margin_db" in self.targets and not evm <= reference + self.targets["float_margin_db"]:
            self.fail(f"EVM before the fade {evm:.2f} dB more than {self.targets['float_margin_db']} dB "
                      f"above the double-precision {reference:.2f} dB")

    def rule(self, lock_loss, acquisitions):
        """Right symbols from the second frame after the return on, or a loss of lock and a new
        acquisition whose symbols are right."""
        limit = self.targets["evm_db_max"]
        first, count = self.fade
        fail_limit = max(1, int(self.carrier["fail_limit"]))
        old = [r for r in self.records if r["seq"] == 0 and r["role"] == "judged"]
        new = [r for r in self.records if r["seq"] > 0]
        wrong_old = [r for r in old if r["evm"] > limit]
        wrong_new = [r for r in new if r["evm"] > limit]
        irq = self.irq_lock_loss()
        # the last three data symbols of the last frame wait for the triggers of a frame that is
        # never sent
        tail = min(TRIGGER_LAG, self.n_data)
        expected_judged = (self.n_frames - first - count - 1) * self.n_data - tail
        outcome = "stayed_in_track" if acquisitions == 1 and not lock_loss else (
            "lost_lock_and_acquired" if acquisitions > 1 and lock_loss else "inconsistent")
        worst = max(old + new, key=lambda r: r["evm"], default=None)
        where = "" if worst is None else (f", worst {worst['evm']:+.2f} dB at frame {worst['frame']} "
                                          f"D{worst['index']} of acquisition {worst['seq']}")
        print(f"MEASURED fade_rule carrier {self.cid} outcome {outcome} lock_loss {lock_loss} "
              f"irq_lock_loss {'none' if irq is None else int(irq)} acquisitions {acquisitions} "
              f"judged_old {len(old)} wrong_old {len(wrong_old)} new {len(new)} wrong_new "
              f"{len(wrong_new)} (limit {limit} dB){where}")
        if outcome == "stayed_in_track":
            if count >= fail_limit:
                self.fail(f"a fade of {count} frames with FAIL_LIMIT {fail_limit} left the carrier in "
                          "track without a loss of lock")
            if wrong_old:
                self.fail(f"{len(wrong_old)} of {len(old)} data symbols from the second frame after "
                          f"the return on above {limit} dB without a loss of lock, worst "
                          f"{max(r['evm'] for r in wrong_old):+.2f} dB at frame "
                          f"{max(wrong_old, key=lambda r: r['evm'])['frame']}")
            if len(old) < expected_judged:
                self.fail(f"{len(old)} of the {expected_judged} data symbols from the second frame after "
                          "the return on delivered")
            return
        if outcome == "inconsistent":
            if lock_loss:
                self.fail(f"CNT_LOCK_LOSS {lock_loss} without a new acquisition before the "
                          "transmission ended")
            else:
                self.fail(f"{acquisitions} acquisitions in the stream without a loss of lock")
            return
        if not irq:
            self.fail("CNT_LOCK_LOSS rose without the LOCK_LOSS interrupt cause")
        if wrong_new:
            self.fail(f"{len(wrong_new)} of {len(new)} data symbols of the new acquisition above "
                      f"{limit} dB, worst {max(r['evm'] for r in wrong_new):+.2f} dB")
        last_frame = self.n_frames - 1
        delivered = sum(r["frame"] == last_frame for r in new)
        if delivered < self.n_data - tail:
            self.fail(f"the new acquisition delivered {delivered} of the {self.n_data} data symbols of "
                      "the last frame")

    def run(self, expected_frames):
        self.expected_frames = expected_frames
        first, count = self.fade
        print(f"fade carrier {self.cid}: frames {first} to {first + count - 1} silent, frame "
              f"{first + count} is the first after the return, frames {first + count + 1} to "
              f"{self.n_frames - 1} are judged against {self.targets['evm_db_max']} dB per data "
              "symbol unless the carrier loses lock and acquires again, and then every symbol of "
              "the new acquisition is")
        print(f"fade carrier {self.cid}: the counters and loops of a frame are read "
              f"{WATCH_DELAY_SYMBOLS} symbol periods after it ends, so the reading includes the next "
              "frame's S and R checks; float_worst_db is the double-precision receiver, which has no "
              "checks in track and never loses lock, so after the fade it is shown and not judged")
        aligned = self.align()
        if not aligned:
            return self.failures
        lost = self.order(aligned)
        self.lost = lost
        acquisitions = 1 + max(number for number, _, _ in aligned)
        self.evaluate(aligned)
        self.print_frames()
        self.loop_lines()
        lock_loss = self.counters(lost, acquisitions)
        print(f"MEASURED lost_symbols carrier {self.cid} {lost}")
        self.pre_fade()
        self.rule(lock_loss, acquisitions)
        return self.failures


def check_case(case_path, folder):
    ok = True
    try:
        expected = dict(np.load(os.path.join(folder, "expected.npz")))
        case = cases.load(case_path)
        rows = check.read_axis(os.path.join(folder, "axis.txt"))
        snapshots = check.read_snapshots(os.path.join(folder, "snapshot_counters.txt"))
        watch = read_watch(os.path.join(folder, "watch_counters.txt"))
    except (OSError, ValueError, KeyError) as exc:
        print(f"RESULT check FAIL cannot read inputs: {exc}")
        return 1
    noise = case["adc_noise_lsb"]
    by_carrier = {}
    for sym in check.split_symbols(rows):
        by_carrier.setdefault(sym.carrier, []).append(sym)
    ids = {carrier["id"] for carrier in case["carriers"]}
    for cid in sorted(set(by_carrier) - ids):
        print(f"RESULT carrier {cid} FAIL {len(by_carrier[cid])} symbols from a disabled carrier")
        ok = False
    for carrier in case["carriers"]:
        cid = carrier["id"]
        if fade_of(carrier) is None or carrier.get("retune") or carrier.get("restart"):
            print(f"RESULT carrier {cid} FAIL a fade case holds faded carriers only, without retune "
                  "or restart")
            ok = False
            continue
        if noise > 0:
            print(f"MEASURED fade_snr_db carrier {cid} {snr_db(carrier, noise):.1f} (level "
                  f"{carrier['level_dbfs']} dBFS, {noise} LSB RMS of converter noise over the "
                  f"{wf.FS_ADC / 2e6:.1f} MHz band, {wf.NUM_ACTIVE * wf.SPACING / 1e6:.1f} MHz occupied)")
        frames = (expected[f"c{cid}_frames_low"], expected[f"c{cid}_frames_high"])
        checker = FadeCheck(carrier, case, expected, by_carrier.get(cid, []), snapshots.get(cid),
                            watch.get(cid, []))
        failures = checker.run(frames)
        print(f"RESULT carrier {cid} {'PASS' if not failures else 'FAIL'}"
              + ("" if not failures else ": " + "; ".join(failures[:5])))
        ok &= not failures
        judged = [r for r in checker.records if r["seq"] > 0 or r["role"] in ("before", "judged")]
        if judged:
            worst = max(judged, key=lambda r: r["evm"])
            evm = 10 * np.log10(np.mean([10 ** (r["evm"] / 10) for r in judged]))
            print(f"MEASURED evm_db_worst_carrier {evm:.2f} (judged symbols)")
            print(f"MEASURED worst_symbol_evm_db {worst['evm']:.2f} carrier {cid} frame {worst['frame']} "
                  f"data index {worst['index']}")
        print(f"MEASURED lost_symbols_total {checker.lost}")
    print(f"RESULT check {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def write_offset_cases(out, case_path, seed, count):
    """Copies of a case with every carrier's offset drawn uniformly within the acquisition range."""
    with open(case_path, encoding="utf-8") as handle:
        base = json.load(handle)
    name = os.path.splitext(os.path.basename(case_path))[0]
    rng = np.random.default_rng(seed)
    paths = []
    for number in range(count):
        variant = json.loads(json.dumps(base))
        for carrier in variant["carriers"]:
            carrier["cfo_spacings"] = round(float(rng.uniform(-OFFSET_RANGE, OFFSET_RANGE)), 3)
        path = os.path.join(out, f"{name}_offset{number}.json")
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(variant, handle, indent=1)
        paths.append(path)
    return paths


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=4)
    args = parser.parse_args(argv)
    for path in write_offset_cases(args.out, args.case, args.seed, args.count):
        print(path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
