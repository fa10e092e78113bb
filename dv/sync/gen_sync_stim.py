"""Multiplexed-stream stimulus for the iw_sync testbench, from the waveform chapter.

Every trial gives each of the four carriers its own signal: random data
symbols, then S, R and data symbols, with a frequency offset, white noise and
an optional two-ray channel. The data before the first S can be stronger than
the rest of the signal. The testbench restarts all carriers at the start
of a trial.

Output folder:
  samples.hex  one line per clock, re and im of the slot's sample (4 hex digits each);
               every trial starts with 64 idle clocks
  trials.txt   one line per trial and carrier:
               trial carrier first_clock samples s_start cfo frac q n_data seed fail_limit withhold
               offset_tol
               (withhold is the frame whose R bins the testbench keeps back, -1 for none;
               offset_tol is the largest error of the total offset in spacings)
  expect.txt   one line per carrier in cut mode, empty otherwise:
               trial carrier expected_r_start cut_center_late cut_first
  checks.txt   one line per carrier in checks mode, empty otherwise:
               trial carrier case frame
               (case 0: the offset steps by +2 spacings at the start of that frame, so every
               later R fails and every S passes; 1: the frame is faded to noise; 2: S is faded
               to noise in that frame and every later one)
"""
import argparse
import os

import numpy as np

N = 1024
CP = 128
SYM = N + CP
V = np.arange(769)
DC = 384
AMPLITUDE = 8 * 250.0

# Noiseless carriers must keep the intercarrier interference of the frequency error 10 dB under
# the -38 dB EVM target, (pi e)^2 / 3 <= 10^-4.8, so e <= 0.0022 spacings.
OFFSET_TOL = 0.06
OFFSET_TOL_NOISELESS = 0.002

# strong-head rounds: dB of the data above S, two-ray channel, the four offsets, and the
# candidates per carrier
HEAD_ROUNDS = ((15.0, False, (-3.85, -1.05, 1.75, 2.45)), (20.0, False, (-3.15, -0.35, 0.35, 3.85)),
               (23.0, False, (-2.45, -1.75, 1.05, 3.15)), (15.0, True, (-2.45, -0.35, 1.05, 3.85)),
               (20.0, True, (-3.85, -1.75, 0.35, 3.15)), (23.0, True, (-3.15, -1.05, 1.75, 2.45)))
STRONG_CANDIDATES = 32

# checks in track: offset, fail_limit and case of each carrier, cases as in checks.txt
CHECK_ROUNDS = (((0.3, 2, 0), (-1.7, 3, 0), (1.2, 3, 1), (-2.6, 2, 2)),
                ((2.2, 1, 0), (-0.8, 0, 0), (3.4, 2, 1), (-3.3, 1, 2)))
CHECK_STEP = 2.0


def prbs(length):
    w = np.ones(length + 11, dtype=np.int64)
    for i in range(11, length + 11):
        w[i] = w[i - 9] ^ w[i - 11]
    return w[11:]


P = prbs(800)


def modulate(values):
    bins = np.zeros(N, complex)
    bins[(V - DC) % N] = values
    useful = np.fft.ifft(bins) * N / np.sqrt(768)
    return np.concatenate([useful[-CP:], useful])


def sync_symbol():
    x = np.zeros(769, complex)
    even = (V % 2 == 0) & (V != DC)
    x[even] = (1 - 2 * P[V[even]]) + 1j * (1 - 2 * P[V[even] + 1])
    return modulate(x)


def ref_symbol():
    z = np.exp(-1j * np.pi * 77 * V * (V + 1.0) / 769)
    z[DC] = 0
    return modulate(z)


def data_symbol(rng):
    x = (rng.choice([-1.0, 1.0], 769) + 1j * rng.choice([-1.0, 1.0], 769)) / np.sqrt(2)
    x[DC] = 0
    return modulate(x)


