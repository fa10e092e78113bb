"""Writes the vectors of one test case.

Files in the output folder:
  adc.hex       one line per clock, lanes 3..0 as 3 hex digits each, lane 0 oldest
  carriers.txt  id enable center_word n_data det_threshold fail_limit
                freq_kp freq_ki time_kp time_ki interp_set (decimal, 4 lines)
  events.txt    clock followed by the carriers.txt fields, one line per retune;
                the clock is the adc.hex line at which the new setting is applied
  stall.txt     mode period stalled seed
  snapshot.txt  clock carrier, one line per carrier: counters read once its transmission ended
  watch.txt     clock carrier, one line per frame of a faded carrier: counters and loops
  reads.txt     clock address, registers read at the given adc.hex line (iwmodel.noise, and
                iwmodel.fade for a case with the noise_var_hold target)
  expected.npz  transmitted values for the checker, and the reference receivers' EVM and the
                double-precision receiver's equalized symbols
"""
import argparse
import json
import os
import sys

import numpy as np

from . import case as cases
from . import fade
from . import waveform as wf

# single slips that the first R measurement after a detection can order (under twelve
# samples of error, or one larger step)
ACQUISITION_SLIPS = 11


def segment_signal(case, seg, index, n_samples):
    seed = case["seed"]
    cid = seg["id"]
    rng = np.random.default_rng([seed, cid, index, 0])
    n_frames = cases.seg_frames(case, seg)
    bb, values, masks = wf.build_frames(n_frames, seg["n_data"], seg["modulation"], rng)
    start = seg["start_sample"]

    # an S sent early, with silence up to R, looks to the receiver like a detection that much
    # early, so the first R measurement orders a window step of more than eleven samples; an S
    # sent late loses its tail to R and moves the detection by half its delay
    lead = int(seg.get("sync_lead_samples", 0))
    sync = bb[:wf.SYM_LEN].copy()
    if lead > 0:
        bb = np.concatenate([np.zeros(lead, complex), bb])
        bb[:wf.SYM_LEN] = sync
        bb[wf.SYM_LEN:wf.SYM_LEN + lead] = 0
        start -= lead * wf.OVERSAMPLE
    elif lead < 0:
        bb[:wf.SYM_LEN] = 0
        bb[-lead:wf.SYM_LEN] = sync[:wf.SYM_LEN + lead]
    bb = wf.apply_channel(bb, seg["channel"])
    noise_rng = np.random.default_rng([seed, cid, index, 1])
    x = wf.place(bb, start, n_samples, seg["center_hz"],
                 seg["cfo_spacings"] * wf.SPACING, seg["sco_ppm"], seg["level_dbfs"],
                 seg["snr_db"], noise_rng)
    starts = seg["start_sample"] + np.arange(n_frames) * cases.frame_samples(seg)
    fade.silence(x, seg, starts)
    return x, values, masks, starts


def build(case):
    clocks = cases.n_clocks(case)
    n_samples = 4 * clocks
    total = np.zeros(n_samples)
    expected = {"clocks": np.int64(clocks), "case": np.array(json.dumps(case))}
    for carrier in case["carriers"]:
        previous = None
        for index, seg in enumerate(cases.segments(carrier)):
            prefix = f"c{carrier['id']}s{index}_"
            expected[prefix + "clock_from"] = np.int64(seg["clock_from"])
            expected[prefix + "clock_to"] = np.int64(-1 if seg["clock_to"] is None else seg["clock_to"])
            expected[prefix + "n_data"] = np.int64(seg["n_data"])
            expected[prefix + "enable"] = np.int64(seg["enable"])
            expected[prefix + "same_signal"] = np.int64(bool(seg.get("same_signal")))
            if "first_frame" in seg:
                expected[prefix + "first_frame"] = np.int64(seg["first_frame"])
            if not seg["enable"]:
                continue
            if seg.get("same_signal"):
                values, masks, starts = previous
            else:
                x, values, masks, starts = segment_signal(case, seg, index, n_samples)
                total += x
                previous = (values, masks, starts)
            expected[prefix + "values"] = values
            expected[prefix + "pilot"] = masks
            expected[prefix + "frame_start"] = starts
        add_counter_expectations(case, carrier, expected)
    # white noise of the converter itself, in LSB RMS, added to every real sample before rounding
    if case["adc_noise_lsb"] > 0:
        total += np.random.default_rng([case["seed"], 4, 0, 2]).normal(0.0, case["adc_noise_lsb"], n_samples)
    samples, clipped = wf.adc(total)
    expected["adc_clipped"] = np.int64(clipped)
    return samples, expected


