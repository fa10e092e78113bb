#!/usr/bin/env python3
"""Writes rtl/chest/iw_chest_tables_pkg.sv, the constant tables of iw_chest."""
import argparse
import math
import os

import numpy as np

NUM_V = 769
DC = 384
ZC_ROOT = 77
ZC_LEN = 769
CONT_PILOTS = [9, 81, 129, 177, 228, 276, 324, 363,
               405, 444, 492, 540, 591, 639, 687, 759]
NUM_GRID = 256
CORDIC_ITER = 16
COEF_FRAC = 14
TAPS = 12
TAP_LOW = -5
NUM_SETS = 4
# (taps, centre and half-width of the delay range in samples) per interpolation set, 0 is
# linear; a centre is a multiple of 4 samples, because the output turn steps in 1/256 turn
SET_DESIGN = [(2, 16, None), (12, 20, 20.0), (12, 32, 32.0), (12, 64, 64.0)]
PILOT_SNR_DB = 30.0
TURN_STEPS = 256
TURN_FRAC = 14
# edge cases: 0 is the middle, 1..6 are g0 = -1..4, 7..12 are g0 = 250..255
TAP_HIGH = TAP_LOW + TAPS - 1
EDGE_G0 = [None] + list(range(-1, -TAP_LOW)) + list(range(NUM_GRID - TAP_HIGH, NUM_GRID))


def prbs(length):
    w = [1] * (length + 11)
    for i in range(11, length + 11):
        w[i] = w[i - 9] ^ w[i - 11]
    return w[11:]


def turns16(turns):
    return int(round((turns % 1.0) * 65536)) % 65536


def cordic_gain():
    gain = 1.0
    for i in range(CORDIC_ITER):
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    return gain


def wiener_row(positions, target, half_range):
    lam = 10 ** (-PILOT_SNR_DB / 10)
    pos = np.array(positions, float)
    corr = np.sinc(2 * half_range * 3 * (pos[:, None] - pos[None, :]) / 1024)
    cross = np.sinc(2 * half_range * 3 * (pos - target) / 1024)
    return np.linalg.solve(corr + lam * np.eye(len(pos)), cross)


def linear_row(available, target):
    # nearest two grid positions, interpolating or extrapolating
    left = min(max(int(math.floor(target)), available[0]), available[-1] - 1)
    frac = target - left
    return {left: 1 - frac, left + 1: frac}


def coef_row(design, g0, d):
    taps, _, half_range = design
    target = g0 + d / 3.0
    window = [g0 + t for t in range(TAP_LOW, TAP_LOW + TAPS)]
    available = [g for g in window if 0 <= g < NUM_GRID]
    if half_range is None:
        weights = linear_row(available, target)
    else:
        chosen = sorted(available, key=lambda g: (abs(g - target), g))[:taps]
        chosen.sort()
        weights = dict(zip(chosen, wiener_row(chosen, target, half_range)))
    return [weights.get(g, 0.0) for g in window]


def coef_table():
    gain = cordic_gain()
    table = []
    for design in SET_DESIGN:
        set_rows = []
        for edge in EDGE_G0:
            g0 = 100 if edge is None else edge
            rows = []
            for d in range(3):
                row = coef_row(design, g0, d)
                quant = [int(round(c / gain * 2 ** COEF_FRAC)) for c in row]
                assert all(-32768 <= q < 32768 for q in quant)
                rows.append(quant)
            set_rows.append(rows)
        table.append(set_rows)
    return table


def evaluate(table, delays, gains):
    """Noiseless interpolation error of every set for a two-ray channel."""
    gain = cordic_gain()
    v = np.arange(NUM_V)
    k = v - DC
    chan = sum(a * np.exp(-2j * np.pi * k * t / 1024) for a, t in zip(gains, delays))
    grid_k = 1 + 3 * np.arange(NUM_GRID) - DC
    result = []
    for set_rows, design in zip(table, SET_DESIGN):
        centre = design[1]
        grid = chan[1 + 3 * np.arange(NUM_GRID)] * gain * np.exp(2j * np.pi * centre * grid_k / 1024)
        est = np.zeros(NUM_V, complex)
        for vv in range(NUM_V):
            g0 = (vv - 1) // 3
            d = vv - 1 - 3 * g0
            edge = EDGE_G0.index(g0) if g0 in EDGE_G0 else 0
            row = set_rows[edge][d]
            for t, c in enumerate(row):
                g = g0 + TAP_LOW + t
                if 0 <= g < NUM_GRID:
                    est[vv] += c / 2 ** COEF_FRAC * grid[g]
        est *= np.exp(-2j * np.pi * centre * k / 1024)
        mask = v != DC
        err = np.sum(np.abs(est[mask] - chan[mask]) ** 2) / np.sum(np.abs(chan[mask]) ** 2)
        result.append(10 * np.log10(err))
    return result


