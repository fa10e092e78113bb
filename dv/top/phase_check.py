#!/usr/bin/env python3
"""Sample instants, validity and delay of every carrier's stream against the interface chapter.

The constants are read from the chapter's Carrier sample timing section. The expected samples
are the carriers' filter chains in double precision (the allpass stages of the front-end
chapter without quantizers, the NCO phase and the DDC halfbands), taken at the stated ADC
indices. Gaussian tone bursts then give the delay of each chain, compared with 196 + tau(f_c).
"""
import argparse
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from iwmodel import ddc  # noqa: E402  pylint: disable=wrong-import-position
from iwmodel import fe  # noqa: E402  pylint: disable=wrong-import-position

DOC = os.path.join(ROOT, "doc", "interface.rst")
FS = 307.2e6
UNIT = FS / 2 ** 32
CARRIERS = 4
KIND_NAMES = {"LP": fe.LOWPASS, "BP": fe.BANDPASS, "HP": fe.HIGHPASS}
HALF_BAND = 7.2e6
HB = [[c / 2 ** fe.COEF_BITS for c in branch] for branch in fe.HALFBAND]
BP = [[c / 2 ** fe.COEF_BITS for c in branch] for branch in fe.FOURTHBAND]

CLOCKS = 14400
GARBAGE_LINES = 2
# 16 x the complex envelope, 8 for the stream format and 2 for the real input
STREAM_GAIN = 16.0
NMSE_LIMIT_DB = -50.0
# a comparison that passes one phase away as well would not test the phase
NEIGHBOR_FLOOR_DB = -30.0
DELAY_TOLERANCE = 0.25
BURST_SIGMA = 512.0
BURST_LEVEL = 400.0
NOISE_LEVEL = 90.0
TAPER = 64

# register map of the interface chapter
CARRIER_BASE = 0x100
CARRIER_STRIDE = 0x100
OFF_CTRL = 0x00
OFF_CENTER_FREQ = 0x04
OFF_DETECT = 0x0C
OFF_APPLY = 0x18
# highest threshold, so that nothing in the stimulus is taken for a frame and no restart is requested
DETECT_NONE = 0x0003FFFF

# configuration changes (write clock of APPLY, carrier, center in Hz or None to keep it)
INITIAL = {0: 20.0e6, 1: 76.8e6, 2: 50.0e6, 3: 103.0e6}
INITIAL_APPLY = {0: 60, 1: 62, 2: 64, 3: 67}
CHANGES = [(4798, 1, 130.0e6), (4811, 2, None), (9603, 3, 90.0e6), (9650, 0, None)]
# bursts and noise alternate; each burst window holds one burst per carrier at its center
BURST_WINDOWS = [(3300, 4700, 4000), (8000, 9500, 8750), (12800, 14300, 13550)]
NOISE_CENTERS = (20.0e6, 50.0e6, 76.8e6, 90.0e6, 103.0e6, 130.0e6)


def word(freq):
    return int(round(freq / UNIT)) & 0xFFFFFFFF


