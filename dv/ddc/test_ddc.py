#!/usr/bin/env python3
"""Unit test of iw_ddc: tones per carrier, bit-exact model, restart isolation, output saturation."""
import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ddc_model  # noqa: E402  pylint: disable=wrong-import-position

CLK_HZ = 76.8e6
OUT_HZ = CLK_HZ / 4
FFT_LEN = 8192
GRID_HZ = CLK_HZ / (4 * FFT_LEN)
WORD_STEP = 1 << 17
PASS_HZ = 7.275e6
AMPLITUDE = 9600
WINDOW_START = 2000
RESTART_CARRIER = 1
RESTART_CYCLE = 12001
CYCLES = WINDOW_START + 4 * FFT_LEN + 1800
SATURATION_OFFSETS = (100, -37, 211, 64)
OUT_LIMIT = 1 << 15
ALIAS_LIMIT_DB = -74.0
SPUR_LIMIT_DB = -90.0
GAIN_LIMIT_DB = 0.01

# per carrier: nco grid step, tone offset and interferer offset after mixing (grid bins), invert,
# first running cycle
CARRIERS = [
    (7381, 128, 14080, 0, 0),
    (4000, 3000, 5973, 0, 0),
    (12000, -3100, -5333, 1, 0),
    (8533, 427, -13653, 0, 500),
]


def stimulus(with_restart):
    n = np.arange(CYCLES)
    valid = np.zeros((CYCLES, 4), dtype=np.int64)
    data = np.zeros((CYCLES, 4), dtype=np.int64)
    ok = np.ones((CYCLES, 4), dtype=np.int64)
    invert = np.zeros((CYCLES, 4), dtype=np.int64)
    word = np.zeros((CYCLES, 4), dtype=np.int64)
    restart = np.zeros((CYCLES, 4), dtype=np.int64)
    for c, (step, tone, interferer, inv, start) in enumerate(CARRIERS):
        word[:, c] = step * WORD_STEP
        invert[:, c] = inv
        valid[start:, c] = 1
        wanted = 2 * np.pi * (step + tone) * n / (4 * FFT_LEN) + 0.4 + c
        unwanted = 2 * np.pi * (step + interferer) * n / (4 * FFT_LEN) + 1.1 * c
        data[:, c] = np.round(AMPLITUDE * np.cos(wanted) + AMPLITUDE * np.cos(unwanted))
    # stops after the analysis window: carrier 0 loses valid, carrier 2 its plan
    tail = WINDOW_START + 4 * FFT_LEN + 100
    valid[tail:tail + 37, 0] = 0
    ok[tail + 500:tail + 510, 2] = 0
    if with_restart:
        restart[RESTART_CYCLE, RESTART_CARRIER] = 1
    return valid, data, ok, invert, word, restart


def saturating_stimulus():
    """Full-scale square waves near each carrier's NCO frequency. The fundamental of a square wave
    is 4/pi times its amplitude, so the output phasor passes both limits of both parts."""
    n = np.arange(CYCLES)
    valid = np.ones((CYCLES, 4), dtype=np.int64)
    ok = np.ones((CYCLES, 4), dtype=np.int64)
    invert = np.zeros((CYCLES, 4), dtype=np.int64)
    word = np.zeros((CYCLES, 4), dtype=np.int64)
    restart = np.zeros((CYCLES, 4), dtype=np.int64)
    data = np.zeros((CYCLES, 4), dtype=np.int64)
    for c, (step, _, _, inv, _) in enumerate(CARRIERS):
        word[:, c] = step * WORD_STEP
        invert[:, c] = inv
        phase = 2 * np.pi * (step + SATURATION_OFFSETS[c]) * n / (4 * FFT_LEN) + 0.3 * c
        data[:, c] = np.where(np.cos(phase) >= 0, (1 << 15) - 1, -(1 << 15))
    return valid, data, ok, invert, word, restart


