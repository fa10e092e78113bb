"""Long runs of one carrier with a sampling clock offset.

gen    writes the vectors of a case in chunks, so that a thousand frames fit in
       memory; the files are those of iwmodel.gen
report reads the testbench output and prints, per block of frames, the EVM
       and the drift of the output timing against the transmitted symbols
       (the window error, up to a constant), then fails on any lost symbol or
       loss of lock
"""
import argparse
import json
import os
import sys

import numpy as np
from scipy import signal

from . import case as cases
from . import check
from . import gen
from . import waveform as wf

CHUNK = 1 << 22
MARGIN = 64


def write_vectors(case, out):
    if len(case["carriers"]) != 1 or case["carriers"][0].get("retune"):
        raise ValueError("a long run takes one carrier without retune")
    seg = cases.segments(case["carriers"][0])[0]
    clocks = cases.n_clocks(case)
    n_samples = 4 * clocks
    rng = np.random.default_rng([case["seed"], seg["id"], 0, 0])
    bb, values, masks = wf.build_frames(case["n_frames"], seg["n_data"], seg["modulation"], rng)
    bb = wf.apply_channel(bb, seg["channel"])
    eps = seg["sco_ppm"] * 1e-6
    start = seg["start_sample"]

    # Noise covers the transmitted frames only, so the symbols after them carry no signal, the
    # loops see no measurement there, and the loop registers read at the end hold their state at
    # the last frame. The baseband is built over the whole span, so chunks overlap without a seam.
    first_bb = int(np.floor(-start / ((1 + eps) * wf.OVERSAMPLE))) - MARGIN
    last_bb = int(np.ceil((n_samples - start) / ((1 + eps) * wf.OVERSAMPLE))) + MARGIN
    span = np.zeros(last_bb - first_bb + 1, complex)
    lo, hi = max(0, -first_bb), min(len(span), len(bb) - first_bb)
    if hi > lo:
        span[lo:hi] = bb[lo + first_bb:hi + first_bb]
    if seg["snr_db"] is not None and hi > lo:
        noise_rng = np.random.default_rng([case["seed"], seg["id"], 0, 1])
        sigma = np.sqrt(wf.noise_var(np.mean(np.abs(bb) ** 2), seg["snr_db"]) / 2)
        count = hi - lo
        span[lo:hi] += sigma * (noise_rng.standard_normal(count) + 1j * noise_rng.standard_normal(count))

    h = wf.interp_filter()
    delay = (len(h) - 1) // 2
    amp = wf.ADC_FULL * 10 ** (seg["level_dbfs"] / 20)
    cycles = (seg["center_hz"] + seg["cfo_spacings"] * wf.SPACING) / (wf.FS_ADC * (1 + eps))
    clipped = 0
    with open(os.path.join(out, "adc.hex"), "w", encoding="ascii") as handle:
        for n0 in range(0, n_samples, CHUNK):
            n = np.arange(n0, min(n0 + CHUNK, n_samples), dtype=np.float64)
            tau16 = (n - start) / (1 + eps)
            first = int(np.floor(tau16[0] / wf.OVERSAMPLE)) - MARGIN
            last = int(np.ceil(tau16[-1] / wf.OVERSAMPLE)) + MARGIN
            up = signal.upfirdn(h, span[first - first_bb:last - first_bb + 1], up=wf.OVERSAMPLE)
            s = wf.lagrange(up, tau16 - first * wf.OVERSAMPLE + delay)
            x = amp * np.real(s * np.exp(2j * np.pi * np.mod(cycles * n, 1.0)))
            q, chunk_clipped = wf.adc(x)
            clipped += chunk_clipped
            lanes = (q.reshape(-1, 4) & 0xFFF).astype(np.uint64)
            words = (lanes[:, 3] << np.uint64(36)) | (lanes[:, 2] << np.uint64(24)) \
                | (lanes[:, 1] << np.uint64(12)) | lanes[:, 0]
            handle.write("".join(f"{int(word):012x}\n" for word in words))

    prefix = f"c{seg['id']}s0_"
    expected = {
        "clocks": np.int64(clocks),
        "case": np.array(json.dumps(case)),
        "adc_clipped": np.int64(clipped),
        prefix + "clock_from": np.int64(0),
        prefix + "clock_to": np.int64(-1),
        prefix + "n_data": np.int64(seg["n_data"]),
        prefix + "enable": np.int64(1),
        prefix + "values": values,
        prefix + "pilot": masks,
        prefix + "frame_start": start + np.arange(case["n_frames"]) * cases.frame_samples(seg),
    }
    gen.write_config(out, case)
    np.savez_compressed(os.path.join(out, "expected.npz"), **expected)
    print(f"MEASURED adc_clipped_samples {clipped}")
    print(f"longrun gen: {case['n_frames']} frames, {clocks} clocks written to {out}")


