#!/usr/bin/env python3
"""Stimulus and checks for the iw_chest unit testbench.

gen writes the bin, rsearch, restart and configuration events of a case and
keeps the true channel of every data symbol. check reads what the testbench
recorded and compares it with the waveform and channel-estimator chapters.
"""
import argparse
import json
import math
import os
import sys

import numpy as np

FFT_N = 1024
SYM_LEN = 1152
DC = 384
NUM_V = 769
FIRST_V = -4
LAST_V = 772
CLOCKS_PER_SYMBOL = 4608
BIN_SCALE = 1500.0
ZC_ROOT = 77
ZC_LEN = 769
CONT_PILOTS = [9, 81, 129, 177, 228, 276, 324, 363,
               405, 444, 492, 540, 591, 639, 687, 759]
KIND_S, KIND_R, KIND_D = 0, 1, 2
RAMP_KNEE = 4

CASES = {
    # one carrier, noiseless, the simple path
    "basic": dict(carriers=[0], n_data=8, frames=3, snr_db=None, eps=0.0, ppm=0.0, q=0,
                  interp_set=2, seed=1),
    # four aligned carriers with noise, common phase, drift with slips and an integer offset;
    # carriers 1 and 3 fade in amplitude over D0 .. D4, so the later pilot of the next block counts
    "full": dict(carriers=[0, 1, 2, 3], n_data=8, frames=3, snr_db=30.0, eps=0.013, ppm=20.0,
                 q=2, interp_set=2, seed=2, aligned=True, ramp={1: 0.04, 3: -0.03}),
    # case a: 20 ppm drift, noiseless, held pilots at the frame tail
    "drift": dict(carriers=[0], n_data=12, frames=3, snr_db=None, eps=0.004, ppm=20.0, q=0,
                  interp_set=2, seed=3, drift_start=0.3),
    # drift with bin shift 2 and the window offset near -128 samples, so that the tag wraps
    # between two data symbols
    "wrap": dict(carriers=[0], n_data=12, frames=3, snr_db=None, eps=0.004, ppm=20.0, q=2,
                 interp_set=2, seed=3, drift_start=0.3, win_base=-128.3),
    # cases b and c: failed r check in track
    "rfail": dict(carriers=[0, 2], n_data=8, frames=4, snr_db=None, eps=0.01, ppm=0.0, q=-2,
                  interp_set=2, seed=4, r_fail={0: [2], 2: [1]}),
    # restart of carrier 1 in mid traffic while carrier 0 keeps running
    "restart": dict(carriers=[0, 1], n_data=4, frames=4, snr_db=None, eps=0.0, ppm=0.0, q=0,
                    interp_set=1, seed=5, restart={1: 13}),
    # carrier 3 restarted while its reference job runs; its next r lands right after carrier
    # 2's, so the two reference jobs run back to back, and carrier 2's sum arrives just after
    # carrier 0's symbol starts
    "refsum": dict(carriers=[0, 1, 2, 3], n_data=3, frames=4, snr_db=None, eps=0.0, ppm=0.0, q=0,
                   interp_set=2, seed=7, offsets={0: 200, 1: 1227, 2: 2420, 3: 3444},
                   restart={3: 2}, restart_in_data_job=False),
    # r symbols of carriers 0 and 1 transformed back to back, carrier 0's search result
    # arriving while carrier 1's r streams
    "rback": dict(carriers=[0, 1], n_data=4, frames=3, snr_db=None, eps=0.005, ppm=0.0, q=2,
                  interp_set=1, seed=8, offsets={0: 200, 1: 1224}, rsearch_delay={0: 600}),
    # transform drops: carrier 0 loses D5 of frame 1 and D0 of frame 2, carrier 1 loses R of
    # frame 1, carrier 2 fails its check of frame 1 and carrier 3 runs clean
    "drop": dict(carriers=[0, 1, 2, 3], n_data=12, frames=3, snr_db=None, eps=0.006, ppm=0.0, q=0,
                 interp_set=[2, 1, 0, 2], seed=10, drop={0: [21, 30], 1: [15]}, r_fail={2: [1]}),
    # restart of carrier 0 in each clock from the arrival of a reference sum at the measurement
    # step to three clocks after its from_ref pulse; each trial is S R D0 .. D3 S R, and the
    # restart follows the second R's sum by the trial's offset
    "cordic": dict(carriers=[0], n_data=4, frames=2, snr_db=None, eps=0.0, ppm=0.0, q=0,
                   interp_set=1, seed=11, cordic=True, offsets=list(range(0, 40))),
    # restart of carrier 0 in the clock in which the engine takes a reference job and in the
    # three clocks after it; each trial is S R(failed) D0 .. D3 S R, the restart cuts the second
    # r's reference job, and the next trial numbers its first frame as that r's, so that a stamp
    # of the cut job would match its failed r
    "popclock": dict(carriers=[0], n_data=4, frames=2, snr_db=None, eps=0.0, ppm=0.0, q=0,
                     interp_set=1, seed=13, cordic=True, popclock=True, offsets=[0, 1, 2, 3]),
    # every interpolation set on a short channel
    "sets": dict(carriers=[0, 1, 2, 3], n_data=4, frames=3, snr_db=None, eps=0.0, ppm=0.0, q=0,
                 interp_set=[0, 1, 2, 3], seed=6),
    # first frame windowed from a detection with an error e (positive early): r leads by
    # 24 + e samples, the first k data symbols by 8 + e with tag.uncorrected set, and the rest
    # are stepped to the place that r's measurement gives; echoes near the end of set 1's range,
    # and on carrier 1 every data symbol of frame 0 is uncorrected, so its tail jobs run after
    # frame 1's r has been measured
    "early": dict(carriers=[0, 1, 2], n_data=4, frames=3, snr_db=None, eps=0.0, ppm=0.0, q=0,
                  interp_set=1, seed=10, lead={0: (7, 2), 1: (60, 4), 2: (-30, 1)}),
    # every interpolation set on a flat channel, against the noiseless target
    "flat": dict(carriers=[0, 1, 2, 3], n_data=4, frames=3, snr_db=None, eps=0.0, ppm=0.0, q=0,
                 interp_set=[0, 1, 2, 3], seed=9, flat=True),
    # noise variance against the estimator in double precision, carriers at -24, -18 and -12 dBFS
    # with 0, 2, 16 and 145 LSB^2 of noise per bin, one restarted frame per pair of settings, and
    # at -12 dBFS once more with the window offset drifting by 15/256 sample per symbol (50 ppm)
    "noise": dict(n_data=16, interp_set=2, seed=21, eps=0.01, noise_grid=True,
                  levels=[-24.0, -18.0, -12.0], noise=[0.0, 2.0, 16.0, 145.0], drift_level=-12.0,
                  drift_step=15),
    # continual pilots without signal: zero and noise-only symbols after good ones, a silent frame
    # and a noise-only frame, pilot SNR of 5.5 and 2 dB, and amplitude steps on either side of the
    # coherence threshold
    "fade": dict(n_data=16, interp_set=2, seed=22, eps=0.01, fade=True, level=-14.0, noise=145.0),
}

# pilot power per bin of a carrier at -14 dBFS, where 3 LSB rms of converter noise give 145 LSB^2
# per bin and a pilot SNR of 50 dB
PILOT_POWER_14DBFS = 145.0 * 10 ** 5.0
COHERENT_FRACTION = 9.0 / 16.0

# every single data symbol of these cases is held to the limit as well
SYMBOL_LIMIT = {"early"}

