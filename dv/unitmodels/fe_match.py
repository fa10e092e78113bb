#!/usr/bin/env python3
"""iw_fe against the bit-exact model of its specification page."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import unitsim  # noqa: E402  pylint: disable=wrong-import-position
from iwmodel import fe  # noqa: E402  pylint: disable=wrong-import-position

DOC = os.path.join(unitsim.ROOT, "doc", "fe.rst")
COEF_PKG = os.path.join(unitsim.ROOT, "rtl", "fe", "iw_fe_coef_pkg.sv")
UNIT = 307.2e6 / 2 ** 32
TIMING_NAMES = {"latency": "LATENCY", "restart_skip": "RESTART_SKIP", "plan_latency": "PLAN_LATENCY",
                "settle": "SETTLE"}

# one center per stage combination, then off-plan and disabled cases
COMBO_RUNS = [
    [15.0e6, 38.4e6, 55.0e6, 64.0e6],
    [76.8e6, 95.0e6, 103.0e6, 115.0e6],
    [135.0e6, 28.5e6, 200.0e6, 140.0e6],
]

# band-edge centers of the designer's alias sweep
SWEEP_RUNS = [
    [27.4875e6, 68.1e6, 104.2875e6, 55.0e6],
    [29.7e6, 62.35e6, 146.325e6, 101.475e6],
]


def word(freq):
    return int(round(freq / UNIT)) & 0xFFFFFFFF


def spec_timing():
    """Timing constants of the page's latency table, or None for each one it leaves open."""
    with open(DOC, encoding="utf-8") as handle:
        text = " ".join(handle.read().split())
    found = dict.fromkeys(TIMING_NAMES)
    for key, name in TIMING_NAMES.items():
        match = re.search(rf"\b{name}\b\s*(?:=|is)\s*(-?\d+)", text)
        if match:
            found[key] = int(match.group(1))
    rows = {
        "latency": r"stage-2 output z\[r\] on data_o\[c\] - clock r \+ (\d+)",
        "plan_latency": r"new plan on plan_o\[c\] after a restart in clock t - clock t \+ (\d+)",
        "first_valid": r"first clock of valid_o\[c\] after a restart in clock t - clock t \+ (\d+)",
        "restart_skip": r"U\[m\] for m >= 2 \(t ([+-]) (\d+)\)",
    }
    values = {}
    for key, pattern in rows.items():
        match = re.search(pattern, text)
        if match:
            groups = match.groups()
            values[key] = int(groups[-1]) * (-1 if groups[0] == "-" else 1) if len(groups) == 2 \
                else int(groups[0])
    for key in ("latency", "plan_latency", "restart_skip"):
        if found[key] is None and key in values:
            found[key] = values[key]
    if found["settle"] is None and "first_valid" in values and found["plan_latency"] is not None:
        found["settle"] = values["first_valid"] - found["plan_latency"]
    return found


class Stimulus:
    def __init__(self, clocks):
        self.adc = np.zeros((clocks, 4), dtype=np.int64)
        self.enable = np.zeros((clocks, 4), dtype=np.int64)
        self.center = np.zeros((clocks, 4), dtype=np.int64)
        self.restart = np.zeros((clocks, 4), dtype=np.int64)

    @property
    def clocks(self):
        return self.adc.shape[0]


def tones(clocks, freqs, amplitude, rng, noise=30.0):
    n = np.arange(4 * clocks)
    x = sum(amplitude * np.cos(2 * np.pi * f / 307.2e6 * n + rng.uniform(0, 6.3)) for f in freqs)
    x = x + noise * rng.standard_normal(n.size)
    return np.clip(np.round(x), -2048, 2047).astype(np.int64).reshape(clocks, 4)


def combo_stimulus(centers, rng, clocks=9000):
    stim = Stimulus(clocks)
    freqs = [f + d for f in centers if f < 153.6e6 for d in (-5.1e6, 0.7e6, 6.3e6)] + [20e6, 120e6]
    stim.adc = tones(clocks, freqs, 2000 / len(freqs) * 1.6, rng)
    stim.enable[:] = 1
    stim.enable[:, 3] = np.where(np.arange(clocks) < 4000, 1, 0)
    for c, f in enumerate(centers):
        stim.center[:, c] = word(f)
    stim.restart[7, :] = 1
    stim.restart[5000, 3] = 1
    return stim