def report(case, folder, block):
    expected = dict(np.load(os.path.join(folder, "expected.npz")))
    rows = check.read_axis(os.path.join(folder, "axis.txt"))
    counters = check.read_counters(os.path.join(folder, "counters.txt"))
    carrier = case["carriers"][0]
    cid = carrier["id"]
    segs = check.load_segments(expected, cid)
    seg = segs[0]
    symbols = [s for s in check.split_symbols(rows) if s.carrier == cid]
    clocks = int(expected["clocks"])
    res = check.check_carrier(cid, symbols, segs, carrier["sco_ppm"], clocks)

    # Per block: EVM, and output timing per data index against the first block. Frame 0 holds the
    # window steps of the acquisition, and the last frame's jobs run without the next frame's
    # reference job ahead of them, so both are left out of the timing.
    stats = {}
    frame = None
    for sym in symbols:
        # the tag's frame counter wraps at 256, so the frame is followed from the first symbol
        if frame is None:
            frame, _ = check.best_frame(sym, seg)
            if frame is None:
                continue
        else:
            frame += (sym.frame - last_tag) % 256
        last_tag = sym.frame
        if frame >= len(seg["values"]) or sym.index >= seg["n_data"]:
            continue
        data = ~seg["pilot"][sym.index]
        ref = seg["values"][frame, sym.index]
        late = (sym.cycle - check.symbol_end_clock(seg, frame, sym.index, carrier["sco_ppm"])) / 4
        entry = stats.setdefault(frame // block, {"err": 0.0, "ref": 0.0, "late": {}})
        entry["err"] += np.sum(np.abs(sym.values[data] - ref[data]) ** 2)
        entry["ref"] += np.sum(np.abs(ref[data]) ** 2)
        if 0 < frame < len(seg["values"]) - 1:
            entry["late"].setdefault(sym.index, []).append(late)
    base = None
    print(f"carrier {cid}, {carrier['sco_ppm']:+.1f} ppm: frames, EVM (dB), window drift "
          "against the first block (samples: mean, min, max)")
    for number in sorted(stats):
        entry = stats[number]
        if base is None and entry["late"]:
            base = {m: np.mean(v) for m, v in entry["late"].items()}
        drift = [v - base[m] for m, late in entry["late"].items() for v in late if base and m in base]
        evm = 10 * np.log10(entry["err"] / entry["ref"])
        timing = f"{np.mean(drift):7.2f} {min(drift):7.2f} {max(drift):7.2f}" if drift else "      -"
        print(f"  {number * block:5d}-{number * block + block - 1:5d} {evm:7.2f} {timing}")

    lock_loss = counters.get(f"c{cid}_cnt_lock_loss", -1)
    rsearch_fail = counters.get(f"c{cid}_cnt_rsearch_fail", -1)
    slips = counters.get(f"c{cid}_cnt_slip", -1)
    rate = counters.get(f"c{cid}_time_loop", 0) & 0xFFFF
    rate = rate - (1 << 16) if rate & 0x8000 else rate
    evm = 10 * np.log10(res.err / res.ref) if res.ref else np.inf
    print(f"MEASURED longrun_evm_db carrier {cid} {evm:.2f}")
    print(f"MEASURED longrun_lost_symbols carrier {cid} {res.lost}")
    print(f"MEASURED longrun_lock_loss carrier {cid} {lock_loss}")
    print(f"MEASURED longrun_rsearch_fail carrier {cid} {rsearch_fail}")
    print(f"MEASURED longrun_slips carrier {cid} {slips}")
    print(f"MEASURED longrun_time_loop carrier {cid} {rate / 65536:.5f} samples per symbol, "
          f"offset gives {wf.SYM_LEN * carrier['sco_ppm'] * 1e-6:.5f}")
    failures = list(res.failures)
    if res.lost:
        failures.append(f"{res.lost} lost symbols")
    if lock_loss != 0:
        failures.append(f"lock loss counter {lock_loss}")
    # the checks of the frame after the transmission may fail once
    if not 0 <= rsearch_fail <= 1:
        failures.append(f"integer offset check failed {rsearch_fail} times")
    if "evm_db_max" in case["targets"] and not evm <= case["targets"]["evm_db_max"]:
        failures.append(f"EVM {evm:.2f} dB above {case['targets']['evm_db_max']} dB")
    verdict = "PASS" if not failures else "FAIL: " + "; ".join(failures[:5])
    print(f"RESULT longrun carrier {cid} {verdict}")
    return 0 if not failures else 1


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("gen", "report"))
    parser.add_argument("--case", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--frames", type=int)
    parser.add_argument("--block", type=int, default=100)
    args = parser.parse_args(argv)
    case = cases.load(args.case, args.frames)
    case["name"] = os.path.splitext(os.path.basename(args.case))[0]
    if args.command == "gen":
        os.makedirs(args.dir, exist_ok=True)
        write_vectors(case, args.dir)
        return 0
    try:
        return report(case, args.dir, args.block)
    except (OSError, ValueError, KeyError) as exc:
        print(f"RESULT longrun FAIL cannot read inputs: {exc}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
