#!/usr/bin/env python3
"""Design the front-end allpass filters, quantize them and write iw_fe_coef_pkg.sv."""

import argparse
import itertools
import shutil
import subprocess
import sys

import numpy as np
from scipy import optimize

# design edges, in 1/4096 of the stage input rate
HB_PASS_EDGE = 927
EDGE_UNIT = 4096
COEF_FRAC_W = 14
SECTIONS = 3
TARGET_DOUBLE_DB = 78.0
TARGET_QUANT_DB = 74.0
# kept over the quantized target for the rounding of the data words
QUANT_MARGIN_DB = 0.5

# the fourth-band stopband beyond 3/8 is weighted so that a stage-1 bandpass adds little to a stage-2
# halfband alias, which lands on the same output frequency
FAR_WEIGHT = 3.0
# halfband sets searched for short look-ahead constants, in lsb of the double-precision design
LOOP_RADIUS = 10
LOOP_SCREEN_POINTS = 100
LOOP_SCREEN_DB = 77.9
BP_STEPS = (160, 130, 110, 100, 94, 90, 88)
BP_STARTS = 4

# carrier half-bandwidth with offset margin, 7.275 MHz in 307.2 MHz / 2^32 units
HALF_BAND_WORD = 101_711_872
HALF_BAND = HALF_BAND_WORD / 2**32

LP, BP, HP = 0, 1, 2
NAMES = {LP: "LP", BP: "BP", HP: "HP"}


def polyphase(coefs, w):
    """Response of (1/M) sum_k z^-k A_k(z^M) and its gradient over the coefficients."""
    count = len(coefs)
    z = np.exp(-1j * w * count)
    total = np.zeros(len(w), dtype=complex)
    terms = []
    for k, row in enumerate(coefs):
        response = np.exp(-1j * w * k) / count
        logs = []
        for a in row:
            section = (a + z) / (1 + a * z)
            response = response * section
            logs.append((1 - z * z) / ((1 + a * z) ** 2 * section))
        total += response
        terms.extend(response * log for log in logs)
    return total, np.array(terms).T


def magnitude(coefs, w):
    return np.abs(polyphase(coefs, w)[0])


def minimax(x0, passband, stopband, weight, pass_floor, maxiter=400):
    """Smallest weighted stopband peak with the passband held above pass_floor."""
    shape = x0.shape
    n = x0.size

    def parts(v):
        c = v[:-1].reshape(shape)
        hs, gs = polyphase(c, stopband)
        hp, gp = polyphase(c, passband)
        ms, mp = np.abs(hs), np.abs(hp)
        ds = np.real(np.conj(hs)[:, None] * gs) / ms[:, None]
        dp = np.real(np.conj(hp)[:, None] * gp) / mp[:, None]
        return ms, mp, ds, dp

    def constraints(v):
        ms, mp, _, _ = parts(v)
        return np.concatenate([v[-1] - weight * ms, mp - pass_floor])

    def jacobian(v):
        _, _, ds, dp = parts(v)
        top = np.hstack([-weight[:, None] * ds, np.ones((len(stopband), 1))])
        bottom = np.hstack([dp, np.zeros((len(passband), 1))])
        return np.vstack([top, bottom])

    start = np.concatenate([x0.ravel(), [np.max(weight * magnitude(x0, stopband))]])
    result = optimize.minimize(lambda v: v[-1], start, jac=lambda v: np.r_[np.zeros(n), 1.0],
                               method="SLSQP",
                               constraints=[{"type": "ineq", "fun": constraints, "jac": jacobian}],
                               bounds=[(-0.999, 0.999)] * n + [(0, 1)],
                               options={"maxiter": maxiter, "ftol": 1e-16})
    return np.sort(result.x[:-1].reshape(shape), axis=1)


def hb_grid(n):
    fp = HB_PASS_EDGE / EDGE_UNIT
    stopband = 2 * np.pi * np.linspace(0.5 - fp, 0.5, n)
    return 2 * np.pi * np.linspace(0, fp, n), stopband, np.ones(n)


