"""Bit-exact model of iw_ddc, written from doc/ddc.rst."""
import os
import re

import numpy as np

LATENCY = 35
SETTLE = 133
NUM_CARRIERS = 4


def load_coefficients(root):
    path = os.path.join(root, "rtl", "ddc", "iw_ddc_coef_pkg.sv")
    with open(path, encoding="utf-8") as handle:
        text = handle.read()

    def array(name):
        body = re.search(name + r"\[\w+\] = '\{([^}]*)\}", text).group(1)
        return [int(v) for v in body.replace("\n", " ").split(",")]

    def scalar(name):
        return int(re.search(name + r" = (-?\d+);", text).group(1))

    atan = array("Atan")
    hb1 = expand_halfband(array("Hb1Side"), scalar("Hb1Center"))
    hb2 = expand_halfband(array("Hb2Side"), scalar("Hb2Center"))
    return atan, hb1, hb2


def expand_halfband(side, center):
    half = len(side)
    taps = [0] * (4 * half - 1)
    for k, value in enumerate(side):
        taps[2 * k] = value
        taps[4 * half - 2 - 2 * k] = value
    taps[2 * half - 1] = center
    return np.array(taps, dtype=np.int64)


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def mix(x, phase, invert, atan):
    """x: int array, phase: uint32 phase register per sample, invert: bool array."""
    x = np.asarray(x, dtype=np.int64)
    angle = (np.asarray(phase, dtype=np.int64) >> 8) & 0xFFFFFF
    rounded = (angle + (1 << 21)) & 0xFFFFFF
    quadrant = rounded >> 22
    z = (rounded & 0x3FFFFF) - (1 << 21)
    scaled = x * 16
    re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [scaled, 0, -scaled], 0)
    im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [0, -scaled, 0], scaled)
    for i, step in enumerate(atan):
        d = np.where(z >= 0, 1, -1)
        re, im = re + d * (im >> i), im - d * (re >> i)
        z = z - d * step
    im = np.where(np.asarray(invert, dtype=bool), -im, im)
    return re, im


def fir_round(taps, data, shift, width):
    acc = np.convolve(data, taps)[: len(data)]
    return saturate((acc + (1 << (shift - 1))) >> shift, width)


def carrier_chain(x, phase, invert, atan, hb1, hb2):
    """Returns y2 of every input cycle n as real and imaginary arrays."""
    re, im = mix(x, phase, invert, atan)
    y1_re = fir_round(hb1, re, 18, 20)
    y1_im = fir_round(hb1, im, 18, 20)
    taps2 = np.zeros(2 * len(hb2) - 1, dtype=np.int64)
    taps2[0::2] = hb2
    y2_re = fir_round(taps2, y1_re, 20, 16)
    y2_im = fir_round(taps2, y1_im, 20, 16)
    return y2_re, y2_im


def run(valid, data, ok, invert, word, restart, root):
    """All inputs are arrays [cycles, carriers], cycle 0 is the first after reset.

    Returns (valid, re, im) per output cycle, slot c = t mod 4 for carrier c.
    """
    atan, hb1, hb2 = load_coefficients(root)
    cycles = valid.shape[0]
    out_valid = np.zeros(cycles, dtype=bool)
    out_re = np.zeros(cycles, dtype=np.int64)
    out_im = np.zeros(cycles, dtype=np.int64)
    for c in range(NUM_CARRIERS):
        running = valid[:, c].astype(bool) & ok[:, c].astype(bool) & ~restart[:, c].astype(bool)
        x = np.where(running, data[:, c], 0)
        phase = np.zeros(cycles, dtype=np.int64)
        for t in range(1, cycles):
            phase[t] = 0 if restart[t - 1, c] else (phase[t - 1] + int(word[t - 1, c])) & 0xFFFFFFFF
        y2_re, y2_im = carrier_chain(x, phase, invert[:, c], atan, hb1, hb2)
        count = 0
        counts = np.zeros(cycles, dtype=np.int64)
        for t in range(cycles):
            counts[t] = count
            count = min(count + 1, SETTLE) if running[t] else 0
        for t in range(c, cycles, NUM_CARRIERS):
            if counts[t] >= SETTLE and t >= LATENCY:
                out_valid[t] = True
                out_re[t] = y2_re[t - LATENCY]
                out_im[t] = y2_im[t - LATENCY]
    return out_valid, out_re, out_im
