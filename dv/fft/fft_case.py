#!/usr/bin/env python3
"""Generates one iw_fft scenario, runs the testbench and checks its log.

Expected bins come from numpy.fft and from the bit-exact model in
dv/model/iwmodel/fft.py. Buffer acceptance, latency, bin-shift latching and
restart rules follow doc/fft.rst.
"""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.environ.get("IW_ROOT", os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from iwmodel import fft as fft_model  # noqa: E402

N = 1024
CARRIERS = 4
KIND_S, KIND_R, KIND_D = 0, 1, 2
READY_DELAY = 2          # tag.last on sym_i to buffer ready
START_DELAY = 1          # ready to address 0 read, idle transform
LATENCY = 2088           # address 0 read to v = -4 on bin_o
SHIFT_LEAD = 3           # bin_shift_i sampled to v = -4 on bin_o
MAX_WAIT = 3 * N
BINS = 777
ACTIVE = np.r_[1:385, 386:770]   # v = 0 .. 768 without DC, as indices into v + 4


class Stim:
    def __init__(self):
        self.events = []          # (cycle, order, text)
        self.samples = {}         # cycle -> (carrier, first, last, kind, epoch, ident, offset, re, im)
        self.restarts = []        # (cycle, carrier, epoch)
        self.shifts = []          # (cycle, carrier, value)
        self.symbols = {}         # (carrier, ident) -> complex samples

    def sample(self, cycle, carrier, first, last, kind, epoch, ident, offset, value):
        if cycle in self.samples:
            raise ValueError(f"two samples in clock {cycle}")
        re = int(np.real(value))
        im = int(np.imag(value))
        self.samples[cycle] = (carrier, first, last, kind, epoch, ident, offset, re, im)

    def symbol(self, carrier, start, period_clocks, kind, epoch, ident, offset, data, count=N):
        """count < N cuts the symbol short, as a restart would."""
        self.symbols[(carrier, ident)] = data
        for n in range(count):
            self.sample(start + n * period_clocks, carrier, int(n == 0), int(n == N - 1), kind, epoch,
                        ident, offset, data[n])
        return start + (count - 1) * period_clocks

    def restart(self, cycle, carrier, epoch):
        self.restarts.append((cycle, carrier, epoch))

    def shift(self, cycle, carrier, value):
        self.shifts.append((cycle, carrier, value))

    def write(self, path, end):
        lines = []
        for cycle, carrier, epoch in self.restarts:
            lines.append((cycle, 0, f"R {cycle} {carrier} {epoch}"))
        for cycle, carrier, value in self.shifts:
            lines.append((cycle, 1, f"S {cycle} {carrier} {value}"))
        for cycle, (carrier, first, last, kind, epoch, ident, offset, re, im) in self.samples.items():
            lines.append((cycle, 2, f"I {cycle} {carrier} {first} {last} {kind} {epoch} {ident >> 8} "
                                    f"{ident & 0xff} {offset} {re} {im}"))
        lines.sort()
        lines.append((end, 3, f"E {end}"))
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(text for _, _, text in lines) + "\n")
        return end


def clip16(values):
    return np.clip(np.round(values), -32768, 32767)


def ofdm(rng, rms):
    spectrum = np.zeros(N, complex)
    k = np.r_[1:385, N - 384:N]
    spectrum[k] = (rng.choice([-1, 1], k.size) + 1j * rng.choice([-1, 1], k.size)) / np.sqrt(2)
    x = np.fft.ifft(spectrum) * N / np.sqrt(k.size) * rms
    return clip16(x.real) + 1j * clip16(x.imag)


def tone(rng, amplitude, k):
    n = np.arange(N)
    x = amplitude * np.exp(2j * np.pi * (k * n / N + rng.random()))
    return clip16(x.real) + 1j * clip16(x.imag)


def uniform(rng, peak):
    return rng.integers(-peak, peak + 1, N) + 1j * rng.integers(-peak, peak + 1, N)


