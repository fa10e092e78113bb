import numpy as np

EQ_W = 12
OUT_ONE = 512
SEED_BITS = 6
MANT_FRAC = 17


def _div_round(num, den):
    # round half up of num / den for den > 0, python integers
    return (2 * num + den) // (2 * den)


def equalize(yr, yi, hr, hi, noise_var):
    """Ideal outputs 512 N / D rounded and saturated, element by element.

    The specification fixes the result within one LSB of 512 N / D, so this is
    the centre of the allowed interval, not a bit-exact image of the reciprocal.
    """
    yr, yi, hr, hi = (np.asarray(a, dtype=object) for a in (yr, yi, hr, hi))
    sigma = np.broadcast_to(np.asarray(noise_var, dtype=object), yr.shape)
    p = hr * hr + hi * hi
    d = p + sigma
    nr = yr * hr + yi * hi
    ni = yi * hr - yr * hi
    out_i = np.zeros(yr.shape, dtype=np.int64)
    out_q = np.zeros(yr.shape, dtype=np.int64)
    for idx in np.ndindex(yr.shape):
        if d[idx] == 0:
            continue
        out_i[idx] = _div_round(OUT_ONE * nr[idx], d[idx])
        out_q[idx] = _div_round(OUT_ONE * ni[idx], d[idx])
    lim = 1 << (EQ_W - 1)
    return np.clip(out_i, -lim, lim - 1), np.clip(out_q, -lim, lim - 1)


def exact(yr, yi, hr, hi, noise_var):
    """512 N / D before rounding, as float, for the one-LSB check."""
    yr, yi, hr, hi = (np.asarray(a, dtype=np.float64) for a in (yr, yi, hr, hi))
    d = hr * hr + hi * hi + np.asarray(noise_var, dtype=np.float64)
    with np.errstate(invalid="ignore", divide="ignore"):
        out_i = np.where(d > 0, OUT_ONE * (yr * hr + yi * hi) / d, 0.0)
        out_q = np.where(d > 0, OUT_ONE * (yi * hr - yr * hi) / d, 0.0)
    return out_i, out_q


def log2_pwl(x):
    x = int(x)
    e = x.bit_length() - 1
    m = (8 * x >> e) - 8
    return 8 * e + m


def reliability(hr, hi, noise_var):
    p = int(hr) * int(hr) + int(hi) * int(hi)
    sigma = int(noise_var)
    if p == 0:
        return 0
    if sigma == 0:
        return 255
    return min(255, max(1, 64 + log2_pwl(p) - log2_pwl(sigma)))


def recip_seed(index):
    return int(np.floor(2 ** MANT_FRAC / (1 + (index + 0.5) / 64) + 0.5))


def newton_reference(d):
    """Float image of the normalized Newton-Raphson reciprocal of D, for the budget."""
    d = int(d)
    shift = d.bit_length() - 1
    mant = d / 2 ** shift
    index = int((mant - 1) * 64)
    r = recip_seed(index) / 2 ** MANT_FRAC
    for _ in range(2):
        r = r * (2 - mant * r)
    return r / 2 ** shift
