"""Detection of S by the rules of the synchronization chapter, in double precision.

python -m iwmodel.detect measures how late the centre estimate comes when S follows data,
noiseless over the frames of many case seeds, noiseless after silence, at 3 dB SNR after data
and after silence, and at 3 dB SNR with the carrier's hold-off ending just before the metric
crosses the threshold (a cut plateau). It also measures noiseless S after data 10 to 20 dB
stronger than S, and after data 10 dB weaker or silence with the amplitude of S swept over one
octave, with |P|^2 weighted by the RTL's normalization shift. Only the noiseless cases are
judged. --centre middle gives the same figures for the middle of the run, and --start 1
--shift-limit 2 the smoothed peak as it was before the filter's start and the shift range changed.
"""
import argparse
import sys

import numpy as np

from . import waveform as wf

HALF = wf.FFT_N // 2
HOLD_OFF = wf.FFT_N - 1
RUN_CLOSE = 64
RUN_MIN = 63
RUN_ABANDON = 1535
CENTRE_TO_USEFUL = 959
SMOOTH = 1 / 64
PEAK_LAG = 72
PEAK_AGE_MAX = 727
NORM_BITS = 16
SHIFT_LIMIT = 3
START = 1 / 2
# F starts one step of its filter from zero
FRAC_START = 1
THRESHOLD = 0x6000 / 65536

# a centre later than this lets the first data symbol's window overlap the next symbol
LATE_LIMIT = 24
# a centre earlier than this leaves the integer search of R without margin
EARLY_LIMIT = 64
# amplitude of one unit of the waveform in 12-bit correlator samples, as in the sync testbench
TB_SCALE = 2000 / 16


def sums(r):
    """P[n] and E[n] of the correlator and E_new, indexed by the newest sample n."""
    prod = np.zeros(len(r), complex)
    prod[HALF:] = r[HALF:] * np.conj(r[:-HALF])
    cp = np.concatenate([[0], np.cumsum(prod)])
    ce = np.concatenate([[0], np.cumsum(np.abs(r) ** 2)])
    n = np.arange(len(r))
    p = cp[n + 1] - cp[np.maximum(n + 1 - HALF, 0)]
    e = ce[n + 1] - ce[np.maximum(n + 1 - wf.FFT_N, 0)]
    e_new = ce[n + 1] - ce[np.maximum(n + 1 - HALF, 0)]
    return p, e, e_new


def norm_shift(e, scale):
    """Shift k of the RTL's normalization, with the samples scaled to 12-bit correlator units."""
    # the exponent of frexp is the bit length of an integer held exactly in a double
    energy = np.floor(np.asarray(e) * scale ** 2)
    return np.maximum(np.frexp(energy)[1] - NORM_BITS, 0)


def smoothed_peak(p, first, close, shift=None, limit=SHIFT_LIMIT, start=START, prime=None):
    """Peak of |P|^2 smoothed by a first-order filter over the run's samples first to close - 1,
    and F, the normalized P' filtered alike, at the peak.

    The filter starts at start times the first sample's power. With the shifts k of the RTL's
    normalization, |P|^2 is weighted as the RTL weighs it, with k - k_0 taken as the nearest end
    of -limit to +limit. prime holds P' of the run's samples, P at each sample's own shift k.
    """
    power = np.abs(p[first:close]) ** 2
    if shift is not None:
        diff = shift[first:close] - shift[first]
        power = power * 4.0 ** (np.clip(diff, -limit, limit) - diff)
    if prime is None:
        prime = np.zeros(len(power), complex)
    smooth = power[0] * start
    best = smooth
    peak = first
    frac = prime[0] * FRAC_START
    kept = frac
    for offset in range(1, len(power)):
        smooth += (power[offset] - smooth) * SMOOTH
        frac += prime[offset] - frac * SMOOTH
        if smooth > best:
            best, peak, kept = smooth, first + offset, frac
    return peak, kept


