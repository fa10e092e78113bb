import numpy as np
from scipy import signal

FFT_N = 1024
CP_LEN = 128
SYM_LEN = FFT_N + CP_LEN
NUM_ACTIVE = 768
DC = 384
NUM_V = 769
FS_BB = 19.2e6
FS_ADC = 307.2e6
OVERSAMPLE = 16
SPACING = FS_BB / FFT_N
HALF_BW = 7.2e6 + 4 * SPACING
ZC_ROOT = 77
ZC_LEN = 769
ADC_BITS = 12
ADC_FULL = 2 ** (ADC_BITS - 1)
CONT_PILOTS = np.array([9, 81, 129, 177, 228, 276, 324, 363,
                        405, 444, 492, 540, 591, 639, 687, 759])
PILOT_AMP = 4.0 / 3.0

V = np.arange(NUM_V)
ACTIVE = V != DC


def prbs(length):
    w = np.ones(length + 11, dtype=np.int64)
    for i in range(11, length + 11):
        w[i] = w[i - 9] ^ w[i - 11]
    return w[11:]


PRBS = prbs(NUM_V + 1)
PILOT_SIGN = 1 - 2 * PRBS[:NUM_V]


def sync_values():
    x = np.zeros(NUM_V, complex)
    even = (V % 2 == 0) & ACTIVE
    x[even] = (1 - 2 * PRBS[V[even]]) + 1j * (1 - 2 * PRBS[V[even] + 1])
    return x


def zc_values():
    z = np.exp(-1j * np.pi * ZC_ROOT * V * (V + 1.0) / ZC_LEN)
    z[DC] = 0
    return z


def scattered_mask(m):
    return ACTIVE & (V % 12 == 1 + 3 * (m % 4))


def pilot_mask(m):
    mask = scattered_mask(m)
    mask[CONT_PILOTS] = True
    return mask


def pilot_values():
    return PILOT_AMP * PILOT_SIGN


# gray-coded square qam, unit mean power
QAM_BITS = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}


def qam_points(name):
    bits = QAM_BITS[name]
    side = 2 ** (bits // 2)
    gray = np.arange(side) ^ (np.arange(side) >> 1)
    levels = np.empty(side)
    levels[gray] = 2 * np.arange(side) - side + 1
    re = levels[:, None]
    im = levels[None, :]
    points = (re + 1j * im).ravel()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def data_symbol(m, modulation, rng):
    x = np.zeros(NUM_V, complex)
    pilots = pilot_mask(m)
    data = ACTIVE & ~pilots
    points = qam_points(modulation)
    x[data] = points[rng.integers(0, len(points), data.sum())]
    x[pilots] = pilot_values()[pilots]
    return x, pilots


def modulate(values):
    bins = np.zeros(FFT_N, complex)
    bins[(V - DC) % FFT_N] = values
    useful = np.fft.ifft(bins) * FFT_N / np.sqrt(NUM_ACTIVE)
    return np.concatenate([useful[-CP_LEN:], useful])


def frame_len(n_data):
    return (n_data + 2) * SYM_LEN


def build_frames(n_frames, n_data, modulation, rng):
    if n_data % 4 or not 4 <= n_data <= 252:
        raise ValueError(f"n_data {n_data} out of range")
    mods = [modulation] if isinstance(modulation, str) else list(modulation)
    values = np.zeros((n_frames, n_data, NUM_ACTIVE), complex)
    masks = np.zeros((n_data, NUM_ACTIVE), bool)
    out = np.zeros(n_frames * frame_len(n_data), complex)
    sync = modulate(sync_values())
    ref = modulate(zc_values())
    pos = 0
    for f in range(n_frames):
        out[pos:pos + SYM_LEN] = sync
        out[pos + SYM_LEN:pos + 2 * SYM_LEN] = ref
        pos += 2 * SYM_LEN
        for m in range(n_data):
            x, pilots = data_symbol(m, mods[m % len(mods)], rng)
            values[f, m] = x[ACTIVE]
            masks[m] = pilots[ACTIVE]
            out[pos:pos + SYM_LEN] = modulate(x)
            pos += SYM_LEN
    return out, values, masks


def apply_channel(x, taps):
    if not taps:
        return x
    taps = [(int(t[0]), complex(t[1], t[2])) for t in taps]
    gain = np.sqrt(sum(abs(g) ** 2 for _, g in taps))
    y = np.zeros(len(x), complex)
    for delay, g in taps:
        y[delay:] += g / gain * x[:len(x) - delay]
    return y


def noise_var(signal_power, snr_db):
    # snr is per sample within the 768 occupied bins
    return signal_power * FFT_N / NUM_ACTIVE / 10 ** (snr_db / 10)


def interp_filter():
    taps = 40 * OVERSAMPLE + 1
    h = signal.firwin(taps, 1.0 / OVERSAMPLE, window=("kaiser", 10.0))
    return h * OVERSAMPLE


def lagrange(x, pos, order=6):
    base = np.floor(pos).astype(np.int64) - (order // 2 - 1)
    frac = pos - base
    out = np.zeros(len(pos), complex)
    for i in range(order):
        w = np.ones(len(pos))
        for k in range(order):
            if k != i:
                w *= (frac - k) / (i - k)
        out += w * x[base + i]
    return out


def place(baseband, start_sample, n_samples, center_hz, cfo_hz, sco_ppm, level_dbfs,
          snr_db=None, rng=None):
    """Real IF contribution of one carrier at the ADC, in LSB, as float."""
    eps = sco_ppm * 1e-6
    n = np.arange(n_samples, dtype=np.float64)
    tau16 = (n - start_sample) / (1 + eps)
    margin = 64
    first = int(np.floor(tau16[0] / OVERSAMPLE)) - margin
    last = int(np.ceil(tau16[-1] / OVERSAMPLE)) + margin
    bb = np.zeros(last - first + 1, complex)
    lo, hi = max(0, -first), min(len(bb), len(baseband) - first)
    if hi > lo:
        bb[lo:hi] = baseband[lo + first:hi + first]
    if snr_db is not None:
        power = np.mean(np.abs(baseband) ** 2)
        sigma = np.sqrt(noise_var(power, snr_db) / 2)
        bb += sigma * (rng.standard_normal(len(bb)) + 1j * rng.standard_normal(len(bb)))
    up = signal.upfirdn(interp_filter(), bb, up=OVERSAMPLE)
    delay = (len(interp_filter()) - 1) // 2
    s = lagrange(up, tau16 - first * OVERSAMPLE + delay)
    amp = ADC_FULL * 10 ** (level_dbfs / 20)
    cycles = (center_hz + cfo_hz) / (FS_ADC * (1 + eps))
    phase = 2 * np.pi * np.mod(cycles * n, 1.0)
    return amp * np.real(s * np.exp(1j * phase))


def adc(x):
    q = np.floor(x + 0.5)
    clipped = int(np.sum((q > ADC_FULL - 1) | (q < -ADC_FULL)))
    return np.clip(q, -ADC_FULL, ADC_FULL - 1).astype(np.int64), clipped


def center_word(center_hz):
    return int(round(center_hz * 2 ** 32 / FS_ADC)) % 2 ** 32