def sweep_stimulus(centers, rng, tone_count=24, segment=500):
    clocks = 400 + tone_count * segment
    stim = Stimulus(clocks)
    freqs = np.sort(rng.uniform(0.2e6, 153.4e6, tone_count))
    n = np.arange(4 * clocks)
    freq = np.concatenate([np.full(4 * 400, freqs[0]), np.repeat(freqs, 4 * segment)])
    phase = 2 * np.pi * np.cumsum(freq) / 307.2e6
    x = 1800 * np.sin(phase) + rng.uniform(-0.5, 0.5, n.size) + rng.uniform(-0.5, 0.5, n.size)
    stim.adc = np.clip(np.round(x), -2048, 2047).astype(np.int64).reshape(clocks, 4)
    stim.enable[:] = 1
    for c, f in enumerate(centers):
        stim.center[:, c] = word(f)
    stim.restart[10, :] = 1
    return stim


def restart_stimulus(rng, clocks=12000):
    """Restarts early and late, back to back and while a plan is in flight, retunes and a disable."""
    stim = Stimulus(clocks)
    stim.adc = tones(clocks, [9e6, 33e6, 52e6, 70e6, 97e6, 118e6, 140e6], 280, rng)
    stim.enable[:] = 1
    centers = [[15.0e6, 55.0e6], [38.4e6, 95.0e6], [76.8e6, 135.0e6], [64.0e6, 115.0e6]]
    for c, (before, after) in enumerate(centers):
        stim.center[:, c] = word(before)
        stim.center[6000 + 100 * c:, c] = word(after)
    stim.restart[0, 0] = 1
    stim.restart[3, 1] = 1
    stim.restart[4, 1] = 1
    stim.restart[1, 2] = 1
    stim.restart[5, 2] = 1
    stim.restart[2, 3] = 1
    stim.restart[2001, 0] = 1
    stim.restart[2002, 1] = 1
    stim.restart[2003, 2] = 1
    stim.restart[3004, 3] = 1
    for c in range(4):
        stim.restart[6000 + 100 * c + 1, c] = 1
    stim.restart[6600, 0] = 1
    stim.restart[6605, 0] = 1
    stim.restart[6650, 1] = 1
    stim.enable[8000:8100, 2] = 0
    stim.restart[8050, 2] = 1
    stim.restart[8200, 2] = 1
    stim.center[9000:, 3] = word(28.0e6)
    stim.restart[9001, 3] = 1
    stim.center[9500:, 3] = word(103.0e6)
    return stim


