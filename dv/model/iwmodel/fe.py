import numpy as np
from scipy import signal

LOWPASS, BANDPASS, HIGHPASS = 0, 1, 2


# double-precision prototypes

def allpass_poly(coefs, order):
    """Numerator and denominator of prod (a + z^-order) / (1 + a z^-order)."""
    num = np.array([1.0])
    den = np.array([1.0])
    for a in coefs:
        section_num = np.zeros(order + 1)
        section_den = np.zeros(order + 1)
        section_num[0], section_num[order] = a, 1.0
        section_den[0], section_den[order] = 1.0, a
        num = np.convolve(num, section_num)
        den = np.convolve(den, section_den)
    return num, den


def polyphase_response(branches, freqs, rate, shift=0.0):
    """Response of (1/M) sum_k z^-k A_k(z^M) at freqs - shift, M the number of branches."""
    count = len(branches)
    total = np.zeros(len(freqs), dtype=complex)
    omega = 2 * np.pi * (np.asarray(freqs) - shift) / rate
    for k, coefs in enumerate(branches):
        num, den = allpass_poly(coefs, count)
        _, resp = signal.freqz(num, den, worN=omega)
        total += np.exp(-1j * omega * k) * resp
    return total / count


def halfband_response(branches, freqs, rate, highpass=False):
    omega = 2 * np.pi * np.asarray(freqs) / rate
    parts = []
    for coefs in branches:
        num, den = allpass_poly(coefs, 2)
        parts.append(signal.freqz(num, den, worN=omega)[1])
    sign = -1.0 if highpass else 1.0
    return (parts[0] + sign * np.exp(-1j * omega) * parts[1]) / 2


def bandpass_response(branches, freqs, rate):
    """Fourth-band prototype translated by j z^-1, so its passband is centred on rate / 4."""
    return polyphase_response(branches, freqs, rate, shift=rate / 4)


def direct_decimator(x, kind, branches):
    """Float reference of one decimate-by-two stage at unity passband gain, filtered at the input rate."""
    x = np.asarray(x, dtype=float)
    if kind == BANDPASS:
        count = 4
        y = np.zeros(len(x), dtype=complex)
        n = np.arange(len(x))
        for k, coefs in enumerate(branches):
            num, den = allpass_poly(coefs, count)
            shifted = np.concatenate([np.zeros(k), x[:len(x) - k]]) * (1j ** k)
            # z -> -j z in the branch leaves z^-4 unchanged
            y += signal.lfilter(num, den, shifted.astype(complex))
        y /= count
        return 2 * np.real(y * np.exp(-1j * np.pi * n / 4))[0::2]
    count = 2
    y = np.zeros(len(x))
    for k, coefs in enumerate(branches):
        num, den = allpass_poly(coefs, count)
        shifted = np.concatenate([np.zeros(k), x[:len(x) - k]])
        sign = -1.0 if (kind == HIGHPASS and k == 1) else 1.0
        y += sign * signal.lfilter(num, den, shifted)
    return (y / count)[0::2]


def polyphase_decimator(x, kind, branches):
    """Same stage as direct_decimator, with every branch at its own polyphase rate."""
    x = np.asarray(x, dtype=float)
    count = 4 if kind == BANDPASS else 2
    outputs = []
    for k, coefs in enumerate(branches):
        num, den = allpass_poly(coefs, 1)
        if kind == BANDPASS:
            # output 2m takes branch 0 at 2m and branch 2 at 2m - 2, output 2m + 1 branches 1 and 3
            phase = x[k::4] if k < 2 else np.concatenate([[0.0], x[k::4]])
        else:
            phase = x[0::2] if k == 0 else np.concatenate([[0.0], x[1::2]])
        outputs.append(signal.lfilter(num, den, phase))
    if kind != BANDPASS:
        length = min(len(outputs[0]), len(outputs[1]))
        sign = -1.0 if kind == HIGHPASS else 1.0
        return (outputs[0][:length] + sign * outputs[1][:length]) / 2
    length = min(len(part) for part in outputs)
    y = np.zeros(2 * length)
    p = np.arange(length)
    sign = np.where(p % 2 == 0, 1.0, -1.0)
    y[0::2] = sign * (outputs[0][:length] - outputs[2][:length]) / 2
    y[1::2] = sign * (outputs[1][:length] - outputs[3][:length]) / 2
    return y


# bit-exact stages