def detect(r, restart=0, threshold=THRESHOLD, floor=None, centre="peak", scale=None,
           limit=SHIFT_LIMIT, start=START, unit=TB_SCALE):
    """First detection after the carrier's restart at sample restart.

    Returns the estimated first useful sample of S and the fractional offset in spacings, or
    None. Samples before the restart count as zero. centre="middle" takes the middle of the
    run instead of the smoothed peak and the sum of the normalized P over the run's eligible
    samples, as the rule did before. unit is the amplitude of one unit of r in 12-bit correlator
    samples, which sets the shift k of P' for the fractional offset. With scale, which then
    stands for unit, the peak is also weighted by the RTL's normalization shift.
    """
    r = np.where(np.arange(len(r)) < restart, 0, r)
    p, e, e_new = sums(r)
    if floor is None:
        floor = np.max(e) * 1e-3
    e_old = e - e_new
    shift = None if scale is None else norm_shift(e, scale)
    eligible = (np.abs(p) >= threshold * e / 2) & (e >= floor) & (8 * e_old >= 3 * e_new)
    eligible[:restart + HOLD_OFF] = False
    # quiet counts the samples since the last eligible one or the hold-off, up to RUN_CLOSE
    first = last = None
    quiet = 0
    total = 0j
    for n in range(restart + HOLD_OFF, len(r)):
        if eligible[n]:
            quiet_next = 0
        else:
            quiet_next = quiet + 1 if first is not None else min(quiet + 1, RUN_CLOSE)
        if first is None:
            if eligible[n]:
                # a run without RUN_CLOSE quiet samples ahead may have lost its start to the hold-off
                first = last = n
                cut = quiet != RUN_CLOSE
                total = p[n] / max(e[n], 1e-30)
        elif not eligible[n] and quiet_next == RUN_CLOSE:
            if last - first >= RUN_MIN and not cut:
                if centre == "middle":
                    mid = first + ((last - first) >> 1)
                    return mid - CENTRE_TO_USEFUL, np.angle(total) / np.pi
                prime = p[first:n] / 2.0 ** norm_shift(e[first:n], unit if scale is None else scale)
                peak, frac = smoothed_peak(p, first, n, shift, limit, start, prime)
                if n - peak <= PEAK_AGE_MAX:
                    return peak - PEAK_LAG - CENTRE_TO_USEFUL, np.angle(frac) / np.pi
            first = None
        elif n - first == RUN_ABANDON:
            first = None
        elif eligible[n]:
            last = n
            total += p[n] / max(e[n], 1e-30)
        quiet = quiet_next
    return None


def data_trial(seed, centre="peak"):
    """Lateness of the detection of frame 2's S after a restart in frame 1, noiseless.

    The frames are those that the vector generator draws for carrier 0 of a case with this
    seed, four data symbols of QPSK and 16-QAM, so a late seed can be replayed at the top level.
    """
    rng = np.random.default_rng([seed, 0, 0, 0])
    bb, _, _ = wf.build_frames(3, 4, ["qpsk", "16qam"], rng)
    s_start = 2 * wf.frame_len(4)
    found = detect(bb, restart=s_start - 2000, centre=centre)
    return None if found is None else found[0] - (s_start + wf.CP_LEN)


def cut_plateau_trial(rng, restart_lead, snr_db=3.0, centre="peak"):
    """S at 3 dB after data, the restart restart_lead samples before S's prefix."""
    symbols = [wf.modulate(wf.data_symbol(0, "qpsk", rng)[0]) for _ in range(3)]
    sync = wf.modulate(wf.sync_values())
    x = np.concatenate(symbols + [sync] + symbols)
    s_start = 3 * wf.SYM_LEN
    power = np.mean(np.abs(sync) ** 2)
    sigma = np.sqrt(wf.noise_var(power, snr_db) / 2)
    x = x + sigma * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    found = detect(x, restart=s_start - restart_lead, centre=centre)
    if found is None:
        return None
    return found[0] - (s_start + wf.CP_LEN)


def snr_trial(rng, snr_db, after_data, centre):
    """Lateness of the detection of S at snr_db, after three data symbols or after silence."""
    symbols = [wf.modulate(wf.data_symbol(m, "qpsk", rng)[0]) for m in range(3)]
    head = symbols if after_data else [np.zeros(3 * wf.SYM_LEN)]
    tail = [wf.modulate(wf.zc_values())] + symbols
    x = np.concatenate(head + [wf.modulate(wf.sync_values())] + tail)
    s_start = 3 * wf.SYM_LEN
    if snr_db is not None:
        sigma = np.sqrt(wf.noise_var(1.0, snr_db) / 2)
        x = x + sigma * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    found = detect(x, restart=100, centre=centre)
    return None if found is None else found[0] - (s_start + wf.CP_LEN)