def sv_list(values, per_line, width):
    text = []
    for i in range(0, len(values), per_line):
        chunk = values[i:i + per_line]
        text.append("    " + ", ".join(f"{width}'d{x}" if x >= 0 else f"-{width}'sd{-x}"
                                       for x in chunk))
    return ",\n".join(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(
        os.path.dirname(__file__), "..", "rtl", "chest", "iw_chest_tables_pkg.sv"))
    parser.add_argument("--evaluate", action="store_true")
    args = parser.parse_args()

    sign = prbs(NUM_V + 1)[:NUM_V]
    zc_angle = [turns16(ZC_ROOT * u * (u + 1) / (2.0 * ZC_LEN)) for u in 1 + 3 * np.arange(NUM_GRID)]
    rho = [turns16(-ZC_ROOT * u * (u + 1) / (2.0 * ZC_LEN) + sign[u] / 2.0) for u in CONT_PILOTS]
    atan = [int(round(math.atan(2.0 ** -i) / (2 * math.pi) * 65536)) for i in range(CORDIC_ITER)]
    table = coef_table()
    steps = [design[1] * TURN_STEPS // 1024 for design in SET_DESIGN]
    assert all(design[1] * TURN_STEPS % 1024 == 0 for design in SET_DESIGN)
    turn = [np.exp(-2j * np.pi * i / TURN_STEPS) * 2 ** TURN_FRAC for i in range(TURN_STEPS)]
    turn_re = [int(round(z.real)) for z in turn]
    turn_im = [int(round(z.imag)) for z in turn]

    if args.evaluate:
        for delays in ([16.0, 16.0], [16.0, 35.2], [16.0, 60.0], [16.0, 120.0]):
            errs = evaluate(table, delays, [1.0, 0.5])
            print("delays", delays, " ".join(f"set{s} {e:6.1f} dB" for s, e in enumerate(errs)))
        print("gain", cordic_gain())

    sign_bits = "".join(str(b) for b in reversed(sign))
    lines = []
    lines.append("// generated by scripts/gen_chest_tables.py, do not edit")
    lines.append("package iw_chest_tables_pkg;")
    lines.append("")
    lines.append(f"  localparam int unsigned CordicIter = {CORDIC_ITER};")
    lines.append(f"  localparam int unsigned CoefFrac = {COEF_FRAC};")
    lines.append(f"  localparam int unsigned FirTaps = {TAPS};")
    lines.append(f"  localparam int signed FirTapLow = {TAP_LOW};")
    lines.append(f"  localparam int unsigned FirSets = {NUM_SETS};")
    lines.append(f"  localparam int unsigned FirEdges = {len(EDGE_G0)};")
    lines.append(f"  localparam int unsigned TurnFrac = {TURN_FRAC};")
    lines.append("")
    lines.append("  // pilot sign p(v), bit v")
    lines.append(f"  localparam logic [{NUM_V - 1}:0] PilotSign = {NUM_V}'b{sign_bits};")
    lines.append("")
    lines.append("  // continual pilot positions")
    lines.append("  localparam logic [9:0] ContPilotV[16] = '{")
    lines.append(sv_list(CONT_PILOTS, 8, 10))
    lines.append("  };")
    lines.append("")
    lines.append("  // r to d0 known rotation, arg z(v) + p(v) / 2")
    lines.append("  localparam logic [15:0] ContPilotRho[16] = '{")
    lines.append(sv_list(rho, 8, 16))
    lines.append("  };")
    lines.append("")
    lines.append("  // rotation by conj z(1 + 3 g)")
    lines.append("  localparam logic [15:0] ZcAngle[256] = '{")
    lines.append(sv_list(zc_angle, 8, 16))
    lines.append("  };")
    lines.append("")
    lines.append("  // atan(2^-i) in 2^-16 turn")
    lines.append("  localparam logic [15:0] CordicAtan[16] = '{")
    lines.append(sv_list(atan, 8, 16))
    lines.append("  };")
    lines.append("")
    lines.append("  // centre of each set in steps of 1/256 turn per bin")
    lines.append(f"  localparam logic [4:0] FirCentre[{NUM_SETS}] = '{{" +
                 ", ".join(f"5'd{x}" for x in steps) + "};")
    lines.append("")
    lines.append(f"  // output turn exp(-j 2 pi i / {TURN_STEPS})")
    lines.append(f"  localparam logic signed [15:0] TurnRe[{TURN_STEPS}] = '{{")
    lines.append(sv_list(turn_re, 8, 16))
    lines.append("  };")
    lines.append(f"  localparam logic signed [15:0] TurnIm[{TURN_STEPS}] = '{{")
    lines.append(sv_list(turn_im, 8, 16))
    lines.append("  };")
    lines.append("")
    lines.append("  // interpolation rows [set][edge][d][tap], cordic gain removed")
    lines.append(f"  localparam logic signed [15:0] FirCoef[{NUM_SETS}][{len(EDGE_G0)}][3][{TAPS}] = '{{")
    set_text = []
    for set_rows in table:
        edge_text = []
        for rows in set_rows:
            row_text = ["      '{" + ", ".join(f"16'sd{c}" if c >= 0 else f"-16'sd{-c}" for c in row) + "}"
                        for row in rows]
            edge_text.append("     '{\n" + ",\n".join(row_text) + "\n     }")
        set_text.append("    '{\n" + ",\n".join(edge_text) + "\n    }")
    lines.append(",\n".join(set_text))
    lines.append("  };")
    lines.append("")
    lines.append("endpackage")
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
