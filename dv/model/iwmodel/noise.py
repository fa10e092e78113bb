"""Expected NOISE_VAR reads and reliabilities of one carrier (Channel estimator, Noise variance).

A case selects the check with a noise_check entry: the carrier, the adc.hex line of the first
NOISE_VAR read, the number of reads and their spacing in clocks. gen writes the reads to
reads.txt and the expectation to expected.npz, and check compares reads_out.txt and the
reliability of every RE delivered while the reads run.
"""
import os

import numpy as np

from . import budget
from . import case as cases
from . import float_rx
from . import waveform as wf

# register map of the interface chapter
CARRIER_BASE = 0x100
CARRIER_STRIDE = 0x100
NOISE_VAR_OFFSET = 0x030

# sigma^2 is the mean over 32 real noise terms of which the best common rotation takes one
PAIR_SHARE = 31 / 32
AVERAGE_WEIGHT = 1 / 16
# the update (sigma^2 - N) >>> 4 is rounded to whole LSB^2, so N can stop up to 8 LSB^2 from the
# unrounded average
ROUNDING_ALLOWANCE = 8.0
# the design's windows and loops can sit slightly apart from the model's, so part of its noise
# realisation differs from the model's
REALISATION_ALLOWANCE = 0.10

# bin scale of the internal streams chapter: a unit value on a carrier of RMS amplitude a gives
# a bin of 256 / sqrt(768) a
BIN_GAIN = 256 / np.sqrt(wf.NUM_ACTIVE)

# the noise budget's stages ahead of the bins; the ADC share is in the model's own input
OWN_NOISE_STAGES = ("fe_stage1", "fe_stage2", "nco_mixer", "ddc_halfbands", "derotator", "fft")

# a noise value is taken within four symbol periods of its second symbol (the scheduler's bound)
# and the measurement ends about 180 clocks after the last bin
UPDATE_LATENCY_MAX = 4 * cases.CLOCKS_PER_SYMBOL + 200

# eq chapter: the reliability is within two steps of 64 + 8 log2(P / sigma^2)
RELIABILITY_STEPS = 2.0
# front-end passband and channel-estimate error on |h|^2
CHANNEL_ALLOWANCE_DB = 0.5


def quantization_noise():
    """Bin noise of the 12-bit rounding alone: 1/12 LSB^2 per ADC sample, 16 x that in bins."""
    return 16.0 / 12.0


def converter_noise(adc_noise_lsb):
    return 16.0 * adc_noise_lsb ** 2 + quantization_noise()


def own_noise_bound():
    """Bin noise that the budget allows the stages up to the transform, in bin LSB^2."""
    carrier = (BIN_GAIN * wf.ADC_FULL * 10 ** (budget.LEVEL_DBFS / 20)) ** 2
    return carrier * sum(10 ** (budget.ALLOCATION[stage] / 10) for stage in OWN_NOISE_STAGES)


def channel_power(carrier):
    """|h|^2 in bin LSB^2 for a unit transmitted value, from the level and the channel."""
    amplitude = wf.ADC_FULL * 10 ** (carrier["level_dbfs"] / 20)
    k = wf.V - wf.DC
    response = np.ones(wf.NUM_V, complex)
    taps = carrier.get("channel")
    if taps:
        gain = np.sqrt(sum(abs(complex(t[1], t[2])) ** 2 for t in taps))
        response = sum(complex(t[1], t[2]) / gain * np.exp(-2j * np.pi * k * t[0] / wf.FFT_N)
                       for t in taps)
    return (BIN_GAIN * amplitude) ** 2 * np.abs(response[wf.ACTIVE]) ** 2


def model_pairs(samples, carrier):
    """Window end (adc.hex line) and sigma^2 of every data-symbol pair of the double-precision
    receiver, and its |Y / X|^2 on the continual pilots."""
    r, _ = float_rx.baseband(samples.astype(float), carrier["center_hz"], carrier["id"])
    rx = float_rx.FloatRx(carrier["n_data"], carrier["interp_set"], carrier["freq_kp"],
                          carrier["freq_ki"], carrier["time_kp"], carrier["time_ki"],
                          carrier["det_threshold"])
    restart = 0
    while True:
        stored = rx.acquire(r, restart)
        if stored is None:
            return [], np.nan
        if stored[0] != "restart":
            break
        restart = stored[1]
    last_sample = wf.CP_LEN - float_rx.WINDOW_ADVANCE + wf.FFT_N - 1
    pairs = []
    gains = []
    for sym in stored:
        if sym["kind"] != "D":
            continue
        v = wf.CONT_PILOTS
        gains.append(np.mean(np.abs(sym["y"][v] / sym["x"][v]) ** 2))
        if "noise" in sym:
            pos = sym["cycle"] // 4
            pairs.append((float_rx.sample_clock(pos + last_sample, carrier["id"]), sym["noise"]))
    # the median leaves out the symbols that the receiver frames after the transmission ends
    return pairs, float(np.median(gains)) if gains else np.nan