COEF_BITS = 14
WORD_BITS = 20
OUT_BITS = 16
INPUT_SCALE = 64
HALFBAND = [[1021, 6906, 12768], [3639, 10048, 15179]]
# guard bits of the look-ahead loop sum below the section word
GUARD_BITS = 6
FOURTHBAND = [[281, 4806, 11779], [859, 6522, 13545], [1792, 8388, 14845], [3225, 10110, 15809]]


def trunc(p, s):
    return p >> s if p >= 0 else -((-p) >> s)


def rnd(p, s):
    return (p + (1 << (s - 1))) >> s


def sat(v, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, v))


def serial_section(samples, c):
    out = []
    x1 = y1 = 0
    for x in samples:
        y = sat(trunc(c * x + (x1 << COEF_BITS) - c * y1, COEF_BITS), WORD_BITS)
        out.append(y)
        x1, y1 = x, y
    return out


def floor_shift(p, s):
    return p >> s if s > 0 else p << -s


def csd_digits(value):
    """Canonic signed digits of a positive integer as (digit, position), digit +1 or -1."""
    digits = []
    position = 0
    while value:
        if value & 1:
            digit = 2 - (value & 3)
            digits.append((digit, position))
            value -= digit
        value >>= 1
        position += 1
    return digits


def lookahead_section(samples, c):
    c2 = c * c
    a = c << COEF_BITS
    b = (1 << (2 * COEF_BITS)) - c2
    grid = 2 * COEF_BITS - GUARD_BITS
    digits = csd_digits(c2)
    out = []
    x1 = x2 = y1 = y2 = 0
    for x in samples:
        v = rnd(a * x + b * x1 - a * x2, grid)
        p = sum(floor_shift(d * y2 << e, grid) for d, e in digits)
        y = sat(trunc(v + p, GUARD_BITS), WORD_BITS)
        out.append(y)
        x1, x2 = x, x1
        y1, y2 = y, y1
    return out


def branch(samples, coefs, section):
    for c in coefs:
        samples = section(samples, c)
    return samples


def polyphase(u, count, offset):
    """Branch inputs of a stage: u[count q + offset] with negative indices reading zero."""
    if offset >= 0:
        return list(u[offset::count])
    return [0] + list(u[count + offset::count])


def halfband_stage(u, section, shift, width):
    """Returns the lowpass and highpass outputs, one per pair of inputs."""
    p0 = branch(polyphase(u, 2, 0), HALFBAND[0], section)
    p1 = branch(polyphase(u, 2, -1), HALFBAND[1], section)
    length = len(u) // 2
    low = [sat(rnd(p0[m] + p1[m], shift), width) for m in range(length)]
    high = [sat(rnd(p0[m] - p1[m], shift), width) for m in range(length)]
    return low, high