class Statement:
    """Numbers of the Carrier sample timing section."""

    def __init__(self, path):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        start = text.find("Carrier sample timing\n---")
        if start < 0:
            raise ValueError("no Carrier sample timing section")
        end = text.find("\nRegisters\n---", start)
        section = text[start:end]
        flat = " ".join(section.split())

        def number(pattern, name):
            match = re.search(pattern, flat)
            if not match:
                raise ValueError(f"{name} not found in the section")
            return int(match.group(1))

        self.index_offset = -number(r"N_c\(j\) = 16 j \+ 4 c - (\d+)", "N_c(j)")
        self.valid_after = number(r"t \+ (\d+) <= 4 j \+ c", "validity after a restart")
        self.nco_lag = number(r"nco_word \(n - t - (\d+)\) mod 2\^32", "NCO phase")
        self.stage2_skip = -number(r"U\[m\], m >= 2 \(t - (\d+)\)", "stage-2 input boundary")
        self.ddc_delay = number(r"delay the stream by exactly (\d+) ADC samples", "DDC delay")
        self.ddc_entry = number(r"z\[r\] enters the DDC in clock r \+ (\d+)", "DDC input clock")
        self.phases = {}
        for c, clock, index, phase in re.findall(
                r"\* - (\d)\s+- (4 j(?: \+ \d)?)\s+- (16 j - \d+)\s+- (\d+)", section):
            self.phases[int(c)] = (clock, index, int(phase))
        if sorted(self.phases) != list(range(CARRIERS)):
            raise ValueError("phase table does not list carriers 0 to 3")
        self.delays = []
        for row in re.findall(r"\* - ([\d.]+)\s+- (\w\w), (\w\w)\s+- ([\d.]+)\s+- ([\d.]+)\s+"
                              r"- ([\d.]+) to ([\d.]+)\s+- ([\d.]+)", section):
            center = float(row[0]) * 1e6
            kinds = (KIND_NAMES[row[1]], KIND_NAMES[row[2]])
            self.delays.append((center, kinds, [float(v) for v in row[3:]]))
        if not self.delays:
            raise ValueError("delay table not found")

    def index(self, clock):
        """ADC index of the sample formed in a clock (N_c(j) with clock = 4 j + c)."""
        return 4 * clock + self.index_offset


# double-precision chain of the statement

def stage_response(kind, freqs, rate):
    freqs = np.asarray(freqs, dtype=float)
    if kind == fe.BANDPASS:
        return fe.bandpass_response(BP, freqs, rate)
    return fe.halfband_response(HB, freqs, rate, kind == fe.HIGHPASS)


def group_delay(kind, freqs, rate, step=1e3):
    """Group delay in input samples of one stage."""
    freqs = np.asarray(freqs, dtype=float)
    turn = stage_response(kind, freqs + step, rate) * np.conj(stage_response(kind, freqs - step, rate))
    return -np.angle(turn) / (2 * np.pi * 2 * step) * rate


def stage2_frequency(kind1, freq):
    if kind1 == fe.BANDPASS:
        return freq - FS / 8
    if kind1 == fe.HIGHPASS:
        return FS / 2 - freq
    return freq


def chain_tau(plan, freqs):
    """tau(f) = tau1(f) + 2 tau2(g) in ADC samples."""
    freqs = np.asarray(freqs, dtype=float)
    return (group_delay(plan[2], freqs, FS)
            + 2 * group_delay(plan[3], stage2_frequency(plan[2], freqs), FS / 2))


def delay_row(center):
    plan = fe.plan_word(1, word(center))
    offsets = np.linspace(-HALF_BAND, HALF_BAND, 2881)
    tau = chain_tau(plan, center + offsets)
    mean = float(np.trapezoid(tau, offsets) / (2 * HALF_BAND))
    return plan, float(chain_tau(plan, [center])[0]), mean, float(tau.min()), float(tau.max())


class Chain:
    """Stream of one carrier from one restart, in double precision, indexed by DDC input clock."""

    def __init__(self, first, plan, restart, statement):
        u = np.array(first[plan[2]], dtype=float)
        u[:max(0, 2 * (restart + statement.stage2_skip))] = 0.0
        z = fe.direct_decimator(u, plan[3], BP if plan[3] == fe.BANDPASS else HB)
        clocks = np.arange(len(z)) + statement.ddc_entry
        phase = (plan[5] * (clocks - restart - statement.nco_lag)) % (1 << 32)
        mixed = z * np.exp(-2j * np.pi * phase / 2 ** 32)
        if plan[4]:
            mixed = np.conj(mixed)
        hb1 = np.array(ddc.HB1, dtype=float)
        hb2 = np.array(ddc.HB2, dtype=float)
        self.y1 = np.convolve(mixed, hb1 / hb1.sum())[:len(mixed)]
        self.hb2 = hb2 / hb2.sum()

    def at(self, indices):
        """Samples at ADC indices (multiples of 4), where z[r] is taken at 4 r."""
        rows = np.asarray(indices) // 4
        taps = 2 * np.arange(len(self.hb2))
        positions = rows[:, None] - taps[None, :]
        values = np.where(positions >= 0, self.y1[np.clip(positions, 0, None)], 0.0)
        return STREAM_GAIN * values @ self.hb2