def averages(pairs):
    """N after every pair: the first value loads N, then N <- N + (sigma^2 - N) / 16."""
    states = []
    value = None
    for _, sigma2 in pairs:
        value = sigma2 if value is None else value + (sigma2 - value) * AVERAGE_WEIGHT
        states.append(value)
    return np.array(states)


def state_range(ends, states, first, last):
    """Least and largest N that a register can show at some clock in [first, last], each state
    being current from its pair's window end until UPDATE_LATENCY_MAX after the next one's."""
    held = []
    for k in range(len(states)):
        until = ends[k + 1] + UPDATE_LATENCY_MAX if k + 1 < len(states) else np.inf
        if ends[k] <= last and until >= first:
            held.append(states[k])
    if len(states) and ends[0] + UPDATE_LATENCY_MAX >= first:
        held.append(0.0)
    if not held:
        return np.nan, np.nan
    return float(min(held)), float(max(held))


def read_clocks(check):
    return [int(check["first_read_clock"]) + n * int(check["read_spacing"])
            for n in range(int(check["reads"]))]


def add_expected(case, samples, expected):
    """Expected NOISE_VAR per read and the model's pairs, into expected.npz."""
    check = case["noise_check"]
    carrier = next(c for c in case["carriers"] if c["id"] == check["carrier"])
    pairs, gain = model_pairs(samples, carrier)
    ends = np.array([p[0] for p in pairs], dtype=np.int64)
    sigma2 = np.array([p[1] for p in pairs], dtype=float)
    states = averages(pairs)
    expected["noise_pair_end"] = ends
    expected["noise_pair_sigma2"] = sigma2
    expected["noise_states"] = states
    expected["noise_model_gain"] = np.float64(gain)
    clocks = read_clocks(check)
    if clocks[-1] >= int(expected["clocks"]):
        raise ValueError(f"NOISE_VAR read at clock {clocks[-1]} after the end of the vectors")
    spec = float(np.mean(channel_power(carrier)[wf.CONT_PILOTS - (wf.CONT_PILOTS > wf.DC)]))
    print(f"MEASURED noise_model_pairs {len(pairs)} mean_sigma2 {np.mean(sigma2):.2f} "
          f"converter_share {PAIR_SHARE * converter_noise(case['adc_noise_lsb']):.2f}")
    print(f"MEASURED noise_model_channel_power {gain:.4g} spec {spec:.4g} "
          f"({10 * np.log10(gain / spec):+.3f} dB)")
    return clocks


def write_reads(path, case, clocks):
    address = CARRIER_BASE + CARRIER_STRIDE * case["noise_check"]["carrier"] + NOISE_VAR_OFFSET
    with open(path, "w", encoding="ascii") as handle:
        handle.write("".join(f"{clock} {address:03x}\n" for clock in clocks))


def read_values(path):
    values = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 3:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            values[int(parts[0])] = int(parts[2])
    return values


def bounds(case, low, high):
    """Accepted NOISE_VAR for model states between low and high."""
    own = PAIR_SHARE * own_noise_bound()
    lower = low * (1 - REALISATION_ALLOWANCE) - ROUNDING_ALLOWANCE
    upper = high * (1 + REALISATION_ALLOWANCE) + ROUNDING_ALLOWANCE + own
    if case["adc_noise_lsb"] == 0:
        # the rounded update alone can hold N further from the quantization share than the share
        # is large, so the floor case asks for a value that is not zero
        lower = 1.0
        upper = max(high, PAIR_SHARE * quantization_noise()) * (1 + REALISATION_ALLOWANCE) \
            + ROUNDING_ALLOWANCE + own
    return max(lower, 1.0), upper


