"""Carrier centres at the front-end plan boundaries and at the residual-frequency extremes.

Frequencies are center_freq words, in units of 307.2 MHz / 2^32.
"""
from . import fe
from . import waveform as wf

# planner rule of the front-end chapter
STAGE1_RATE = 1 << 32
EDGE_FP1 = 927 << 20
EDGE_D1 = 84 << 20
CARRIER_HALF_BW = 101_711_872

# stage 2 accepts residuals from an eighth to three eighths of its output rate only
RESIDUAL_LOW = 1 << 27
RESIDUAL_HIGH = 3 << 27

# residual centre frequency of an accepted plan, as a fraction of 76.8 MHz times 2^32 / 4
RESIDUAL_MIN = max(CARRIER_HALF_BW, RESIDUAL_LOW)
RESIDUAL_MAX = min((STAGE1_RATE >> 1) // 4 - (EDGE_D1 >> 1) - CARRIER_HALF_BW, RESIDUAL_HIGH)

# distance from a boundary; 0 puts the carrier exactly on the last centre a filter accepts
EDGE_STEP = 1

FILTERS = ("lowpass", "bandpass", "highpass")


def check_constants():
    """The constants must match the planner model, or the corner cases miss the edges."""
    model = (fe.FP1, fe.D1, fe.BW, fe.RESIDUAL_LOW, fe.RESIDUAL_HIGH)
    here = (EDGE_FP1, EDGE_D1, CARRIER_HALF_BW, RESIDUAL_LOW, RESIDUAL_HIGH)
    if model != here:
        raise ValueError(f"planner edges {here} differ from the front-end model {model}")


def boundaries(rate, fp, d):
    """Last input frequency of lowpass before bandpass, and of bandpass before highpass."""
    return fp - CARRIER_HALF_BW, 3 * rate // 8 - d - CARRIER_HALF_BW


def stage1_output(center, kind):
    rate = STAGE1_RATE
    if kind == 0:
        return center
    if kind == 1:
        return center - rate // 8
    return rate // 2 - center


def stage1_input(g2, kind):
    rate = STAGE1_RATE
    if kind == 0:
        return g2
    if kind == 1:
        return g2 + rate // 8
    return rate // 2 - g2


def plan(center):
    ok, error, stage1, stage2, invert, nco = fe.plan_word(1, center)
    return {"ok": bool(ok), "error": bool(error), "stage1": stage1, "stage2": stage2,
            "invert": bool(invert), "nco_word": nco}


def filter_ranges(rate, fp, d, last=False):
    """Inclusive input-frequency range of each filter of a stage; the last stage keeps the residual
    between RESIDUAL_LOW and RESIDUAL_HIGH."""
    low, high = (RESIDUAL_LOW, RESIDUAL_HIGH) if last else (0, rate // 2)
    return (
        (max(CARRIER_HALF_BW, low), min(fp - CARRIER_HALF_BW, high)),
        (max(rate // 8 + d + CARRIER_HALF_BW, rate // 8 + low),
         min(3 * rate // 8 - d - CARRIER_HALF_BW, rate // 8 + high)),
        (max(rate // 2 - fp + CARRIER_HALF_BW, rate // 2 - high),
         min(rate // 2 - CARRIER_HALF_BW, rate // 2 - low)),
    )


def corner_centres():
    """Centre words just inside and just outside every filter edge of both stages.

    Together they place a carrier on both sides of every plan boundary and just inside every
    edge of an overlap. A candidate is kept when it has a plan and, at stage 2, when it reaches
    that stage through the stage-1 filter it was computed for.
    """
    check_constants()
    out = {}
    stages = ((1, STAGE1_RATE, EDGE_FP1, EDGE_D1),
              (2, STAGE1_RATE >> 1, EDGE_FP1 >> 1, EDGE_D1 >> 1))
    for stage, rate, fp, d in stages:
        for kind, (low, high) in enumerate(filter_ranges(rate, fp, d, stage == 2)):
            for edge, g, side in (("lo", low, "in"), ("lo", low - EDGE_STEP, "out"),
                                  ("hi", high, "in"), ("hi", high + EDGE_STEP, "out")):
                routes = range(3) if stage == 2 else (None,)
                for stage1 in routes:
                    center = g if stage1 is None else stage1_input(g, stage1)
                    p = plan(center)
                    if not p["ok"] or center in out.values():
                        continue
                    if stage1 is not None and (p["stage1"] != stage1
                                               or stage1_output(center, stage1) != g):
                        continue
                    name = f"s{stage}_{FILTERS[kind][:2]}_{edge}_{side}"
                    if stage1 is not None:
                        name += f"_via_{FILTERS[stage1][:2]}"
                    out[name] = center

    # a step out of an overlap edge that keeps the plan adds nothing
    for name in [n for n in out if n.endswith("_out")]:
        inside = name[:-4] + "_in"
        if inside in out and same_plan(out[name], out[inside]):
            del out[name]
    return sorted(out.items(), key=lambda item: item[1])


def same_plan(a, b):
    pa, pb = plan(a), plan(b)
    return (pa["stage1"], pa["stage2"]) == (pb["stage1"], pb["stage2"])


def residual_centres():
    """Accepted centres whose residual frequency is the lowest and the highest a plan gives."""
    check_constants()
    out = []
    for name, residual in (("residual_min", RESIDUAL_MIN), ("residual_max", RESIDUAL_MAX)):
        for stage1 in range(3):
            for stage2 in range(3):
                # stage-2 input that gives the residual through this stage-2 filter
                rate2 = STAGE1_RATE >> 1
                g2 = (residual, residual + rate2 // 8, rate2 // 2 - residual)[stage2]
                center = stage1_input(g2, stage1)
                p = plan(center)
                if p["ok"] and (p["stage1"], p["stage2"]) == (stage1, stage2) \
                        and p["nco_word"] == 4 * residual:
                    out.append((f"{name}_{FILTERS[stage1][:2]}_{FILTERS[stage2][:2]}", center))
    return out


def named_centre(name):
    for key, center in corner_centres() + residual_centres():
        if key == name:
            return center
    if name == "no_plan":
        return no_plan_centre()
    raise KeyError(f"no centre named {name}")


def no_plan_centre():
    """Middle of the lowest gap between accepted centres above the first accepted one."""
    check_constants()
    step = 1 << 16
    center = CARRIER_HALF_BW
    while plan(center)["ok"]:
        center += step
    start = center
    while not plan(center)["ok"]:
        center += step
    return (start + center) // 2


def word_to_hz(word):
    return word * wf.FS_ADC / 2 ** 32


def main():
    for name, center in corner_centres() + residual_centres() + [("no_plan", no_plan_centre())]:
        p = plan(center)
        print(f"{name:28s} {center:10d} {word_to_hz(center) / 1e6:10.6f} MHz plan "
              f"{FILTERS[p['stage1']][:2]}/{FILTERS[p['stage2']][:2]} ok {int(p['ok'])} "
              f"residual {word_to_hz(p['nco_word'] / 4) / 1e6:.4f} MHz")


if __name__ == "__main__":
    main()
