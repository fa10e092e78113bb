"""Carriers silent for part of the transmission and their check.

A carrier's fade is either whole frames, {"frame": k, "frames": n}, or a span of carrier samples
at 19.2 Msps, {"frame": k, "offset_samples": s, "samples": n}, which starts s samples after the
first sample of the S of frame k.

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
from . import noise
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

# S of two equal halves: with half of its period silent at most 64 of the 512 products of the
# halves keep signal, an eighth of the plateau against the recommended threshold of 0.375. A
# smaller silent part of an S, or any part of an R short of the whole, is not decided here
S_SILENT_MIN = wf.SYM_LEN // 2

# NOISE_VAR reads of a case with the noise_var_hold target, one per symbol period, placed a
# quarter period away from the watch readings so that the two do not meet
NOISE_READ_SPACING = cases.CLOCKS_PER_SYMBOL
NOISE_READ_PHASE = cases.CLOCKS_PER_SYMBOL // 4
NOISE_HOLD_DB = 3.0


def fade_of(carrier):
    """(first frame, offset, length) of the fade in carrier samples, or None."""
    fade = carrier.get("fade")
    if not fade:
        return None
    first = int(fade["frame"])
    if "frames" in fade:
        if "offset_samples" in fade or "samples" in fade:
            raise ValueError(f"carrier {carrier['id']}: fade gives frames and samples")
        return first, 0, int(fade["frames"]) * wf.frame_len(carrier["n_data"])
    return first, int(fade["offset_samples"]), int(fade["samples"])


def has_fade(case):
    return any(fade_of(carrier) for carrier in case["carriers"])


class Span:
    """Silent samples of a carrier, counted from the first sample of frame 0, and what the check
    rule of the synchronization chapter makes of them."""

    def __init__(self, carrier, n_frames):
        first, offset, length = fade_of(carrier)
        self.n_data = carrier["n_data"]
        self.n_frames = n_frames
        self.frame_len = wf.frame_len(self.n_data)
        self.begin = first * self.frame_len + offset
        self.end = self.begin + length
        if first < 1 or offset < 0 or length <= 0:
            raise ValueError(f"carrier {carrier['id']}: a fade starts in frame 1 or later and is "
                             "not empty")
        if self.end > n_frames * self.frame_len:
            raise ValueError(f"carrier {carrier['id']}: fade past the last of {n_frames} frames")
        self.first = self.begin // self.frame_len
        self.last = (self.end - 1) // self.frame_len
        self.checks = self.failed_checks(carrier["id"])
        fail_limit = max(1, int(carrier["fail_limit"]))
        self.loss = None
        count = 0
        for frame, kind, failed in self.checks:
            count = count + 1 if failed else (count if kind == "S" else 0)
            if count >= fail_limit:
                self.loss = (kind, frame)
                break
        if any(failed for _, _, failed in self.checks):
            self.first_judged = self.end // self.frame_len + 1
        else:
            self.first_judged = self.last + 1

    def covered(self, frame, position):
        start = frame * self.frame_len + position * wf.SYM_LEN
        return max(0, min(self.end, start + wf.SYM_LEN) - max(self.begin, start))

    def failed_checks(self, cid):
        """(frame, S or R, failed) of every check in track from frame 1 on."""
        checks = []
        for frame in range(1, self.n_frames):
            s_cover = self.covered(frame, 0)
            r_cover = self.covered(frame, 1)
            if 0 < s_cover < S_SILENT_MIN or 0 < r_cover < wf.SYM_LEN:
                raise ValueError(f"carrier {cid}: the fade silences {s_cover} samples of S and "
                                 f"{r_cover} of R in frame {frame}, of which the outcome of the "
                                 "check is not decided")
            checks.append((frame, "S", s_cover > 0))
            checks.append((frame, "R", r_cover > 0))
        return checks

    def role(self, frame):
        if frame >= self.n_frames:
            return "after_transmission"
        if frame < self.first:
            return "before"
        if frame <= self.last:
            whole = self.begin <= frame * self.frame_len and (frame + 1) * self.frame_len <= self.end
            return "silent" if whole else "faded"
        if frame < self.first_judged:
            return "return"
        return "judged"

    def describe(self):
        failed = [f"{kind}_{frame}" for frame, kind, bad in self.checks if bad]
        first_frame, first_pos = divmod(self.begin, self.frame_len)
        last_frame, last_pos = divmod(self.end - 1, self.frame_len)
        text = (f"samples {first_pos} of frame {first_frame} to {last_pos} of frame {last_frame} "
                f"silent ({self.end - self.begin} samples), failed checks "
                f"{' '.join(failed) if failed else 'none'}")
        if self.loss is None:
            return text + ", the count never reaches FAIL_LIMIT"
        return text + f", the count reaches FAIL_LIMIT at the {self.loss[0]} check of frame {self.loss[1]}"


def silence(x, seg, starts):
    """Zeroes the carrier's own contribution over its fade, in place."""
    if fade_of(seg) is None:
        return
    span = Span(seg, len(starts))
    scale = cases.adc_per_sample(seg["sco_ppm"])
    begin = int(np.ceil(starts[0] + span.begin * scale))
    end = int(np.ceil(starts[0] + span.end * scale))
    x[begin:end] = 0.0