# estimation error limits in dB
LIMITS = {"popclock": -38.0, "cordic": -38.0, "drop": -38.0, "wrap": -38.0, "basic": -40.0, "full": -30.0,
          "drift": -38.0, "rfail": -38.0, "restart": -38.0, "refsum": -38.0, "rback": -38.0, "early": -38.0,
          "sets": [-33.0, -38.0, -40.0, -35.0], "flat": -38.0}


def prbs(length):
    w = [1] * (length + 11)
    for i in range(11, length + 11):
        w[i] = w[i - 9] ^ w[i - 11]
    return np.array(w[11:])


SIGN = 1 - 2 * prbs(NUM_V + 1)[:NUM_V]
V = np.arange(NUM_V)
K = V - DC
ZC = np.exp(-1j * np.pi * ZC_ROOT * V * (V + 1.0) / ZC_LEN)
ZC[DC] = 0


def scattered(m):
    return (V % 12 == 1 + 3 * (m % 4)) & (V != DC)


def pilot_mask(m):
    mask = scattered(m)
    mask[CONT_PILOTS] = True
    return mask


def qam16(rng, n):
    levels = np.array([-3, -1, 1, 3]) / math.sqrt(10)
    return levels[rng.integers(0, 4, n)] + 1j * levels[rng.integers(0, 4, n)]


def channel(rng, carrier, flat=False):
    # static two-ray; the window sits 16 samples early in the prefix
    delays = [16.0, 16.0 + 12.0 + 6.0 * carrier]
    gains = [1.0, 0.45 * np.exp(2j * np.pi * rng.random())]
    if flat:
        delays, gains = delays[:1], [math.sqrt(1 + 0.45 ** 2)]
    h = sum(g * np.exp(-2j * np.pi * K * d / FFT_N) for g, d in zip(gains, delays))
    return h / math.sqrt(1 + 0.45 ** 2)


def symbol_values(rng, kind, m):
    x = np.zeros(NUM_V, complex)
    if kind == KIND_S:
        even = (V % 2 == 0) & (V != DC)
        x[even] = SIGN[even] + 1j
    elif kind == KIND_R:
        x = ZC.copy()
    else:
        x = qam16(rng, NUM_V)
        mask = pilot_mask(m)
        x[mask] = 4.0 / 3.0 * SIGN[mask]
        x[DC] = 0
    return x


def wrap16(value):
    return ((int(value) + 32768) % 65536) - 32768


def ramp_gain(step, kind, m):
    # linear in m up to D4 and flat after it, R at the level of m = -1
    if kind != KIND_D:
        return 1.0
    return 1.0 + step * (min(m, RAMP_KNEE) + 1)


def stale_symbols(n_data, dropped):
    # the interface rule: per pilot phase, the selected pilot symbols and the symbols between
    # them and D_m, in the order R (-1), D_0 .. D_(N_D-1); dropped holds the lost positions
    stale = set()
    for m in range(n_data):
        if m in dropped:
            continue
        for r in range(4):
            early = m - ((m - r) % 4)
            chosen = [max(early, -1)]
            if early < m and early + 4 <= n_data - 1:
                chosen.append(early + 4)
            for s in chosen:
                low, high = min(s, m), max(s, m)
                if any(k in dropped for k in range(low, high + 1)):
                    stale.add(m)
    return stale


def noise_model(symbols):
    # entries (epoch, frame, m, win_tag, continual-pilot bins) of the stored data symbols
    k = np.array(CONT_PILOTS) - DC
    average = None
    for prev, cur in zip(symbols, symbols[1:]):
        if prev[:2] != cur[:2] or cur[2] != prev[2] + 1:
            continue
        dwin = wrap16(cur[3] - prev[3]) / 256.0
        total = np.sum(cur[4] * np.conj(prev[4]) * np.exp(-2j * np.pi * k * dwin / FFT_N))
        energy = np.sum(np.abs(cur[4]) ** 2) + np.sum(np.abs(prev[4]) ** 2)
        pair = max(0.0, energy - 2 * abs(total)) / 32
        average = pair if average is None else average + (pair - average) / 16
    return average


def pilot_amplitude(level_dbfs):
    return math.sqrt(PILOT_POWER_14DBFS * 10 ** ((level_dbfs + 14.0) / 10.0))


def rho_turns():
    # known ratio of the pilot value to the Zadoff-Chu value, arg Z(v) + p(v) / 2
    v = np.array(CONT_PILOTS)
    return np.angle(ZC[v]) / (2 * np.pi) + (1 - SIGN[v]) / 4


def pair_terms(cur, prev, dwin_tag, from_ref, band=range(16)):
    # E_n + E_(n-1) and |S| with the documented rotation alpha_i, in double precision, over the
    # continual pilots of band
    cur, prev = np.asarray(cur)[band], np.asarray(prev)[band]
    k = np.array(CONT_PILOTS)[band] - DC
    alpha = -k * wrap16(dwin_tag) / 256.0 / FFT_N
    if from_ref:
        alpha = alpha + rho_turns()[band]
    total = np.sum(cur * np.conj(prev) * np.exp(2j * np.pi * alpha))
    energy = float(np.sum(np.abs(cur) ** 2) + np.sum(np.abs(prev) ** 2))
    return energy, float(abs(total))


def noise_reference(pairs):
    # the documented average: each pair's value rounded to whole LSB^2, the first loaded, the
    # rest averaged with a step rounded half up
    average = None
    for energy, magnitude in pairs:
        sigma2 = math.floor(max(0.0, energy - 2 * magnitude) / 32 + 0.5)
        average = sigma2 if average is None else average + math.floor((sigma2 - average + 8) / 16)
    return average


def stream_symbol(events, rng, c, epoch, kind, frame, m, win_tag, cycle, scale, h, phase, sigma2,
                  silent=(), pilots=None):
    # silent lists continual pilots sent with no signal, pilots replaces the received ones
    x = symbol_values(rng, kind, m)
    x[[CONT_PILOTS[i] for i in silent]] = 0
    stored = np.zeros(LAST_V - FIRST_V + 1, complex)
    stored[4:4 + NUM_V] = scale * h * x * np.exp(2j * np.pi * phase) * \
        np.exp(2j * np.pi * K * (win_tag / 256.0) / FFT_N)
    if sigma2 > 0:
        stored += math.sqrt(sigma2 / 2) * (rng.standard_normal(stored.size) +
                                           1j * rng.standard_normal(stored.size))
    if pilots is not None:
        stored[np.array(CONT_PILOTS) + 4] = pilots
    stored_q = np.clip(np.round(stored.real), -32768, 32767) + \
        1j * np.clip(np.round(stored.imag), -32768, 32767)
    for idx, j in enumerate(range(FIRST_V, LAST_V + 1)):
        events.append((cycle + idx, "B", [c, epoch, kind, frame % 256, m, win_tag, 0,
                                          int(j == FIRST_V), int(j == LAST_V), j,
                                          int(stored_q[idx].real), int(stored_q[idx].imag), 0]))
    return cycle + LAST_V - FIRST_V, stored_q[np.array(CONT_PILOTS) + 4]


def write_stimulus(out_dir, events, data):
    events.sort(key=lambda e: (e[0], "GXYBSN".index(e[1])))
    last = max(e[0] for e in events)
    with open(os.path.join(out_dir, "stim.txt"), "w", encoding="utf-8") as handle:
        for cycle, kind, fields in events:
            handle.write(f"{kind} {cycle} " + " ".join(str(int(f)) for f in fields) + "\n")
        handle.write(f"E {last + 30000}\n")
    with open(os.path.join(out_dir, "truth.json"), "w", encoding="utf-8") as handle:
        json.dump(data, handle)