# stimulus

def make_stimulus(rng):
    n = np.arange(4 * CLOCKS, dtype=float)
    spectrum = np.zeros(n.size, dtype=complex)
    freqs = np.fft.fftfreq(n.size, 1 / FS)
    for center in NOISE_CENTERS:
        inside = np.abs(freqs - center) <= 7.0e6
        spectrum[inside] = rng.standard_normal(inside.sum()) + 1j * rng.standard_normal(inside.sum())
    noise = np.real(np.fft.ifft(spectrum))
    noise *= NOISE_LEVEL * np.sqrt(len(NOISE_CENTERS)) / np.std(noise)

    # noise off in the burst windows, with raised-cosine edges
    gate = np.ones(n.size)
    ramp = 0.5 - 0.5 * np.cos(np.pi * np.arange(4 * TAPER) / (4 * TAPER))
    for low, high, _ in BURST_WINDOWS:
        a, b = 4 * low, min(4 * high, n.size)
        gate[a:b] = 0.0
        gate[a - ramp.size:a] = ramp[::-1]
        if b < n.size:
            gate[b:b + ramp.size] = ramp[:n.size - b]
    x = noise * gate

    bursts = []
    for window, (_, _, middle) in enumerate(BURST_WINDOWS):
        for c in range(CARRIERS):
            center = center_at(c, 4 * middle)
            n0 = 4 * middle + c + 0.25 * window
            envelope = np.exp(-0.5 * ((n - n0) / BURST_SIGMA) ** 2)
            x = x + BURST_LEVEL * envelope * np.cos(2 * np.pi * center / FS * (n - n0) + rng.uniform(0, 6.3))
            bursts.append((c, center, n0))
    adc = np.clip(np.round(x), -2048, 2047).astype(np.int64)
    return adc, bursts


def center_at(carrier, index):
    center = INITIAL[carrier]
    for clock, c, new in CHANGES:
        if c == carrier and new is not None and 4 * clock < index:
            center = new
    return center


def writes():
    """APB writes as (completion clock, address, data), and the APPLY clocks per carrier."""
    out = []
    clock = 20
    for c in range(CARRIERS):
        base = CARRIER_BASE + CARRIER_STRIDE * c
        for offset, value in ((OFF_CENTER_FREQ, word(INITIAL[c])), (OFF_DETECT, DETECT_NONE),
                              (OFF_CTRL, 1)):
            out.append((clock, base + offset, value))
            clock += 2
    applies = {c: [] for c in range(CARRIERS)}
    centers = {c: [] for c in range(CARRIERS)}
    for c in range(CARRIERS):
        out.append((INITIAL_APPLY[c], CARRIER_BASE + CARRIER_STRIDE * c + OFF_APPLY, 1))
        applies[c].append(INITIAL_APPLY[c])
        centers[c].append(INITIAL[c])
    for clock, c, center in CHANGES:
        base = CARRIER_BASE + CARRIER_STRIDE * c
        if center is not None:
            out.append((clock - 2, base + OFF_CENTER_FREQ, word(center)))
        out.append((clock, base + OFF_APPLY, 1))
        applies[c].append(clock)
        centers[c].append(center if center is not None else centers[c][-1])
    return sorted(out), applies, centers


def write_files(folder, adc, rng, write_list):
    with open(os.path.join(folder, "adc.hex"), "w", encoding="utf-8") as handle:
        handle.write(f"{CLOCKS}\n")
        lines = [rng.integers(-2048, 2048, 4) for _ in range(GARBAGE_LINES)] + list(adc.reshape(-1, 4))
        for lanes in lines:
            handle.write("".join(f"{int(v) & 0xFFF:03x}" for v in lanes[::-1]) + "\n")
    with open(os.path.join(folder, "writes.txt"), "w", encoding="utf-8") as handle:
        for clock, addr, data in write_list:
            handle.write(f"{clock} {addr:03x} {data:08x}\n")