def frame_start(seg, frame):
    return seg["frame_start"][0] + frame * cases.frame_samples(seg)


def frame_end_clock(seg, frame):
    return frame_start(seg, frame + 1) / 4


def sample_clock(seg, position):
    """adc.hex line of a carrier sample counted from the first sample of frame 0."""
    return (seg["frame_start"][0] + position * cases.adc_per_sample(seg["sco_ppm"])) / 4


def faded_carrier(case):
    faded = [carrier for carrier in case["carriers"] if fade_of(carrier)]
    return faded[0] if len(faded) == 1 else None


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


def noise_read_clocks(case, expected):
    """NOISE_VAR reads from the frame before the fade to the end of the transmission."""
    carrier = faded_carrier(case)
    if carrier is None:
        raise ValueError("noise_var_hold needs exactly one faded carrier")
    cid = carrier["id"]
    seg = {"frame_start": expected[f"c{cid}s0_frame_start"], **carrier}
    span = Span(carrier, len(seg["frame_start"]))
    first = frame_start(seg, span.first - 1) / 4 + NOISE_READ_PHASE
    last = min(int(expected[f"c{cid}_snapshot_clock"]), int(expected["clocks"]) - 1)
    return carrier, [int(clock) for clock in np.arange(first, last, NOISE_READ_SPACING)]


