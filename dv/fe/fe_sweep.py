#!/usr/bin/env python3
"""Noiseless EVM of the bit-exact front end and DDC model over the center frequencies of every plan."""

import argparse
import multiprocessing
import sys

import numpy as np

from iwmodel import ddc, fe
from iwmodel import waveform as wf

TARGET_DB = -38.0
LEVEL_DBFS = -20.0
SYMBOLS = 6
WARMUP = 2
START = 4000
OUTER = 16
UNIT = wf.FS_ADC / 2**32


def evm_at(word, seed=1, plan=None):
    """EVM in dB over all active subcarriers and over the outer ones, None without a plan."""
    plan = fe.plan_word(1, word) if plan is None else plan
    if not plan[0]:
        return None
    rng = np.random.default_rng([seed, word])
    points = wf.qam_points("qpsk")
    values = points[rng.integers(0, len(points), (WARMUP + SYMBOLS, wf.NUM_V))]
    values[:, wf.DC] = 0
    bb = np.concatenate([wf.modulate(v) for v in values])
    clocks = (START + 16 * len(bb)) // 4 + 1200
    x = wf.place(bb, START, 4 * clocks, word * UNIT, 0.0, 0.0, LEVEL_DBFS)
    adc, _ = wf.adc(x)

    # stage 1 and stage 2, bit-exact
    scaled = [fe.INPUT_SCALE * int(v) for v in adc]
    if plan[2] == fe.BANDPASS:
        first = fe.bandpass_stage(scaled, 1, fe.WORD_BITS)
    else:
        low, high = fe.halfband_stage(scaled, fe.lookahead_section, 1, fe.WORD_BITS)
        first = low if plan[2] == fe.LOWPASS else high
    z = np.array(fe.stage2(first, plan[3]), dtype=np.int64)

    # DDC of carrier 0, one output every fourth stage-2 sample
    count = len(z)
    re, im, _ = ddc.carrier(z, np.full(count, plan[5]), np.full(count, bool(plan[4])),
                            np.zeros(count, dtype=bool), 0)
    phase = (0 + 1) % 4
    y = (re + 1j * im)[phase::4].astype(complex)

    # symbol timing from the transmitted baseband, windows a little inside the prefix
    probe = bb[WARMUP * wf.SYM_LEN:]
    lags = np.arange(START // 16 - 64, START // 16 + 256)
    score = [np.abs(np.vdot(probe[:4 * wf.SYM_LEN], y[lag + WARMUP * wf.SYM_LEN:
                                                    lag + (WARMUP + 4) * wf.SYM_LEN])) for lag in lags]
    lag = int(lags[int(np.argmax(score))])
    received = []
    for m in range(WARMUP, WARMUP + SYMBOLS):
        begin = lag + m * wf.SYM_LEN + wf.CP_LEN - 16
        spectrum = np.fft.fft(y[begin:begin + wf.FFT_N])
        received.append(spectrum[(wf.V - wf.DC) % wf.FFT_N])
    received = np.array(received)
    sent = values[WARMUP:]

    # one least-squares gain per subcarrier over all symbols
    active = wf.ACTIVE
    gain = np.sum(received * np.conj(sent), axis=0)[active] / np.sum(np.abs(sent) ** 2, axis=0)[active]
    error = np.abs(received[:, active] - gain * sent[:, active]) ** 2
    power = np.abs(gain * sent[:, active]) ** 2
    outer = np.zeros(int(active.sum()), dtype=bool)
    outer[:OUTER] = outer[-OUTER:] = True
    return (10 * np.log10(error.sum() / power.sum()),
            10 * np.log10(error[:, outer].sum() / power[:, outer].sum()))


def centers(step_hz):
    """Both ends of every plan run, the first word past each, and a grid of step_hz inside every run."""
    found = []
    for first, last, plan, _ in fe.plan_ranges():
        found.extend([first, last])
        if plan[0]:
            found.extend([first - 1, last + 1])
            if step_hz:
                step = int(step_hz / UNIT)
                found.extend(range(first + step, last, step))
    return sorted(set(w for w in found if 0 <= w <= 1 << 31))


def measure(word):
    return word, fe.plan_word(1, word), evm_at(word)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--step", type=float, default=2.0e6, help="grid step inside a run, 0 for ends only")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    unit_mhz = UNIT / 1e6
    print("plan runs (center MHz, plan, residual MHz at both ends)")
    for first, last, plan, end_plan in fe.plan_ranges():
        if plan[0]:
            name = f"{fe_name(plan[2])}-{fe_name(plan[3])}"
            residual = (plan[5] * 76.8 / 2**32, end_plan[5] * 76.8 / 2**32)
            print(f"RANGE {first * unit_mhz:10.4f} {last * unit_mhz:10.4f} words {first} {last} {name} "
                  f"residual {residual[0]:7.4f} {residual[1]:7.4f}")
        else:
            print(f"RANGE {first * unit_mhz:10.4f} {last * unit_mhz:10.4f} words {first} {last} none")

    words = centers(args.step)
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(measure, words)
    failures = []
    worst = (0.0, None)
    worst_outer = -np.inf
    accepted = 0
    for word, plan, figures in results:
        mhz = word * unit_mhz
        if figures is None:
            print(f"EVM {mhz:10.4f} word {word} no plan")
            continue
        accepted += 1
        total, outer = figures
        residual = plan[5] * 76.8 / 2**32
        print(f"EVM {mhz:10.4f} word {word} {fe_name(plan[2])}-{fe_name(plan[3])} residual {residual:7.4f} "
              f"all {total:7.2f} outer {outer:7.2f} dB")
        if worst[1] is None or total > worst[0]:
            worst = (total, mhz)
        worst_outer = max(worst_outer, outer)
        if max(total, outer) > TARGET_DB:
            failures.append(f"{mhz:.4f} MHz: {total:.2f} dB, outer {outer:.2f} dB")
    # a lowpass plan forced to a residual below the limit, for comparison only
    forced = int(8.5e6 / UNIT)
    total, outer = evm_at(forced, plan=(1, 0, fe.LOWPASS, fe.LOWPASS, 0, 4 * forced))
    print(f"MEASURED fe_sweep_forced_residual_8.5MHz_evm_db {total:.2f} outer {outer:.2f}")
    print(f"MEASURED fe_sweep_centers {len(words)} accepted {accepted}")
    if worst[1] is not None:
        print(f"MEASURED fe_sweep_worst_evm_db {worst[0]:.2f} at {worst[1]:.4f} MHz, outer 16 worst "
              f"{worst_outer:.2f} (target {TARGET_DB:.0f})")
    for text in failures:
        print("FAIL", text)
    ok = accepted > 0 and not failures
    print(f"RESULT fe-sweep {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def fe_name(kind):
    return {fe.LOWPASS: "LP", fe.BANDPASS: "BP", fe.HIGHPASS: "HP"}[kind]


if __name__ == "__main__":
    sys.exit(main())
