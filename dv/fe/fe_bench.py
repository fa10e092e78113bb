"""Stimulus, simulation and dump parsing shared by the iw_fe tests."""

import os
import subprocess

import numpy as np

ADC_RATE = 307.2e6
OUT_RATE = 76.8e6
WORD_UNIT = ADC_RATE / 2**32
CARRIERS = 4
LP, BP, HP = 0, 1, 2
NAMES = {LP: "LP", BP: "BP", HP: "HP"}


def write_stimulus(path, samples, configs, restarts, enables):
    """samples: (clocks, 4) ints; configs: {clock: [(carrier, word)]}; restarts, enables: per-clock masks."""
    with open(path, "w", encoding="ascii") as out:
        for clock in range(samples.shape[0]):
            for carrier, word in configs.get(clock, []):
                out.write(f"cfg {carrier} {word & 0xFFFFFFFF:08x}\n")
            lanes = " ".join(f"{int(v) & 0xFFF:03x}" for v in samples[clock])
            out.write(f"{restarts[clock]:x} {enables[clock]:x} {lanes}\n")


def run(sim, work, name, samples, configs, restarts, enables, seed):
    os.makedirs(work, exist_ok=True)
    stim = os.path.join(work, name + ".stim")
    dump = os.path.join(work, name + ".dump")
    write_stimulus(stim, samples, configs, restarts, enables)
    limit = samples.shape[0] + 10
    result = subprocess.run(
        [sim, f"+stim={stim}", f"+dump={dump}", f"+limit={limit}",
         "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        capture_output=True, text=True, check=False, timeout=600)
    log = result.stdout + result.stderr
    with open(os.path.join(work, name + ".log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    if result.returncode != 0 or "%Error" in log or "Assertion failed" in log or "%Fatal" in log:
        raise RuntimeError(f"simulation {name} failed:\n{log[-3000:]}")
    return read_dump(dump, samples.shape[0])


def read_dump(path, clocks):
    fields_per = 7
    valid = np.zeros((clocks, CARRIERS), dtype=bool)
    data = np.zeros((clocks, CARRIERS), dtype=np.int64)
    plan = np.zeros((clocks, CARRIERS, 6), dtype=np.int64)
    # stage-1 outputs, [clock, phase, LP/BP/HP]
    stage1 = np.zeros((clocks, 2, 3), dtype=np.int64)
    with open(path, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    rows = [line for line in lines if line.strip()]
    if len(rows) < clocks:
        raise RuntimeError(f"dump has {len(rows)} lines, expected {clocks}")
    for clock, line in enumerate(rows[:clocks]):
        parts = line.split()
        if len(parts) != 7 + CARRIERS * fields_per:
            raise RuntimeError(f"unparsed dump line {clock}: {line}")
        mask = int(parts[0], 16)
        for index in range(6):
            value = int(parts[1 + index], 16)
            stage1[clock, index // 3, index % 3] = value - (1 << 20) if value >= 1 << 19 else value
        parts = parts[:1] + parts[7:]
        for c in range(CARRIERS):
            valid[clock, c] = bool(mask >> c & 1)
            f = parts[1 + c * fields_per: 1 + (c + 1) * fields_per]
            value = int(f[0], 16)
            data[clock, c] = value - (1 << 16) if value >= 1 << 15 else value
            plan[clock, c] = [int(v, 16) for v in f[1:]]
    return valid, data, plan, stage1


# planner written from the rules of the front-end page
HALF_BAND = 101_711_872
LP_EDGE = 927 << 20
BP_MARGIN = 84 << 20
RESIDUAL_LOW = 1 << 27
RESIDUAL_HIGH = 3 << 27


def stage_map(g, kind, level):
    """Output frequency of filter kind at a stage for input g, or None outside its accepted band."""
    rate = 1 << (32 - level)
    edge = LP_EDGE >> level
    margin = BP_MARGIN >> level
    if kind == LP and HALF_BAND <= g <= edge - HALF_BAND:
        return g
    if kind == BP and rate // 8 + margin + HALF_BAND <= g <= 3 * rate // 8 - margin - HALF_BAND:
        return g - rate // 8
    if kind == HP and rate // 2 - edge + HALF_BAND <= g <= rate // 2 - HALF_BAND:
        return rate // 2 - g
    return None


def plan_model(word, enable=True):
    """(ok, error, stage1, stage2, invert, nco_word), the first of the nine plans in priority order."""
    if not enable:
        return (0, 0, 0, 0, 0, 0)
    for s1 in (LP, BP, HP):
        g1 = stage_map(word, s1, 0)
        if g1 is None:
            continue
        for s2 in (LP, BP, HP):
            g2 = stage_map(g1, s2, 1)
            if g2 is not None and RESIDUAL_LOW <= g2 <= RESIDUAL_HIGH:
                return (1, 0, s1, s2, int((s1 == HP) != (s2 == HP)), (4 * g2) & 0xFFFFFFFF)
    return (0, 1, 0, 0, 0, 0)


def word_of(freq_hz):
    return int(round(freq_hz / WORD_UNIT))