def carrier_signal(seed, samples, cfo, snr_db, frames, n_data, two_ray, pre=None, head_db=0.0,
                   step=None, fades=()):
    """One carrier's samples and the length of the data before its first S.

    step is (first sample, offset added in spacings) for an offset that steps with a continuous
    phase. fades lists (first, end) sample ranges where the signal is zero and only noise is left.
    """
    rng = np.random.default_rng(seed)
    if pre is None:
        pre = int(rng.integers(1100, 2253))
    parts = [data_symbol(rng) for _ in range(3)]
    head = np.concatenate(parts)[-pre:] * 10 ** (head_db / 20)
    body = [head]
    while sum(len(b) for b in body) < samples:
        for _ in range(frames):
            body += [sync_symbol(), ref_symbol()] + [data_symbol(rng) for _ in range(n_data)]
        frames = 1
    x = np.concatenate(body)[:samples]
    if two_ray:
        h = np.zeros(25, complex)
        h[0], h[24] = 1.0, 0.35 - 0.35j
        x = np.convolve(x, h / np.linalg.norm(h))[:samples]
    for first, end in fades:
        x[first:end] = 0.0
    n = np.arange(samples)
    turns = cfo * n / N
    if step is not None:
        turns = turns + step[1] * np.maximum(n - step[0], 0) / N
    x = x * np.exp(2j * np.pi * turns + 2j * np.pi * rng.uniform())
    if snr_db is not None:
        sigma2 = N / 768 / 10 ** (snr_db / 10)
        x = x + np.sqrt(sigma2 / 2) * (rng.standard_normal(samples) +
                                       1j * rng.standard_normal(samples))
    return x * AMPLITUDE, pre


def detector_runs(x, threshold, holdoff=True):
    """Plateau runs of the synchronization chapter in double precision.

    Samples before x[0] count as zero. Returns (first, last, peak) of every run
    that closes with last - first >= 63, without the rule on quiet samples. The
    peak is the first sample of the largest |P|^2 smoothed by 1/64 over the
    samples from first to last + 63, the filter starting at half the first power.
    """
    r = x / 16.0
    count = len(r)
    prod = np.zeros(count, complex)
    prod[512:] = r[512:] * np.conj(r[:-512])
    power = np.abs(r) ** 2

    def window(values, length):
        total = np.cumsum(values)
        total[length:] = total[length:] - total[:-length]
        return total

    p = window(prod, 512)
    e = window(power, 1024)
    e_new = window(power, 512)
    eligible = ((np.abs(p) >= threshold * e / 2) & (e >= 65536) & (8 * (e - e_new) >= 3 * e_new))
    if holdoff:
        eligible[:1023] = False
    power = np.abs(p) ** 2

    def peak(first, last):
        smooth = best = power[first] / 2
        found = first
        for n in range(first + 1, min(last + 64, count)):
            smooth += (power[n] - smooth) / 64
            if smooth > best:
                best, found = smooth, n
        return found

    runs = []
    first = last = None
    for n in np.nonzero(eligible)[0]:
        if first is not None and n - last >= 64:
            if last - first >= 63:
                runs.append((first, last, peak(first, last)))
            first = None
        if first is None:
            first = n
        last = n
    if first is not None and last - first >= 63:
        runs.append((first, last, peak(first, last)))
    return runs


def middle(run):
    return run[0] + ((run[1] - run[0]) >> 1)


def center(run):
    return run[2] - 72


def cut_carriers(seed, count, samples, n_data):
    """Carriers at 3 dB whose first S rises across the end of the hold-off.

    For each chosen carrier the first run after the hold-off opens 1 to 63
    samples after n = 1,023, so it looks whole, and the middle of the run lies at least
    32 samples after the center of the plateau. Such a run gives no
    detection, and the expected one is the run of the next S.
    """
    threshold = 0x6000 / 65536.0
    frame = (n_data + 2) * SYM
    chosen = []
    candidate = seed * 1000
    while len(chosen) < count:
        candidate += 1
        if candidate > seed * 1000 + 5000:
            raise SystemExit("no cut plateau among 5,000 candidates")
        rng = np.random.default_rng(candidate)
        cfo = float(rng.uniform(-4.0, 4.0))
        pre = 152 + 8 * int(rng.integers(0, 3))
        x, _ = carrier_signal(candidate, samples, cfo, 3.0, 1, n_data, False, pre)
        runs = detector_runs(x, threshold)
        if not runs or not 1023 < runs[0][0] < 1023 + 64:
            continue
        late = middle(runs[0]) - (pre + 1087)
        second = [run for run in runs if abs(center(run) - (pre + frame + 1087)) < 256]
        if late < 32 or len(second) != 1:
            continue
        chosen.append((candidate, cfo, pre, x, center(second[0]) + 153, late, runs[0][0]))
    return chosen


