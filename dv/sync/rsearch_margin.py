"""Integer offset search margin at 3 dB SNR, from the waveform chapter."""
import sys

import numpy as np

N = 1024
CP = 128
V = np.arange(769)
DC = 384
SEGMENT = 5
CANDIDATES = (-4, -2, 0, 2, 4)
# window lead over the useful part assumed by the reference table
LEAD = 40


def zc():
    z = np.exp(-1j * np.pi * 77 * V * (V + 1.0) / 769)
    z[DC] = 0
    return z


def reference():
    """Z with the phase ramp of a window that leads the useful part by LEAD."""
    return zc() * np.exp(-2j * np.pi * LEAD * (V - DC) / N)


def modulate(values):
    bins = np.zeros(N, complex)
    bins[(V - DC) % N] = values
    useful = np.fft.ifft(bins) * N / np.sqrt(768)
    return np.concatenate([useful[-CP:], useful])


def metrics(y, z):
    """y holds bins v = -4 .. 772, z the sequence at v = 0 .. 768."""
    out = []
    for s in CANDIDATES:
        prod = y[V + s + 4] * np.conj(z)
        sums = np.add.reduceat(prod, np.arange(0, 769, SEGMENT))
        out.append(np.sum(np.abs(sums) ** 2))
    return np.array(out)


def trial(rng, cfo, snr_db, timing, channel):
    z = zc()
    ref = modulate(z)
    noise_before = modulate(np.zeros(769))
    x = np.concatenate([noise_before, ref, noise_before])
    if channel:
        h = np.zeros(32, complex)
        h[0], h[24] = 1.0, 0.35 - 0.35j
        h /= np.linalg.norm(h)
        x = np.convolve(x, h)[:len(x)]
    n = np.arange(len(x))
    x = x * np.exp(2j * np.pi * cfo * n / N)
    sigma2 = N / 768 / 10 ** (snr_db / 10)
    x = x + np.sqrt(sigma2 / 2) * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    frac_est = (cfo + 1) % 2 - 1 + rng.normal(0, 0.013)
    x = x * np.exp(-2j * np.pi * frac_est * n / N)
    start = len(noise_before) + CP - LEAD + timing
    spectrum = np.fft.fft(x[start:start + N])
    y = spectrum[(np.arange(-4, 773) - DC) % N]
    t = metrics(y, reference())
    order = np.argsort(t)[::-1]
    true_shift = int(round(cfo - frac_est))
    return CANDIDATES[order[0]], true_shift, t[order[0]] / t[order[1]]


def main():
    rng = np.random.default_rng(20)
    trials = int(sys.argv[1]) if len(sys.argv) > 1 else 200
    worst_all = np.inf
    wrong_all = 0
    for cfo in (-4.0, -3.0, 0.0, 3.0, 4.0, None):
        for channel in (False, True):
            worst, wrong = np.inf, 0
            for _ in range(trials):
                value = rng.uniform(-4, 4) if cfo is None else cfo
                timing = int(rng.integers(-64, 65))
                best, true_shift, ratio = trial(rng, value, 3.0, timing, channel)
                wrong += best != true_shift
                worst = min(worst, ratio)
            name = "uniform" if cfo is None else f"{cfo:+.0f}"
            ch = "two-ray" if channel else "flat"
            print(f"MEASURED rsearch_margin_db cfo={name} channel={ch} "
                  f"min={10 * np.log10(worst):.2f} wrong={wrong}/{trials}")
            worst_all = min(worst_all, worst)
            wrong_all += wrong
    print(f"MEASURED rsearch_margin_db_min {10 * np.log10(worst_all):.2f}")
    ok = wrong_all == 0 and worst_all > 2.0
    print(f"RESULT rsearch_margin {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