def gen_noise(case_name, out_dir):
    # setting i runs on carrier i mod 4 as its (i div 4)-th frame, each after a restart; the
    # window offset steps by one sample every fifth symbol, so the pilots are turned
    p = CASES[case_name]
    rng = np.random.default_rng(p["seed"])
    n_data = p["n_data"]
    grid = [(level, sigma2, 0) for level in p["levels"] for sigma2 in p["noise"]]
    grid += [(p["drift_level"], sigma2, p["drift_step"]) for sigma2 in p["noise"]]
    events = []
    segments = []
    for c in range(4):
        events.append((5, "G", [c, 1, n_data, p["interp_set"]]))
        events.append((8, "X", [c, 1]))
        start = 200 + c * 1061
        h = channel(rng, c)
        phase = rng.random()
        for s, (level, sigma2, drift) in enumerate(grid[c::4]):
            epoch = 1 + s
            scale = pilot_amplitude(level) * 3.0 / 4.0
            base = s * (n_data + 3)
            pilots = []
            prev_tag = None
            for pos in range(n_data + 2):
                slot = base + pos
                kind = KIND_S if pos == 0 else KIND_R if pos == 1 else KIND_D
                m = pos - 2 if kind == KIND_D else 0
                win_tag = 128 + 3 + 256 * (slot // 5) + drift * pos
                if prev_tag is not None:
                    phase += p["eps"] * (SYM_LEN + (win_tag - prev_tag) / 256.0) / FFT_N
                prev_tag = win_tag
                end, cp = stream_symbol(events, rng, c, epoch, kind, s, m, win_tag,
                                        start + slot * CLOCKS_PER_SYMBOL, scale, h, phase, sigma2)
                if kind == KIND_R:
                    events.append((end + 6, "S", [c, epoch, s, 1, 0]))
                if kind == KIND_D:
                    pilots.append((win_tag, cp))
            pairs = [pair_terms(cur[1], prev[1], cur[0] - prev[0], False)
                     for prev, cur in zip(pilots, pilots[1:])]
            segments.append({"carrier": c, "level": level, "noise": sigma2, "drift": drift,
                             "reference": noise_reference(pairs),
                             "amplitude": float(np.max(np.abs(np.concatenate([x[1] for x in pilots]))))})
            events.append((end + 2000, "N", [c]))
            if s < len(grid[c::4]) - 1:
                events.append((end + 3000, "X", [c, epoch + 1]))
    write_stimulus(out_dir, events, {"case": case_name, "segments": segments})


def check_noise(case_name, data, log):
    failures = []
    readings = {}
    with open(log, encoding="utf-8") as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "NOISE":
                readings.setdefault(int(parts[2]), []).append(int(parts[3]))
            elif parts and (parts[0] in ("ERROR", "FATAL") or "%Error" in line or
                            "Assertion failed" in line):
                failures.append("testbench: " + line.strip())
    worst_abs = worst_rel = 0.0
    count = {}
    for seg in data["segments"]:
        c = seg["carrier"]
        index = count.get(c, 0)
        count[c] = index + 1
        if index >= len(readings.get(c, [])):
            failures.append(f"carrier {c}: no noise reading for frame {index}")
            continue
        got, want = readings[c][index], seg["reference"]
        error = abs(got - want)
        relative = error / max(want, 1)
        worst_abs = max(worst_abs, error)
        worst_rel = max(worst_rel, relative)
        limit = max(1.0, 0.02 * want)
        drift = f", drift {seg['drift']}/256 sample per symbol" if seg["drift"] else ""
        print(f"MEASURED chest_{case_name} carrier {c} at {seg['level']:.0f} dBFS{drift} with "
              f"{seg['noise']:.0f} LSB^2 per bin: NOISE_VAR {got} (reference {want}, limit {limit:.1f}, "
              f"largest pilot {seg['amplitude']:.0f} LSB)")
        if error > limit:
            failures.append(f"carrier {c} at {seg['level']:.0f} dBFS, {seg['noise']:.0f} LSB^2: "
                            f"NOISE_VAR {got}, reference {want}")
    print(f"MEASURED chest_{case_name} worst absolute error: {worst_abs:.0f} LSB^2")
    print(f"MEASURED chest_{case_name} worst relative error: {100 * worst_rel:.1f} %")
    for f in failures[:20]:
        print("FAIL", f)
    print(f"RESULT chest_{case_name} {'PASS' if not failures else 'FAIL'}")
    return 0 if not failures else 1


FADE_FRAMES = [
    ["good", "good"] + ["good"] * 4 + ["zero"] * 3 + ["good"] + ["noise"] * 2 + ["good"] * 2 +
    [("gain", 1 / 3), "good", ("gain", 0.3), "good"],
    ["zero"] * 18,
    ["good", "good"] + ["good"] * 2 + [("snr", 5.5)] * 6 + [("snr", 2.0)] * 4 + ["good"] * 4,
    ["noise"] * 18,
    ["good"] * 18,
    [("snr", 30.0)] * 18,
    [("snr", 30.0)] * 9 + [("fade", 30.0)] + [("snr", 30.0)] * 8,
    [("snr", 30.0)] * 9 + [("fade", 30.0)] * 3 + [("snr", 30.0)] * 6,
    ["good"] * 4 + [("upper", 30.0)] * 5 + ["good"] * 2 + [("lower", 30.0)] * 5 + ["good"] * 2,
    ["good"] * 4 + ["noise"] * 2 + ["repeat"] + ["noise"] * 2 + ["repeat"] + ["noise"] * 2 +
    ["good"] * 6,
]

# the carrier restarts before this frame, so that its fresh noise average starts at 30 dB
# pilot SNR, and the frames after it with a fade in mid-frame read the noise variance before
# every data symbol
RESTART_FRAME = 5
NOISE_FRAMES = (6, 7)
UPPER = list(range(8, 16))
LOWER = list(range(8))


def gen_fade(case_name, out_dir):
    p = CASES[case_name]
    rng = np.random.default_rng(p["seed"])
    n_data = p["n_data"]
    events = [(5, "G", [0, 1, n_data, p["interp_set"]]), (8, "X", [0, 1])]
    start = 200
    h = channel(rng, 0)
    phase = rng.random()
    amplitude = pilot_amplitude(p["level"]) * 3.0 / 4.0
    symbols = []
    prev_tag = None
    last = (True, True)
    epoch = 1
    for frame, modes in enumerate(FADE_FRAMES):
        prev = None
        if frame == RESTART_FRAME:
            epoch = 2
            last = (True, True)
            events.append((start + frame * (n_data + 2) * CLOCKS_PER_SYMBOL - 1000, "X", [0, epoch]))
        for pos, mode in enumerate(modes):
            slot = frame * (n_data + 2) + pos
            kind = KIND_S if pos == 0 else KIND_R if pos == 1 else KIND_D
            m = pos - 2 if kind == KIND_D else 0
            win_tag = 128 + 3 + 256 * (slot // 5)
            distance = SYM_LEN + (0 if prev_tag is None else (win_tag - prev_tag) / 256.0)
            if prev_tag is not None:
                phase += p["eps"] * distance / FFT_N
            prev_tag = win_tag
            name = mode if isinstance(mode, str) else mode[0]
            scale, sigma2 = amplitude, p["noise"]
            silent, pilots = (), None
            if isinstance(mode, tuple) and name != "gain":
                sigma2 = pilot_amplitude(p["level"]) ** 2 / 10 ** (mode[1] / 10)
            if name == "zero":
                scale, sigma2 = 0.0, 0.0
            elif name in ("noise", "fade", "repeat"):
                scale = 0.0
            elif name == "gain":
                scale = amplitude * mode[1]
            elif name in ("upper", "lower"):
                silent = LOWER if name == "upper" else UPPER
            if name == "repeat":
                # noise whose pilots repeat the previous symbol's, a noise pair that passes
                k = np.array(CONT_PILOTS) - DC
                pilots = prev[1] * np.exp(2j * np.pi * k * wrap16(win_tag - prev[0]) / 256.0 / FFT_N)
            cycle = start + slot * CLOCKS_PER_SYMBOL
            if frame in NOISE_FRAMES and kind == KIND_D:
                events.append((cycle - 100, "N", [0]))
            end, cp = stream_symbol(events, rng, 0, epoch, kind, frame, m, win_tag, cycle, scale, h,
                                    phase, sigma2, silent, pilots)
            if kind == KIND_R:
                events.append((end + 6, "S", [0, epoch, frame, 1, 0]))
            if kind == KIND_D:
                ratios = []
                for band in (range(16), UPPER, LOWER):
                    energy, magnitude = pair_terms(cp, prev[1], win_tag - prev[0], m == 0, band)
                    ratios.append(2 * magnitude / energy if energy > 0 else 0.0)
                ratio = ratios[0]
                if abs(ratio - COHERENT_FRACTION) < 0.005:
                    raise SystemExit(f"fade case: pair ratio {ratio:.4f} too close to the threshold")
                passed = [r > COHERENT_FRACTION for r in ratios]
                if passed[0] and min(abs(r - COHERENT_FRACTION) for r in ratios[1:]) < 0.005:
                    raise SystemExit(f"fade case: band ratios {ratios[1]:.4f} {ratios[2]:.4f} too close "
                                     "to the threshold")
                bands = passed[1] and passed[2]
                symbols.append({"frame": frame, "m": m, "end": end, "mode": name,
                                "prev_mode": prev[2], "ratio": ratio, "ratios": ratios,
                                "sent": passed[0] and last[0], "delay": bands and last[1],
                                "d_added": passed[0] and bands,
                                "dwin": wrap16(win_tag - prev[0]),
                                "phase": wrap16(round(p["eps"] * distance / FFT_N * 65536))})
                last = (passed[0], bands)
            prev = (win_tag, cp, name)
        if frame in NOISE_FRAMES:
            events.append((start + (slot + 1) * CLOCKS_PER_SYMBOL - 100, "N", [0]))
    write_stimulus(out_dir, events, {"case": case_name, "symbols": symbols})


def coherence_rates(case_name, trials=200000, symbols=4000000, chunk=250000):
    # pass rate of the coherence test on pairs of sixteen pilots with a common channel and
    # independent noise of unit power, by pilot SNR
    rng = np.random.default_rng(5)
    for snr_db in (None, 2.0, 5.5):
        power = 0.0 if snr_db is None else 10 ** (snr_db / 10)
        signal = math.sqrt(power) * np.exp(2j * np.pi * rng.random((trials, 16)))
        pair = [signal + math.sqrt(0.5) * (rng.standard_normal((trials, 16)) +
                                          1j * rng.standard_normal((trials, 16))) for _ in range(2)]
        magnitude = np.abs(np.sum(pair[0] * np.conj(pair[1]), axis=1))
        energy = np.sum(np.abs(pair[0]) ** 2 + np.abs(pair[1]) ** 2, axis=1)
        rate = 100 * float(np.mean(2 * magnitude > COHERENT_FRACTION * energy))
        label = "noise alone" if snr_db is None else f"pilot SNR {snr_db} dB"
        print(f"MEASURED chest_{case_name} coherence test passed, {label}: {rate:.2f} % "
              f"of {trials} pairs")
    # runs of noise-only symbols, so that consecutive pairs share a symbol as they do in a fade
    for pilots in (16, 8):
        single = double = pairs = 0
        for _ in range(symbols // chunk):
            noise = rng.standard_normal((chunk, pilots)) + 1j * rng.standard_normal((chunk, pilots))
            magnitude = np.abs(np.sum(noise[1:] * np.conj(noise[:-1]), axis=1))
            power = np.sum(np.abs(noise) ** 2, axis=1)
            passed = 2 * magnitude > COHERENT_FRACTION * (power[1:] + power[:-1])
            single += int(np.sum(passed))
            double += int(np.sum(passed[1:] & passed[:-1]))
            pairs += passed.size - 1
        print(f"MEASURED chest_{case_name} noise alone on {pilots} pilots: one pair passes "
              f"{single / (pairs + symbols // chunk):.2e}, two consecutive pairs pass {double / pairs:.2e} "
              f"({double} of {pairs} pairs)")


def check_fade(case_name, data, log):
    failures = []
    meas = []
    done = {}
    noise = []
    with open(log, encoding="utf-8") as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "MEAS":
                meas.append([int(x) for x in parts[1:]])
            elif parts and parts[0] == "DONE":
                cycle, _, kind, frame, m, track = (int(x) for x in parts[1:])
                done[(frame, kind, m)] = (cycle, track)
            elif parts and parts[0] == "NOISE":
                noise.append((int(parts[1]), int(parts[3])))
            elif parts and (parts[0] in ("ERROR", "FATAL") or "%Error" in line or
                            "Assertion failed" in line):
                failures.append("testbench: " + line.strip())
    data_meas = [x for x in meas if x[3] == 0]
    claimed = set()
    tally = {}
    worst_phase = 0
    one_sided = [0, 0, 0]
    for sym in data["symbols"]:
        mine = [i for i, x in enumerate(data_meas) if sym["end"] < x[0] <= sym["end"] + 400]
        claimed.update(mine)
        key = f"{sym['prev_mode']} to {sym['mode']}"
        sent, want = len(mine), int(sym["sent"])
        entry = tally.setdefault(key, [0, 0, 0])
        entry[0] += 1
        entry[1] += sent
        entry[2] += want
        if sent != want:
            failures.append(f"frame {sym['frame']} D{sym['m']} ({key}, 2|S|/E {sym['ratio']:.3f}): "
                            f"{sent} measurements, want {want}")
        elif sent and sym["mode"] == "good" and sym["prev_mode"] == "good":
            worst_phase = max(worst_phase, abs(wrap16(data_meas[mine[0]][4] - sym["phase"])))
        if sent == 1 and not sym["delay"]:
            one_sided[0] += 1
            if data_meas[mine[0]][5] != 0:
                failures.append(f"frame {sym['frame']} D{sym['m']} ({key}): delay "
                                f"{data_meas[mine[0]][5]}, want 0")
        previous = (sym["frame"], KIND_D, sym["m"] - 1) if sym["m"] else (sym["frame"], KIND_R, 0)
        current = (sym["frame"], KIND_D, sym["m"])
        if current not in done or previous not in done:
            failures.append(f"frame {sym['frame']} D{sym['m']}: no done event")
        elif not sym["d_added"]:
            one_sided[1] += 1
            step = wrap16(done[current][1] - done[previous][1] - sym["dwin"])
            one_sided[2] = max(one_sided[2], abs(step))
            if step != 0:
                failures.append(f"frame {sym['frame']} D{sym['m']} ({key}): tracked offset moved "
                                f"{step} (1/256 sample) beyond the window step")
    if len(claimed) != len(data_meas):
        failures.append(f"{len(data_meas) - len(claimed)} measurements of no data symbol")
    for key, (pairs, sent, want) in sorted(tally.items()):
        print(f"MEASURED chest_{case_name} pairs {key}: {pairs}, measurements sent {sent} "
              f"(expected {want})")
    print(f"MEASURED chest_{case_name} measurements without both bands: {one_sided[0]}, "
          f"all with delay 0 unless listed as failures")
    print(f"MEASURED chest_{case_name} pairs without a delay step: {one_sided[1]}, largest tracked "
          f"offset step beyond the window step {one_sided[2]} (1/256 sample)")
    for sym in data["symbols"]:
        if sym["mode"] == "gain" or sym["prev_mode"] == "gain":
            print(f"MEASURED chest_{case_name} amplitude step, frame {sym['frame']} D{sym['m']}: "
                  f"2|S|/E {sym['ratio']:.3f}, measurement {'expected' if sym['sent'] else 'not expected'}")
    for frame in NOISE_FRAMES:
        syms = [x for x in data["symbols"] if x["frame"] == frame]
        first_fade = min(x["m"] for x in syms if x["mode"] == "fade")
        faded = sum(x["mode"] == "fade" for x in syms)
        fade_end = next(x["end"] for x in syms if x["m"] == first_fade)
        start = syms[0]["end"] - 1000
        readings = [(cycle, value) for cycle, value in noise if cycle > start and
                    cycle < syms[-1]["end"] + CLOCKS_PER_SYMBOL]
        before = [value for cycle, value in readings if cycle < fade_end]
        after = [value for cycle, value in readings if cycle > fade_end]
        if not before or not after or before[-1] <= 0:
            failures.append(f"frame {frame}: noise readings missing")
            continue
        worst = max(abs(10 * math.log10(max(value, 1) / before[-1])) for value in after)
        print(f"MEASURED chest_{case_name} fade of {faded} data symbols at 30 dB pilot SNR: NOISE_VAR "
              f"{before[-1]} before, {min(after)} to {max(after)} after, worst {worst:.2f} dB (limit 1 dB)")
        if worst > 1.0:
            failures.append(f"frame {frame}: NOISE_VAR moved {worst:.2f} dB across a fade of {faded}")
    coherence_rates(case_name)
    print(f"MEASURED chest_{case_name} phase increment worst error between good symbols: "
          f"{worst_phase} (2^-16 turn)")
    if worst_phase > 40:
        failures.append(f"phase increment error {worst_phase}")
    for f in failures[:20]:
        print("FAIL", f)
    print(f"RESULT chest_{case_name} {'PASS' if not failures else 'FAIL'}")
    return 0 if not failures else 1


def gen_cordic(case_name, out_dir):
    # trials of S R D0 .. D3 S R, nine symbol periods apart, with the first path alternating
    # between 16 and 22 samples so that the reference delays of two trials differ
    p = CASES[case_name]
    rng = np.random.default_rng(p["seed"])
    events = [(5, "G", [0, 1, p["n_data"], p["interp_set"]]), (8, "X", [0, 1])]
    truth = {}
    expect = {"jobs": [], "meas": [], "ref": [], "noise": {0: 0.0}, "noise_model": {},
              "n_data": p["n_data"], "trials": [], "popclock": p.get("popclock", False),
              "case": case_name}
    base = 200
    h0 = channel(rng, 0)
    for k, offset in enumerate(p["offsets"]):
        epoch = 1 + k % 15
        h = h0 * np.exp(-2j * np.pi * K * 6.0 * (k % 2) / FFT_N)
        phase = rng.random()
        start = base + k * 9 * CLOCKS_PER_SYMBOL
        trial = {"epoch": epoch, "offset": offset, "ref": []}
        popclock = p.get("popclock", False)
        for n in range(8):
            # frames 2k and 2k + 1 keep the trials apart where epochs repeat, and in the popclock
            # trials frames k + 1 and k + 2 make the cut job's frame the next trial's first
            frame, pos = divmod(n, 6)
            frame += (k + 1) if popclock else 2 * k
            kind = KIND_S if pos == 0 else KIND_R if pos == 1 else KIND_D
            m = pos - 2 if kind == KIND_D else 0
            x = symbol_values(rng, kind, m)
            h_sym = BIN_SCALE * h * np.exp(2j * np.pi * phase) * np.exp(2j * np.pi * K * 0.5 / FFT_N)
            stored = np.zeros(LAST_V - FIRST_V + 1, complex)
            stored[4:4 + NUM_V] = h_sym * x
            stored_q = np.round(stored.real) + 1j * np.round(stored.imag)
            cycle = start + n * CLOCKS_PER_SYMBOL
            for idx, j in enumerate(range(FIRST_V, LAST_V + 1)):
                events.append((cycle + idx, "B", [0, epoch, kind, frame, m, 128, 0,
                                                  int(j == FIRST_V), int(j == LAST_V), j,
                                                  int(stored_q[idx].real), int(stored_q[idx].imag)]))
            end_cycle = cycle + LAST_V - FIRST_V
            passed = not (popclock and frame == k + 1)
            if kind == KIND_D:
                truth[f"0/{epoch}/{frame}/{m}"] = {
                    "h": [list(np.round(h_sym.real, 3)), list(np.round(h_sym.imag, 3))],
                    "y": [[int(a) for a in stored_q.real[4:4 + NUM_V]],
                          [int(a) for a in stored_q.imag[4:4 + NUM_V]]],
                    "pilot": [int(b) for b in pilot_mask(m)],
                }
                if m > 0 or passed:
                    expect["meas"].append([0, epoch, frame, m, 0])
                if m < 3:
                    expect["jobs"].append([0, epoch, frame, m])
            if kind == KIND_R:
                events.append((end_cycle + 6, "S", [0, epoch, frame, int(passed), 0]))
                grid = 1 + 3 * np.arange(256)
                pil = np.array([stored_q[u + 4] for u in grid]) * np.conj(ZC[grid])
                acc = np.sum(pil[1:] * np.conj(pil[:-1]))
                if passed:
                    trial["ref"].append(int(round(np.angle(acc) / (2 * np.pi) * 65536 * 4 / 3)))
                if pos == 1 and n == 7:
                    # arm the restart once the trial's second r has been written
                    events.append((end_cycle + 1, "Y", [0, 1 + (k + 1) % 15, offset,
                                                        int(popclock)]))
        expect["trials"].append(trial)
    write_stimulus(out_dir, events, {"truth": truth, "expect": expect, "case": case_name,
                                     "sets": [p["interp_set"]] * 4, "restart": {}})


def check_cordic(expect, meas, restarts, failures):
    # nothing of an epoch leaves after the restart that ends it, and every from_ref pulse carries
    # its own r's delay; the second r of a trial may or may not send before the restart
    ref_meas = [x for x in meas if x[3] == 1]
    sent = 0
    for k, trial in enumerate(expect["trials"]):
        epoch = trial["epoch"]
        if k < len(restarts):
            # a restart line carries the cycle of the falling edge that drives it and an output
            # line the cycle of the rising edge that ends the clock, so the restart clock ends at
            # the next one
            cut = restarts[k][0] + 1
        else:
            failures.append(f"trial {k}: no restart recorded")
            continue
        begin = restarts[k - 1][0] if k > 0 else 0
        mine = [x for x in ref_meas if x[2] == epoch and begin < x[0] <= cut + 40000]
        late = [x for x in mine if x[0] > cut]
        if late:
            failures.append(f"trial {k} offset {trial['offset']}: from_ref pulse of epoch {epoch} "
                            f"at {late[0][0]}, after the restart at {cut}")
        early = [x for x in mine if x[0] <= cut]
        if not len(trial["ref"]) - 1 <= len(early) <= len(trial["ref"]) - int(expect["popclock"]):
            failures.append(f"trial {k}: {len(early)} from_ref pulses of epoch {epoch}")
            continue
        for got, want in zip(early, trial["ref"]):
            if abs(got[5] - want) > 16:
                failures.append(f"trial {k} offset {trial['offset']}: reference delay {got[5]}, "
                                f"want {want}")
        sent += len(early) - len(trial["ref"]) + 1
        print(f"MEASURED chest_{expect['case']} trial {k} restart {trial['offset']} clocks after its "
              f"trigger: last reference pulse {'sent' if len(early) == len(trial['ref']) else 'not sent'}")
    print(f"MEASURED chest_{expect['case']} last reference pulses sent before the restart: {sent} of "
          f"{len(expect['trials'])}")


def gen(case_name, out_dir):
    p = CASES[case_name]
    if p.get("noise_grid") or p.get("fade"):
        os.makedirs(out_dir, exist_ok=True)
        (gen_noise if p.get("noise_grid") else gen_fade)(case_name, out_dir)
        return
    if p.get("cordic"):
        os.makedirs(out_dir, exist_ok=True)
        gen_cordic(case_name, out_dir)
        return
    rng = np.random.default_rng(p["seed"])
    os.makedirs(out_dir, exist_ok=True)
    events = []
    truth = {}
    expect = {"jobs": [], "meas": [], "ref": [], "noise": {}, "noise_model": {}, "n_data": p["n_data"]}
    sigma2 = 0.0 if p["snr_db"] is None else BIN_SCALE ** 2 * 10 ** (-p["snr_db"] / 10)
    sets = p["interp_set"] if isinstance(p["interp_set"], list) else [p["interp_set"]] * 4
    aligned = p.get("aligned", False)
    completions = []

    for c in p["carriers"]:
        events.append((5, "G", [c, 1, p["n_data"], sets[c]]))
        events.append((8, "X", [c, 1]))
    total_symbols = p["frames"] * (p["n_data"] + 2)

    for c in p["carriers"]:
        h = channel(rng, c, p.get("flat", False))
        expect["noise"][c] = sigma2
        if "offsets" in p:
            start = p["offsets"][c]
        else:
            start = 200 + c * 1024 + (0 if aligned else 37 * c)
        epoch = 1
        phase = rng.random()
        slip = 0
        drift = p.get("drift_start", 0.0)
        restart_at = p.get("restart", {}).get(c)
        r_fail = p.get("r_fail", {}).get(c, [])
        step = p.get("ramp", {}).get(c, 0.0)
        drops = p.get("drop", {}).get(c, [])
        dropped_in_frame = {}
        for d in drops:
            d_frame, d_pos = divmod(d, p["n_data"] + 2)
            dropped_in_frame.setdefault(d_frame, set()).add(d_pos - 2)
        for d_frame, lost in dropped_in_frame.items():
            for m in stale_symbols(p["n_data"], lost):
                expect.setdefault("stale", []).append([c, 1, d_frame % 256, m])
        stored_data = []
        prev_slip = 0
        lead_error, lead_count = p.get("lead", {}).get(c, (None, 0))
        lead_post = 0
        prev_lead = 0
        for n in range(total_symbols):
            frame, pos = divmod(n, p["n_data"] + 2)
            if restart_at is not None and n == restart_at + 1:
                # restart while the job triggered by the symbol before the cut one runs
                restart_cycle = start + (restart_at - 1) * CLOCKS_PER_SYMBOL + p.get("restart_delay", 1200)
                events.append((restart_cycle, "X", [c, epoch + 1]))
                if p.get("restart_in_data_job", True):
                    expect["restart_cycle"] = [c, epoch, restart_cycle]
                epoch += 1
            if restart_at is not None and restart_at < n < restart_at + 3:
                continue
            if restart_at is not None and n >= restart_at + 3:
                frame_base = restart_at + 3
                frame, pos = divmod(n - frame_base, p["n_data"] + 2)
            kind = KIND_S if pos == 0 else KIND_R if pos == 1 else KIND_D
            m = pos - 2 if kind == KIND_D else 0
            # whole samples that the window of this symbol starts early, and the uncorrected tag
            uncorrected = 0
            lead = lead_post
            if lead_error is not None and frame == 0:
                if kind == KIND_R:
                    lead = 24 + lead_error
                elif kind == KIND_D and m < lead_count:
                    lead = 8 + lead_error
                    uncorrected = 1
                elif kind == KIND_S:
                    lead = 0
            # drift and slips, window offset W = slip - drift + 0.5
            if n > 0:
                drift += p["ppm"] * 1e-6 * SYM_LEN
                if drift - slip > 0.5:
                    slip += 1
            distance = SYM_LEN + slip - prev_slip + prev_lead - lead
            prev_slip = slip
            prev_lead = lead
            phase += (p["eps"] + p["q"]) * distance / FFT_N
            win_true = slip - drift + 0.5 - lead
            # the tag carries the window offset plus a constant, modulo 256 samples
            win_tag = wrap16(round((win_true + p.get("win_base", 0.0)) * 256))
            first_frame = frame == 0
            shift_tag = 0 if (first_frame and kind != KIND_D) else p["q"]
            x = symbol_values(rng, kind, m)
            gain = ramp_gain(step, kind, m)
            y_true = gain * BIN_SCALE * h * x * np.exp(2j * np.pi * phase) * np.exp(2j * np.pi * K * win_true / FFT_N)
            stored = np.zeros(LAST_V - FIRST_V + 1, complex)
            offset = shift_tag - p["q"]
            for j in range(FIRST_V, LAST_V + 1):
                u = j + offset
                if 0 <= u < NUM_V:
                    stored[j - FIRST_V] = y_true[u]
            if sigma2 > 0:
                stored += math.sqrt(sigma2 / 2) * (rng.standard_normal(stored.size) +
                                                   1j * rng.standard_normal(stored.size))
            stored_q = np.clip(np.round(stored.real), -32768, 32767) + 1j * np.clip(np.round(stored.imag), -32768, 32767)
            cycle = start + n * CLOCKS_PER_SYMBOL
            if n in drops:
                continue
            for idx, j in enumerate(range(FIRST_V, LAST_V + 1)):
                events.append((cycle + idx, "B", [c, epoch, kind, frame % 256, m, win_tag, shift_tag,
                                                  int(j == FIRST_V), int(j == LAST_V), j,
                                                  int(stored_q[idx].real), int(stored_q[idx].imag),
                                                  uncorrected]))
            end_cycle = cycle + LAST_V - FIRST_V
            cut = restart_at is not None and n == restart_at
            if kind == KIND_D and not cut:
                stored_data.append((epoch, frame, m, win_tag, stored_q[np.array(CONT_PILOTS) + 4]))
            if not cut:
                completions.append((end_cycle, c, epoch, kind, frame % 256, m))
            if kind == KIND_D:
                h_true = gain * BIN_SCALE * h * np.exp(2j * np.pi * phase) * np.exp(2j * np.pi * K * win_true / FFT_N)
                truth[f"{c}/{epoch}/{frame % 256}/{m}"] = {
                    "h": [list(np.round(h_true.real, 3)), list(np.round(h_true.imag, 3))],
                    "y": [[int(a) for a in stored_q.real[4:4 + NUM_V]], [int(a) for a in stored_q.imag[4:4 + NUM_V]]],
                    "pilot": [int(b) for b in pilot_mask(m)],
                }
            if kind == KIND_R:
                passed = not (frame in r_fail)
                shift = p["q"] if first_frame else 0
                delay = p.get("rsearch_delay", {}).get(c, 6)
                events.append((end_cycle + delay, "S", [c, epoch, frame % 256, int(passed), shift]))
                if passed and not cut:
                    grid = 1 + 3 * np.arange(256)
                    pil = np.array([stored_q[u + shift + 4] for u in grid]) * np.conj(ZC[grid])
                    acc = np.sum(pil[1:] * np.conj(pil[:-1]))
                    ref_delay = int(round(np.angle(acc) / (2 * np.pi) * 65536 * 4 / 3))
                    expect["ref"].append([c, epoch, ref_delay])
                    if lead_error is not None and frame == 0:
                        # the step after r's correction places the window 16 samples early by
                        # r's measurement
                        lead_post = lead - int(round(-16 - ref_delay / 256))
            if kind == KIND_D and not cut:
                pairs_ok = ((m > 0) or (frame not in r_fail)) and (n - 1) not in drops
                if pairs_ok:
                    expect["meas"].append([c, epoch, frame % 256, m,
                                           wrap16(round(p["eps"] * distance / FFT_N * 65536))])
        if step:
            expect["noise_model"][c] = noise_model(stored_data)

    # data triggers: the third completion after each data symbol of the carrier
    by_carrier = {}
    for item in sorted(completions):
        by_carrier.setdefault((item[1], item[2]), []).append(item)
    triggers = []
    for key, items in by_carrier.items():
        for i, item in enumerate(items):
            if item[3] == KIND_D and i + 3 < len(items):
                triggers.append((items[i + 3][0], item[1], item[2], item[4], item[5]))
    triggers.sort()
    expect["jobs"] = [[t[1], t[2], t[3], t[4]] for t in triggers]

    write_stimulus(out_dir, events, {"truth": truth, "expect": expect, "case": case_name,
                                     "sets": sets, "restart": p.get("restart", {})})


def check(case_name, out_dir, log):
    with open(os.path.join(out_dir, "truth.json"), encoding="utf-8") as handle:
        data = json.load(handle)
    if "segments" in data:
        return check_noise(case_name, data, log)
    if "symbols" in data:
        return check_fade(case_name, data, log)
    truth, expect, sets = data["truth"], data["expect"], data["sets"]
    failures = []
    res, meas, ends, restarts = [], [], [], []
    with open(log, encoding="utf-8") as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "RE":
                res.append([int(x) for x in parts[1:]])
            elif parts[0] == "MEAS":
                meas.append([int(x) for x in parts[1:]])
            elif parts[0] == "END":
                ends.append([int(x) for x in parts[1:]])
            elif parts[0] == "RESTART":
                restarts.append([int(x) for x in parts[1:]])
            elif parts[0] in ("ERROR", "FATAL") or "%Error" in line or "Assertion failed" in line:
                failures.append("testbench: " + line.strip())
    if not ends:
        failures.append("testbench did not reach its end")

    # group REs into jobs, check order, tags and count
    jobs = []
    for r in res:
        cycle, carrier, epoch, frame, m, v, pilot, first, last, yr, yi, hr, hi, noise, stale = r
        if first:
            jobs.append({"key": (carrier, epoch, frame, m), "re": []})
        if not jobs:
            failures.append(f"RE without first at cycle {cycle}")
            break
        if jobs[-1]["key"] != (carrier, epoch, frame, m):
            failures.append(f"REs of two symbols interleave at cycle {cycle}")
            break
        jobs[-1]["re"].append(r)
    got = [list(j["key"]) for j in jobs]
    want = [j for j in expect["jobs"]]
    if data["restart"]:
        # queued jobs of the restarted carrier's old epoch may be discarded
        restarted = [int(k) for k in data["restart"]]
        need = [j for j in want if not (j[0] in restarted and j[1] == 1)]
        if [j for j in want if j in got] != got or any(j not in got for j in need):
            failures.append(f"job order: got {got} want {want}")
    elif got != want:
        failures.append(f"job order: got {got[:12]}... ({len(got)}) want {want[:12]}... ({len(want)})")

    if "restart_cycle" in expect:
        # the job running at the restart must have been delivered whole
        carrier, old_epoch, at = expect["restart_cycle"]
        spans = [j for j in jobs if j["key"][0] == carrier and j["key"][1] == old_epoch and
                 j["re"][0][0] < at < j["re"][-1][0]]
        print(f"MEASURED chest_{case_name} jobs running across the restart: {len(spans)}")
        if not spans:
            failures.append("no job of the restarted carrier was running at the restart")

    # stale bits: constant over a job, set exactly on the symbols of the interface rule
    want_stale = {tuple(k) for k in expect.get("stale", [])}
    stale_jobs = 0
    for job in jobs:
        bits = {r[14] for r in job["re"]}
        want = 1 if job["key"] in want_stale else 0
        if bits != {want}:
            failures.append(f"job {job['key']}: stale bits {sorted(bits)} want {want}")
        stale_jobs += want
    print(f"MEASURED chest_{case_name} stale symbols: {stale_jobs} "
          f"(of {len(jobs)} delivered, {len(want_stale)} expected stale)")
    lost = [k for k in sorted(want_stale) if k not in [j["key"] for j in jobs]]
    if lost:
        failures.append(f"symbols expected stale were not delivered: {lost}")

    err_num = {}
    err_den = {}
    stale_num = stale_den = 0.0
    carrier_num = {}
    carrier_den = {}
    tail_num = tail_den = 0.0
    worst_symbol = None
    n_data = expect["n_data"]
    for job in jobs:
        carrier, epoch, frame, m = job["key"]
        rows = job["re"]
        vs = [r[5] for r in rows]
        if vs != [v for v in range(NUM_V) if v != DC]:
            failures.append(f"job {job['key']}: v order wrong")
            continue
        if not rows[-1][8] or sum(r[8] for r in rows) != 1 or sum(r[7] for r in rows) != 1:
            failures.append(f"job {job['key']}: first/last flags wrong")
        t = truth.get(f"{carrier}/{epoch}/{frame}/{m}")
        if t is None:
            failures.append(f"job {job['key']}: no such symbol")
            continue
        href = np.array(t["h"][0]) + 1j * np.array(t["h"][1])
        yref = np.array(t["y"][0]) + 1j * np.array(t["y"][1])
        pil = np.array(t["pilot"])
        for r in rows:
            v = r[5]
            if r[6] != pil[v]:
                failures.append(f"job {job['key']}: pilot flag at v={v}")
                break
            if r[9] != int(yref[v].real) or r[10] != int(yref[v].imag):
                failures.append(f"job {job['key']}: stored bin differs at v={v}")
                break
        h = np.array([complex(r[11], r[12]) for r in rows])
        hv = href[[r[5] for r in rows]]
        if job["key"] in want_stale:
            # a stale estimate holds or turns pilots across the lost symbol, so it has no limit
            stale_num += float(np.sum(np.abs(h - hv) ** 2))
            stale_den += float(np.sum(np.abs(hv) ** 2))
            continue
        s = sets[carrier]
        err_num[s] = err_num.get(s, 0.0) + float(np.sum(np.abs(h - hv) ** 2))
        err_den[s] = err_den.get(s, 0.0) + float(np.sum(np.abs(hv) ** 2))
        carrier_num[carrier] = carrier_num.get(carrier, 0.0) + float(np.sum(np.abs(h - hv) ** 2))
        carrier_den[carrier] = carrier_den.get(carrier, 0.0) + float(np.sum(np.abs(hv) ** 2))
        symbol_db = 10 * math.log10(max(float(np.sum(np.abs(h - hv) ** 2)), 1e-30) /
                                    float(np.sum(np.abs(hv) ** 2)))
        if worst_symbol is None or symbol_db > worst_symbol[0]:
            worst_symbol = (symbol_db, job["key"])
        if m >= n_data - 3:
            tail_num += float(np.sum(np.abs(h - hv) ** 2))
            tail_den += float(np.sum(np.abs(hv) ** 2))

    limits = LIMITS[case_name]
    for s in sorted(err_num):
        err_db = 10 * math.log10(max(err_num[s], 1e-30) / err_den[s])
        limit = limits[s] if isinstance(limits, list) else limits
        print(f"MEASURED chest_{case_name} estimation error set {s}: {err_db:.1f} dB (limit {limit:.1f} dB)")
        if not err_db <= limit:
            failures.append(f"estimation error set {s} {err_db:.1f} dB above {limit} dB")
    for c in sorted(carrier_num):
        err_db = 10 * math.log10(max(carrier_num[c], 1e-30) / carrier_den[c])
        limit = limits[sets[c]] if isinstance(limits, list) else limits
        print(f"MEASURED chest_{case_name} estimation error carrier {c}: {err_db:.1f} dB (limit {limit:.1f} dB)")
        if not err_db <= limit:
            failures.append(f"estimation error carrier {c} {err_db:.1f} dB above {limit} dB")
    if worst_symbol is not None:
        carrier, epoch, frame, m = worst_symbol[1]
        print(f"MEASURED chest_{case_name} worst symbol estimation error: {worst_symbol[0]:.1f} dB "
              f"(carrier {carrier}, frame {frame}, data index {m})")
        if case_name in SYMBOL_LIMIT:
            if not worst_symbol[0] <= limits:
                failures.append(f"symbol estimation error {worst_symbol[0]:.1f} dB above {limits} dB "
                                f"at carrier {carrier}, frame {frame}, data index {m}")
    if stale_den > 0:
        print(f"MEASURED chest_{case_name} estimation error of stale symbols: "
              f"{10 * math.log10(max(stale_num, 1e-30) / stale_den):.1f} dB (no limit)")
    if tail_den > 0:
        tail_db = 10 * math.log10(max(tail_num, 1e-30) / tail_den)
        print(f"MEASURED chest_{case_name} estimation error last three symbols: {tail_db:.1f} dB")
        if case_name == "drift" and not tail_db <= LIMITS["drift"]:
            failures.append(f"tail estimation error {tail_db:.1f} dB")
    if not err_num:
        failures.append("no data job checked")

    # loop measurements
    data_meas = [x for x in meas if x[3] == 0]
    ref_meas = [x for x in meas if x[3] == 1]
    want_meas = expect["meas"]
    if len(data_meas) != len(want_meas):
        failures.append(f"data measurements: got {len(data_meas)} want {len(want_meas)}")
    # compare per carrier and epoch, in order
    data_meas = sorted(data_meas, key=lambda x: (x[1], x[2], x[0]))
    want_meas = sorted(want_meas, key=lambda x: (x[0], x[1]))
    ref_meas = sorted(ref_meas, key=lambda x: (x[1], x[2], x[0]))
    worst_phase = worst_delay = 0
    for got_m, want_m in zip(data_meas, want_meas):
        if got_m[1] != want_m[0] or got_m[2] != want_m[1]:
            failures.append(f"measurement carrier/epoch {got_m} vs {want_m}")
            break
        dphase = abs(wrap16(got_m[4] - want_m[4]))
        worst_phase = max(worst_phase, dphase)
        worst_delay = max(worst_delay, abs(got_m[5]))
    if data_meas:
        errors = [wrap16(g[4] - w[4]) for g, w in zip(data_meas, want_meas)]
        mean_error = float(np.mean(errors))
        print(f"MEASURED chest_{case_name} phase increment mean error: {mean_error:.1f} (2^-16 turn)")
        print(f"MEASURED chest_{case_name} phase increment worst error: {worst_phase} (2^-16 turn)")
        if abs(mean_error) > 30:
            failures.append(f"phase increment bias {mean_error:.1f}")
        print(f"MEASURED chest_{case_name} delay change worst: {worst_delay} (1/256 sample)")
        # at 30 dB the sixteen-pilot phase has about 62 units rms, so six sigma is allowed
        phase_limit = 370 if data["expect"]["noise"] and max(data["expect"]["noise"].values()) > 0 else 40
        if worst_phase > phase_limit:
            failures.append(f"phase increment error {worst_phase} above {phase_limit}")
        if worst_delay > (40 if phase_limit > 40 else 8):
            failures.append(f"delay change {worst_delay} too large")
    want_ref = expect["ref"]
    if "trials" in expect:
        check_cordic(expect, meas, [r for r in restarts if r[3] == 0 and r[0] > 100], failures)
        ref_meas = []
        want_ref = []
    if data["restart"]:
        # a reference sum of a restarted carrier's old epoch may be cut by the restart
        restarted = [int(k) for k in data["restart"]]
        got_keys = [(x[1], x[2]) for x in ref_meas]
        want_ref = [w for w in want_ref if not (w[0] in restarted and w[1] == 1) or
                    (w[0], w[1]) in got_keys]
    if len(ref_meas) != len(want_ref):
        failures.append(f"reference measurements: got {len(ref_meas)} want {len(want_ref)}")
    worst_ref = 0
    for got_m, want_m in zip(ref_meas, sorted(want_ref, key=lambda x: (x[0], x[1]))):
        if got_m[1] != want_m[0] or got_m[2] != want_m[1]:
            failures.append(f"reference measurement carrier/epoch {got_m} vs {want_m}")
            break
        worst_ref = max(worst_ref, abs(got_m[5] - max(-32768, min(32767, want_m[2]))))
    if ref_meas:
        print(f"MEASURED chest_{case_name} reference delay worst error: {worst_ref} (1/256 sample)")
        if worst_ref > 16:
            failures.append(f"reference delay error {worst_ref}")

    # noise variance and queue
    if ends:
        end = ends[-1]
        print(f"MEASURED chest_{case_name} job queue high-water mark: {end[0]}")
        for c, sigma2 in expect["noise"].items():
            got_n = end[1 + int(c)]
            model = expect["noise_model"].get(c)
            if model is not None:
                # a fading carrier adds its amplitude steps to the pair noise, so the
                # estimator's own formula on the stored bins is the reference
                ratio = got_n / model
                print(f"MEASURED chest_{case_name} noise variance carrier {c}: {got_n} "
                      f"(model {model:.0f}, true {sigma2:.0f}, ratio to model {ratio:.3f})")
                if not 0.8 <= ratio <= 1.25:
                    failures.append(f"noise variance carrier {c} ratio to model {ratio:.3f}")
            elif sigma2 > 0:
                ratio = got_n / sigma2
                print(f"MEASURED chest_{case_name} noise variance carrier {c}: {got_n} (true {sigma2:.0f}, ratio {ratio:.3f})")
                if not 0.8 <= ratio <= 1.25:
                    failures.append(f"noise variance carrier {c} ratio {ratio:.3f}")
            else:
                print(f"MEASURED chest_{case_name} noise variance carrier {c}: {got_n} (noiseless)")
                if got_n > 60:
                    failures.append(f"noise variance carrier {c} {got_n} on a noiseless case")
        if end[0] > 8:
            failures.append("job queue above its depth")

    for f in failures[:20]:
        print("FAIL", f)
    print(f"RESULT chest_{case_name} {'PASS' if not failures else 'FAIL'}")
    return 0 if not failures else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--dir", required=True)
    parser.add_argument("--log")
    args = parser.parse_args()
    if args.action == "gen":
        gen(args.case, args.dir)
        return 0
    return check(args.case, args.dir, args.log)


if __name__ == "__main__":
    sys.exit(main())