def strong_head_carriers(seed, samples, n_data):
    """Noiseless carriers, flat and two-ray, whose first S follows data 15, 20 and 23 dB stronger
    than S.

    The run of such an S opens late on the slope, where P still holds products of the strong
    data with S. For every level and offset the candidate whose P at the first sample of its
    run is turned furthest from the true angle is kept, so the start value of the filtered
    correlation is tested where it is furthest off.
    """
    threshold = 0x6000 / 65536.0
    rounds = []
    for level, (head_db, two_ray, offsets) in enumerate(HEAD_ROUNDS):
        row = []
        for c, cfo in enumerate(offsets):
            frac, _ = split(cfo)
            best = None
            for candidate in range(STRONG_CANDIDATES):
                cand_seed = seed * 1000 + 100 + 100 * level + 32 * c + candidate
                x, pre = carrier_signal(cand_seed, samples, cfo, None, 2, n_data, two_ray,
                                        head_db=head_db)
                runs = detector_runs(x, threshold)
                if not runs:
                    continue
                first = runs[0][0]
                r = x / 16.0
                p = np.sum(r[first - 511:first + 1] * np.conj(r[first - 1023:first - 511]))
                err = abs((np.angle(p) / np.pi - frac + 1.0) % 2.0 - 1.0)
                if best is None or err > best[0]:
                    best = (err, cand_seed, first - (pre + 1087))
            if best is None:
                raise SystemExit(f"no run among the candidates at {head_db} dB")
            channel = "two-ray" if two_ray else "flat"
            print(f"strong head: {head_db:.0f} dB {channel} carrier {c} seed {best[1]} "
                  f"offset {cfo:.4f}, "
                  f"run opens {-best[2]} samples before the centre, angle of P there "
                  f"{best[0]:.4f} spacings off")
            row.append((best[1], cfo, two_ray, head_db))
        rounds.append(row)
    return rounds


def quantize(x):
    re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return re, im


