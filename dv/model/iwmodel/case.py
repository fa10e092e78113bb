import json
import math

from . import waveform as wf

PLAN_SETTLE_CLOCKS = 1024

CLOCKS_PER_SYMBOL = 4 * wf.SYM_LEN

# register defaults used when a case leaves a field out
DEFAULT_CFG = {
    "det_threshold": 0x6000,
    "fail_limit": 3,
    "freq_kp": 15,
    "freq_ki": 4,
    "time_kp": 2,
    "time_ki": 6,
    "interp_set": 1,
}

DEFAULT_CARRIER = {
    "enable": True,
    "n_data": 4,
    "cfo_spacings": 0.0,
    "sco_ppm": 0.0,
    "snr_db": None,
    "level_dbfs": -20.0,
    "channel": None,
    "start_sample": 20000,
    "modulation": "qpsk",
}

TWO_RAY = [[0, 1.0, 0.0], [24, 0.35, -0.35]]


def load(path, frames=None):
    with open(path, encoding="utf-8") as handle:
        case = json.load(handle)
    if frames is not None:
        case["n_frames"] = frames
    case.setdefault("seed", 1)
    case.setdefault("n_frames", 3)
    case.setdefault("tail_symbols", 8)
    case.setdefault("adc_noise_lsb", 0.0)
    case.setdefault("stall", {"mode": "none"})
    case.setdefault("targets", {})
    ids = set()
    for carrier in case["carriers"]:
        for key, value in {**DEFAULT_CARRIER, **DEFAULT_CFG}.items():
            carrier.setdefault(key, value)
        resolve_centre(carrier)
        if carrier.get("retune"):
            resolve_centre(carrier["retune"])
        if carrier["channel"] == "two_ray":
            carrier["channel"] = TWO_RAY
        if carrier["id"] in ids or not 0 <= carrier["id"] <= 3:
            raise ValueError(f"bad carrier id {carrier['id']}")
        ids.add(carrier["id"])
        retune = carrier.get("retune")
        if retune:
            for key in list(DEFAULT_CARRIER) + list(DEFAULT_CFG):
                if key not in retune and key != "start_sample":
                    retune[key] = carrier[key]
            retune.setdefault("start_sample", carrier["start_sample"])
    return case


def resolve_centre(carrier):
    """A centre given by name is one of the planner corner centres."""
    if isinstance(carrier.get("center_hz"), str):
        from . import edges
        carrier["center_name"] = carrier["center_hz"]
        carrier["center_hz"] = edges.word_to_hz(edges.named_centre(carrier["center_hz"]))


def segments(carrier):
    """Transmitted signals a carrier is tuned to, in order.

    A restart applies the same configuration again, so its segment carries on with the
    signal of the one before it (same_signal).
    """
    segs = [dict(carrier, clock_from=0, clock_to=None)]
    retune = carrier.get("retune")
    restart = carrier.get("restart")
    if retune and restart:
        raise ValueError(f"carrier {carrier['id']} has both a retune and a restart")
    if retune:
        segs[0]["clock_to"] = retune["clock"]
        segs.append(dict(retune, id=carrier["id"], clock_from=retune["clock"], clock_to=None))
    if restart:
        segs[0]["clock_to"] = restart["clock"]
        segs.append(dict(carrier, clock_from=restart["clock"], clock_to=None, same_signal=True))
    return segs


def seg_frames(case, seg):
    return int(seg.get("n_frames", case["n_frames"]))


def adc_per_sample(sco_ppm):
    """Converter samples per carrier sample at the carrier's clock offset."""
    return wf.OVERSAMPLE * (1 + sco_ppm * 1e-6)


def frame_samples(seg):
    return wf.frame_len(seg["n_data"]) * adc_per_sample(seg["sco_ppm"])


def symbol_samples(seg):
    return wf.SYM_LEN * adc_per_sample(seg["sco_ppm"])


def transmission_end_clock(case, seg):
    return (seg["start_sample"] + seg_frames(case, seg) * frame_samples(seg)) / 4


def frames_detected_range(case, segs):
    """Fewest and most frame_detected events of a carrier over its segments.

    A frame counts for sure when its S ends inside the time the carrier is tuned to its
    signal, with the plan settled, and may count when it is within one symbol of either end.
    """
    low = high = 0
    signal_segs = [s for s in segs if not s.get("same_signal")]
    for seg in segs:
        source = seg if not seg.get("same_signal") else signal_segs[-1]
        begin = seg["clock_from"] + PLAN_SETTLE_CLOCKS
        end = seg["clock_to"]
        sym = symbol_samples(source) / 4
        for frame in range(seg_frames(case, source)):
            s_start = (source["start_sample"] + frame * frame_samples(source)) / 4
            s_end = s_start + sym
            if s_start >= begin and (end is None or s_end + sym <= end):
                low += 1
                high += 1
            elif s_start >= begin - sym and (end is None or s_end <= end + sym):
                high += 1
    return low, high


def n_clocks(case):
    if "clocks" in case:
        return int(case["clocks"])
    end = 0
    for carrier in case["carriers"]:
        for seg in segments(carrier):
            if seg["enable"]:
                end = max(end, seg["start_sample"] + seg_frames(case, seg) * frame_samples(seg))
    return int(math.ceil(end / 4)) + case["tail_symbols"] * CLOCKS_PER_SYMBOL


def cfg_fields(seg):
    return [
        int(bool(seg["enable"])),
        wf.center_word(seg["center_hz"]),
        seg["n_data"],
        seg["det_threshold"],
        seg["fail_limit"],
        seg["freq_kp"],
        seg["freq_ki"],
        seg["time_kp"],
        seg["time_ki"],
        seg["interp_set"],
    ]