def read_samples(path):
    samples = {}
    done = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "sample":
                clock, carrier, re_part, im_part = (int(v) for v in fields[1:])
                samples[clock] = (carrier, complex(re_part, im_part))
            elif fields[0] == "write":
                done.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
            else:
                raise ValueError(f"unparsed line: {line.strip()}")
    return samples, done


def gaussian_peak(indices, values):
    """Peak of a Gaussian envelope from a parabola through the log magnitude."""
    magnitude = np.abs(values)
    keep = magnitude >= 0.2 * magnitude.max()
    if keep.sum() < 5:
        return None
    t = indices[keep].astype(float)
    origin = t.mean()
    a, b, _ = np.polyfit(t - origin, np.log(magnitude[keep]), 2)
    return origin - b / (2 * a) if a < 0 else None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    failures = []

    try:
        statement = Statement(DOC)
    except ValueError as error:
        print(f"RESULT test-top-phase FAIL {error}")
        return 1
    print(f"statement: N = 4 clock {statement.index_offset:+d}, valid from restart + {statement.valid_after}, "
          f"NCO phase from restart + {statement.nco_lag}, DDC delay {statement.ddc_delay}")

    # phase table against the index formula
    for c, (clock, index, phase) in sorted(statement.phases.items()):
        expected = (4 * c + statement.index_offset) % 16
        if phase != expected:
            failures.append(f"phase table carrier {c}: {phase}, the formula gives {expected}")

    # delay table against the documented responses
    for center, kinds, figures in statement.delays:
        plan, at_center, mean, low, high = delay_row(center)
        computed = [at_center, mean, low, high, statement.ddc_delay + mean]
        print(f"tau center {center / 1e6:.1f} MHz plan {'LBH'[plan[2]]}{'LBH'[plan[3]]} "
              f"tau(f_c) {at_center:.2f} tau_mean {mean:.2f} band {low:.2f} to {high:.2f} "
              f"D {statement.ddc_delay + mean:.2f}")
        if (plan[2], plan[3]) != kinds:
            failures.append(f"delay table {center / 1e6} MHz names the wrong plan")
        if any(abs(a - b) > 0.0051 for a, b in zip(figures, computed)):
            failures.append(f"delay table {center / 1e6} MHz: {figures}, computed "
                            f"{[round(v, 2) for v in computed]}")

    # stimulus and simulation
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.work, exist_ok=True)
    adc, bursts = make_stimulus(rng)
    write_list, applies, centers = writes()
    write_files(args.work, adc, rng, write_list)
    with open(os.path.join(args.work, "sim.log"), "w", encoding="utf-8") as log:
        rc = subprocess.call([args.sim, f"+dir={args.work}", "+verilator+rand+reset+2",
                              f"+verilator+seed+{args.seed}"], stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(args.work, "sim.log"), encoding="utf-8") as log:
        sim_text = log.read()
    print(sim_text.strip())
    if rc != 0 or "RESULT tb phase PASS" not in sim_text:
        print("RESULT test-top-phase FAIL simulation")
        return 1
    samples, done = read_samples(os.path.join(args.work, "samples.txt"))
    if done != write_list:
        failures.append("the writes did not complete in the clocks asked for")
    failures += check(statement, adc, bursts, samples, applies, centers)

    for failure in failures:
        print(f"ERROR {failure}")
    print(f"RESULT test-top-phase {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


def check(statement, adc, bursts, samples, applies, centers):
    """Failures of the stream against the statement; restarts come one clock after each APPLY,
    since the applies of a carrier are further apart than the hold-off."""
    failures = []
    x = adc.astype(float)
    first = {kind: fe.direct_decimator(x, kind, BP if kind == fe.BANDPASS else HB)
             for kind in (fe.LOWPASS, fe.BANDPASS, fe.HIGHPASS)}
    for c in range(CARRIERS):
        restarts = [clock + 1 for clock in applies[c]]
        mine = {clock: value for clock, value in samples.items() if clock % CARRIERS == c}
        wrong_slot = [clock for clock, (carrier, _) in mine.items() if carrier != c]
        if wrong_slot:
            failures.append(f"carrier {c}: slot field wrong in clock {wrong_slot[0]}")
        early = sorted(t for t in mine if t <= restarts[0])
        if early:
            failures.append(f"carrier {c}: valid sample in clock {early[0]} before its first restart")
        for i, restart in enumerate(restarts):
            last = restarts[i + 1] if i + 1 < len(restarts) else CLOCKS - 1
            plan = fe.plan_word(1, word(centers[c][i]))
            expected = [t for t in range(restart + statement.valid_after, last + 1) if t % CARRIERS == c]
            observed = sorted(t for t in mine if restart < t <= last)
            name = f"carrier {c} restart {restart} ({centers[c][i] / 1e6:.1f} MHz, " \
                   f"{'LBH'[plan[2]]}{'LBH'[plan[3]]})"
            if observed != expected:
                extra = sorted(set(observed) - set(expected))
                missing = sorted(set(expected) - set(observed))
                failures.append(f"{name}: valid clocks differ, first unexpected {extra[:1]}, "
                                f"first missing {missing[:1]}")
            if not expected:
                failures.append(f"{name}: no valid sample expected, the stimulus is too short")
                continue
            print(f"MEASURED first_valid {name} clock {observed[0] if observed else None} "
                  f"after {observed[0] - restart if observed else None} clocks")

            # every valid sample against the chain at the stated index and one phase either side
            chain = Chain(first, plan, restart, statement)
            clocks = np.array([t for t in expected if t in mine])
            design = np.array([mine[t][1] for t in clocks])
            indices = statement.index(clocks)
            power = np.mean(np.abs(design) ** 2)
            errors = {}
            for shift in (-4, 0, 4):
                model = chain.at(indices + shift)
                errors[shift] = 10 * np.log10(np.mean(np.abs(design - model) ** 2) / power)
            print(f"MEASURED nmse_db {name} at N {errors[0]:.1f}, at N - 4 {errors[-4]:.1f}, "
                  f"at N + 4 {errors[4]:.1f} over {len(clocks)} samples")
            if not errors[0] <= NMSE_LIMIT_DB:
                failures.append(f"{name}: samples differ from the chain at N by {errors[0]:.1f} dB")
            if min(errors[-4], errors[4]) < NEIGHBOR_FLOOR_DB:
                failures.append(f"{name}: the neighbouring phase matches too, the stimulus does not test it")

            # delay of the bursts in this run
            low = statement.index(restart + statement.valid_after) + 4 * BURST_SIGMA
            high = statement.index(last) - 4 * BURST_SIGMA - 2 * statement.ddc_delay
            for carrier, center, n0 in bursts:
                if carrier != c or not low < n0 < high:
                    continue
                near = np.abs(indices - n0 - statement.ddc_delay) < 4 * BURST_SIGMA
                measured = gaussian_peak(indices[near], design[near])
                modelled = gaussian_peak(indices[near], chain.at(indices[near]))
                tau = float(chain_tau(plan, [center])[0])
                expected_delay = statement.ddc_delay + tau
                if measured is None:
                    failures.append(f"{name}: no burst peak found")
                    continue
                print(f"MEASURED burst_delay {name} design {measured - n0:.3f} chain {modelled - n0:.3f} "
                      f"stated 196 + tau(f_c) = {expected_delay:.3f} ADC samples")
                if abs(measured - n0 - expected_delay) > DELAY_TOLERANCE:
                    failures.append(f"{name}: burst delay {measured - n0:.3f}, stated {expected_delay:.3f}")
    return failures


if __name__ == "__main__":
    sys.exit(main())