def split(cfo):
    frac = (cfo + 1.0) % 2.0 - 1.0
    return frac, int(round(cfo - frac))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=["directed", "campaign", "cut", "restart", "checks"],
                        required=True)
    parser.add_argument("--trials", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    plan = []
    if args.mode == "directed":
        samples = 16 * SYM
        # cfo, snr, two-ray, fail_limit, frame whose R result is missing
        rounds = [
            [(0.0, None, False, 3, -1), (3.0, 30.0, False, 3, -1), (-3.0, 30.0, False, 3, -1),
             (4.0, None, False, 3, -1)],
            [(-4.0, 30.0, False, 3, -1), (0.3, 30.0, True, 3, -1), (-1.7, None, False, 3, -1),
             (2.5, 20.0, True, 3, -1)],
            # missing R result in acquire, fail limits 1 and 0, missing R result in track
            [(1.0, 30.0, False, 3, 0), (-2.0, 30.0, False, 1, -1), (2.0, 30.0, False, 2, 1),
             (-0.6, 30.0, False, 0, -1)],
            # missing R result in track with fail_limit 1, after passed checks
            [(0.5, 30.0, False, 1, 1), (-3.5, 30.0, True, 1, -1), (3.6, None, False, 2, -1),
             (-1.2, 30.0, False, 0, -1)],
        ]
        # Data 10 to 23 dB stronger than S comes before the first S, so the run opens late on the
        # slope. A filter started at the full first power put carriers 0, 1 and 3 147 to 185
        # samples early.
        heads = [[0.0] * 4] * len(rounds) + [[23.0, 16.0, 10.0, 20.0]]
        rounds.append([(0.0, None, False, 3, -1), (1.5, 30.0, False, 3, -1),
                       (-2.5, None, False, 3, -1), (3.0, None, False, 3, -1)])
        for index, cfos in enumerate(rounds):
            plan.append([(args.seed * 1000 + index * 4 + c, cfo, snr, 2, 4, ray, limit, withhold,
                          heads[index][c])
                         for c, (cfo, snr, ray, limit, withhold) in enumerate(cfos)])
        for row in strong_head_carriers(args.seed, samples, 4):
            plan.append([(seed, cfo, None, 2, 4, two_ray, 3, -1, head_db)
                         for seed, cfo, two_ray, head_db in row])
    elif args.mode == "restart":
        samples = 18 * SYM
        cfos = [(0.0, False), (1.5, False), (-2.5, True), (3.0, False)]
        plan.append([(args.seed * 1000 + 40 + c, cfo, 30.0, 1, 4, ray, 3, -1, 0.0)
                     for c, (cfo, ray) in enumerate(cfos)])
    elif args.mode == "checks":
        # R of frame 3 is checked in the trial at any length of the data before the first S
        samples = 25 * SYM
        for index, row in enumerate(CHECK_ROUNDS):
            plan.append([("checks", args.seed * 1000 + 60 + index * 4 + c, cfo, limit, case)
                         for c, (cfo, limit, case) in enumerate(row)])
    elif args.mode == "cut":
        samples = 11 * SYM
        chosen = cut_carriers(args.seed, 4, samples, 4)
        plan.append([("cut",) + chosen[c] for c in range(4)])
    else:
        samples = 7600
        rng = np.random.default_rng(args.seed)
        for index in range(args.trials // 4):
            row = []
            for c in range(4):
                trial = index * 4 + c
                cfo = float(rng.uniform(-4.0, 4.0))
                if trial % 40 == 0:
                    cfo = 4.0
                elif trial % 40 == 1:
                    cfo = -4.0
                row.append((args.seed * 100000 + trial, cfo, 3.0, 1, 4, trial % 2 == 1, 3, -1, 0.0))
            plan.append(row)

    clocks_per_trial = 4 * samples + 64
    with open(os.path.join(args.out, "samples.hex"), "w", encoding="utf-8") as hexfile, \
            open(os.path.join(args.out, "trials.txt"), "w", encoding="utf-8") as table, \
            open(os.path.join(args.out, "expect.txt"), "w", encoding="utf-8") as expect, \
            open(os.path.join(args.out, "checks.txt"), "w", encoding="utf-8") as checks:
        for index, row in enumerate(plan):
            streams = []
            for c, entry in enumerate(row):
                if entry[0] == "cut":
                    _, seed, cfo, pre, x, r_start, late, cut_first = entry
                    snr, frames, n_data, ray, limit, withhold = 3.0, 1, 4, False, 3, -1
                    expect.write(f"{index} {c} {r_start} {late} {cut_first}\n")
                    print(f"cut plateau: trial {index} carrier {c} seed {seed} S at {pre}, "
                          f"first eligible sample {cut_first}, middle {late} samples late, "
                          f"expected R window at {r_start}")
                elif entry[0] == "checks":
                    _, seed, cfo, limit, case = entry
                    snr, frames, n_data, ray, withhold = 30.0, 1, 4, False, -1
                    pre = int(np.random.default_rng(seed).integers(1100, 2253))
                    frame = (n_data + 2) * SYM
                    step, fades = None, ()
                    if case == 0:
                        step = (pre + frame, CHECK_STEP)
                    elif case == 1:
                        fades = ((pre + frame, pre + 2 * frame),)
                    else:
                        fades = tuple((pre + k * frame, pre + k * frame + SYM)
                                      for k in range(1, samples // frame + 1))
                    x, _ = carrier_signal(seed, samples, cfo, snr, frames, n_data, ray, pre,
                                          step=step, fades=fades)
                    checks.write(f"{index} {c} {case} 1\n")
                else:
                    seed, cfo, snr, frames, n_data, ray, limit, withhold, head_db = entry
                    x, pre = carrier_signal(seed, samples, cfo, snr, frames, n_data, ray,
                                            head_db=head_db)
                streams.append(quantize(x))
                frac, q = split(cfo)
                tol = OFFSET_TOL_NOISELESS if snr is None else OFFSET_TOL
                table.write(f"{index} {c} {index * clocks_per_trial} {samples} {pre} "
                            f"{cfo:.6f} {frac:.6f} {q} {n_data} {seed} {limit} {withhold} {tol}\n")
            lines = ["00000000"] * 64
            for n in range(samples):
                for c in range(4):
                    re, im = streams[c][0][n], streams[c][1][n]
                    lines.append(f"{re & 0xffff:04x}{im & 0xffff:04x}")
            hexfile.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
