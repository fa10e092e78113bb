"""Receiver with exact timing, frequency and channel.

Each data symbol's window is placed 16 samples before the symbol's true useful
part, the residual carrier frequency is removed exactly, and every bin is
divided by its exact diagonal channel term: the two-ray taps, the front-end
response and the average turn that the sampling offset gives the subcarrier
over the window. One complex gain per carrier is fitted over all data
resource elements. What remains is the intercarrier interference of the
sampling offset, the channel noise and the converter rounding, which is the
floor that no estimator reaches below.
"""
import numpy as np
from scipy import signal

from . import check
from . import float_rx
from . import waveform as wf

ADC_DELAY = 384


def front_response(k, center_hz, eps):
    """Passband response of the generator and front-end filters at bin k."""
    h = signal.firwin(16 * 48 + 1, 9.6e6, fs=wf.FS_ADC, window=("kaiser", 11.0))
    freq = k * wf.SPACING / (1 + eps)
    _, rx = signal.freqz(h, worN=freq, fs=wf.FS_ADC)
    _, tx = signal.freqz(wf.interp_filter() / wf.OVERSAMPLE, worN=k * wf.SPACING,
                         fs=wf.FS_BB * wf.OVERSAMPLE)
    group_rx = (len(h) - 1) / 2
    group_tx = (len(wf.interp_filter()) - 1) / 2
    rx = rx * np.exp(2j * np.pi * freq * group_rx / wf.FS_ADC)
    tx = tx * np.exp(2j * np.pi * k * wf.SPACING * group_tx / (wf.FS_BB * wf.OVERSAMPLE))
    return rx * tx


def channel_response(k, taps):
    if not taps:
        return np.ones(len(k), complex)
    gains = [(int(t[0]), complex(t[1], t[2])) for t in taps]
    norm = np.sqrt(sum(abs(g) ** 2 for _, g in gains))
    return sum(g / norm * np.exp(-2j * np.pi * k * d / wf.FFT_N) for d, g in gains)


def run_carrier(samples, seg, n_frames):
    """Per-symbol equalized values of the transmitted frames, as (frame, m, values)."""
    r, _ = float_rx.frontend_ideal(samples.astype(float), seg["center_hz"])
    eps = seg["sco_ppm"] * 1e-6
    start = seg["start_sample"]
    cycles = (seg["center_hz"] + seg["cfo_spacings"] * wf.SPACING) / (wf.FS_ADC * (1 + eps))
    residual = cycles - seg["center_hz"] / wf.FS_ADC
    k = (wf.V - wf.DC).astype(float)
    fixed = channel_response(k, seg["channel"]) * front_response(k, seg["center_hz"], eps)
    i = np.arange(wf.FFT_N)
    stretch = np.mean(np.exp(2j * np.pi * np.outer(k, i) * (1 / (1 + eps) - 1) / wf.FFT_N), axis=1)

    rows = []
    for frame in range(n_frames):
        for m in range(seg["n_data"]):
            slot = frame * (seg["n_data"] + 2) + 2 + m
            useful = slot * wf.SYM_LEN + wf.CP_LEN
            at = (start + wf.OVERSAMPLE * useful * (1 + eps) + ADC_DELAY) / wf.OVERSAMPLE
            first = int(np.floor(at + 0.5)) - float_rx.WINDOW_ADVANCE
            if first < 0 or first + wf.FFT_N > len(r):
                continue
            j = first + i
            win = r[j] * np.exp(-2j * np.pi * np.mod(residual * (wf.OVERSAMPLE * j - ADC_DELAY), 1.0))
            bins = np.fft.fft(win)[(wf.V - wf.DC) % wf.FFT_N]
            lead = (wf.OVERSAMPLE * first - ADC_DELAY - start) / (wf.OVERSAMPLE * (1 + eps)) - useful
            diag = fixed * stretch * np.exp(2j * np.pi * k * lead / wf.FFT_N)
            rows.append((frame, m, bins[wf.ACTIVE], diag[wf.ACTIVE]))
    return rows


def evm(samples, seg, values, pilot):
    """EVM in dB of the ideal receiver on the data subcarriers, and per symbol."""
    rows = run_carrier(samples, seg, len(values))
    if not rows:
        return np.inf, []
    data = ~pilot
    num = sum(np.sum(y[data[m]] * np.conj(d[data[m]] * values[f, m][data[m]])) for f, m, y, d in rows)
    den = sum(np.sum(np.abs(d[data[m]] * values[f, m][data[m]]) ** 2) for f, m, y, d in rows)
    gain = num / den
    err = ref = 0.0
    per_symbol = []
    for f, m, y, d in rows:
        x = y / (gain * d)
        e = np.sum(np.abs(x[data[m]] - values[f, m][data[m]]) ** 2)
        p = np.sum(np.abs(values[f, m][data[m]]) ** 2)
        per_symbol.append((f, m, 10 * np.log10(e / p)))
        err += e
        ref += p
    return 10 * np.log10(err / ref), per_symbol


def reference_evm(samples, case, expected):
    result = {}
    for carrier in case["carriers"]:
        segs = check.load_segments(expected, carrier["id"])
        if not segs or carrier.get("retune"):
            continue
        result[carrier["id"]], _ = evm(samples, carrier, segs[0]["values"], segs[0]["pilot"])
    return result