def level_trial(rng, gain_db, scale, start=START, limit=SHIFT_LIMIT):
    """Lateness of the detection of noiseless S after three data symbols gain_db stronger than S.

    gain_db None puts silence before S. scale is the amplitude of S in 12-bit correlator samples.
    """
    symbols = [wf.modulate(wf.data_symbol(m, "qpsk", rng)[0]) for m in range(3)]
    if gain_db is None:
        head = [np.zeros(3 * wf.SYM_LEN)]
    else:
        head = [symbol * 10 ** (gain_db / 20) for symbol in symbols]
    tail = [wf.modulate(wf.zc_values())] + symbols
    x = np.concatenate(head + [wf.modulate(wf.sync_values())] + tail)
    s_start = 3 * wf.SYM_LEN
    found = detect(x, restart=100, scale=scale, limit=limit, start=start)
    return None if found is None else found[0] - (s_start + wf.CP_LEN)


def judge_levels(name, values):
    """Summary line of noiseless level cases, and whether all were detected within the limits."""
    found = np.array([e for e in values if e is not None], float)
    bad = np.sum(found > LATE_LIMIT) + np.sum(found < -EARLY_LIMIT)
    print(f"{summary(name, found, len(values))} earlier_than_{EARLY_LIMIT} "
          f"{np.sum(found < -EARLY_LIMIT)}")
    return len(found) == len(values) and bad == 0


def summary(name, values, count):
    values = np.array(values, float)
    return (f"MEASURED {name} trials {count} detected {len(values)} mean_late {values.mean():.1f} "
            f"earliest {values.min():.0f} p99_late {np.percentile(values, 99):.0f} "
            f"worst_late {values.max():.0f} later_than_{LATE_LIMIT} {np.sum(values > LATE_LIMIT)}")


def main(argv=None):
    parser = argparse.ArgumentParser(description="detection lateness after data")
    parser.add_argument("--seeds", type=int, default=100)
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--snr-trials", type=int, default=200)
    parser.add_argument("--level-trials", type=int, default=100)
    parser.add_argument("--centre", choices=["peak", "middle"], default="peak")
    parser.add_argument("--start", type=float, default=START)
    parser.add_argument("--shift-limit", type=int, default=SHIFT_LIMIT)
    args = parser.parse_args(argv)

    # noiseless S after data, as after a restart or a loss of lock in a running signal
    errors = {seed: data_trial(seed, args.centre) for seed in range(1, args.seeds + 1)}
    found = {seed: e for seed, e in errors.items() if e is not None}
    late = sorted(((e, seed) for seed, e in found.items() if e > LATE_LIMIT), reverse=True)
    print(summary("detect_after_data", list(found.values()), args.seeds))
    for error, seed in late:
        print(f"  case seed {seed}: centre {error:.1f} samples late")

    # noiseless after silence, and at 3 dB after data and after silence (reported, not judged)
    rng = np.random.default_rng(31)
    quiet = [snr_trial(rng, None, False, args.centre) for _ in range(4)]
    quiet_ok = all(e is not None and abs(e) <= LATE_LIMIT for e in quiet)
    print(f"MEASURED detect_after_silence noiseless late {' '.join(str(e) for e in quiet)}")
    for after_data in (True, False):
        lates = [snr_trial(rng, 3.0, after_data, args.centre) for _ in range(args.snr_trials)]
        name = "detect_3db_after_" + ("data" if after_data else "silence")
        print(summary(name, [e for e in lates if e is not None], args.snr_trials))

    # the hold-off ends a few samples before the 3 dB metric crosses the threshold
    rng = np.random.default_rng(30)
    cut = [cut_plateau_trial(rng, 140, centre=args.centre) for _ in range(args.trials)]
    hits = [e for e in cut if e is not None]
    print(f"MEASURED detect_cut_plateau trials {args.trials} detected {len(hits)} "
          f"late_samples {' '.join(f'{e:.0f}' for e in hits)}")

    # noiseless S after stronger data, where the run opens late on the leading slope
    levels_ok = True
    for gain in (10, 13, 20):
        rng = np.random.default_rng(40 + gain)
        lates = [level_trial(rng, gain, TB_SCALE, args.start, args.shift_limit)
                 for _ in range(args.level_trials)]
        levels_ok &= judge_levels(f"detect_after_data_plus_{gain}db", lates)

    # noiseless S after weaker data or silence, S swept over one octave in 1/8-octave steps
    for gain, name in ((-10, "after_data_minus_10db"), (None, "after_silence")):
        rng = np.random.default_rng(50 if gain is None else 51)
        lates = [level_trial(rng, gain, TB_SCALE * 2 ** (step / 8), args.start, args.shift_limit)
                 for step in range(8) for _ in range(max(args.level_trials // 5, 1))]
        levels_ok &= judge_levels(f"detect_{name}_octave", lates)

    ok = len(found) == args.seeds and not late and quiet_ok and levels_ok
    print(f"RESULT detect_after_data {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