# scenarios

def scenario_transform(rng, stim):
    """Tones across every bin range, OFDM and full-scale symbols on four carriers."""
    tone_bins = [0, 1, 2, 7, 100, 255, 383, 384, 385, 386, 511, 512, 513, 600, 638, 639, 640, 641,
                 700, 900, 1000, 1022, 1023]
    shapes = [("tone", k) for k in tone_bins] + [("ofdm", 0)] * 8 + [("uniform", 0)] * 3 + \
             [("fullscale", 3), ("fullscale", 700)]
    shifts = [0, 3, -16, 15]
    for carrier in range(CARRIERS):
        stim.shift(1, carrier, shifts[carrier])
    starts = [40 + carrier + 4 * int(rng.integers(0, 1152)) for carrier in range(CARRIERS)]
    count = (len(shapes) + CARRIERS - 1) // CARRIERS
    ident = 0
    last = 0
    for index in range(count):
        for carrier in range(CARRIERS):
            pick = index * CARRIERS + carrier
            shape, k = shapes[pick % len(shapes)]
            if shape == "tone":
                data = tone(rng, 1000, k)
            elif shape == "ofdm":
                data = ofdm(rng, 2000)
            elif shape == "uniform":
                data = uniform(rng, 32767)
            else:
                data = tone(rng, 32767, k)
            start = starts[carrier] + index * 4 * 1152
            last = max(last, stim.symbol(carrier, start, 4, KIND_D, 0, ident, pick, data))
            ident += 1
    return last


def scenario_sched(rng, stim, symbols=64):
    """Four carriers, first aligned within one clock each, then drifting by slips."""
    starts = [40 + carrier for carrier in range(CARRIERS)]
    ident = 0
    last = 0
    for carrier in range(CARRIERS):
        cycle = starts[carrier]
        for index in range(symbols):
            kind = [KIND_S, KIND_R, KIND_D, KIND_D][index % 4]
            last = max(last, stim.symbol(carrier, cycle, 4, kind, 0, ident, index, ofdm(rng, 2000)))
            ident += 1
            # the first eight stay aligned, then each symbol slips at random
            slip = 0 if index < 8 else int(rng.integers(-1, 2))
            if index == 8:
                slip = int(rng.integers(0, 200))
            cycle += 4 * (1152 + slip)
    return last


def scenario_shift(rng, stim):
    """Bin shift changes before, at and after the latch of a symbol."""
    values = [0, 5, -3, 15, -16, 1, 0, -7, 9, 2, -1, 4]
    cycle = 41
    ident = 0
    last = 0
    stim.shift(1, 1, 0)
    for index, value in enumerate(values):
        last = stim.symbol(1, cycle, 4, KIND_D, 0, ident, index, ofdm(rng, 2000))
        ident += 1
        latch = last + READY_DELAY + START_DELAY + LATENCY - SHIFT_LEAD
        stim.shift(latch + [-1, 0, 1][index % 3], 1, value)
        cycle += 4 * 1152
    return last


def scenario_restart(rng, stim):
    """Carrier 2 restarts mid-symbol and with a symbol queued while the others run."""
    ident = 0
    last = 0
    restart_at = []
    epoch = 0
    cycles = [40 + carrier for carrier in range(CARRIERS)]
    for index in range(14):
        for carrier in range(CARRIERS):
            offset = index
            if carrier == 2 and index in (3, 9):
                # cut the symbol after 500 samples, restart, and keep sending stale samples
                cut = cycles[carrier] + 4 * 499
                stim.symbol(carrier, cycles[carrier], 4, KIND_D, epoch, ident, offset, ofdm(rng, 2000), count=500)
                ident += 1
                epoch = (epoch + 1) % 16
                stim.restart(cut + 2, carrier, epoch)
                restart_at.append(cut + 2)
                for n in range(20):
                    stim.sample(cut + 4 + 4 * n, carrier, 0, 0, KIND_D, (epoch - 1) % 16, ident, 0, 0)
                cycles[carrier] += 4 * 1152
                continue
            if carrier == 2 and index == 6:
                # restart while the last symbol waits behind the other carriers
                end = stim.symbol(carrier, cycles[carrier], 4, KIND_D, epoch, ident, offset, ofdm(rng, 2000))
                ident += 1
                epoch = (epoch + 1) % 16
                stim.restart(end + 7, carrier, epoch)
                restart_at.append(end + 7)
                cycles[carrier] += 4 * 1152
                continue
            end = stim.symbol(carrier, cycles[carrier], 4, [KIND_D, KIND_R][index % 2], epoch if carrier == 2 else 0,
                              ident, offset, ofdm(rng, 2000))
            last = max(last, end)
            ident += 1
            cycles[carrier] += 4 * 1152
    return last


