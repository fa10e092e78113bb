"""Seeded random top-level cases.

Each seed gives one case file: one to four carriers on random stage plans, random start
offsets (all aligned in some seeds), carrier offsets within four spacings, N_D over its whole
range, every modulation, noise and a static two-ray channel, sampling clock offsets, stall
patterns within and beyond the specified one, and a restart or retune of one carrier while the
others run.
"""
import argparse
import json
import os
import sys

import numpy as np

from . import budget
from . import case as cases
from . import edges
from . import waveform as wf

# targets of the requirements
NOISELESS_EVM_DB = -38.0
FLOAT_MARGIN_DB = 0.3

# stimulus ranges
CFO_MAX_SPACINGS = 4
SCO_MAX_PPM = 50.0
SNR_RANGE_DB = (20.0, 35.0)
CENTRE_SPACING_HZ = 20e6
CENTRE_RANGE_HZ = (7.275e6, 146.325e6)
LEAD_SAMPLES = (8_000, 120_000)
MODULATIONS = ("qpsk", "16qam", "64qam", "256qam")

# stall patterns as (mode, period, stalled); the specified pattern is 256 of every 1,024
STALL_WITHIN = (("periodic", 1024, 256), ("random", 1024, 256), ("periodic", 512, 128))
STALL_BEYOND = (("periodic", 1024, 512), ("periodic", 4096, 2560), ("random", 1024, 400))

# simulated clocks a case aims at, so that a seed runs in well under a minute
CLOCK_BUDGET = 300_000


def pick_centre(rng, taken, plan_kind=None):
    """A centre with a stage plan, away from every carrier already placed."""
    for attempt in range(2000):
        hz = float(round(rng.uniform(*CENTRE_RANGE_HZ) / 1e3) * 1e3)
        word = wf.center_word(hz)
        p = edges.plan(word)
        if not p["ok"]:
            continue
        if plan_kind is not None and attempt < 1500 and (p["stage1"], p["stage2"]) != plan_kind:
            continue
        if all(abs(hz - other) >= CENTRE_SPACING_HZ for other in taken):
            return hz
    return None


def draw_n_data(rng):
    roll = rng.random()
    if roll < 0.35:
        return 4
    if roll < 0.45:
        return 252
    if roll < 0.85:
        return int(rng.integers(2, 17)) * 4
    return int(rng.integers(17, 63)) * 4


