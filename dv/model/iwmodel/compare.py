"""Per-symbol and per-band EVM of a simulated case against the reference receivers.

python -m iwmodel.compare --case CASE --dir DIR [--carrier C]

DIR is the case folder of a top-level run (expected.npz and axis.txt). The
vectors are generated again from the case, and the double-precision receiver
(float_rx) and the receiver with exact timing and channel (ideal_rx) run on
them. Only the first signal of each carrier is compared.

--ref-delay enters R's correction that many symbols after R instead of two, the
shortest delay of the synchronization chapter, so that the uncorrected windows
of the receiver can be matched with those of the design (data_start events).

--front-end-models runs the double-precision receiver once more on the output
of the bit-exact front-end and DDC models at each of the four decimation
phases, and prints how close each comes to the design symbol by symbol. The
receiver's own front end forms its samples at the phase that the interface
chapter gives, so the closest phase should be that one.
"""
import argparse
import os
import sys

import numpy as np

from . import case as cases
from . import check
from . import ddc
from . import fe
from . import float_rx
from . import gen
from . import ideal_rx
from . import waveform as wf

# bands of bins v, the outer twelve of each edge apart
BANDS = ((0, 12), (12, 96), (96, 384), (385, 672), (672, 757), (757, 769))


def db(num, den):
    return 10 * np.log10(num / den) if den > 0 and num > 0 else -np.inf


class Profile:
    """Error and reference power per symbol and per active bin."""

    def __init__(self):
        self.err = np.zeros(wf.NUM_ACTIVE)
        self.ref = np.zeros(wf.NUM_ACTIVE)
        self.symbols = {}
        self.values = {}

    def add(self, frame, index, values, seg):
        ref = seg["values"][frame, index]
        data = ~seg["pilot"][index]
        err = np.abs(values - ref) ** 2 * data
        power = np.abs(ref) ** 2 * data
        self.err += err
        self.ref += power
        self.symbols[(frame, index)] = db(err.sum(), power.sum())
        self.values[(frame, index)] = values

    def total(self):
        return db(self.err.sum(), self.ref.sum())

    def band(self, low, high):
        sel = (wf.V[wf.ACTIVE] >= low) & (wf.V[wf.ACTIVE] < high)
        return db(self.err[sel].sum(), self.ref[sel].sum())


def design_profile(symbols, seg):
    """Delivered symbols aligned as the checker aligns them, symbols past the signal left out."""
    profile = Profile()
    pos = None
    for sym in symbols:
        if pos is None:
            frame, _ = check.best_frame(sym, seg)
            if frame is None:
                continue
            first_tag = (sym.frame - frame) % 256
        frame = (sym.frame - first_tag) % 256
        pos = (frame, sym.index)
        if frame < len(seg["values"]) and sym.index < seg["n_data"] and len(sym.values) == wf.NUM_ACTIVE:
            profile.add(frame, sym.index, sym.values, seg)
    return profile


def model_basebands(carrier, first):
    """Carrier baseband from the front-end and DDC models at the four decimation phases, in the
    units of float_rx.baseband."""
    plan = fe.plan_word(1, wf.center_word(carrier["center_hz"]))
    stage2 = np.array(fe.stage2(list(first[plan[2]]), plan[3], 0), dtype=np.int64)
    count = len(stage2)
    word = np.full(count, plan[5])
    invert = np.full(count, bool(plan[4]))
    hold = np.zeros(count, bool)
    out = {}
    for slot in range(4):
        re, im, _ = ddc.carrier(stage2, word, invert, hold, slot)
        phase = (slot + 1) % 4
        out[phase] = (re[phase::4] + 1j * im[phase::4]) / 8.0
    return out


def front_end_models(carrier, seg, design, first):
    for phase, r in sorted(model_basebands(carrier, first).items()):
        rx = float_rx.FloatRx(carrier["n_data"], carrier["interp_set"], carrier["freq_kp"],
                              carrier["freq_ki"], carrier["time_kp"], carrier["time_ki"],
                              carrier["det_threshold"])
        model = Profile()
        for sym in rx.run(r):
            if sym.frame < len(seg["values"]):
                model.add(sym.frame, sym.index, sym.values, seg)
        common = sorted(set(model.values) & set(design.values))
        diffs = []
        for key in common:
            data = ~seg["pilot"][key[1]]
            ref = seg["values"][key[0], key[1]][data]
            diffs.append(db(np.sum(np.abs(model.values[key][data] - design.values[key][data]) ** 2),
                            np.sum(np.abs(ref) ** 2)))
        worst = max(diffs) if diffs else np.inf
        print(f"MEASURED front_end_models carrier {carrier['id']} phase {phase} double {model.total():.2f} "
              f"difference to the design median {np.median(diffs):.1f} worst {worst:.1f} dB")


def compare(case, folder, only=None, models=False, ref_delay=2):
    expected = dict(np.load(os.path.join(folder, "expected.npz")))
    symbols = check.split_symbols(check.read_axis(os.path.join(folder, "axis.txt")))
    samples, _ = gen.build(case)
    first = fe.stage1(samples.reshape(-1, 4)) if models else None
    for carrier in case["carriers"]:
        cid = carrier["id"]
        if only is not None and cid != only:
            continue
        segs = check.load_segments(expected, cid)
        if not segs:
            continue
        seg = segs[0]
        if len(segs) > 1:
            seg = dict(seg, clock_to=segs[1]["clock_from"])
        design = design_profile([s for s in symbols if s.carrier == cid
                                 and (len(segs) == 1 or s.cycle < segs[1]["clock_from"])], seg)
        model = Profile()
        found, _ = float_rx.run_carrier(samples, carrier, ref_delay=ref_delay)
        shifts = {}
        for sym in found:
            if sym.frame < len(seg["values"]):
                model.add(sym.frame, sym.index, sym.values, seg)
                shifts[(sym.frame, sym.index)] = sym.correction
        floor, per_symbol = ideal_rx.evm(samples, carrier, seg["values"], seg["pilot"])
        ideal = {(f, m): e for f, m, e in per_symbol}

        print(f"carrier {cid}: EVM design {design.total():.2f} dB, double precision "
              f"{model.total():.2f} dB, ideal {floor:.2f} dB")
        print("  frame index   design   double    ideal  x_n")
        for key in sorted(set(design.symbols) | set(model.symbols)):
            row = [design.symbols.get(key), model.symbols.get(key), ideal.get(key)]
            text = " ".join(f"{v:8.2f}" if v is not None else "       -" for v in row)
            print(f"  {key[0]:5d} {key[1]:5d} {text} {shifts.get(key, 0):4d}")
        for low, high in BANDS:
            print(f"MEASURED band_evm_db carrier {cid} v {low}-{high - 1} design {design.band(low, high):.2f} "
                  f"double {model.band(low, high):.2f}")
        if models:
            front_end_models(carrier, seg, design, first)
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--carrier", type=int)
    parser.add_argument("--front-end-models", action="store_true")
    parser.add_argument("--ref-delay", type=int, default=2,
                        help="symbols from R to the period that carries its correction")
    args = parser.parse_args(argv)
    case = cases.load(args.case)
    return compare(case, args.dir, args.carrier, args.front_end_models, args.ref_delay)


if __name__ == "__main__":
    sys.exit(main())