def scenario_drop(rng, stim):
    """Carrier 0 at one sample per clock behind three queued symbols, beyond the specified load."""
    ident = 0
    last = 0
    for carrier in (1, 2, 3):
        last = max(last, stim.symbol(carrier, 41 + carrier - 1, 4, KIND_D, 0, ident, 0, ofdm(rng, 2000)))
        ident += 1
    cycle = last + 1
    for index in range(8):
        kind = [KIND_D, KIND_S, KIND_D, KIND_R][index % 4]
        last = stim.symbol(0, cycle, 1, kind, 0, ident, index, ofdm(rng, 2000))
        ident += 1
        cycle = last + 1
    return last


SCENARIOS = {
    "transform": scenario_transform,
    "sched": scenario_sched,
    "shift": scenario_shift,
    "restart": scenario_restart,
    "drop": scenario_drop,
}


# write side of doc/fft.rst, applied to the stimulus

def completed_symbols(stim):
    epoch = [0] * CARRIERS
    restart_cycles = {}
    for cycle, carrier, new_epoch in stim.restarts:
        restart_cycles.setdefault(carrier, set()).add(cycle)
    events = sorted([(c, 0, ("R", car, e)) for c, car, e in stim.restarts] +
                    [(c, 1, ("I",) + s) for c, s in stim.samples.items()])
    filling = [None] * CARRIERS
    done = []
    for cycle, _, event in events:
        if event[0] == "R":
            _, carrier, new_epoch = event
            epoch[carrier] = new_epoch
            filling[carrier] = None
            continue
        _, carrier, first, last, kind, sample_epoch, ident, offset, re, im = event
        blocked = restart_cycles.get(carrier, set()) & {cycle, cycle + 1}
        if sample_epoch != epoch[carrier] or blocked:
            continue
        if first:
            filling[carrier] = {"ident": ident, "count": 0, "kind": kind, "epoch": sample_epoch,
                                "offset": offset}
        if filling[carrier] is None:
            continue
        entry = filling[carrier]
        entry["count"] += 1
        if entry["count"] == N:
            if last:
                done.append(dict(entry, carrier=carrier, last_cycle=cycle))
            filling[carrier] = None
        elif last:
            filling[carrier] = None
    return done


def shift_at(stim, carrier, cycle):
    value = 0
    for at, car, new in sorted(stim.shifts):
        if car == carrier and at <= cycle:
            value = new
    return value