def make_case(seed):
    rng = np.random.default_rng([0x1AA, seed])
    n_carriers = int(rng.choice([1, 2, 3, 4], p=[0.1, 0.15, 0.15, 0.6]))
    ids = sorted(int(i) for i in rng.choice(4, n_carriers, replace=False))
    aligned = n_carriers > 1 and rng.random() < 0.3
    n_data_all = draw_n_data(rng)
    same_n_data = aligned or rng.random() < 0.3

    roll = rng.random()
    if roll < 0.35:
        stall = {"mode": "none"}
        within = True
    elif roll < 0.7:
        mode, period, stalled = STALL_WITHIN[int(rng.integers(len(STALL_WITHIN)))]
        stall = {"mode": mode, "period": period, "stalled": stalled, "seed": int(seed) + 1}
        within = True
    else:
        mode, period, stalled = STALL_BEYOND[int(rng.integers(len(STALL_BEYOND)))]
        stall = {"mode": mode, "period": period, "stalled": stalled, "seed": int(seed) + 1}
        within = False

    plans = [(a, b) for a in range(3) for b in range(3)]
    taken = []
    carriers = []
    common_start = int(rng.integers(*LEAD_SAMPLES))
    level = (-26.0, -20.0) if n_carriers > 2 else (-24.0, -14.0)
    for cid in ids:
        kind = plans[int(rng.integers(len(plans)))]
        centre = pick_centre(rng, taken, kind)
        if centre is None:
            continue
        taken.append(centre)
        if rng.random() < 0.4:
            cfo = float(rng.integers(-CFO_MAX_SPACINGS, CFO_MAX_SPACINGS + 1))
        else:
            cfo = round(float(rng.uniform(-CFO_MAX_SPACINGS, CFO_MAX_SPACINGS)), 3)
        n_data = n_data_all if same_n_data else draw_n_data(rng)
        if rng.random() < 0.3:
            modulation = [MODULATIONS[int(i)] for i in rng.choice(4, int(rng.integers(2, 4)), replace=False)]
        else:
            modulation = MODULATIONS[int(rng.integers(4))]
        carrier = {
            "id": cid,
            "center_hz": centre,
            "cfo_spacings": cfo,
            "n_data": n_data,
            "modulation": modulation,
            "level_dbfs": round(float(rng.uniform(*level)), 2),
            "start_sample": common_start if aligned else int(rng.integers(*LEAD_SAMPLES)),
            "interp_set": int(rng.choice(4, p=[0.1, 0.3, 0.3, 0.3])),
        }
        if rng.random() < 0.35:
            carrier["snr_db"] = round(float(rng.uniform(*SNR_RANGE_DB)), 1)
        if rng.random() < 0.35:
            carrier["channel"] = "two_ray"
        if not aligned and rng.random() < 0.3:
            carrier["sco_ppm"] = round(float(rng.uniform(-SCO_MAX_PPM, SCO_MAX_PPM)), 3)
        carriers.append(carrier)

    # frames per carrier within the clock budget, at least one
    for carrier in carriers:
        frame_clocks = wf.frame_len(carrier["n_data"]) * wf.OVERSAMPLE / 4
        carrier["n_frames"] = int(min(4, max(1, CLOCK_BUDGET // frame_clocks)))

    # one carrier restarted or retuned while the others run
    if n_carriers > 1 and rng.random() < 0.4:
        short = [c for c in carriers if c["n_frames"] >= 3]
        if short:
            carrier = short[int(rng.integers(len(short)))]
            frame_clocks = wf.frame_len(carrier["n_data"]) * wf.OVERSAMPLE / 4
            start_clock = carrier["start_sample"] / 4
            clock = int(start_clock + rng.uniform(1.2, carrier["n_frames"] - 1.8) * frame_clocks)
            centre = pick_centre(rng, taken) if rng.random() >= 0.5 else None
            if centre is None:
                carrier["restart"] = {"clock": clock}
                carrier["n_frames"] += 1
            else:
                taken.append(centre)
                carrier["retune"] = {
                    "clock": clock,
                    "center_hz": centre,
                    "start_sample": int(4 * clock + rng.integers(0, 4 * frame_clocks)),
                    "modulation": MODULATIONS[int(rng.integers(4))],
                    "cfo_spacings": round(float(rng.uniform(-CFO_MAX_SPACINGS, CFO_MAX_SPACINGS)), 3),
                    "n_frames": 2,
                }

    for carrier in carriers:
        carrier["targets"] = carrier_targets(carrier, within)
        retune = carrier.get("retune")
        if retune:
            retune.setdefault("n_data", carrier["n_data"])

    return {
        "seed": int(seed),
        "n_frames": 1,
        "carriers": carriers,
        "stall": stall,
        "targets": {},
        "reference_evm": True,
        "stimulus": describe(carriers, stall, aligned),
    }


def carrier_targets(carrier, within):
    """Without channel noise the design's own error against the stages' share of the noise
    budget, and the noiseless target per carrier and per symbol where no sampling clock offset
    limits it; with noise the margin to the double-precision receiver.

    The margin is the requirements' figure at 30 dB SNR. Without noise the receiver's error is
    near -42 dB, so a design error of about -51 dB moves the EVM by 0.5 dB, where at 30 dB SNR it
    adds 0.03 dB. A retuned carrier has no double-precision reference, because that receiver
    follows one signal.
    """
    targets = {}
    signals = (carrier, carrier.get("retune") or {})
    noise_free = all(seg.get("snr_db") is None for seg in signals)
    no_offset = all(not seg.get("sco_ppm") for seg in signals)
    if noise_free and no_offset:
        targets["evm_db_max"] = NOISELESS_EVM_DB
        targets["every_symbol_evm_db_max"] = NOISELESS_EVM_DB
    if not carrier.get("retune"):
        if noise_free:
            targets["design_error_db_max"] = budget.STAGES_DB
        else:
            targets["float_margin_db"] = FLOAT_MARGIN_DB
    if within:
        targets["lost_symbols_max"] = 0
    return targets


def describe(carriers, stall, aligned):
    parts = []
    for c in carriers:
        text = (f"c{c['id']} {c['center_hz'] / 1e6:.3f} MHz cfo {c['cfo_spacings']} N_D {c['n_data']} "
                f"x{c['n_frames']} {c['modulation']} {c['level_dbfs']} dBFS start {c['start_sample']} "
                f"set {c['interp_set']}")
        if "snr_db" in c:
            text += f" snr {c['snr_db']}"
        if c.get("channel"):
            text += " two-ray"
        if c.get("sco_ppm"):
            text += f" sco {c['sco_ppm']} ppm"
        if c.get("restart"):
            text += f" restart at {c['restart']['clock']}"
        if c.get("retune"):
            r = c["retune"]
            text += f" retune at {r['clock']} to {r['center_hz'] / 1e6:.3f} MHz"
        parts.append(text)
    mode = stall["mode"]
    stall_text = "no stall" if mode == "none" else f"{mode} stall {stall['stalled']}/{stall['period']}"
    return "; ".join(parts) + f"; {stall_text}" + ("; aligned" if aligned else "")


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("seeds", type=int, nargs="+")
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    for seed in args.seeds:
        case = make_case(seed)
        path = os.path.join(args.out, f"seed{seed}.json")
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(case, handle, indent=1)
        clocks = cases.n_clocks(cases.load(path))
        print(f"seed {seed} ({clocks} clocks): {case['stimulus']}", file=sys.stderr)
        print(path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
