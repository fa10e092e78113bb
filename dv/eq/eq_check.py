#!/usr/bin/env python3
"""Vectors and checks for the equalizer testbench, from doc/eq.rst and doc/waveform.rst."""
import argparse
import math
import os
import sys
from collections import defaultdict

import numpy as np

NUM_ACTIVE = 768
DC_INDEX = 384
BUFFER = 2048
ADMIT_LIMIT = BUFFER - NUM_ACTIVE
OUTPUT_SLACK = 6
CONT_PILOTS = {9, 81, 129, 177, 228, 276, 324, 363, 405, 444, 492, 540, 591, 639, 687, 759}


def pilot_of(v, m):
    return v % 12 == 1 + 3 * (m % 4) or v in CONT_PILOTS


def log8(x):
    e = x.bit_length() - 1
    return 8 * e + (8 * x >> e) - 8


def reliability(power, noise):
    if power == 0:
        return 0
    if noise == 0:
        return 255
    return min(255, max(1, 64 + log8(power) - log8(noise)))


def exact_out(yr, yi, hr, hi, noise):
    """512 N / D as floats, and D."""
    y = np.asarray(yr, dtype=np.float64) + 1j * np.asarray(yi, dtype=np.float64)
    h = np.asarray(hr, dtype=np.float64) + 1j * np.asarray(hi, dtype=np.float64)
    den = np.abs(h) ** 2 + np.asarray(noise, dtype=np.float64)
    with np.errstate(divide="ignore", invalid="ignore"):
        x = np.where(den > 0, 512.0 * y * np.conj(h) / np.where(den > 0, den, 1.0), 0.0)
    return x, den


def value_errors(got_i, got_q, x, den):
    """Largest distance from the saturated exact value, in output LSB."""
    exp_i = np.clip(x.real, -2048, 2047)
    exp_q = np.clip(x.imag, -2048, 2047)
    err = np.maximum(np.abs(np.asarray(got_i) - exp_i), np.abs(np.asarray(got_q) - exp_q))
    err = np.where(den > 0, err, np.maximum(np.abs(got_i), np.abs(got_q)))
    return err


class Checker:
    def __init__(self):
        self.failures = 0

    def result(self, name, ok, detail=""):
        print(f"RESULT {name} {'PASS' if ok else 'FAIL'}{(' ' + detail) if detail else ''}")
        if not ok:
            self.failures += 1