def write_reads(out, case, expected):
    """reads.txt with the NOISE_VAR reads of a case that holds NOISE_VAR across the fade."""
    if not case["targets"].get("noise_var_hold"):
        return
    if "noise_check" in case:
        raise ValueError("a fade case with noise_var_hold has no noise_check")
    carrier, clocks = noise_read_clocks(case, expected)
    address = noise.CARRIER_BASE + noise.CARRIER_STRIDE * carrier["id"] + noise.NOISE_VAR_OFFSET
    with open(os.path.join(out, "reads.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(f"{clock} {address:03x}\n" for clock in clocks))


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
        segs = check.load_segments(expected, self.cid)
        self.seg = {**segs[0], "sco_ppm": carrier["sco_ppm"]}
        self.n_frames = len(self.seg["values"])
        self.span = Span(carrier, self.n_frames)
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
                                 "role": self.span.role(frame)})

    def reading_after(self, frame):
        clock = frame_end_clock(self.seg, frame) + WATCH_DELAY_SYMBOLS * cases.CLOCKS_PER_SYMBOL
        later = [item for item in self.watch if item["cycle"] >= int(clock)]
        return later[0] if later else None

    def print_frames(self):
        limit = self.targets.get("evm_db_max")
        for frame in range(self.n_frames):
            rows = [r for r in self.records if r["frame"] == frame]
            text = f"MEASURED fade_frame carrier {self.cid} frame {frame} {self.span.role(frame)}"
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
        before = self.reading_after(self.span.first - 1)
        after = self.reading_after(self.span.last)
        if before is not None and after is not None:
            move = (after["freq_loop"] - before["freq_loop"]) / LOOP_WORD_PER_SPACING
            print(f"MEASURED fade_freq_loop_move carrier {self.cid} {move:+.4f} spacings over the faded "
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

        # frames of the faded carrier: every S that arrives in track passes, none that the fade
        # fails
        low = int(self.expected_frames[0]) - sum(kind == "S" and failed
                                                  for _, kind, failed in self.span.checks)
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
        """Right symbols from the first judged frame on, or a loss of lock and a new acquisition
        whose symbols are right, whichever the check rule gives."""
        limit = self.targets["evm_db_max"]
        span = self.span
        old = [r for r in self.records if r["seq"] == 0 and r["role"] == "judged"]
        new = [r for r in self.records if r["seq"] > 0]
        wrong_old = [r for r in old if r["evm"] > limit]
        wrong_new = [r for r in new if r["evm"] > limit]
        irq = self.irq_lock_loss()
        # the last three data symbols of the last frame wait for the triggers of a frame that is
        # never sent
        tail = min(TRIGGER_LAG, self.n_data)
        expected_judged = (self.n_frames - span.first_judged) * self.n_data - tail
        outcome = "stayed_in_track" if acquisitions == 1 and not lock_loss else (
            "lost_lock_and_acquired" if acquisitions > 1 and lock_loss else "inconsistent")
        expected = "stayed_in_track" if span.loss is None else "lost_lock_and_acquired"
        worst = max(old + new, key=lambda r: r["evm"], default=None)
        where = "" if worst is None else (f", worst {worst['evm']:+.2f} dB at frame {worst['frame']} "
                                          f"D{worst['index']} of acquisition {worst['seq']}")
        print(f"MEASURED fade_rule carrier {self.cid} outcome {outcome} expected {expected} "
              f"fail_limit {self.carrier['fail_limit']} lock_loss {lock_loss} "
              f"irq_lock_loss {'none' if irq is None else int(irq)} acquisitions {acquisitions} "
              f"judged_old {len(old)} wrong_old {len(wrong_old)} new {len(new)} wrong_new "
              f"{len(wrong_new)} (limit {limit} dB){where}")
        if outcome == "inconsistent":
            if lock_loss:
                self.fail(f"CNT_LOCK_LOSS {lock_loss} without a new acquisition before the "
                          "transmission ended")
            else:
                self.fail(f"{acquisitions} acquisitions in the stream without a loss of lock")
            return
        if outcome != expected:
            if span.loss is None:
                self.fail(f"lost lock, but the fade never brings the failure count to FAIL_LIMIT "
                          f"{self.carrier['fail_limit']}")
            else:
                self.fail(f"stayed in track, but the failure count reaches FAIL_LIMIT "
                          f"{self.carrier['fail_limit']} at the {span.loss[0]} check of frame "
                          f"{span.loss[1]}")
        if outcome == "stayed_in_track":
            if wrong_old:
                self.fail(f"{len(wrong_old)} of {len(old)} data symbols from frame {span.first_judged} "
                          f"on above {limit} dB without a loss of lock, worst "
                          f"{max(r['evm'] for r in wrong_old):+.2f} dB at frame "
                          f"{max(wrong_old, key=lambda r: r['evm'])['frame']}")
            if len(old) < expected_judged:
                self.fail(f"{len(old)} of the {expected_judged} data symbols from frame "
                          f"{span.first_judged} on delivered")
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

    def noise_hold(self, reads, noise_lsb):
        """NOISE_VAR after the fade against the last read before it: within 3 dB with converter
        noise, and without it within the noise budget's allowance for the design's own noise."""
        begin = sample_clock(self.seg, self.span.begin)
        after_from = frame_start(self.seg, self.span.last + 1) / 4
        before = [(clock, value) for clock, value in sorted(reads.items()) if clock <= begin]
        after = [(clock, value) for clock, value in sorted(reads.items()) if clock >= after_from]
        for frame in range(self.span.first - 1, self.n_frames):
            low, high = frame_start(self.seg, frame) / 4, frame_end_clock(self.seg, frame)
            values = [value for clock, value in reads.items() if low <= clock < high]
            if values:
                print(f"MEASURED fade_noise_var carrier {self.cid} frame {frame} {self.span.role(frame)} "
                      f"reads {len(values)} min {min(values)} max {max(values)} last {values[-1]}")
        if not before or not after:
            self.fail(f"NOISE_VAR reads: {len(before)} before the fade and {len(after)} after it")
            return
        clock, reference = before[-1]
        worst_clock, worst = max(after, key=lambda item: abs(item[1] - reference))
        if noise_lsb > 0:
            change = 10 * np.log10(max(worst, 1e-9) / max(reference, 1e-9))
            allowed = f"{NOISE_HOLD_DB} dB"
            held = reference > 0 and abs(change) <= NOISE_HOLD_DB
            shown = f"{change:+.2f} dB"
        else:
            allowance = noise.PAIR_SHARE * noise.own_noise_bound()
            allowed = f"{allowance:.2f} LSB^2, the design's own noise"
            held = abs(worst - reference) <= allowance
            shown = f"{worst - reference:+d} LSB^2"
        print(f"MEASURED fade_noise_var_hold carrier {self.cid} before {reference} (clock {clock}) "
              f"after: {len(after)} reads from clock {after[0][0]}, first {after[0][1]}, farthest "
              f"{worst} at clock {worst_clock} ({shown}, allowed {allowed})")
        if not held:
            self.fail(f"NOISE_VAR {worst} at clock {worst_clock} after the fade against {reference} "
                      f"before it ({shown}, allowed {allowed})")

    def run(self, expected_frames, reads=None, noise_lsb=0.0):
        self.expected_frames = expected_frames
        span = self.span
        print(f"fade carrier {self.cid}: {span.describe()} with FAIL_LIMIT "
              f"{self.carrier['fail_limit']}")
        print(f"fade carrier {self.cid}: frames {span.first} to {span.last} are faded and frame "
              f"{span.first_judged} is the first judged; from it to frame {self.n_frames - 1} every "
              f"data symbol is judged against {self.targets['evm_db_max']} dB unless the carrier "
              "loses lock and acquires again, and then every symbol of the new acquisition is. "
              "A fade that fails an S or R check also exempts the frame in which the signal "
              "returns; one that fails none exempts its own frames only")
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
        if reads is not None:
            self.noise_hold(reads, noise_lsb)
        return self.failures


def check_case(case_path, folder):
    ok = True
    try:
        expected = dict(np.load(os.path.join(folder, "expected.npz")))
        case = cases.load(case_path)
        rows = check.read_axis(os.path.join(folder, "axis.txt"))
        snapshots = check.read_snapshots(os.path.join(folder, "snapshot_counters.txt"))
        watch = read_watch(os.path.join(folder, "watch_counters.txt"))
        reads = None
        if case["targets"].get("noise_var_hold"):
            reads = noise.read_values(os.path.join(folder, "reads_out.txt"))
    except (OSError, ValueError, KeyError) as exc:
        print(f"RESULT check FAIL cannot read inputs: {exc}")
        return 1
    noise_lsb = case["adc_noise_lsb"]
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
        if noise_lsb > 0:
            print(f"MEASURED fade_snr_db carrier {cid} {snr_db(carrier, noise_lsb):.1f} (level "
                  f"{carrier['level_dbfs']} dBFS, {noise_lsb} LSB RMS of converter noise over the "
                  f"{wf.FS_ADC / 2e6:.1f} MHz band, {wf.NUM_ACTIVE * wf.SPACING / 1e6:.1f} MHz occupied)")
        frames = (expected[f"c{cid}_frames_low"], expected[f"c{cid}_frames_high"])
        checker = FadeCheck(carrier, case, expected, by_carrier.get(cid, []), snapshots.get(cid),
                            watch.get(cid, []))
        failures = checker.run(frames, reads, noise_lsb)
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