def bandpass_stage(u, shift, width, q_offset=0):
    """Down-converting bandpass, q counted from q_offset so that the sign follows the absolute index."""
    g = [branch(polyphase(u, 4, offset), FOURTHBAND[k], serial_section)
         for k, offset in enumerate((0, 1, -2, -1))]
    out = []
    for q in range(len(u) // 4):
        sign = -1 if (q + q_offset) % 2 else 1
        out.append(sat(rnd(sign * (g[0][q] - g[2][q]), shift), width))
        out.append(sat(rnd(sign * (g[1][q] - g[3][q]), shift), width))
    return out


def stage1(adc):
    """Stage-1 lowpass, bandpass and highpass outputs for ADC samples x[n] (lane order within a clock)."""
    x = [INPUT_SCALE * int(v) for v in np.asarray(adc).reshape(-1)]
    low, high = halfband_stage(x, lookahead_section, 1, WORD_BITS)
    band = bandpass_stage(x, 1, WORD_BITS)
    return {LOWPASS: low, BANDPASS: band, HIGHPASS: high}


def stage2(part, kind, start=0):
    """Stage-2 output z[r], r >= start / 2, of an input sequence that begins at index start (a multiple of 4)."""
    if kind == BANDPASS:
        return bandpass_stage(part, 4, OUT_BITS, start // 4)
    low, high = halfband_stage(part, serial_section, 4, OUT_BITS)
    return low if kind == LOWPASS else high


# planner, frequencies in units of 307.2 MHz / 2^32

BW = 101_711_872
FP1 = 927 << 20
D1 = 84 << 20


# the DDC halfbands reject a carrier's own mirror only for residuals in [F2/16, 3 F2/16]
RESIDUAL_LOW = 1 << 27
RESIDUAL_HIGH = 3 << 27


def stage_windows(level):
    """Accepted input frequencies of a stage, per filter, as (low, high, output of g)."""
    rate = 1 << (32 - level)
    fp, d = FP1 >> level, D1 >> level
    low, high = (0, rate // 2) if level == 0 else (RESIDUAL_LOW, RESIDUAL_HIGH)
    return [
        (LOWPASS, max(BW, low), min(fp - BW, high), lambda g: g),
        (BANDPASS, max(rate // 8 + d + BW, rate // 8 + low), min(3 * rate // 8 - d - BW, rate // 8 + high),
         lambda g: g - rate // 8),
        (HIGHPASS, max(rate // 2 - fp + BW, rate // 2 - high), min(rate // 2 - BW, rate // 2 - low),
         lambda g: rate // 2 - g),
    ]


def stage_choice(g, level, onward=lambda g: True):
    for kind, low, high, out in stage_windows(level):
        if low <= g <= high and onward(out(g)):
            return kind, out(g)
    return None, None


def plan_word(enable, center):
    """ok, error, stage1, stage2, invert, nco_word of the plan for one configuration.

    Stage 1 takes the first filter, in the order lowpass, bandpass, highpass, after which stage 2
    has a filter, and stage 2 the first filter that holds the band with its residual in range.
    """
    if not enable:
        return (0, 0, 0, 0, 0, 0)
    kind1, g1 = stage_choice(int(center), 0, lambda g: stage_choice(g, 1)[0] is not None)
    if kind1 is None:
        return (0, 1, 0, 0, 0, 0)
    kind2, g2 = stage_choice(g1, 1)
    return (1, 0, kind1, kind2, int((kind1 == HIGHPASS) != (kind2 == HIGHPASS)), 4 * g2)


def run(adc, enable, center, restart, timing, first=None):
    """Cycle outputs of iw_fe: valid (clocks, 4), data (clocks, 4) and plan (clocks, 4, 6).

    adc is (clocks, 4) in lane order; enable, center and restart are (clocks, 4) per carrier. first may
    hold the stage-1 outputs of adc from an earlier call.
    """
    clocks = adc.shape[0]
    latency = timing["latency"]
    skip = timing["restart_skip"]
    plan_latency = timing["plan_latency"]
    settle = timing["settle"]
    first = stage1(adc) if first is None else first
    valid = np.zeros((clocks, 4), dtype=bool)
    data = np.zeros((clocks, 4), dtype=np.int64)
    plans = np.zeros((clocks, 4, 6), dtype=np.int64)
    for c in range(4):
        starts = [int(t) for t in np.nonzero(np.asarray(restart)[:, c])[0]]
        for i, t in enumerate(starts):
            end = starts[i + 1] if i + 1 < len(starts) else clocks - 1
            plan = plan_word(enable[t, c], center[t, c])
            loaded = t + plan_latency
            if loaded <= end:
                plans[loaded:end + 1, c] = plan
            if not plan[0]:
                continue

            # stage 2 from zero state, inputs before 2 (t + skip) read as zero
            first_m = max(0, 2 * (t + skip))
            aligned = (first_m // 4) * 4
            part = [0] * (first_m - aligned) + list(first[plan[2]][first_m:])
            z = stage2(part, plan[3], aligned)
            r0 = aligned // 2
            for k in range(t + plan_latency + settle, end + 1):
                r = k - latency
                valid[k, c] = True
                data[k, c] = z[r - r0] if 0 <= r - r0 < len(z) else 0
    return valid, data, plans


# design checks

def alias_attenuation(kind, branches, grid=4000):
    """Worst passband-to-alias ratio in dB of one stage, from the branch responses."""
    rate = 1.0
    fp = (FP1 >> 20) / 4096
    d = (D1 >> 20) / 4096
    if kind != BANDPASS:
        wanted = np.linspace(0, fp, grid) if kind == LOWPASS else np.linspace(0.5 - fp, 0.5, grid)
        gain = np.min(np.abs(halfband_response(branches, wanted, rate, kind == HIGHPASS)))
        alias = np.max(np.abs(halfband_response(branches, 0.5 - wanted, rate, kind == HIGHPASS)))
        return 20 * np.log10(gain / alias)

    # real input tone at phi: its +phi and -phi parts pass the complex filter, move by -1/8 and fold at 1/2
    phi = np.linspace(0, 0.5, 8 * grid)
    band = (phi >= 0.125 + d) & (phi <= 0.375 - d)
    gain = np.min(np.abs(bandpass_response(branches, phi[band], rate)))
    worst = 0.0
    for sign in (1, -1):
        level = np.abs(bandpass_response(branches, sign * phi, rate))
        out = np.abs((sign * phi - 0.125 + 0.25) % 0.5 - 0.25)
        lands = (out >= d) & (out <= 0.25 - d)
        if sign == 1:
            lands &= ~band
        worst = max(worst, np.max(level[lands]))
    return 20 * np.log10(gain / worst)


def plan_ranges(step=1 << 16):
    """Runs of center words below 2^31 with one plan kind, as (first, last, plan of first, plan of last).

    Words are scanned at step and every change is bisected to the exact word, so a run shorter than
    step could be missed; the shortest run of the present edges is over 10 MHz.
    """
    def kind(w):
        p = plan_word(1, w)
        return (p[0], p[2], p[3]) if p[0] else (0,)

    words = list(range(0, (1 << 31) + 1, step))
    kinds = [kind(w) for w in words]
    starts = [0]
    for i in range(len(words) - 1):
        if kinds[i] != kinds[i + 1]:
            low, high = words[i], words[i + 1]
            while high - low > 1:
                middle = (low + high) // 2
                if kind(middle) == kinds[i]:
                    low = middle
                else:
                    high = middle
            starts.append(high)
    ends = [w - 1 for w in starts[1:]] + [1 << 31]
    return [(a, b, plan_word(1, a), plan_word(1, b)) for a, b in zip(starts, ends)]


def gaps():
    """Center frequency ranges in MHz without a plan below 153.6 MHz, first and last word without one."""
    unit = 307.2 / 2 ** 32
    return [(a * unit, b * unit) for a, b, p, _ in plan_ranges() if not p[0]]


def noise_shares(level_dbfs=-30.0, outputs=4096, seed=8):
    """Rounding noise of stage 1 and stage 2 in the carrier band, as budget shares, worst over the plans."""
    rng = np.random.default_rng(seed)
    a = 2048 * 10 ** (level_dbfs / 20)
    clocks = outputs + 700
    n = np.arange(4 * clocks)
    hb = [[c / 2 ** COEF_BITS for c in b] for b in HALFBAND]
    bp = [[c / 2 ** COEF_BITS for c in b] for b in FOURTHBAND]
    occupied = 768 * 18.75e3
    shares = {1: 0.0, 2: 0.0}
    for center in (15e6, 38.4e6, 55e6, 64e6, 76.8e6, 95e6, 103e6, 115e6, 135e6):
        plan = plan_word(1, int(round(center / (307.2e6 / 2 ** 32))))
        spectrum = np.zeros(n.size, dtype=complex)
        freqs = np.fft.fftfreq(n.size, 1 / 307.2e6)
        inside = np.abs(freqs) <= 7.2e6
        spectrum[inside] = rng.standard_normal(inside.sum()) + 1j * rng.standard_normal(inside.sum())
        s = np.fft.ifft(spectrum)
        s *= a / np.sqrt(np.mean(np.abs(s) ** 2))
        x = np.clip(np.round(np.real(s * np.exp(2j * np.pi * center / 307.2e6 * n))), -2048, 2047)
        first = stage1(x.reshape(clocks, 4).astype(np.int64))
        u = np.array(first[plan[2]], dtype=float)
        z = np.array(stage2(list(first[plan[2]]), plan[3]), dtype=float)
        reference1 = direct_decimator(INPUT_SCALE * x, plan[2], bp if plan[2] == BANDPASS else hb)
        reference2 = direct_decimator(u / 8, plan[3], bp if plan[3] == BANDPASS else hb)

        # errors in units of the 16-bit stream (1/8 ADC LSB), over the settled part
        stage_freqs = []
        g = center
        for kind, rate in ((plan[2], 307.2e6), (plan[3], 153.6e6)):
            g = g - rate / 8 if kind == BANDPASS else (rate / 2 - g if kind == HIGHPASS else g)
            stage_freqs.append((g, rate / 2))
        for stage, error in ((1, (u - reference1)[-2 * outputs:] / 8), (2, (z - reference2)[-outputs:])):
            g, rate = stage_freqs[stage - 1]
            power = np.abs(np.fft.fft(error)) ** 2 / error.size ** 2
            f = np.fft.fftfreq(error.size, 1 / rate)
            in_band = np.abs(f - g) <= occupied / 2
            share = 4 * np.sum(power[in_band]) / (8 * a) ** 2
            shares[stage] = max(shares[stage], share)
    return shares
