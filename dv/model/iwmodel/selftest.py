import contextlib
import io
import os
import sys
import tempfile

import numpy as np
from scipy import signal

from . import case as cases
from . import check
from . import eq
from . import fft
from . import float_rx
from . import gen
from . import waveform as wf

ROOT = os.environ.get("IW_ROOT", os.path.abspath(os.path.join(os.path.dirname(__file__), "../../..")))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
results = []


def verdict(name, ok, detail=""):
    results.append(ok)
    print(f"RESULT {name} {'PASS' if ok else 'FAIL'} {detail}".rstrip())


def waveform_checks():
    verdict("prbs_start", list(wf.PRBS[:12]) == [0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0])
    s = wf.modulate(wf.sync_values())
    verdict("sync_halves", np.allclose(s[wf.CP_LEN:wf.CP_LEN + 512], s[wf.CP_LEN + 512:]))
    z = wf.zc_values()
    verdict("zc_unit", np.allclose(np.abs(z[wf.ACTIVE]), 1) and z[wf.DC] == 0)
    grid = np.zeros(wf.NUM_V, bool)
    for m in range(4):
        grid |= wf.scattered_mask(m)
    verdict("pilot_grid", grid.sum() == 256 and not grid[wf.CONT_PILOTS].any())
    powers = [np.mean(np.abs(wf.qam_points(n)) ** 2) for n in wf.QAM_BITS]
    verdict("qam_unit_power", np.allclose(powers, 1))

    # placement against an ideal float down-conversion
    rng = np.random.default_rng(1)
    bb, values, _ = wf.build_frames(1, 4, "16qam", rng)
    eps = 40e-6
    n_samples = int(len(bb) * 16 * (1 + eps)) + 30000
    start = 1000.25
    x = wf.place(bb, start, n_samples, 50e6, 0.0, 40.0, 0.0)
    t = np.arange(n_samples)
    z = x * np.exp(-2j * np.pi * 50e6 / (wf.FS_ADC * (1 + eps)) * t) * 2
    h = signal.firwin(801, 15e6, fs=wf.FS_ADC, window=("kaiser", 12))
    zf = np.convolve(z, h)[400:400 + n_samples]
    k0 = 3 * wf.SYM_LEN + wf.CP_LEN
    pos = start + (k0 + np.arange(wf.FFT_N)) * 16 * (1 + eps)
    got = np.fft.fft(wf.lagrange(zf, pos)) / wf.FFT_N * np.sqrt(wf.NUM_ACTIVE) / wf.ADC_FULL
    got = got[(wf.V - wf.DC) % wf.FFT_N][wf.ACTIVE]
    err = 10 * np.log10(np.mean(np.abs(got - values[0, 1]) ** 2))
    print(f"MEASURED placement_error_db {err:.1f}")
    verdict("placement", err < -90)


def fft_checks():
    rng = np.random.default_rng(3)
    x = np.round((rng.standard_normal((4, 1024)) + 1j * rng.standard_normal((4, 1024))) * 1000)
    yr, yi = fft.transform(x.real.astype(int), x.imag.astype(int))
    ref = np.fft.fft(x) / 32
    err = 10 * np.log10(np.mean(np.abs(yr + 1j * yi - ref) ** 2) / np.mean(np.abs(ref) ** 2))
    print(f"MEASURED fft_model_vs_numpy_db {err:.1f}")
    verdict("fft_vs_numpy", err < -60)
    n = np.arange(1024)
    worst = 0
    for k in (0, 1, 383, 512, 1023):
        tone = np.round(1023 * np.exp(2j * np.pi * k * n / 1024))
        tr, ti = fft.transform(tone.real.astype(int), tone.imag.astype(int))
        worst = max(worst, abs(abs(tr[k] + 1j * ti[k]) - 32736))
    verdict("fft_tones", worst <= 4, f"worst {worst}")


