#!/usr/bin/env python3
"""Swept-tone alias attenuation of iw_fe for every stage choice."""

import argparse
import sys

import numpy as np
from scipy import signal

import fe_bench as fb

TARGET_DB = 74.0
AMPLITUDE = 1800.0
SEGMENT = 1536
SETTLE = 512
START = 800
F1 = fb.ADC_RATE
F2 = F1 / 2
BW = fb.HALF_BAND * fb.WORD_UNIT

# carriers placed on filter edges, two runs of four
RUNS = [
    [27.4875e6, 68.025e6, 104.2875e6, 55.0e6],
    [29.625e6, 62.25e6 + 0.1e6, 144.0e6, 101.475e6],
]


def fold(freq, rate):
    value = np.abs(freq) % rate
    return np.where(value > rate / 2, rate - value, value)


def stage_out(freq, kind, rate):
    if kind == fb.BP:
        return fold(freq - rate / 8, rate / 2)
    return fold(freq, rate / 2)


def stage_sources(out_freq, kind, rate):
    """Input frequencies in [0, rate/2] that a stage maps onto out_freq."""
    half = rate / 2
    base = rate / 8 if kind == fb.BP else 0.0
    found = []
    for k in range(-2, 3):
        for sign in (1, -1):
            candidate = base + sign * out_freq + k * half
            for value in (candidate, -candidate):
                if 0 < value < half:
                    found.append(value)
    return found


def measure(data, freq):
    window = signal.windows.blackmanharris(len(data))
    n = np.arange(len(data))
    phasor = np.exp(-2j * np.pi * freq / fb.OUT_RATE * n)
    return 2 * np.abs(np.sum(window * data * phasor)) / np.sum(window)


STAGE1_EDGE = fb.LP_EDGE * fb.WORD_UNIT
STAGE1_MARGIN = fb.BP_MARGIN * fb.WORD_UNIT


def stage1_passband(tone, kind):
    if kind == fb.LP:
        return tone <= STAGE1_EDGE
    if kind == fb.HP:
        return tone >= F1 / 2 - STAGE1_EDGE
    return F1 / 8 + STAGE1_MARGIN <= tone <= 3 * F1 / 8 - STAGE1_MARGIN


