#!/usr/bin/env python3
"""iw_ddc against the bit-exact model of its specification page."""
import argparse
import concurrent.futures
import importlib.util
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import unitsim  # noqa: E402  pylint: disable=wrong-import-position
from iwmodel import ddc  # noqa: E402  pylint: disable=wrong-import-position

COEF_PKG = os.path.join(unitsim.ROOT, "rtl", "ddc", "iw_ddc_coef_pkg.sv")


def unit_test_stimuli():
    """The two runs of the designer's unit test, taken from its own stimulus function."""
    path = os.path.join(unitsim.ROOT, "dv", "ddc", "test_ddc.py")
    spec = importlib.util.spec_from_file_location("test_ddc_stimulus", path)
    module = importlib.util.module_from_spec(spec)
    sys.path.insert(0, os.path.dirname(path))
    spec.loader.exec_module(module)
    return {"unit_plain": module.stimulus(False), "unit_restart": module.stimulus(True)}


def empty(cycles):
    zeros = np.zeros((cycles, 4), dtype=np.int64)
    return [zeros.copy() for _ in range(6)]


def random_stress(cycles, seed):
    """Full-range data, random stops, plan loss, inversion and word changes, restarts."""
    rng = np.random.default_rng(seed)
    valid, data, ok, invert, word, restart = empty(cycles)
    n = np.arange(cycles)
    for c in range(4):
        base = int(rng.integers(0, 1 << 32))
        word[:, c] = base
        for start in rng.integers(0, cycles, 6):
            word[start:, c] = int(rng.integers(0, 1 << 32))
        valid[:, c] = 1
        ok[:, c] = 1
        for start in rng.integers(0, cycles, 5):
            valid[start:start + int(rng.integers(1, 200)), c] = 0
        for start in rng.integers(0, cycles, 3):
            ok[start:start + int(rng.integers(1, 50)), c] = 0
        invert[:, c] = (n // int(rng.integers(300, 3000))) % 2
        for t in rng.integers(200, cycles, 4):
            restart[t, c] = 1
        tone = 32767 * np.cos(2 * np.pi * (base / 2 ** 32 + rng.uniform(-0.09, 0.09)) * n)
        data[:, c] = np.clip(np.round(tone * 0.5 + rng.integers(-16384, 16384, cycles)), -32768, 32767)
    return valid, data, ok, invert, word, restart


def extremes(cycles):
    """Full-scale inputs at DC and quadrant edges, so that HB2 saturates and the CORDIC is at its widest."""
    valid, data, ok, invert, word, restart = empty(cycles)
    n = np.arange(cycles)
    valid[:] = 1
    ok[:] = 1
    data[:, 0] = -32768
    data[:, 1] = np.where((n // 7) % 2 == 0, 32767, -32768)
    word[:, 1] = 1 << 30
    data[:, 2] = np.where(n % 2 == 0, 32767, -32768)
    word[:, 2] = (1 << 31) + (1 << 7)
    data[:, 3] = np.round(32767 * np.cos(2 * np.pi * 0.125 * n + 0.3)).astype(np.int64)
    word[:, 3] = (1 << 29) - (1 << 8) + 1
    invert[:, 3] = 1
    data[cycles // 2:, 0] = 32767
    word[cycles // 3:, 0] = (1 << 32) - 1
    return valid, data, ok, invert, word, restart


def close_restarts(cycles, seed):
    """Restarts closer than the settling time and restarts while stopped, on every carrier."""
    rng = np.random.default_rng(seed)
    valid, data, ok, invert, word, restart = empty(cycles)
    valid[:] = 1
    ok[:] = 1
    data[:] = rng.integers(-20000, 20000, (cycles, 4))
    word[:] = rng.integers(0, 1 << 32, 4)
    for c in range(4):
        t = 300 + 17 * c
        for gap in (1, 2, 3, 5, 60, 134, 135, 136, 137, 400):
            restart[t, c] = 1
            t += gap
        valid[t + 50:t + 60, c] = 0
        restart[t + 55, c] = 1
        ok[t + 700, c] = 0
        restart[t + 700, c] = 1
    return valid, data, ok, invert, word, restart


def write_stimulus(path, stim):
    valid, data, ok, invert, word, restart = stim
    cycles = valid.shape[0]
    lines = []
    for t in range(cycles):
        vbits = sum(int(valid[t, c] != 0) << c for c in range(4))
        rbits = sum(int(restart[t, c] != 0) << c for c in range(4))
        fields = [f"{vbits:x}", f"{rbits:x}"]
        for c in range(4):
            fields += [f"{int(data[t, c]) & 0xFFFF:x}", f"{int(ok[t, c] != 0)}", f"{int(invert[t, c] != 0)}",
                       f"{int(word[t, c]) & 0xFFFFFFFF:x}"]
        lines.append(" ".join(fields))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def compare(name, stim, rows):
    cycles = stim[0].shape[0]
    model_valid, model_slot, model_re, model_im, overflow = ddc.run(*stim)
    dut_valid = rows[:, 0] != 0
    dut_re = unitsim.signed(rows[:, 2], 16)
    dut_im = unitsim.signed(rows[:, 3], 16)
    bad = (dut_valid != model_valid) | (rows[:, 1] != model_slot) | (dut_re != model_re) | (dut_im != model_im)
    print(f"MEASURED ddc_match {name} cycles {cycles} valid_samples {int(model_valid.sum())} "
          f"mismatching_cycles {int(bad.sum())}")
    if overflow:
        print(f"MEASURED ddc_match {name} model_overflow_in_overflow_free_register 1")
    if bad.any():
        t = int(np.argmax(bad))
        print(f"ddc_match {name}: first mismatch at cycle {t}, dut valid {int(dut_valid[t])} slot {rows[t, 1]} "
              f"data {dut_re[t]} {dut_im[t]}, model valid {int(model_valid[t])} slot {model_slot[t]} "
              f"data {model_re[t]} {model_im[t]}")
        kinds = {"valid": int((dut_valid != model_valid).sum()),
                 "data_where_both_valid": int(((dut_re != model_re) | (dut_im != model_im))[dut_valid & model_valid].sum())}
        print(f"ddc_match {name}: mismatch kinds {kinds}")
    return not bad.any() and not overflow


def coefficient_check():
    try:
        same = (unitsim.package_ints(COEF_PKG, "Atan") == ddc.ATAN
                and unitsim.package_ints(COEF_PKG, "Hb1Side") == ddc.HB1[0:7:2]
                and unitsim.package_ints(COEF_PKG, "Hb1Center") == [ddc.HB1[7]]
                and unitsim.package_ints(COEF_PKG, "Hb2Side") == ddc.HB2[0:21:2]
                and unitsim.package_ints(COEF_PKG, "Hb2Center") == [ddc.HB2[21]])
    except (OSError, KeyError) as error:
        print(f"ddc_match: coefficient package unreadable: {error}")
        return False
    return same


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    stimuli = unit_test_stimuli()
    stimuli["random_stress"] = random_stress(40000, args.seed)
    stimuli["extremes"] = extremes(6000)
    stimuli["close_restarts"] = close_restarts(5000, args.seed + 1)

    verdicts = [("coefficients_as_specified", coefficient_check())]
    jobs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(stimuli)) as pool:
        for name, stim in stimuli.items():
            path = os.path.join(args.work, f"stim_{name}.hex")
            write_stimulus(path, stim)
            jobs[name] = pool.submit(unitsim.simulate, args.sim, path, os.path.join(args.work, f"out_{name}.txt"),
                                     stim[0].shape[0], args.seed, 4)
        for name, stim in stimuli.items():
            rows, error = jobs[name].result()
            if rows is None:
                print(f"ddc_match {name}: {error}")
                verdicts.append((name, False))
                continue
            verdicts.append((name, compare(name, stim, rows)))

    for name, good in verdicts:
        print(f"RESULT ddc_match {name} {'PASS' if good else 'FAIL'}")
    failed = [name for name, good in verdicts if not good]
    print(f"RESULT test-ddc-model-match {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