def eq_checks():
    rng = np.random.default_rng(4)
    y = rng.integers(-9000, 9000, (2, 500))
    h = rng.integers(-9000, 9000, (2, 500))
    sigma = rng.integers(0, 10 ** 6, 500)
    i, q = eq.equalize(y[0], y[1], h[0], h[1], sigma)
    ei, eqq = eq.exact(y[0], y[1], h[0], h[1], sigma)
    inside = (np.abs(ei) < 2047) & (np.abs(eqq) < 2047)
    dev = max(np.max(np.abs(i - ei)[inside]), np.max(np.abs(q - eqq)[inside]))
    verdict("eq_rounding", dev <= 0.5, f"max {dev:.3f}")
    worst = 0.0
    for k in range(500):
        p = int(h[0, k]) ** 2 + int(h[1, k]) ** 2
        if p and sigma[k]:
            ideal = 64 + 8 * np.log2(p / sigma[k])
            if 1 < ideal < 255:
                worst = max(worst, abs(eq.reliability(h[0, k], h[1, k], sigma[k]) - ideal))
    verdict("eq_reliability", worst < 2, f"max {worst:.2f} steps")
    nr = max(abs(eq.newton_reference(d) * d - 1) for d in rng.integers(1, 2 ** 33, 2000))
    verdict("eq_newton", nr < 2 ** -20, f"rel {nr:.1e}")


def write_axis(path, expected, drop=None, gap_on_next=True):
    values = expected["c0s0_values"]
    pilots = expected["c0s0_pilot"]
    rng = np.random.default_rng(0)
    lines = []
    cycle = 50000
    count = 0
    for f in range(values.shape[0]):
        for m in range(values.shape[1]):
            count += 1
            if count == drop:
                continue
            gap = int(drop is not None and gap_on_next and count == drop + 1)
            x = values[f, m] + (rng.standard_normal(768) + 1j * rng.standard_normal(768)) * 0.004
            i = np.clip(np.round(x.real * 512), -2048, 2047).astype(int) & 0xFFF
            q = np.clip(np.round(x.imag * 512), -2048, 2047).astype(int) & 0xFFF
            for k, v in enumerate(wf.V[wf.ACTIVE]):
                data = (200 << 24) | (int(q[k]) << 12) | int(i[k])
                user = (gap << 29) | (int(pilots[m, k]) << 28) | (int(v) << 18) | (m << 10) | (f << 2)
                lines.append(f"{cycle} {data:08x} {user:08x} {int(k == 767)}\n")
                cycle += 1
            cycle += 3000
    with open(os.path.join(path, "axis.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(lines))
    with open(os.path.join(path, "counters.txt"), "w", encoding="ascii") as handle:
        handle.write(f"c0_CNT_OUT_DROP {0 if drop is None else 1}\n")


def quiet(function, argv):
    # nested results of the deliberate failures would read as test results
    with contextlib.redirect_stdout(io.StringIO()):
        return function(argv)


def checker_checks(work):
    case_path = os.path.join(CASES, "top_one_carrier.json")
    out = os.path.join(work, "checker")
    quiet(gen.main, ["--case", case_path, "--out", out])
    expected = dict(np.load(os.path.join(out, "expected.npz")))
    lines = sum(1 for _ in open(os.path.join(out, "adc.hex"), encoding="ascii"))
    verdict("gen_adc_lines", lines == int(expected["clocks"]))
    write_axis(out, expected)
    verdict("checker_clean", quiet(check.main, ["--case", case_path, "--dir", out]) == 0)
    write_axis(out, expected, drop=5, gap_on_next=False)
    verdict("checker_catches_loss", quiet(check.main, ["--case", case_path, "--dir", out]) != 0)
    os.remove(os.path.join(out, "axis.txt"))
    verdict("checker_missing_file", quiet(check.main, ["--case", case_path, "--dir", out]) != 0)


def float_checks():
    case = cases.load(os.path.join(CASES, "top_one_carrier.json"))
    samples, expected = gen.build(case)
    evm = float_rx.reference_evm(samples, case, expected)[0]
    print(f"MEASURED float_evm_noiseless_db {evm:.2f}")
    verdict("float_noiseless", evm <= -38)
    case = cases.load(os.path.join(CASES, "top_offsets.json"))
    case["n_frames"] = 2
    samples, expected = gen.build(case)
    for carrier in case["carriers"]:
        _, rx = float_rx.run_carrier(samples, carrier)
        shift = rx.trace[0][1]
        want = int(round(carrier["cfo_spacings"]))
        ok = shift == want or (abs(carrier["cfo_spacings"] % 2 - 1) < 0.01 and abs(shift - want) == 1)
        verdict(f"float_integer_offset_{carrier['cfo_spacings']:+.0f}", ok, f"q' {shift}")


def main():
    with tempfile.TemporaryDirectory(dir=os.environ.get("IW_MODEL_BUILD")) as work:
        waveform_checks()
        fft_checks()
        eq_checks()
        checker_checks(work)
        float_checks()
    failed = results.count(False)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