def write_stimulus(path, valid, data, ok, invert, word, restart):
    signed_word = np.where(word >= 1 << 31, word - (1 << 32), word)
    with open(path, "w", encoding="utf-8") as handle:
        for t in range(CYCLES):
            vbits = int(sum(int(valid[t, c]) << c for c in range(4)))
            rbits = int(sum(int(restart[t, c]) << c for c in range(4)))
            fields = [str(vbits), str(rbits)]
            for c in range(4):
                fields += [str(int(data[t, c])), str(int(ok[t, c])), str(int(invert[t, c])),
                           str(int(signed_word[t, c]))]
            handle.write(" ".join(fields) + "\n")


def simulate(sim, stim, out, seed):
    cmd = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+stim={stim}", f"+out={out}"]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=120, check=False)
    sys.stdout.write(result.stdout)
    if result.returncode != 0 or "Assertion failed" in result.stdout + result.stderr \
            or "%Error" in result.stdout + result.stderr:
        sys.stdout.write(result.stderr)
        raise RuntimeError(f"simulation failed, rc {result.returncode}")
    rows = np.loadtxt(out, dtype=np.int64, ndmin=2)
    if rows.shape[0] < CYCLES or rows.shape[1] != 4:
        raise RuntimeError(f"simulation output has shape {rows.shape}")
    return rows[:CYCLES]


def fold(freq, rate):
    return (freq + rate / 2) % rate - rate / 2