def check(case, folder, expected, symbols):
    """Failures of the NOISE_VAR reads and of the reliabilities; prints the MEASURED lines."""
    check_cfg = case["noise_check"]
    cid = check_cfg["carrier"]
    carrier = next(c for c in case["carriers"] if c["id"] == cid)
    failures = []
    try:
        observed = read_values(os.path.join(folder, "reads_out.txt"))
    except (OSError, ValueError) as exc:
        return [f"cannot read the NOISE_VAR reads: {exc}"]
    ends = expected["noise_pair_end"]
    states = expected["noise_states"]
    if len(states) == 0:
        return ["the double-precision receiver measured no noise pair"]
    clocks = read_clocks(check_cfg)
    missing = [c for c in clocks if c not in observed]
    if missing:
        failures.append(f"{len(missing)} NOISE_VAR reads missing, first at clock {missing[0]}")

    # reads
    got, nominal, outside = [], [], []
    for clock in clocks:
        if clock not in observed:
            continue
        low, high = state_range(ends, states, clock, clock)
        lower, upper = bounds(case, low, high)
        got.append(observed[clock])
        nominal.append((low + high) / 2)
        if not lower <= observed[clock] <= upper:
            outside.append((clock, observed[clock], lower, upper))
    own = PAIR_SHARE * own_noise_bound()
    floor_case = case["adc_noise_lsb"] == 0
    if got:
        mean_got = float(np.mean(got))
        mean_nominal = float(np.mean(nominal))
        mean_low, mean_high = bounds(case, min(nominal), max(nominal))
        print(f"MEASURED noise_var carrier {cid} level {carrier['level_dbfs']:g} dBFS adc_noise "
              f"{case['adc_noise_lsb']:g} LSB: expected mean {mean_nominal:.1f} (accepted "
              f"{mean_low:.1f} to {mean_high:.1f}) observed mean {mean_got:.1f} over {len(got)} reads, "
              f"min {min(got)} max {max(got)}")
        print(f"MEASURED noise_var_shares carrier {cid} converter {PAIR_SHARE * converter_noise(case['adc_noise_lsb']):.2f} "
              f"quantization {PAIR_SHARE * quantization_noise():.2f} own_noise_budget {own:.2f} LSB^2")
        if not mean_low <= mean_got <= mean_high:
            failures.append(f"mean NOISE_VAR {mean_got:.1f} outside {mean_low:.1f} to {mean_high:.1f} "
                            f"(model {mean_nominal:.1f})")
    if outside:
        clock, value, lower, upper = outside[0]
        print(f"MEASURED noise_var_reads_outside carrier {cid} {len(outside)} of {len(got)}, first "
              f"at clock {clock}: {value} against {lower:.1f} to {upper:.1f}")
        failures.append(f"{len(outside)} of {len(got)} NOISE_VAR reads outside their bounds")

    # reliabilities of the REs delivered while the reads run, with |h|^2 from the bin scale, which
    # the model's own continual pilots must confirm
    power = channel_power(carrier)
    gain = float(expected["noise_model_gain"])
    spec = float(np.mean(power[wf.CONT_PILOTS - (wf.CONT_PILOTS > wf.DC)]))
    if not abs(10 * np.log10(gain / spec)) <= CHANNEL_ALLOWANCE_DB:
        failures.append(f"model pilots at {10 * np.log10(gain / spec):+.2f} dB from the bin scale")
    span = (clocks[0], clocks[-1])
    worst = 0.0
    count = 0
    bad = []
    saturated = 0
    for sym in symbols:
        if sym.carrier != cid or not span[0] <= sym.cycle <= span[1] or len(sym.reliability) != wf.NUM_ACTIVE:
            continue
        low, high = state_range(ends, states, sym.cycle - 6 * cases.CLOCKS_PER_SYMBOL, sym.cycle)
        n_low, n_high = bounds(case, low, high)
        centre = max((low + high) / 2, 1.0)
        margin = 10 ** (CHANNEL_ALLOWANCE_DB / 10)
        expect = np.clip(64 + 8 * np.log2(power / centre), 1, 255)
        r_low = np.clip(64 + 8 * np.log2(power / margin / n_high) - RELIABILITY_STEPS, 1, 255)
        r_high = np.clip(64 + 8 * np.log2(power * margin / n_low) + RELIABILITY_STEPS, 1, 255)
        rel = sym.reliability.astype(float)
        worst = max(worst, float(np.max(np.abs(rel - expect))))
        saturated += int(np.sum(rel == 255))
        count += len(rel)
        out = (rel < np.floor(r_low)) | (rel > np.ceil(r_high))
        if out.any():
            k = int(np.argmax(out))
            bad.append((sym.frame, sym.index, int(out.sum()), int(rel[k]), expect[k], r_low[k], r_high[k]))
    if count == 0:
        failures.append("no RE of the carrier delivered while the reads run")
    else:
        print(f"MEASURED reliability carrier {cid} worst_step_error {worst:.1f} over {count} REs "
              f"(255 on {saturated})")
        if bad:
            frame, index, n, value, centre, r_low, r_high = bad[0]
            print(f"MEASURED reliability_outside carrier {cid} {sum(b[2] for b in bad)} REs in {len(bad)} "
                  f"symbols, first frame {frame} data index {index}: {value} against {centre:.1f} "
                  f"(accepted {r_low:.1f} to {r_high:.1f})")
            failures.append(f"reliability outside its bounds on {sum(b[2] for b in bad)} REs")
    if floor_case:
        zeros = sum(1 for v in got if v == 0)
        if zeros:
            failures.append(f"NOISE_VAR zero in {zeros} reads without converter noise")
    return failures