def add_counter_expectations(case, carrier, expected):
    """Counter values a carrier must show once its last transmission has ended."""
    segs = [seg for seg in cases.segments(carrier) if seg["enable"]]
    if not segs:
        return
    cid = carrier["id"]
    last = segs[-1] if not segs[-1].get("same_signal") else segs[0]
    snapshot = cases.transmission_end_clock(case, last) + cases.CLOCKS_PER_SYMBOL / 2
    for retune in (carrier.get("retune"), carrier.get("restart")):
        if retune and abs(snapshot - retune["clock"]) < 200:
            snapshot = retune["clock"] + 200
    low, high = cases.frames_detected_range(case, segs)
    drift = 0.0
    delay = 0.0
    for seg in segs:
        source = seg if not seg.get("same_signal") else segs[0]
        begin = max(seg["clock_from"], source["start_sample"] / 4)
        end = snapshot if seg["clock_to"] is None else seg["clock_to"]
        drift += abs(source["sco_ppm"]) * 1e-6 * max(0.0, end - begin) * 4 / wf.OVERSAMPLE
        delay += abs(channel_delay(source["channel"]))
    expected[f"c{cid}_snapshot_clock"] = np.int64(int(snapshot))
    expected[f"c{cid}_frames_low"] = np.int64(low)
    expected[f"c{cid}_frames_high"] = np.int64(high)
    expected[f"c{cid}_slip_drift"] = np.float64(drift)
    expected[f"c{cid}_slip_channel"] = np.float64(delay)
    expected[f"c{cid}_slips_low"] = np.int64(max(0, int(np.floor(drift)) - 1))
    expected[f"c{cid}_slips_high"] = np.int64(int(np.ceil(drift)) + 1 + ACQUISITION_SLIPS * len(segs))


def channel_delay(taps):
    """Window delay in samples that the R measurement reads from a static channel.

    The timing loop moves the window by it in slips after every acquisition. It is printed
    with the slip count; the check allows any correction the loop can order.
    """
    if not taps:
        return 0.0
    k = np.arange(wf.NUM_V) - wf.DC
    response = sum(complex(t[1], t[2]) * np.exp(-2j * np.pi * k * t[0] / wf.FFT_N) for t in taps)
    lag = 3
    product = np.sum(response[lag:] * np.conj(response[:-lag]))
    return -np.angle(product) / (2 * np.pi * lag / wf.FFT_N)


def write_snapshots(path, expected):
    lines = sorted((int(expected[f"c{cid}_snapshot_clock"]), cid)
                   for cid in range(4) if f"c{cid}_snapshot_clock" in expected)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("".join(f"{clock} {cid}\n" for clock, cid in lines))


def write_hex(path, samples):
    lanes = (samples.reshape(-1, 4) & 0xFFF).astype(np.uint64)
    words = (lanes[:, 3] << np.uint64(36)) | (lanes[:, 2] << np.uint64(24)) \
        | (lanes[:, 1] << np.uint64(12)) | lanes[:, 0]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("".join(f"{int(word):012x}\n" for word in words))


def write_config(out, case):
    by_id = {c["id"]: c for c in case["carriers"]}
    lines = []
    events = []
    for cid in range(4):
        carrier = by_id.get(cid)
        if carrier is None:
            seg = {**cases.DEFAULT_CFG, "enable": False, "center_hz": 0.0, "n_data": 4}
            lines.append([cid] + cases.cfg_fields(seg))
            continue
        segs = cases.segments(carrier)
        lines.append([cid] + cases.cfg_fields(segs[0]))
        for seg in segs[1:]:
            events.append([seg["clock_from"], cid] + cases.cfg_fields(seg))
    with open(os.path.join(out, "carriers.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(" ".join(str(v) for v in line) + "\n" for line in lines))
    with open(os.path.join(out, "events.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(" ".join(str(v) for v in line) + "\n" for line in sorted(events)))
    stall = case["stall"]
    with open(os.path.join(out, "stall.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{stall.get('mode', 'none')} {stall.get('period', 1024)} "
                     f"{stall.get('stalled', 0)} {stall.get('seed', 1)}\n")


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--frames", type=int, help="override n_frames")
    args = parser.parse_args(argv)
    case = cases.load(args.case, args.frames)
    case["name"] = os.path.splitext(os.path.basename(args.case))[0]
    os.makedirs(args.out, exist_ok=True)
    samples, expected = build(case)
    report = case.get("reference_evm", False)
    keys = ("float_margin_db", "design_error_db_max")
    if report or any(key in case["targets"] or any(key in c.get("targets", {}) for c in case["carriers"])
                     for key in keys):
        from . import float_rx
        for cid, (evm, aligned, values) in float_rx.reference(samples, case, expected).items():
            expected[f"c{cid}_float_evm_db"] = np.float64(evm)
            expected[f"c{cid}_float_keys"] = aligned
            expected[f"c{cid}_float_values"] = values
            print(f"MEASURED float_evm_db carrier {cid} {evm:.2f}")
    if report or "ideal_margin_db" in case["targets"]:
        from . import ideal_rx
        for cid, evm in ideal_rx.reference_evm(samples, case, expected).items():
            expected[f"c{cid}_ideal_evm_db"] = np.float64(evm)
            print(f"MEASURED ideal_evm_db carrier {cid} {evm:.2f}")
    if "noise_check" in case:
        from . import noise
        clocks = noise.add_expected(case, samples, expected)
        noise.write_reads(os.path.join(args.out, "reads.txt"), case, clocks)
    write_hex(os.path.join(args.out, "adc.hex"), samples)
    write_config(args.out, case)
    write_snapshots(os.path.join(args.out, "snapshot.txt"), expected)
    if fade.has_fade(case):
        fade.write_watch(args.out, case, expected)
        fade.write_reads(args.out, case, expected)
    np.savez_compressed(os.path.join(args.out, "expected.npz"), **expected)
    rms = np.sqrt(np.mean(samples.astype(float) ** 2))
    print(f"MEASURED adc_rms_dbfs {20 * np.log10(rms * np.sqrt(2) / wf.ADC_FULL):.2f}")
    print(f"MEASURED adc_clipped_samples {int(expected['adc_clipped'])}")
    print(f"gen {case['name']}: {int(expected['clocks'])} clocks written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
