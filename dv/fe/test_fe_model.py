#!/usr/bin/env python3
"""iw_fe cycle by cycle against the bit-exact transaction model."""

import argparse
import os
import sys

import numpy as np

import fe_bench as fb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from iwmodel import fe as model  # noqa: E402

# timing of the front-end page
TIMING = {"latency": 27, "restart_skip": -10, "plan_latency": 4, "settle": 513}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failures = []

    clocks = 6000
    n = np.arange(4 * clocks)
    tones = (700 * np.sin(2 * np.pi * 0.1413 * n) + 500 * np.sin(2 * np.pi * 0.3171 * n + 1.0)
             + 400 * np.sin(2 * np.pi * 0.0523 * n))
    adc = np.clip(np.round(tones + rng.normal(0, 250, n.size)), -2048, 2047).astype(np.int64)
    # full-scale bursts drive the saturation paths
    adc[4 * 3000:4 * 3100] = np.where(rng.random(400) < 0.5, -2048, 2047)
    samples = adc.reshape(clocks, 4)

    # retunes, an out-of-range center and a disabled carrier
    events = [
        (20, 0, fb.word_of(62.35e6), True), (33, 1, fb.word_of(68.1e6), True),
        (47, 2, fb.word_of(104.2875e6), True), (61, 3, fb.word_of(29.7e6), True),
        (1900, 1, fb.word_of(144.0e6), True), (2203, 3, fb.word_of(28.0e6), True),
        (2600, 3, fb.word_of(101.475e6), True), (3301, 0, fb.word_of(55.0e6), False),
        (3800, 0, fb.word_of(10.0e6), True),
    ]
    configs = {}
    restarts = np.zeros(clocks, dtype=int)
    enables = np.zeros(clocks, dtype=int)
    enable_now = [False] * 4
    center = np.zeros((clocks, 4), dtype=np.int64)
    enable = np.zeros((clocks, 4), dtype=bool)
    restart = np.zeros((clocks, 4), dtype=bool)
    word_now = [0] * 4
    by_clock = {}
    for t, c, w, on in events:
        by_clock.setdefault(t, []).append((c, w, on))
    for t in range(clocks):
        for c, w, on in by_clock.get(t, []):
            configs.setdefault(t, []).append((c, w))
            restarts[t] |= 1 << c
            restart[t, c] = True
            enable_now[c] = on
            word_now[c] = w
        enables[t] = sum(1 << c for c in range(4) if enable_now[c])
        enable[t] = enable_now
        center[t] = word_now

    valid, data, plan, stage1 = fb.run(args.sim, args.work, "model", samples, configs, restarts,
                                       enables, args.seed)
    first = model.stage1(samples)

    # stage-1 pair k is seen at clock k + 14
    compared = 0
    for kind, name in ((model.LOWPASS, "LP"), (model.BANDPASS, "BP"), (model.HIGHPASS, "HP")):
        rtl = stage1[14:, :, kind].reshape(-1)
        expected = np.array(first[kind][:rtl.size])
        bad = np.flatnonzero(rtl != expected)
        compared += rtl.size
        if bad.size:
            failures.append(f"stage 1 {name}: {bad.size} samples differ, first at index {bad[0]}")

    expected_valid, expected_data, expected_plan = model.run(samples, enable, center, restart,
                                                             TIMING, first)
    for c in range(4):
        bad = np.flatnonzero(valid[:, c] != expected_valid[:, c])
        if bad.size:
            failures.append(f"carrier {c}: valid differs in {bad.size} clocks, first {bad[0]}")
        both = valid[:, c] & expected_valid[:, c]
        bad = np.flatnonzero(both & (data[:, c] != expected_data[:, c]))
        compared += int(both.sum())
        if bad.size:
            failures.append(f"carrier {c}: data differs in {bad.size} clocks, first {bad[0]}")
        bad = np.flatnonzero((plan[:, c] != expected_plan[:, c]).any(axis=1))
        if bad.size:
            failures.append(f"carrier {c}: plan differs in {bad.size} clocks, first {bad[0]}")

    print(f"MEASURED fe_model_samples_compared {compared}")
    for text in failures:
        print("FAIL", text)
    print(f"RESULT test-fe-model {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