def bp_grid(n, half_transition):
    # the prototype band around 3/8 aliases onto itself and needs no attenuation
    d = half_transition / EDGE_UNIT
    passband = 2 * np.pi * np.linspace(0, 0.125 - d, n)
    near = 2 * np.pi * np.linspace(0.125 + d, 0.375 - d, n)
    far = 2 * np.pi * np.linspace(0.375 + d, 0.5, n // 2)
    weight = np.concatenate([np.ones(n), np.full(n // 2, FAR_WEIGHT)])
    return passband, np.concatenate([near, far]), weight


def attenuation_db(coefs, passband, stopband):
    return 20 * np.log10(np.min(magnitude(coefs, passband)) / np.max(magnitude(coefs, stopband)))


def bp_figures(coefs, half_transition, n=8000):
    passband, stopband, _ = bp_grid(n, half_transition)
    return attenuation_db(coefs, passband, stopband[:n]), attenuation_db(coefs, passband, stopband[n:])


def weighted_db(coefs, grid):
    passband, stopband, weight = grid
    return 20 * np.log10(np.min(magnitude(coefs, passband)) / np.max(weight * magnitude(coefs, stopband)))


def design_halfband():
    start = np.array([[0.062, 0.421, 0.780], [0.222, 0.613, 0.927]])
    return minimax(start, *hb_grid(600), 0.0)


def walk(x, steps, n=250):
    for d in steps:
        x = minimax(x, *bp_grid(n, d), 1 - 1e-4)
    return x


def design_fourthband(rng):
    """Continuation from a wide transition, each design seeding the next, then down to 78 dB."""
    # many starts down to a common transition, the best one goes on
    seed = np.array([[0.02, 0.30, 0.72], [0.05, 0.40, 0.82], [0.11, 0.51, 0.90], [0.19, 0.61, 0.96]])
    candidates = [seed] + [np.sort(rng.uniform(0.0, 0.98, (4, SECTIONS)), axis=1)
                           for _ in range(BP_STARTS - 1)]
    results = []
    for start in candidates:
        x = walk(start, BP_STEPS)
        results.append((weighted_db(x, bp_grid(2000, BP_STEPS[-1])), x))
    print("MEASURED fourthband_starts " + " ".join(f"{value:.2f}" for value, _ in results)
          + f" dB weighted at d = {BP_STEPS[-1]}/{EDGE_UNIT}")
    x = max(results, key=lambda item: item[0])[1]

    # one unit at a time while the double-precision design holds the target
    designs = {}
    d = BP_STEPS[-1]
    while True:
        x = walk(x, [d])
        near, far = bp_figures(x, d)
        print(f"MEASURED fourthband_walk d {d}/{EDGE_UNIT} near {near:.2f} far {far:.2f} dB")
        if min(near, far) < TARGET_DOUBLE_DB:
            break
        designs[d] = x
        d -= 1
    return designs


def score(batch, grid, count):
    """Weighted attenuation of a batch of integer coefficient sets."""
    passband, stopband, weight = grid
    values = []
    for c in batch:
        c = c.reshape(count, SECTIONS) / (1 << COEF_FRAC_W)
        values.append(np.min(magnitude(c, passband)) / np.max(weight * magnitude(c, stopband)))
    return 20 * np.log10(np.array(values))


def csd_count(value):
    return len(csd(int(value)))


def branch_responses(candidates, z):
    """Allpass branch response of every combination of the candidate coefficients."""
    combos = list(itertools.product(*candidates))
    responses = np.ones((len(combos), len(z)), dtype=complex)
    for k, combo in enumerate(combos):
        for c in combo:
            a = c / (1 << COEF_FRAC_W)
            responses[k] *= (a + z) / (1 + a * z)
    return combos, responses


def quantize_halfband(coefs):
    """Quantized halfband whose look-ahead constants C^2 have the fewest canonic signed digits.

    Every set within LOOP_RADIUS lsb of the double-precision design whose squares have at most
    `limit` digits is screened on a coarse stopband grid, `limit` rising until a set keeps the
    double-precision target on the fine grid. The fewest digits in the worst loop win, then the
    fewest in all loops, then the highest attenuation.
    """
    scale = 1 << COEF_FRAC_W
    target = coefs.ravel() * scale
    fp = HB_PASS_EDGE / EDGE_UNIT
    w = 2 * np.pi * np.linspace(0.5 - fp, 0.5, LOOP_SCREEN_POINTS)
    z = np.exp(-2j * w)
    passband, stopband, _ = hb_grid(20000)
    screen = 2 * 10 ** (-LOOP_SCREEN_DB / 20)
    for limit in range(1, 2 * COEF_FRAC_W):
        candidates = [[c for c in range(int(np.floor(t)) - LOOP_RADIUS, int(np.ceil(t)) + LOOP_RADIUS + 1)
                       if csd_count(c * c) <= limit] for t in target]
        if not all(candidates):
            continue
        first, first_response = branch_responses(candidates[:SECTIONS], z)
        second, second_response = branch_responses(candidates[SECTIONS:], z)
        second_response *= np.exp(-1j * w)
        found = []
        for i, combo in enumerate(first):
            peaks = np.max(np.abs(first_response[i] + second_response), axis=1)
            for j in np.nonzero(peaks <= screen)[0]:
                q = np.array(combo + second[j])
                db = attenuation_db(q.reshape(2, SECTIONS) / scale, passband, stopband)
                if db >= TARGET_DOUBLE_DB:
                    squares = [csd_count(c * c) for c in q]
                    found.append(((max(squares), sum(squares), -db), q))
        if found:
            return min(found, key=lambda item: item[0])[1].reshape(2, SECTIONS)
    sys.exit("no quantized halfband keeps the double-precision target")


def guard_bits(hb_q):
    """Fewest loop guard bits for which every look-ahead loop provably decays to zero.

    With y[n-2] = m lsb, the loop sum holds C^2 m / 2^(2 COEF_FRAC_W) exactly except for the
    dropped terms, each floored by less than one guard lsb. Truncation toward zero then lowers
    |m| while a^2 + dropped / 2^guard <= 1.
    """
    for guard in range(2 * COEF_FRAC_W + 1):
        drop = 2 * COEF_FRAC_W - guard
        ok = True
        for c in hb_q.ravel():
            square = int(c) * int(c)
            dropped = sum(1 for _, position in csd(square) if position < drop)
            if square * (1 << guard) + (dropped << (2 * COEF_FRAC_W)) > (1 << (2 * COEF_FRAC_W + guard)):
                ok = False
        if ok:
            return guard
    sys.exit("no guard width gives a decaying loop")


def loop_decay_steps(c, guard, data_w=20):
    """Loop steps after which y[n-2] is zero from any saturated start, by the bound above."""
    square = c * c
    drop = 2 * COEF_FRAC_W - guard
    dropped = sum(1 for _, position in csd(square) if position < drop)
    m, steps = 1 << (data_w - 1), 0
    while m > 0:
        # the loop sum is below C^2 m 2^guard / 2^28 + dropped guard lsb, strictly
        bound = (square * m << guard) + (dropped << (2 * COEF_FRAC_W))
        m = (bound - 1) >> (2 * COEF_FRAC_W + guard)
        steps += 1
    return steps


def quantize_fourthband(coefs, grid):
    # rounding, then single and paired lsb moves while the weighted attenuation improves
    scale = 1 << COEF_FRAC_W
    q = np.round(coefs * scale).astype(int).ravel()
    best = score([q], grid, 4)[0]
    moves = [np.eye(q.size, dtype=int)[i] * s for i in range(q.size) for s in (-2, -1, 1, 2)]
    moves += [np.eye(q.size, dtype=int)[i] * s + np.eye(q.size, dtype=int)[j] * t
              for i, j in itertools.combinations(range(q.size), 2) for s in (-1, 1) for t in (-1, 1)]
    moves = np.array(moves)
    while True:
        values = score(q + moves, grid, 4)
        k = int(np.argmax(values))
        if values[k] <= best + 1e-6:
            return q.reshape(4, SECTIONS)
        q, best = q + moves[k], values[k]


# chain alias, every input tone carried as complex exponentials through both stages

def stage_response(kind, hb, bp, w):
    if kind == BP:
        return polyphase(bp, w - np.pi / 2)[0]
    # the highpass is the lowpass moved by half the rate
    return polyphase(hb, w + np.pi if kind == HP else w)[0]


def wrap(f):
    return (f + 0.5) % 1.0 - 0.5


def stage_apply(kind, parts, hb, bp):
    out = []
    for f, a in parts:
        g = a * stage_response(kind, hb, bp, 2 * np.pi * f)
        if kind == BP:
            # shift by -1/8 and take twice the real part
            out.append((2 * (f - 0.125), g))
            out.append((-2 * (f - 0.125), np.conj(g)))
        else:
            out.append((2 * f, g))
    return out


def chain_level(tones, outputs, plan, hb, bp):
    """Output amplitude at +outputs (cycles per output sample) for unit cosines at tones."""
    parts = [(tones, np.full(len(tones), 0.5 + 0j)), (-tones, np.full(len(tones), 0.5 + 0j))]
    for kind in plan:
        parts = stage_apply(kind, parts, hb, bp)
    total = np.zeros(len(tones), dtype=complex)
    for f, a in parts:
        total += np.where(np.abs(wrap(f - outputs)) < 1e-9, a, 0)
    return 2 * np.abs(total)


def chain_sources(u, plan):
    tones = np.array([u])
    for kind in reversed(plan):
        base = 0.125 if kind == BP else 0.0
        tones = np.concatenate([base + (s * tones + k) / 2 for k in range(-3, 4) for s in (1, -1)])
    tones = np.unique(np.round(np.abs(wrap(tones)), 12))
    return tones[(tones > 1e-6) & (tones < 0.5 - 1e-6)]


def chain_wanted(u, plan, fp, d):
    """Input tone that a plan carries to output u through both passbands, or None."""
    t = u
    for kind in reversed(plan):
        if kind == LP:
            t = t / 2
            ok = t <= fp
        elif kind == HP:
            t = 0.5 - t / 2
            ok = t >= 0.5 - fp
        else:
            t = 0.125 + t / 2
            ok = 0.125 + d <= t <= 0.375 - d
        if not ok:
            return None
    return t


def chain_db(plan, hb, bp, fp, d, n=700):
    worst = np.inf
    for u in np.linspace(0.0, 0.5, n)[1:-1]:
        wanted = chain_wanted(u, plan, fp, d)
        if wanted is None:
            continue
        tones = chain_sources(u, plan)
        tones = tones[np.abs(tones - wanted) > 1e-9]
        gain = chain_level(np.array([wanted]), np.array([u]), plan, hb, bp)[0]
        alias = chain_level(tones, np.full(len(tones), u), plan, hb, bp)
        worst = min(worst, 20 * np.log10(gain / np.max(alias)))
    return worst


def csd(value):
    digits = []
    position = 0
    while value != 0:
        if value & 1:
            digit = 2 - (value & 3)
            value -= digit
            digits.append((digit, position))
        value >>= 1
        position += 1
    return digits


def csd_text(value, frac_w):
    terms = []
    for digit, position in reversed(csd(value)):
        sign = "+" if digit > 0 else "-"
        terms.append(f"{sign}2^{position - frac_w}")
    return " ".join(terms) if terms else "0"


def sv_array(name, q):
    # packed, so that an element is a constant expression for every tool
    rows = []
    for row in q[::-1]:
        rows.append("{" + ", ".join(f"16'd{int(v)}" for v in row[::-1]) + "}")
    return (f"  localparam logic [{q.shape[0] - 1}:0][{q.shape[1] - 1}:0][15:0] {name} = {{\n    "
            + ",\n    ".join(rows) + "\n  };\n")


def write_package(path, hb_q, bp_q, half_transition, guard):
    text = (
        "// generated by scripts/gen_filters.py, do not edit\n"
        "package iw_fe_coef_pkg;\n\n"
        f"  localparam int unsigned CoefFracW = {COEF_FRAC_W};\n"
        f"  localparam int unsigned Sections = {SECTIONS};\n\n"
        "  // fraction bits of a look-ahead loop sum below the section word\n"
        f"  localparam int unsigned GuardW = {guard};\n\n"
        "  // allpass coefficients a x 2^CoefFracW, branch by branch, in cascade order\n"
        + sv_array("HbCoef", hb_q) + "\n"
        + sv_array("BpCoef", bp_q) + "\n"
        "  // planner edges at stage 1 in 307.2 MHz / 2^32 units, stage 2 uses half\n"
        f"  localparam logic [31:0] HalfBand = 32'd{HALF_BAND_WORD};\n"
        f"  localparam logic [31:0] LpEdge = 32'd{HB_PASS_EDGE << 20};\n"
        f"  localparam logic [31:0] BpMargin = 32'd{half_transition << 20};\n\n"
        "endpackage\n")
    with open(path, "w", encoding="ascii") as handle:
        handle.write(text)
    # the RTL tree is kept in Verible's layout
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        sys.exit("verible-verilog-format not found, the package is left unformatted")
    subprocess.run([formatter, "--inplace", path], check=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", help="path of iw_fe_coef_pkg.sv to write")
    parser.add_argument("--rst", action="store_true", help="print the coefficient tables")
    parser.add_argument("--seed", type=int, default=5, help="seed of the random fourth-band starts")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    scale = 1 << COEF_FRAC_W
    fp = HB_PASS_EDGE / EDGE_UNIT

    hb = design_halfband()
    hb_q = quantize_halfband(hb)
    guard = guard_bits(hb_q)
    hb_db = attenuation_db(hb, *hb_grid(20000)[:2])
    hb_q_db = attenuation_db(hb_q / scale, *hb_grid(20000)[:2])

    # the narrowest transition whose quantized design keeps the single-stage and chain targets
    designs = design_fourthband(rng)
    chosen = None
    for d in sorted(designs):
        bp_q = quantize_fourthband(designs[d], bp_grid(500, d))
        near_q, far_q = bp_figures(bp_q / scale, d)
        chains = {(k1, k2): chain_db((k1, k2), hb_q / scale, bp_q / scale, fp, d / EDGE_UNIT)
                  for k1 in (BP,) for k2 in (LP, HP)}
        print(f"MEASURED fourthband_quantized d {d}/{EDGE_UNIT} near {near_q:.2f} far {far_q:.2f} "
              f"chain {min(chains.values()):.2f} dB")
        if min(near_q, far_q, min(chains.values())) >= TARGET_QUANT_DB + QUANT_MARGIN_DB:
            chosen = d
            break
    if chosen is None:
        sys.exit("no fourth-band design meets the quantized targets")
    d = chosen
    bp = designs[d]
    bp_near, bp_far = bp_figures(bp, d)
    bp_near_q, bp_far_q = bp_figures(bp_q / scale, d)

    print(f"MEASURED halfband_pass_edge {fp:.4f}")
    print(f"MEASURED fourthband_pass_edges {0.125 + d / EDGE_UNIT:.4f} {0.375 - d / EDGE_UNIT:.4f} "
          f"(half transition {d}/{EDGE_UNIT} = {d / EDGE_UNIT:.4f})")
    print(f"MEASURED halfband_alias_double_db {hb_db:.2f}")
    print(f"MEASURED fourthband_alias_double_db {min(bp_near, bp_far):.2f} (beyond 3/8 {bp_far:.2f})")
    print(f"MEASURED halfband_alias_quantized_db {hb_q_db:.2f}")
    print(f"MEASURED fourthband_alias_quantized_db {min(bp_near_q, bp_far_q):.2f} (beyond 3/8 {bp_far_q:.2f})")
    chain_worst = np.inf
    for k1, k2 in itertools.product((LP, BP, HP), repeat=2):
        value = chain_db((k1, k2), hb_q / scale, bp_q / scale, fp, d / EDGE_UNIT)
        chain_worst = min(chain_worst, value)
        print(f"MEASURED chain_alias_{NAMES[k1]}_{NAMES[k2]}_db {value:.2f}")
    for k, row in enumerate(hb_q):
        for i, value in enumerate(row):
            c = int(value)
            drop = 2 * COEF_FRAC_W - guard
            dropped = sum(1 for _, position in csd(c * c) if position < drop)
            print(f"MEASURED loop_b{k}_s{i} C {c} csd {csd_count(c)} C^2 csd {csd_count(c * c)} "
                  f"(dropped below the guard {dropped}) 2^28-C^2 csd "
                  f"{csd_count((1 << (2 * COEF_FRAC_W)) - c * c)} decay steps {loop_decay_steps(c, guard)}")
    print(f"MEASURED loop_guard_bits {guard}")
    coverage = (HB_PASS_EDGE - EDGE_UNIT // 8 - d) / EDGE_UNIT
    print(f"MEASURED band_coverage_of_stage_rate {coverage:.4f} (target 0.1000, carrier band "
          f"{2 * HALF_BAND * 2:.4f} of the stage-2 rate)")

    if args.rst:
        for name, q in (("halfband", hb_q), ("fourth-band", bp_q)):
            for k, row in enumerate(q):
                for i, value in enumerate(row):
                    print(f"{name} branch {k} section {i}: {value} "
                          f"({csd_text(int(value), COEF_FRAC_W)}) "
                          f"a^2 {value * value} ({csd_text(int(value * value), 2 * COEF_FRAC_W)})")

    if args.out:
        write_package(args.out, hb_q, bp_q, d, guard)

    ok = (min(hb_db, bp_near, bp_far) >= TARGET_DOUBLE_DB
          and min(hb_q_db, bp_near_q, bp_far_q, chain_worst) >= TARGET_QUANT_DB)
    print(f"RESULT gen_filters {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