def analyze(rows, verdicts):
    for c, (step, tone, interferer, inv, _) in enumerate(CARRIERS):
        start = WINDOW_START + ((c - WINDOW_START) % 4)
        picks = np.arange(start, start + 4 * FFT_LEN, 4)
        if not np.all(rows[picks, 0] == 1) or not np.all(rows[picks, 1] == c):
            verdicts.append((f"carrier{c}-window", False))
            continue
        y = rows[picks, 2] + 1j * rows[picks, 3]
        spectrum = np.fft.fft(y) / FFT_LEN
        freqs = np.fft.fftfreq(FFT_LEN, 1 / OUT_HZ)
        power = np.abs(spectrum) ** 2
        expected = tone * GRID_HZ * (-1 if inv else 1)
        peak = int(np.argmax(power))
        freq_error = freqs[peak] - expected
        gain_db = 20 * np.log10(np.abs(spectrum[peak]) / AMPLITUDE)
        in_band = np.abs(freqs) <= PASS_HZ
        in_band[peak] = False
        worst = int(np.argmax(np.where(in_band, power, 0)))
        worst_db = 10 * np.log10(max(power[worst], 1e-30) / AMPLITUDE**2)

        # where the tone's mirror and the interferer with its mirror land
        step_hz = step * GRID_HZ
        sign = -1 if inv else 1
        components = (("image", -(2 * step_hz + tone * GRID_HZ)),
                      ("alias", interferer * GRID_HZ),
                      ("alias_image", -(2 * step_hz + interferer * GRID_HZ)))
        levels = {}
        known = [peak]
        for name, freq in components:
            if abs(fold(freq, CLK_HZ)) >= CLK_HZ / 2 - PASS_HZ:
                stage = "hb1"
            elif abs(fold(freq, CLK_HZ / 2)) >= CLK_HZ / 4 - PASS_HZ:
                stage = "hb2"
            else:
                continue
            out = sign * fold(freq, OUT_HZ)
            k = int(np.argmin(np.abs(freqs - out)))
            known.append(k)
            if abs(out) <= PASS_HZ:
                levels[name] = (stage, out, 10 * np.log10(max(power[k], 1e-30) / AMPLITUDE**2))

        # rounding noise from the in-band bins that hold no tone
        noise_bins = np.abs(freqs) <= PASS_HZ
        noise_bins[known] = False
        noise = float(np.mean(power[noise_bins]) * FFT_LEN)
        other = int(np.argmax(np.where(noise_bins, power, 0)))
        other_db = 10 * np.log10(max(power[other], 1e-30) / AMPLITUDE**2)
        print(f"MEASURED ddc carrier{c} frequency_error_hz {freq_error:.1f}")
        print(f"MEASURED ddc carrier{c} gain_db {gain_db:.4f}")
        print(f"MEASURED ddc carrier{c} worst_inband_spur_dbc {worst_db:.1f} at "
              f"{freqs[worst] / 1e6:.3f} MHz")
        for name, (stage, out, level) in levels.items():
            print(f"MEASURED ddc carrier{c} {name}_{stage}_dbc {level:.1f} at {out / 1e6:.3f} MHz")
        print(f"MEASURED ddc carrier{c} noise_lsb2 {noise:.3f}")
        print(f"MEASURED ddc carrier{c} other_spur_dbc {other_db:.1f} at {freqs[other] / 1e6:.3f} MHz")
        verdicts.append((f"carrier{c}-frequency", abs(freq_error) < GRID_HZ / 2))
        verdicts.append((f"carrier{c}-gain", abs(gain_db) < GAIN_LIMIT_DB))
        verdicts.append((f"carrier{c}-alias", worst_db <= ALIAS_LIMIT_DB))
        verdicts.append((f"carrier{c}-spur", other_db <= SPUR_LIMIT_DB))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    root = os.environ.get("IW_ROOT", os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..")))
    os.makedirs(args.work, exist_ok=True)
    verdicts = []

    runs = {}
    cases = (("plain", stimulus(False)), ("restart", stimulus(True)), ("saturation", saturating_stimulus()))
    for name, stim in cases:
        path = os.path.join(args.work, f"stim_{name}.txt")
        write_stimulus(path, *stim)
        rows = simulate(args.sim, path, os.path.join(args.work, f"out_{name}.txt"), args.seed)
        runs[name] = (stim, rows)

        # bit-exact against the model of doc/ddc.rst
        model_valid, model_re, model_im = ddc_model.run(*stim, root)
        slots_ok = np.all(rows[:, 1] == np.arange(CYCLES) % 4)
        valid_ok = np.array_equal(rows[:, 0].astype(bool), model_valid)
        data_ok = np.array_equal(rows[:, 2], np.where(model_valid, model_re, 0)) and \
            np.array_equal(rows[:, 3], np.where(model_valid, model_im, 0))
        if not (valid_ok and data_ok):
            bad = np.nonzero((rows[:, 0].astype(bool) != model_valid) | (rows[:, 2] != model_re * model_valid)
                             | (rows[:, 3] != model_im * model_valid))[0]
            t = int(bad[0])
            print(f"first mismatch in {name} at cycle {t}: dut {rows[t].tolist()} model "
                  f"{[int(model_valid[t]), t % 4, int(model_re[t]), int(model_im[t])]}")
            print(f"MEASURED ddc {name} mismatching_cycles {len(bad)}")
        print(f"MEASURED ddc {name} valid_samples {int(rows[:, 0].sum())}")
        verdicts.append((f"{name}-slots", slots_ok))
        verdicts.append((f"{name}-model", valid_ok and data_ok))

    analyze(runs["plain"][1], verdicts)

    # every carrier reaches both output limits in both parts
    rows = runs["saturation"][1]
    for c in range(4):
        mine = (rows[:, 0] == 1) & (rows[:, 1] == c)
        hits = [int((rows[mine, part] == limit).sum()) for part in (2, 3) for limit in (OUT_LIMIT - 1, -OUT_LIMIT)]
        print(f"MEASURED ddc saturation carrier{c} samples at re max, re min, im max, im min {hits}")
        verdicts.append((f"saturation-carrier{c}-limits", min(hits) > 0))

    plain = runs["plain"][1]
    restarted = runs["restart"][1]
    others = (np.arange(CYCLES) % 4) != RESTART_CARRIER
    same = np.array_equal(plain[others], restarted[others])
    after = ~others & (np.arange(CYCLES) > RESTART_CYCLE)
    first_valid = int(np.argmax(restarted[:, 0].astype(bool) & after))
    print(f"MEASURED ddc restart_first_valid_clocks {first_valid - RESTART_CYCLE}")
    gap_ok = not restarted[RESTART_CYCLE + 1:RESTART_CYCLE + 134, 0][
        (np.arange(RESTART_CYCLE + 1, RESTART_CYCLE + 134) % 4) == RESTART_CARRIER].any()
    verdicts.append(("restart-others-bit-identical", same))
    verdicts.append(("restart-settle", gap_ok and 134 <= first_valid - RESTART_CYCLE <= 137))

    failed = [name for name, good in verdicts if not good]
    for name, good in verdicts:
        print(f"RESULT ddc {name} {'PASS' if good else 'FAIL'}")
    print(f"RESULT test-ddc {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