def extremes_stimulus(clocks=6000):
    """Full-scale square waves and single-lane steps that drive every word to its range."""
    stim = Stimulus(clocks)
    n = np.arange(4 * clocks)
    x = np.where((n // 3) % 2 == 0, 2047, -2048)
    x[n >= 2 * clocks] = np.where((n[n >= 2 * clocks] // 8) % 2 == 0, -2048, 2047)
    x[n >= 3 * clocks] = np.where(n[n >= 3 * clocks] % 4 == 1, -2048, 2047)
    stim.adc = x.reshape(clocks, 4)
    stim.enable[:] = 1
    for c, f in enumerate([50.0e6, 75.0e6, 103.0e6, 140.0e6]):
        stim.center[:, c] = word(f)
    stim.restart[3, :] = 1
    return stim


def planner_stimulus(rng, spacing=6):
    """Center words on and next to every planner boundary of both stages, one restart per carrier in turn."""
    edges = []
    for rate, fp, d in ((1 << 32, fe.FP1, fe.D1), (1 << 31, fe.FP1 // 2, fe.D1 // 2)):
        edges.append([fe.BW, fp - fe.BW, rate // 8 + d + fe.BW, 3 * rate // 8 - d - fe.BW,
                      rate // 2 - fp + fe.BW, rate // 2 - fe.BW])
    words = set()
    for v in edges[0]:
        words.update((v - 1, v, v + 1))
    for v in edges[1]:
        for g in (v - 1, v, v + 1):
            words.update(w for w in (g, g + (1 << 29), (1 << 31) - g) if 0 <= w < 1 << 32)
    words.update((0, 1, (1 << 31) - 1, 1 << 31, (1 << 32) - 1))
    words.update(int(w) for w in rng.integers(0, 1 << 32, 60))
    words = sorted(words)
    clocks = 40 + spacing * len(words) + 600
    stim = Stimulus(clocks)
    stim.adc = rng.integers(-300, 300, (clocks, 4))
    stim.enable[:] = 1
    for i, w in enumerate(words):
        t = 20 + spacing * i
        c = i % 4
        stim.center[t:, c] = w
        stim.restart[t, c] = 1
        if i % 7 == 3:
            stim.enable[t, c] = 0
    return stim


def write_stimulus(path, stim):
    lines = []
    for t in range(stim.clocks):
        lanes = [f"{int(v) & 0xFFF:x}" for v in stim.adc[t]]
        rbits = sum(int(stim.restart[t, c] != 0) << c for c in range(4))
        fields = lanes + [f"{rbits:x}"]
        for c in range(4):
            fields += [f"{int(stim.enable[t, c] != 0)}", f"{int(stim.center[t, c]) & 0xFFFFFFFF:x}"]
        lines.append(" ".join(fields))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def simulate(sim, stim_path, out_path, clocks, seed, checks=True):
    cmd = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+stim={stim_path}", f"+out={out_path}",
           f"+cycles={clocks}"] + ([] if checks else ["+assertoff"])
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=300, check=False)
    except (OSError, subprocess.TimeoutExpired) as error:
        return None, f"simulator did not run: {error}"
    text = result.stdout + result.stderr
    if result.returncode != 0 or "Assertion failed" in text or "%Error" in text or "%Warning" in text:
        return None, f"simulation failed, rc {result.returncode}: {text.strip()[-600:]}"
    valid = np.zeros((clocks, 4), dtype=bool)
    data = np.zeros((clocks, 4), dtype=np.int64)
    plans = np.zeros((clocks, 4, 6), dtype=np.int64)
    with open(out_path, encoding="ascii") as handle:
        rows = handle.read().splitlines()
    if len(rows) < clocks:
        return None, f"simulation gave {len(rows)} of {clocks} output lines"
    for k, line in enumerate(rows[:clocks]):
        fields = line.split()
        if len(fields) != 29:
            return None, f"output line {k} unparsed: {line!r}"
        try:
            mask = int(fields[0])
            for c in range(4):
                part = fields[1 + 7 * c:8 + 7 * c]
                valid[k, c] = bool(mask >> c & 1)
                data[k, c] = int(part[0], 16)
                plans[k, c] = [int(v) for v in part[1:6]] + [int(part[6], 16)]
        except ValueError:
            return None, f"output line {k} unparsed: {line!r}"
    return (valid, unitsim.signed(data, 16), plans), ""


def fit_timing(cases):
    """Timing constants read off the RTL, for diagnosis only while the page leaves them open."""
    stim, (valid, data, plans) = cases[0]
    found = {}
    c = 0
    t = int(np.nonzero(stim.restart[:, c])[0][0])
    loaded = np.nonzero(plans[t + 1:, c, 0] | plans[t + 1:, c, 1])[0]
    first_valid = np.nonzero(valid[t + 1:, c])[0]
    if not len(loaded) or not len(first_valid):
        return None
    found["plan_latency"] = int(loaded[0]) + 1
    found["settle"] = int(first_valid[0]) + 1 - found["plan_latency"]

    # latency from the steady state of one carrier
    plan = fe.plan_word(stim.enable[t, c], stim.center[t, c])
    z = np.array(fe.stage2(list(fe.stage1(stim.adc)[plan[2]]), plan[3]))
    clocks = np.nonzero(valid[:, c])[0]
    errors = [int(np.sum(z[clocks - latency] != data[clocks, c])) for latency in range(120)]
    found["latency"] = int(np.argmin(errors))

    # the latest restart skip that explains every carrier, as earlier samples of a settled stage 1 barely matter
    firsts = [fe.stage1(case[0].adc) for case in cases]
    best = None
    for skip in range(8, -9, -1):
        timing = dict(found, restart_skip=skip)
        errors = 0
        for (case_stim, (case_valid, case_data, _)), first in zip(cases, firsts):
            model_valid, model_data, _ = fe.run(case_stim.adc, case_stim.enable, case_stim.center,
                                                case_stim.restart, timing, first)
            errors += int(np.sum((model_data != case_data) & model_valid & case_valid))
        if best is None or errors < best[0]:
            best = (errors, skip)
    found["restart_skip"] = best[1]
    return found


def compare(name, stim, rtl, timing):
    valid, data, plans = rtl
    model_valid, model_data, model_plans = fe.run(stim.adc, stim.enable, stim.center, stim.restart, timing)
    plan_bad = np.any(plans != model_plans, axis=2)
    valid_bad = valid != model_valid
    data_bad = data != model_data
    bad = plan_bad | valid_bad | data_bad
    print(f"MEASURED fe_match {name} clocks {stim.clocks} valid_samples {int(model_valid.sum())} "
          f"mismatching_plan {int(plan_bad.sum())} mismatching_valid {int(valid_bad.sum())} "
          f"mismatching_data {int(data_bad.sum())}")
    for c in range(4):
        if bad[:, c].any():
            k = int(np.argmax(bad[:, c]))
            print(f"fe_match {name}: carrier {c} first mismatch at clock {k}: rtl valid {int(valid[k, c])} "
                  f"data {data[k, c]} plan {plans[k, c].tolist()}, model valid {int(model_valid[k, c])} "
                  f"data {model_data[k, c]} plan {model_plans[k, c].tolist()}")
    return not bad.any()


def coefficient_check():
    try:
        with open(COEF_PKG, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        print(f"fe_match: coefficient package unreadable: {error}")
        return False
    found = {}
    for name in ("HbCoef", "BpCoef"):
        match = re.search(rf"{name}\s*=\s*\{{(.*?)\}};", text, re.S)
        if not match:
            print(f"fe_match: {name} not in the coefficient package")
            return False
        rows = [[int(v) for v in re.findall(r"'d(\d+)", row)] for row in re.findall(r"\{([^{}]*)\}", match.group(1))]
        # the package lists the last branch first and the last section first
        found[name] = [row[::-1] for row in rows[::-1]]
    return found["HbCoef"] == fe.HALFBAND and found["BpCoef"] == fe.FOURTHBAND


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    stimuli = {}
    for i, centers in enumerate(COMBO_RUNS):
        stimuli[f"combos{i}"] = combo_stimulus(centers, rng)
    for i, centers in enumerate(SWEEP_RUNS):
        stimuli[f"sweep{i}"] = sweep_stimulus(centers, rng)
    stimuli["restarts"] = restart_stimulus(rng)
    stimuli["planner"] = planner_stimulus(rng)
    stimuli["extremes"] = extremes_stimulus()

    verdicts = [("coefficients_as_specified", coefficient_check())]
    timing = spec_timing()
    missing = [TIMING_NAMES[key] for key, value in timing.items() if value is None]
    verdicts.append(("timing_specified", not missing))
    if missing:
        print(f"fe_match: the specification leaves {', '.join(missing)} open")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(stimuli)) as pool:
        jobs = {}
        for name, stim in stimuli.items():
            path = os.path.join(args.work, f"stim_{name}.hex")
            write_stimulus(path, stim)
            jobs[name] = pool.submit(simulate, args.sim, path, os.path.join(args.work, f"out_{name}.txt"),
                                     stim.clocks, args.seed)
        for name in stimuli:
            results[name] = jobs[name].result()

        # a run stopped by an rtl assertion fails, and is repeated without the checks to compare the data
        diagnosis = {}
        for name, stim in stimuli.items():
            if results[name][0] is None and "Assertion failed" in results[name][1]:
                path = os.path.join(args.work, f"stim_{name}.hex")
                diagnosis[name] = pool.submit(simulate, args.sim, path,
                                              os.path.join(args.work, f"out_{name}_unchecked.txt"),
                                              stim.clocks, args.seed, False)
        unchecked = {name: job.result() for name, job in diagnosis.items()}

    if missing:
        cases = []
        for name in ("combos0", "extremes"):
            rtl = results[name][0] or unchecked.get(name, (None,))[0]
            if rtl is not None:
                cases.append((stimuli[name], rtl))
        fitted = fit_timing(cases) if len(cases) == 2 else None
        if fitted is None:
            print("fe_match: timing could not be read off the RTL either")
        else:
            print("MEASURED fe_match timing_read_off_rtl " + " ".join(f"{TIMING_NAMES[k]} {v}"
                                                                      for k, v in fitted.items()))
            timing = {key: value if value is not None else fitted[key] for key, value in timing.items()}

    for name, stim in stimuli.items():
        rtl, error = results[name]
        if rtl is None:
            print(f"fe_match {name}: {error}")
            verdicts.append((name, False))
            if name in unchecked and unchecked[name][0] is not None and None not in timing.values():
                print(f"fe_match {name}: run again without rtl assertions, for diagnosis only")
                compare(name + "_unchecked", stim, unchecked[name][0], timing)
        elif any(value is None for value in timing.values()):
            verdicts.append((name, False))
        else:
            verdicts.append((name, compare(name, stim, rtl, timing)))

    for name, good in verdicts:
        print(f"RESULT fe_match {name} {'PASS' if good else 'FAIL'}")
    failed = [name for name, good in verdicts if not good]
    print(f"RESULT test-fe-model-match {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
