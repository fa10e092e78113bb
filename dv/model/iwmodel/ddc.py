import numpy as np

CARRIERS = 4
PHASE_BITS = 32
ANGLE_BITS = 24
INPUT_SHIFT = 4
MIX_BITS = 22
HB1_BITS = 20
OUT_BITS = 16
LATENCY = 35
SETTLE = 133

ATAN = [2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
        5215, 2608, 1304, 652, 326, 163, 81, 41, 20]

HB1 = [-150, 0, 1073, 0, -4381, 0, 19842, 32768,
       19842, 0, -4381, 0, 1073, 0, -150]
HB1_SHIFT = 18

HB2 = [41, 0, -154, 0, 416, 0, -935, 0, 1859, 0, -3393, 0,
       5851, 0, -9804, 0, 16650, 0, -31488, 0, 100557, 159188,
       100557, 0, -31488, 0, 16650, 0, -9804, 0, 5851, 0,
       -3393, 0, 1859, 0, -935, 0, 416, 0, -154, 0, 41]
HB2_SHIFT = 20

HB1_FRAC = 16
HB2_FRAC = 18
CORDIC_GAIN = float(np.prod([np.sqrt(1 + 2.0 ** (-2 * i)) for i in range(len(ATAN))]))


def saturate(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def fits(value, bits):
    return bool(np.all((value >= -(1 << (bits - 1))) & (value < (1 << (bits - 1)))))


def phases(word, restart):
    """Phase register p(n) of one carrier, p(0) = 0."""
    count = len(word)
    p = np.zeros(count, dtype=np.int64)
    mask = (1 << PHASE_BITS) - 1
    value = 0
    for n in range(count):
        p[n] = value
        value = 0 if restart[n] else (value + int(word[n])) & mask
    return p


def cordic(x, p):
    """Quadrant step and eighteen rotations of 16 x(n) by -p(n), returns X_18, Y_18."""
    x = np.asarray(x, dtype=np.int64)
    a = np.asarray(p, dtype=np.int64) >> (PHASE_BITS - ANGLE_BITS)
    u = (a + (1 << 21)) % (1 << ANGLE_BITS)
    q = u >> 22
    z = (u % (1 << 22)) - (1 << 21)
    scaled = x << INPUT_SHIFT
    zero = np.zeros_like(scaled)
    big_x = np.select([q == 0, q == 1, q == 2, q == 3], [scaled, zero, -scaled, zero])
    big_y = np.select([q == 0, q == 1, q == 2, q == 3], [zero, -scaled, zero, scaled])
    overflow = False
    for i, angle in enumerate(ATAN):
        d = np.where(z >= 0, 1, -1)
        big_x, big_y = big_x + d * (big_y >> i), big_y - d * (big_x >> i)
        z = z - d * angle
        overflow |= not (fits(big_x, MIX_BITS) and fits(big_y, MIX_BITS) and fits(z, ANGLE_BITS))
    return big_x, big_y, overflow


def fir(samples, taps):
    """Exact integer convolution with zero history, same length as samples."""
    acc = np.zeros(len(samples), dtype=np.int64)
    for k, tap in enumerate(taps):
        if tap:
            acc[k:] += tap * samples[:len(samples) - k]
    return acc


def carrier(x, word, invert, restart, slot):
    """Datapath of one carrier: returns y2 at every input cycle (zero off its decimation phase)."""
    count = len(x)
    p = phases(word, restart)
    w_re, y18, overflow = cordic(x, p)
    w_im = np.where(invert, -y18, y18)

    # hb1 on n mod 2 = (slot + 1) mod 2
    y1 = []
    for part in (w_re, w_im):
        rounded = (fir(part, HB1) + (1 << (HB1_SHIFT - 1))) >> HB1_SHIFT
        overflow |= not fits(rounded, HB1_BITS)
        y1.append(saturate(rounded, HB1_BITS))
    hb1_phase = (slot + 1) % 2
    hb2_phase = (slot + 1) % 4

    # hb2 on every second hb1 output, n mod 4 = (slot + 1) mod 4
    y2 = []
    for part in y1:
        even = part[hb1_phase::2]
        acc = fir(even, HB2)
        out = saturate((acc + (1 << (HB2_SHIFT - 1))) >> HB2_SHIFT, OUT_BITS)
        full = np.zeros(count, dtype=np.int64)
        full[hb1_phase::2] = out
        keep = np.zeros(count, dtype=bool)
        keep[hb2_phase::4] = True
        y2.append(np.where(keep, full, 0))
    return y2[0], y2[1], overflow


def run(valid, data, ok, invert, word, restart):
    """Cycle-by-cycle output of iw_ddc for per-carrier input arrays of shape (cycles, 4).

    Returns valid, carrier, re and im of sample_o for every cycle t, with data zero when invalid,
    and a flag that is set when a register the specification calls overflow-free would overflow.
    """
    valid = np.asarray(valid, dtype=np.int64)
    count = valid.shape[0]
    out_valid = np.zeros(count, dtype=bool)
    out_re = np.zeros(count, dtype=np.int64)
    out_im = np.zeros(count, dtype=np.int64)
    slot = np.arange(count) % CARRIERS
    overflow = False
    for c in range(CARRIERS):
        running = (valid[:, c] != 0) & (np.asarray(ok)[:, c] != 0) & (np.asarray(restart)[:, c] == 0)
        x = np.where(running, np.asarray(data, dtype=np.int64)[:, c], 0)
        re, im, flag = carrier(x, np.asarray(word)[:, c], np.asarray(invert)[:, c] != 0,
                                   np.asarray(restart)[:, c] != 0, c)
        overflow |= flag

        # run counter r(t), valid when r(t) >= 133
        r = np.zeros(count, dtype=np.int64)
        value = 0
        for n in range(count):
            r[n] = value
            value = min(value + 1, SETTLE) if running[n] else 0
        mine = (slot == c) & (r >= SETTLE)
        delayed_re = np.zeros(count, dtype=np.int64)
        delayed_im = np.zeros(count, dtype=np.int64)
        delayed_re[LATENCY:] = re[:count - LATENCY]
        delayed_im[LATENCY:] = im[:count - LATENCY]
        out_valid |= mine
        out_re = np.where(mine, delayed_re, out_re)
        out_im = np.where(mine, delayed_im, out_im)
    return out_valid, slot, out_re, out_im, overflow


def response(taps, frequencies, rate):
    """Complex response of an integer tap list normalized to its DC gain."""
    taps = np.asarray(taps, dtype=float)
    k = np.arange(len(taps))
    return np.exp(-2j * np.pi * np.outer(frequencies / rate, k)) @ taps / taps.sum()
