#!/usr/bin/env python3
"""Stage planner of iw_fe against the rules of its specification."""

import argparse
import sys

import numpy as np

import fe_bench as fb

PLAN_LATENCY = 4
VALID_DELAY = 517
SPACING = 8


def boundaries(level):
    rate = 1 << (32 - level)
    edge = fb.LP_EDGE >> level
    margin = fb.BP_MARGIN >> level
    b = fb.HALF_BAND
    found = [b, edge - b, rate // 8 + margin + b, 3 * rate // 8 - margin - b,
             rate // 2 - edge + b, rate // 2 - b]
    if level == 1:
        # stage-2 inputs whose residual sits on a limit, for each filter
        for r in (fb.RESIDUAL_LOW, fb.RESIDUAL_HIGH):
            found.extend([r, rate // 8 + r, rate // 2 - r])
    return found


def stage1_inverse(g):
    # words whose stage-1 output frequency is g, one per filter
    return [g, g + (1 << 29), (1 << 31) - g]


def cases(rng):
    words = set()
    for v in boundaries(0):
        words.update([v - 1, v, v + 1])
    for v in boundaries(1):
        for g in (v - 1, v, v + 1):
            words.update(w for w in stage1_inverse(g) if 0 <= w < 1 << 32)
    words.update([0, 1, (1 << 31) - 1, 1 << 31, (1 << 32) - 1])
    words.update(int(w) for w in rng.integers(0, 1 << 32, 120))
    words.update(int(w) for w in rng.integers(0, 1 << 31, 200))
    return sorted(words)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failures = []

    words = cases(rng)
    # every stage combination must be reachable and tested
    combos = {}
    for w in range(0, 1 << 31, 1 << 19):
        p = fb.plan_model(w)
        if p[0]:
            combos.setdefault((p[2], p[3]), w)
    words.extend(combos.values())
    if len(combos) != 9:
        failures.append(f"only {len(combos)} stage combinations reachable")

    # the lowpass/bandpass overlap edge at stage 1 and one quantum beyond it
    edge = (fb.LP_EDGE) - fb.HALF_BAND
    on_edge, beyond = fb.plan_model(edge), fb.plan_model(edge + 1)
    print(f"MEASURED fe_planner_edge_word {edge} stage1 {fb.NAMES.get(on_edge[2])} "
          f"then {fb.NAMES.get(beyond[2])}")
    if not (on_edge[0] and on_edge[2] == fb.LP and beyond[0] and beyond[2] == fb.BP):
        failures.append("overlap edge case does not switch from lowpass to bandpass")
    words.extend([edge, edge + 1])

    # carrier 3 also runs disabled cases and a cancelled computation
    schedule = []
    clock = 20
    for i in range(0, len(words), 3):
        group = words[i:i + 3]
        schedule.append((clock, group))
        clock += SPACING
    disabled_clock = clock
    cancel_clock = clock + SPACING
    long_clock = cancel_clock + SPACING
    clocks = long_clock + VALID_DELAY + 40

    samples = rng.integers(-300, 300, size=(clocks, 4))
    configs = {}
    restarts = np.zeros(clocks, dtype=int)
    enables = np.full(clocks, 0xF)
    expect = []
    for start, group in schedule:
        for c, w in enumerate(group):
            configs.setdefault(start, []).append((c, w))
            restarts[start] |= 1 << c
            expect.append((start, c, w, True))
    configs.setdefault(disabled_clock, []).append((3, combos.get((fb.LP, fb.LP), 0)))
    restarts[disabled_clock] |= 1 << 3
    enables[disabled_clock:cancel_clock] &= 0x7
    expect.append((disabled_clock, 3, combos.get((fb.LP, fb.LP), 0), False))
    # a second restart two clocks after the first replaces it
    configs.setdefault(cancel_clock, []).append((3, combos[(fb.HP, fb.HP)]))
    restarts[cancel_clock] |= 1 << 3
    configs.setdefault(cancel_clock + 2, []).append((3, combos[(fb.BP, fb.LP)]))
    restarts[cancel_clock + 2] |= 1 << 3
    expect.append((cancel_clock + 2, 3, combos[(fb.BP, fb.LP)], True))
    # long runs for valid timing, one with a plan and one without
    configs.setdefault(long_clock, []).extend([(0, combos[(fb.BP, fb.HP)]), (1, 0x90000000)])
    restarts[long_clock] |= 0x3
    expect.append((long_clock, 0, combos[(fb.BP, fb.HP)], True))
    expect.append((long_clock, 1, 0x90000000, True))

    valid, _, plan, _ = fb.run(args.sim, args.work, "planner", samples, configs, restarts,
                               enables, args.seed)

    checked = 0
    errors = 0
    inverted = 0
    for start, c, w, enable in expect:
        model = fb.plan_model(w, enable)
        for t in range(start + 1, start + PLAN_LATENCY):
            if plan[t, c].any():
                failures.append(f"carrier {c} word {w:#x}: plan not zero at restart + {t - start}")
                break
        got = tuple(int(v) for v in plan[start + PLAN_LATENCY, c])
        if got != model:
            failures.append(f"carrier {c} word {w:#x} enable {enable}: plan {got} expected {model}")
        checked += 1
        errors += model[1]
        inverted += model[4]

    # held until the next restart, valid exactly from restart + VALID_DELAY with a plan
    hold_end = long_clock + VALID_DELAY + 30
    for c, ok in ((0, True), (1, False)):
        if (plan[long_clock + PLAN_LATENCY:hold_end, c] != plan[long_clock + PLAN_LATENCY, c]).any():
            failures.append(f"carrier {c} plan not held")
        rising = np.flatnonzero(valid[long_clock:hold_end, c])
        if ok and (len(rising) == 0 or rising[0] != VALID_DELAY):
            failures.append(f"carrier {c} valid from {rising[:1]} after restart, expected {VALID_DELAY}")
        if not ok and len(rising):
            failures.append(f"carrier {c} valid without a plan")
    # plans whose stage 1 is not the first filter that holds the band
    later = sum(1 for _, _, w, enable in expect
                if enable and fb.plan_model(w)[0] and any(
                    fb.stage_map(w, kind, 0) is not None for kind in range(fb.plan_model(w)[2])))
    print(f"MEASURED fe_planner_cases {checked} errors {errors} inverted {inverted} later_stage1 {later}")
    print(f"MEASURED fe_planner_combinations {len(combos)}")

    for text in failures[:30]:
        print("FAIL", text)
    print(f"RESULT test-fe-planner {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