def check(stim, log_path, scenario):
    failures = []
    outputs = []
    drops = []
    current = None
    with open(log_path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "B":
                values = [int(v) for v in fields[1:]]
                cycle, carrier, epoch, kind, frame, index, offset, shift, first, last, v, re, im = values
                if first:
                    if current is not None:
                        failures.append(f"symbol at {current['cycle']} cut short")
                    current = {"cycle": cycle, "carrier": carrier, "epoch": epoch, "kind": kind,
                               "ident": frame * 256 + index, "offset": offset, "shift": shift,
                               "v": [], "data": [], "cycles": [], "last": []}
                if current is None:
                    failures.append(f"bin without first at {cycle}")
                    continue
                tag = (carrier, epoch, kind, frame * 256 + index, offset, shift)
                if tag != (current["carrier"], current["epoch"], current["kind"], current["ident"],
                           current["offset"], current["shift"]):
                    failures.append(f"tag changes inside symbol at {cycle}")
                current["v"].append(v)
                current["data"].append(complex(re, im))
                current["cycles"].append(cycle)
                current["last"].append(last)
                if last:
                    outputs.append(current)
                    current = None
            elif fields[0] == "D":
                cycle, carrier, drop, drop_data = (int(v) for v in fields[1:])
                drops.append((cycle, carrier, drop, drop_data))
            else:
                failures.append(f"unparsed log line {line.strip()}")
    if current is not None:
        failures.append("log ends inside a symbol")

    completed = completed_symbols(stim)
    by_key = {(s["carrier"], s["ident"]): s for s in completed}
    seen = set()
    errors_num = []
    errors_sig = []
    exact_bad = 0
    saturated = 0
    worst_wait = 0
    previous_ready = -1
    previous_first = None
    for out in outputs:
        key = (out["carrier"], out["ident"])
        if key in seen:
            failures.append(f"symbol {key} delivered twice")
        seen.add(key)
        if key not in by_key:
            failures.append(f"symbol {key} delivered but never completed")
            continue
        sym = by_key[key]
        sym["out"] = out
        v = np.array(out["v"])
        cycles = np.array(out["cycles"])
        if len(v) != BINS or not np.array_equal(v, np.arange(-4, 773)) or \
                not np.array_equal(cycles, cycles[0] + np.arange(BINS)) or out["last"][-1] != 1:
            failures.append(f"symbol {key} does not have 777 consecutive bins")
            continue
        if out["epoch"] != sym["epoch"] or out["kind"] != sym["kind"] or out["offset"] != sym["offset"]:
            failures.append(f"symbol {key} tag fields differ")
        expected_shift = shift_at(stim, out["carrier"], out["cycle"] - SHIFT_LEAD)
        if out["shift"] != expected_shift:
            failures.append(f"symbol {key} bin shift {out['shift']}, expected {expected_shift}")
        ready = sym["last_cycle"] + READY_DELAY
        start = out["cycle"] - LATENCY
        wait = start - ready
        worst_wait = max(worst_wait, wait)
        if wait < START_DELAY or wait > MAX_WAIT:
            failures.append(f"symbol {key} waited {wait} clocks")
        if previous_first is not None and out["cycle"] - previous_first < N:
            failures.append(f"symbols {key} closer than {N} clocks")
        previous_first = out["cycle"]
        if ready < previous_ready:
            failures.append(f"symbol {key} overtook an older one")
        previous_ready = ready
        # expected bins
        x = stim.symbols[key]
        q = out["shift"]
        index = (np.arange(-4, 773) - 384 + q) % N
        reference = np.fft.fft(x)[index] / 32
        got = np.array(out["data"])
        model_re, model_im = fft_model.transform(x.real.astype(np.int64), x.imag.astype(np.int64))
        model = (model_re + 1j * model_im)[index]
        if not np.array_equal(got, model):
            exact_bad += 1
        full = np.fft.fft(x) / 32
        saturating = np.max(np.abs(np.r_[full.real, full.imag])) > 32000
        if saturating:
            # beyond the scaling limit only the bit-exact model applies
            saturated += 1
        else:
            errors_num.append(np.sum(np.abs(got - reference) ** 2))
            errors_sig.append(np.sum(np.abs(full) ** 2))

    # completed symbols that did not come out
    restarts = sorted(stim.restarts)
    dropped = {}
    for cycle, carrier, drop, drop_data in drops:
        dropped.setdefault(carrier, []).append((cycle, drop, drop_data))
    drop_count = 0
    for sym in completed:
        if "out" in sym:
            later = [c for c, car, _ in restarts if car == sym["carrier"] and c > sym["last_cycle"]]
            if later and sym["out"]["cycle"] - LATENCY > later[0]:
                failures.append(f"symbol {(sym['carrier'], sym['ident'])} read after its restart")
            continue
        match = [d for d in dropped.get(sym["carrier"], []) if d[0] == sym["last_cycle"] + READY_DELAY]
        if match:
            drop_count += 1
            _, drop, drop_data = match[0]
            if not drop or drop_data != int(sym["kind"] == KIND_D):
                failures.append(f"symbol {(sym['carrier'], sym['ident'])} drop flags {drop} {drop_data}")
            dropped[sym["carrier"]].remove(match[0])
            continue
        later = [c for c, car, _ in restarts if car == sym["carrier"] and c > sym["last_cycle"]]
        if later and later[0] <= sym["last_cycle"] + READY_DELAY + MAX_WAIT:
            continue
        failures.append(f"symbol {(sym['carrier'], sym['ident'])} lost")
    for carrier, left in dropped.items():
        for entry in left:
            failures.append(f"unexpected drop pulse carrier {carrier} at {entry[0]}")

    print(f"MEASURED fft-{scenario} symbols_completed {len(completed)}")
    print(f"MEASURED fft-{scenario} symbols_delivered {len(outputs)}")
    print(f"MEASURED fft-{scenario} symbols_dropped {drop_count}")
    print(f"MEASURED fft-{scenario} worst_wait_clocks {worst_wait}")
    if errors_sig:
        error_db = 10 * np.log10(sum(errors_num) / sum(errors_sig))
        worst_db = max(10 * np.log10((n + 1e-9) / s) for n, s in zip(errors_num, errors_sig))
        print(f"MEASURED fft-{scenario} error_vs_numpy_db {error_db:.1f}")
        print(f"MEASURED fft-{scenario} worst_symbol_error_vs_numpy_db {worst_db:.1f}")
        if worst_db > -60:
            failures.append(f"error against numpy.fft {worst_db:.1f} dB above -60 dB")
    print(f"MEASURED fft-{scenario} symbols_beyond_scaling_limit {saturated}")
    print(f"MEASURED fft-{scenario} symbols_not_bit_exact_with_model {exact_bad}")
    if exact_bad:
        failures.append(f"{exact_bad} symbols differ from the bit-exact model")
    return failures, len(outputs), drop_count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusarg", action="append", default=[], help="passed on to the simulation")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    stim = Stim()
    last = SCENARIOS[args.scenario](rng, stim)
    end = last + 4 * N + LATENCY + 2000
    stim_path = os.path.join(args.work, "stim.txt")
    log_path = os.path.join(args.work, "bins.txt")
    stim.write(stim_path, end)
    if os.path.exists(log_path):
        os.remove(log_path)
    run = subprocess.run([args.sim, "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
                          f"+stim={stim_path}", f"+out={log_path}", f"+watchdog={end + 10}"]
                         + args.plusarg, capture_output=True, text=True, timeout=600, check=False)
    sys.stdout.write(run.stdout)
    sys.stdout.write(run.stderr)
    with open(os.path.join(args.work, "sim.log"), "w", encoding="utf-8") as handle:
        handle.write(run.stdout + run.stderr)
    failures = []
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr or "FAIL" in run.stdout:
        failures.append(f"simulation failed, exit code {run.returncode}")
    if not os.path.exists(log_path):
        failures.append("no bin log")
        delivered = drops = 0
    else:
        found, delivered, drops = check(stim, log_path, args.scenario)
        failures += found
    if delivered == 0:
        failures.append("no symbol delivered")
    if args.scenario == "drop" and drops == 0:
        failures.append("no drop in the overload")
    if args.scenario != "drop" and drops:
        failures.append("drops within the specified load")
    for failure in failures[:20]:
        print(f"fft-{args.scenario}: {failure}")
    print(f"RESULT fft-{args.scenario} {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
