#!/usr/bin/env python3
"""iw_ddc_hb1 alone against the first halfband of the bit-exact model, driven into saturation.

The mixer output never exceeds about 863,000 in magnitude, so through iw_ddc the first halfband
cannot saturate. This test drives the halfband's input directly with 22-bit words up to full
scale, arranged against the tap signs, so that both saturation limits are reached.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import unitsim  # noqa: E402  pylint: disable=wrong-import-position
from iwmodel import ddc  # noqa: E402  pylint: disable=wrong-import-position

LATENCY = 7
SETTLED = 10
TOP = (1 << (ddc.MIX_BITS - 1)) - 1
BOTTOM = -(1 << (ddc.MIX_BITS - 1))
LIMIT = 1 << (ddc.HB1_BITS - 1)


def aligned(sign, amplitude):
    """Fifteen inputs, oldest last, that push the output of the window towards sign x full scale."""
    taps = np.array(ddc.HB1, dtype=np.int64)
    window = np.where(taps > 0, sign * amplitude, -sign * amplitude)
    window = np.clip(window, BOTTOM, TOP)
    return window[::-1]


def stimulus(seed):
    """Both parts through both limits, near the limits and over random full-scale data."""
    rng = np.random.default_rng(seed)
    gain = int(np.abs(ddc.HB1).sum())
    at_limit = (LIMIT << ddc.HB1_SHIFT) // gain
    pieces_re = [np.zeros(20, dtype=np.int64)]
    pieces_im = [np.zeros(20, dtype=np.int64)]
    for sign in (-1, 1, -1, 1):
        for amplitude in (1 << 21, at_limit - 3, at_limit, at_limit + 3, at_limit + 1000):
            length = 15 + int(rng.integers(0, 2))
            re = aligned(sign, amplitude)
            im = aligned(-sign if rng.integers(0, 2) else sign, amplitude)
            pad = length - 15
            pieces_re.append(np.concatenate([np.zeros(pad, dtype=np.int64), re]))
            pieces_im.append(np.concatenate([im, np.zeros(pad, dtype=np.int64)]))
    random_length = 4000
    signs = np.sign(np.tile(np.array(ddc.HB1[::-1], dtype=np.int64), random_length // 15 + 1))
    signs = np.where(signs == 0, 1, signs)[:random_length]
    for pieces in (pieces_re, pieces_im):
        flip = rng.choice([-1, 1], random_length)
        level = rng.integers(1 << 20, 1 << 21, random_length)
        pieces.append(np.clip(flip * signs * level, BOTTOM, TOP))
    mix_re = np.concatenate(pieces_re + [np.zeros(30, dtype=np.int64)])
    mix_im = np.concatenate(pieces_im + [np.zeros(30, dtype=np.int64)])
    count = min(len(mix_re), len(mix_im))
    mix_re, mix_im = mix_re[:count], mix_im[:count]
    return mix_re, mix_im


def model(mix_re, mix_im):
    """y1 of the specification at every input cycle, and the limits reached."""
    out = []
    for part in (mix_re, mix_im):
        rounded = (ddc.fir(part, ddc.HB1) + (1 << (ddc.HB1_SHIFT - 1))) >> ddc.HB1_SHIFT
        out.append(ddc.saturate(rounded, ddc.HB1_BITS))
    return out[0], out[1]


def write_stimulus(path, mix_re, mix_im):
    mask = (1 << ddc.MIX_BITS) - 1
    with open(path, "w", encoding="ascii") as handle:
        for t in range(len(mix_re)):
            handle.write(f"{int(mix_re[t]) & mask:x} {int(mix_im[t]) & mask:x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    mix_re, mix_im = stimulus(args.seed)
    cycles = len(mix_re)
    stim_path = os.path.join(args.work, "stim_hb1.hex")
    out_path = os.path.join(args.work, "out_hb1.txt")
    write_stimulus(stim_path, mix_re, mix_im)
    rows, error = unitsim.simulate(args.sim, stim_path, out_path, cycles, args.seed, 4)
    if rows is None:
        print(f"ddc_hb1_match: {error}")
        print("RESULT test-ddc-hb1-saturation FAIL")
        return 1

    want_re, want_im = model(mix_re, mix_im)
    t = np.arange(cycles)
    valid = rows[:, 0] != 0
    first = rows[:, 1] != 0
    checked = (t >= SETTLED) & first
    n = t[checked] - LATENCY
    dut_re = unitsim.signed(rows[checked, 2], ddc.HB1_BITS)
    dut_im = unitsim.signed(rows[checked, 3], ddc.HB1_BITS)
    bad = (dut_re != want_re[n]) | (dut_im != want_im[n])
    valid_bad = int((valid != first).sum())
    hits = {
        "negative_re": int((want_re[n] == -LIMIT).sum()),
        "negative_im": int((want_im[n] == -LIMIT).sum()),
        "positive_re": int((want_re[n] == LIMIT - 1).sum()),
        "positive_im": int((want_im[n] == LIMIT - 1).sum()),
    }
    print(f"MEASURED ddc_hb1_match outputs {int(checked.sum())} mismatching {int(bad.sum())} "
          f"valid_mismatching {valid_bad} saturated {hits}")
    if bad.any():
        k = int(np.argmax(bad))
        print(f"ddc_hb1_match: first mismatch at cycle {int(t[checked][k])}, dut {dut_re[k]} {dut_im[k]}, "
              f"model {want_re[n[k]]} {want_im[n[k]]}")
    reached = all(count > 0 for count in hits.values())
    if not reached:
        print("ddc_hb1_match: the stimulus did not reach every saturation limit")
    good = not bad.any() and valid_bad == 0 and reached
    print(f"RESULT test-ddc-hb1-saturation {'PASS' if good else 'FAIL'}")
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