def gen_mmse(path, seed):
    rng = np.random.default_rng(seed)
    rows = []
    extremes = [-32768, -32767, -1, 0, 1, 32767]
    for yr in (-32768, 32767, 0):
        for hr in extremes:
            for hi in extremes:
                for noise in (0, 1, 0xFFFFFFFF, 12345):
                    rows.append((yr, -yr if yr != -32768 else -32768, hr, hi, noise))
    count = 20000
    hexp = rng.integers(0, 16, count)
    yexp = rng.integers(0, 16, count)
    nexp = rng.integers(0, 33, count)
    for k in range(count):
        ha = 1 << int(hexp[k])
        ya = 1 << int(yexp[k])
        hr, hi = (int(v) for v in rng.integers(-ha, ha, 2))
        yr, yi = (int(v) for v in rng.integers(-ya, ya, 2))
        noise = int(rng.integers(0, 1 << int(nexp[k]))) if nexp[k] < 32 else int(rng.integers(0, 1 << 32))
        rows.append((yr, yi, hr, hi, noise))
    # high-snr and low-snr sweeps for the reliability
    for e in range(0, 31):
        rows.append((1000, -1000, 1 << min(14, e // 2), 0, 1 << e))
        rows.append((1000, 1000, min(32767, 3 << (e // 2)), 1, 7))
    with open(path, "w", encoding="utf-8") as handle:
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")


def check_recip(build, chk):
    data = np.loadtxt(os.path.join(build, "recip_out.txt"), dtype=np.int64, ndmin=2)
    mant = data[:, 0].astype(np.float64)
    recip = data[:, 1].astype(np.float64)
    full = 2 ** 17
    count_ok = data.shape[0] == full
    exact = (2.0 ** 34) / mant
    err = np.abs(recip - exact)
    rel = np.max(err / exact)
    print(f"MEASURED eq reciprocal mantissas tested: {data.shape[0]}")
    print(f"MEASURED eq reciprocal max error: {np.max(err):.3f} LSB of 2^-17, relative {rel:.2e}")
    chk.result("eq-recip", count_ok and np.max(err) <= 4.0,
               f"(limit 4 LSB of 2^-17, mantissas {data.shape[0]} of {full})")


def check_mmse(build, chk):
    vin = np.loadtxt(os.path.join(build, "mmse_in.txt"), dtype=np.int64, ndmin=2)
    vout = np.loadtxt(os.path.join(build, "mmse_out.txt"), dtype=np.int64, ndmin=2)
    if vin.shape[0] != vout.shape[0] or vin.shape[0] == 0:
        chk.result("eq-mmse", False, f"{vout.shape[0]} outputs for {vin.shape[0]} inputs")
        return
    yr, yi, hr, hi, noise = (vin[:, k] for k in range(5))
    x, den = exact_out(yr, yi, hr, hi, noise)
    err = value_errors(vout[:, 0], vout[:, 1], x, den)
    worst = int(np.argmax(err))
    print(f"MEASURED eq mmse vectors: {vin.shape[0]}")
    print(f"MEASURED eq mmse max error: {np.max(err):.3f} LSB (vector {worst})")
    chk.result("eq-mmse", np.max(err) <= 1.0, "(limit 1 LSB of 512 N / D, saturated)")

    power = [int(a) * int(a) + int(b) * int(b) for a, b in zip(hr, hi)]
    expected = np.array([reliability(p, int(n)) for p, n in zip(power, noise)])
    mismatches = int(np.sum(expected != vout[:, 2]))
    print(f"MEASURED eq reliability mismatches: {mismatches} of {vin.shape[0]}")
    chk.result("eq-reliability", mismatches == 0)

    # approximation and monotonicity of the definition itself
    inside = []
    for p, n, r in zip(power, noise, expected):
        if p > 0 and n > 0 and 1 < r < 255:
            inside.append(r - (64 + 8 * math.log2(p / int(n))))
    approx = max(abs(v) for v in inside) if inside else float("nan")
    print(f"MEASURED eq reliability deviation from 64 + 8 log2(P / sigma^2): {approx:.2f} steps")
    chk.result("eq-reliability-approx", approx < 2.0)
    monotonic = True
    values = sorted(set(list(range(0, 3000)) + [int(2 ** (k / 7)) for k in range(7 * 31)]))
    for n in (1, 3, 1000, 123456, 2 ** 31 - 1):
        last = -1
        for p in values:
            r = reliability(p, n)
            if r < last:
                monotonic = False
            last = r
    chk.result("eq-reliability-monotonic", monotonic)


def check_unit(build, chk):
    jobs = []
    epochs = defaultdict(list)
    events = []
    outputs = []
    phases = []
    current = None
    with open(os.path.join(build, "unit.log"), encoding="utf-8") as handle:
        for line in handle:
            f = line.split()
            if not f:
                continue
            kind = f[0]
            if kind == "I":
                cyc, car, ep, first, last, frame, di, v, pilot = (int(x) for x in f[1:10])
                yr, yi, hr, hi = ((int(x, 16) ^ 0x8000) - 0x8000 for x in f[10:14])
                noise = int(f[14], 16)
                if first:
                    if current is not None:
                        chk.result("eq-unit-input", False, f"job without last at {cyc}")
                    current = dict(cycle=cyc, carrier=car, epoch=ep, frame=frame, data_index=di,
                                   res=[])
                current["res"].append((v, pilot, yr, yi, hr, hi, noise))
                if last:
                    jobs.append(current)
                    current = None
            elif kind == "E":
                epochs[int(f[2])].append((int(f[1]), int(f[3])))
            elif kind in "ADVG":
                events.append((int(f[1]), kind, int(f[2])))
            elif kind == "O":
                outputs.append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4])))
            elif kind == "P":
                phases.append((int(f[1]), f[2]))
            else:
                chk.result("eq-unit-log", False, f"unparsed line {line.strip()}")
                return
    if not phases or phases[-1][1] != "end":
        chk.result("eq-unit-log", False, "log incomplete")
        return

    def epoch_at(car, cyc):
        value = 0
        for when, ep in epochs[car]:
            if when <= cyc:
                value = ep
        return value

    def phase_of(cyc):
        name = phases[0][1]
        for when, pname in phases:
            if when <= cyc:
                name = pname
        return name

    by_cycle = defaultdict(list)
    for cyc, kind, car in events:
        by_cycle[cyc].append((kind, car))

    # admission decisions
    ok = True
    admitted = []
    stale = 0
    refused = defaultdict(int)
    admits_seen = 0
    transfers_before = 0
    out_index = 0
    max_held = defaultdict(int)
    for job in jobs:
        cyc, car = job["cycle"], job["carrier"]
        while out_index < len(outputs) and outputs[out_index][0] < cyc:
            out_index += 1
        held = NUM_ACTIVE * admits_seen - out_index
        evs = by_cycle.get(cyc, [])
        got_a = ("A", car) in evs
        got_d = ("D", car) in evs
        current_epoch = epoch_at(car, cyc) == job["epoch"]
        if not current_epoch:
            stale += 1
            if got_a or got_d:
                ok = False
                print(f"ERROR stale job at {cyc} gave an event")
            continue
        if got_a == got_d:
            ok = False
            print(f"ERROR job at {cyc}: admit {got_a} drop {got_d}")
            continue
        phase = phase_of(cyc)
        if got_a:
            if held - OUTPUT_SLACK > ADMIT_LIMIT:
                ok = False
                print(f"ERROR admitted at {cyc} with {held} entries held")
            admitted.append(job)
            admits_seen += 1
            max_held[phase] = max(max_held[phase], held + NUM_ACTIVE)
        else:
            if held <= ADMIT_LIMIT:
                ok = False
                print(f"ERROR refused at {cyc} with only {held} entries held")
            refused[phase] += 1
    chk.result("eq-unit-admission", ok, f"({len(admitted)} admitted, {sum(refused.values())} "
               f"refused, {stale} stale)")
    for phase in sorted(max_held):
        print(f"MEASURED eq {phase} buffer occupancy peak: {max_held[phase]} REs")
    for phase in sorted(set(p for _, p in phases) - {"end"}):
        print(f"MEASURED eq {phase} refused symbols: {refused[phase]}")
    spec_drops = sum(refused[p] for p in refused if p.startswith("spec") or p.startswith("retune"))
    chk.result("eq-unit-no-drop-at-spec-stalls", spec_drops == 0, f"({spec_drops} refused)")
    chk.result("eq-unit-drops-beyond-spec", refused["long-stall"] > 0,
               f"({refused['long-stall']} refused under long stalls)")

    # gap flags expected per carrier
    gap_pending = defaultdict(bool)
    expected_gap = {}
    for cyc in sorted(by_cycle):
        evs = by_cycle[cyc]
        for kind, car in evs:
            if kind == "G":
                gap_pending[car] = True
        for kind, car in evs:
            if kind == "D":
                gap_pending[car] = True
            if kind == "A":
                expected_gap[(cyc, car)] = gap_pending[car]
                gap_pending[car] = False

    # delivered symbols in admission order
    ok_values = True
    ok_tags = True
    worst = 0.0
    symbols = []
    current_out = []
    for item in outputs:
        current_out.append(item)
        if item[3]:
            symbols.append(current_out)
            current_out = []
    whole = not current_out and all(len(s) == NUM_ACTIVE for s in symbols)
    chk.result("eq-unit-whole-symbols", whole and len(symbols) == len(admitted),
               f"({len(symbols)} delivered, {len(admitted)} admitted)")
    delivered_events = sorted((c, car) for c, kind, car in events if kind == "V")
    tlast_events = sorted((s[-1][0], (s[-1][2]) & 3) for s in symbols)
    chk.result("eq-unit-delivered-pulses", delivered_events == tlast_events)
    gap_ok = True
    for job, sym in zip(admitted, symbols):
        res = job["res"]
        yr = np.array([r[2] for r in res])
        yi = np.array([r[3] for r in res])
        hr = np.array([r[4] for r in res])
        hi = np.array([r[5] for r in res])
        noise = np.array([r[6] for r in res])
        x, den = exact_out(yr, yi, hr, hi, noise)
        data = np.array([s[1] for s in sym], dtype=np.int64)
        user = [s[2] for s in sym]
        got_i = ((data & 0xFFF) ^ 0x800) - 0x800
        got_q = (((data >> 12) & 0xFFF) ^ 0x800) - 0x800
        got_rel = (data >> 24) & 0xFF
        err = value_errors(got_i, got_q, x, den)
        worst = max(worst, float(np.max(err)))
        if np.max(err) > 1.0:
            ok_values = False
        exp_rel = [reliability(int(a) ** 2 + int(b) ** 2, int(n)) for a, b, n in zip(hr, hi, noise)]
        if list(got_rel) != exp_rel:
            ok_values = False
        want_gap = expected_gap.get((job["cycle"], job["carrier"]), None)
        for n, u in enumerate(user):
            v = n if n < DC_INDEX else n + 1
            fields = dict(carrier=u & 3, frame=(u >> 2) & 0xFF, data_index=(u >> 10) & 0xFF,
                          v=(u >> 18) & 0x3FF, pilot=(u >> 28) & 1, gap=(u >> 29) & 1)
            if (fields["carrier"] != job["carrier"] or fields["frame"] != job["frame"]
                    or fields["data_index"] != job["data_index"] or fields["v"] != v
                    or fields["pilot"] != int(pilot_of(v, job["data_index"]))):
                ok_tags = False
            if fields["gap"] != int(bool(want_gap)):
                gap_ok = False
        if [s[3] for s in sym] != [0] * (NUM_ACTIVE - 1) + [1]:
            ok_tags = False
    print(f"MEASURED eq unit max value error: {worst:.3f} LSB")
    chk.result("eq-unit-values", ok_values)
    chk.result("eq-unit-tags", ok_tags)
    chk.result("eq-unit-gap-flags", gap_ok)

    # per-carrier order
    order_ok = True
    last_key = {}
    for job in admitted:
        key = job["cycle"]
        if job["carrier"] in last_key and last_key[job["carrier"]] > key:
            order_ok = False
        last_key[job["carrier"]] = key
    chk.result("eq-unit-order", order_ok)

    # retunes: the admitted symbols of the retuned carrier are delivered whole
    retunes = sum(1 for _, pname in phases if pname.startswith("retune"))
    print(f"MEASURED eq retune phases: {retunes}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.mode == "gen":
        gen_mmse(os.path.join(args.build, "mmse_in.txt"), args.seed)
        return 0
    chk = Checker()
    for step in (check_recip, check_mmse, check_unit):
        try:
            step(args.build, chk)
        except (OSError, ValueError, IndexError, KeyError) as exc:
            chk.result(step.__name__.replace("check_", "eq-"), False, f"({exc})")
    print(f"RESULT test-eq {'PASS' if chk.failures == 0 else 'FAIL'}")
    return 1 if chk.failures else 0


if __name__ == "__main__":
    sys.exit(main())