def stage1_region(out, kind):
    if kind == fb.BP:
        return STAGE1_MARGIN <= out <= F1 / 4 - STAGE1_MARGIN
    return out <= STAGE1_EDGE


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--chain", action="store_true",
                        help="judge the whole chain of every plan instead of each stage")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # stage 1 at its own output, stage 2 behind a stage-1 halfband, and the whole chain per plan
    stage_worst = {("stage1", k): np.inf for k in (fb.LP, fb.BP, fb.HP)}
    stage_worst.update({("stage2", k): np.inf for k in (fb.LP, fb.BP, fb.HP)})
    chain_worst = {}
    failures = []

    for index, centers in enumerate(RUNS):
        words = [fb.word_of(f) for f in centers]
        plans = [fb.plan_model(w) for w in words]
        for c, p in enumerate(plans):
            if not p[0]:
                failures.append(f"run {index} carrier {c} has no plan")
        if failures:
            break

        # tones: a coarse grid, the stage-1 edge images and every image of the carrier band edges
        tones = list(np.arange(0.3e6, F1 / 2, 1.2e6))
        for edge in (STAGE1_EDGE, F1 / 8 + STAGE1_MARGIN, 3 * F1 / 8 - STAGE1_MARGIN,
                     F1 / 2 - STAGE1_EDGE):
            tones.extend([edge, F1 / 2 - edge, abs(F1 / 4 - edge), F1 / 4 + edge])
        for word, p in zip(words, plans):
            residual = p[5] * fb.OUT_RATE / 2**32
            for out in (residual - BW, residual - BW / 2, residual, residual + BW / 2, residual + BW):
                out = abs(out)
                for middle in stage_sources(out, p[3], F2):
                    tones.extend(stage_sources(middle, p[2], F1))
        tones = np.array(sorted(set(np.round(np.array(tones), -3))))
        tones = tones[(tones > 0) & (tones < F1 / 2)]

        clocks = START + SEGMENT * len(tones)
        n = np.arange(4 * clocks)
        freq = np.repeat(tones, 4 * SEGMENT)
        freq = np.concatenate([np.full(4 * START, tones[0]), freq])
        phase = 2 * np.pi * np.cumsum(freq) / F1
        dither = rng.uniform(-0.5, 0.5, n.size) + rng.uniform(-0.5, 0.5, n.size)
        adc = np.clip(np.round(AMPLITUDE * np.sin(phase) + dither), -2048, 2047).astype(int)
        samples = adc.reshape(clocks, 4)
        configs = {10: list(enumerate(words))}
        restarts = np.zeros(clocks, dtype=int)
        restarts[10] = 0xF
        enables = np.full(clocks, 0xF)
        valid, data, plan, stage1 = fb.run(args.sim, args.work, f"alias{index}", samples, configs,
                                           restarts, enables, args.seed)

        # stage 1 at 153.6 Msps, 64 x ADC value at unity gain
        for kind in (fb.LP, fb.BP, fb.HP):
            passband = []
            aliases = []
            for j, tone in enumerate(tones):
                first = START + j * SEGMENT + SETTLE
                last = START + (j + 1) * SEGMENT
                stream = stage1[first:last, :, kind].reshape(-1).astype(float)
                out = stage_out(tone, kind, F1)
                if not stage1_region(out, kind):
                    continue
                level = measure(stream, out / 2)
                if stage1_passband(tone, kind):
                    passband.append(level)
                else:
                    aliases.append(level)
            if not passband or not aliases:
                failures.append(f"stage 1 {fb.NAMES[kind]} not covered in run {index}")
                continue
            gain = min(passband)
            if index == 0:
                print(f"MEASURED fe_stage1_passband_gain_{fb.NAMES[kind]} {gain / (64 * AMPLITUDE):.4f}")
            value = 20 * np.log10(gain / max(max(aliases), 1e-9))
            stage_worst[("stage1", kind)] = min(stage_worst[("stage1", kind)], value)

        for c, (word, p) in enumerate(zip(words, plans)):
            if tuple(plan[-1, c]) != p:
                failures.append(f"run {index} carrier {c} plan {tuple(plan[-1, c])} expected {p}")
                continue
            center = word * fb.WORD_UNIT
            stage1_center = stage_out(center, p[2], F1)
            residual = p[5] * fb.OUT_RATE / 2**32
            passband = []
            aliases = []
            for j, tone in enumerate(tones):
                first = START + j * SEGMENT + SETTLE
                last = START + (j + 1) * SEGMENT
                if not valid[first:last, c].all():
                    failures.append(f"run {index} carrier {c} not valid in segment {j}")
                    break
                out = stage_out(stage_out(tone, p[2], F1), p[3], F2)
                if abs(out - residual) > BW:
                    continue
                level = measure(data[first:last, c].astype(float), out)
                if abs(tone - center) <= BW:
                    passband.append(level)
                else:
                    middle = stage_out(tone, p[2], F1)
                    # a pure stage-2 alias passes stage 1 in its passband and has no mirror there
                    pure = (abs(middle - stage1_center) > BW and stage1_passband(tone, p[2])
                            and p[2] != fb.BP)
                    aliases.append((pure, level))
            if not passband:
                failures.append(f"run {index} carrier {c} no passband tone")
                continue
            gain = min(passband)
            name = f"{fb.NAMES[p[2]]}_{fb.NAMES[p[3]]}"
            print(f"MEASURED fe_passband_gain_{name} {gain / (8 * AMPLITUDE):.4f}")
            for pure, level in aliases:
                value = 20 * np.log10(gain / max(level, 1e-9))
                chain_worst[name] = min(chain_worst.get(name, np.inf), value)
                if pure:
                    stage_worst[("stage2", p[3])] = min(stage_worst[("stage2", p[3])], value)

    for (stage, kind), value in sorted(stage_worst.items()):
        if not np.isfinite(value):
            failures.append(f"{stage} {fb.NAMES[kind]} never measured")
            continue
        print(f"MEASURED fe_alias_{stage}_{fb.NAMES[kind]}_db {value:.2f} (target {TARGET_DB:.0f})")
        if value < TARGET_DB and not args.chain:
            failures.append(f"{stage} {fb.NAMES[kind]} alias attenuation {value:.2f} dB")

    for name, value in sorted(chain_worst.items()):
        print(f"MEASURED fe_alias_chain_{name}_db {value:.2f} (target {TARGET_DB:.0f})")
        if value < TARGET_DB and args.chain:
            failures.append(f"chain {name} alias attenuation {value:.2f} dB")

    for text in failures:
        print("FAIL", text)
    name = "test-fe-alias-chain" if args.chain else "test-fe-alias"
    print(f"RESULT {name} {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
