import numpy as np

N = 1024
STAGES = 10
INTERNAL_W = 18
TWIDDLE_ONE = 16384


def sat(x, bits):
    return np.clip(x, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def bitrev(p, bits=STAGES):
    p = np.asarray(p)
    r = np.zeros_like(p)
    for b in range(bits):
        r |= ((p >> b) & 1) << (bits - 1 - b)
    return r


def twiddles(delay):
    m = 4 * delay
    p = np.arange(m)
    n3 = p % delay
    k2 = (p // delay) % 2
    k1 = (p // (2 * delay)) % 2
    e = n3 * (k1 + 2 * k2)
    wr = np.floor(TWIDDLE_ONE * np.cos(2 * np.pi * e / m) + 0.5).astype(np.int64)
    wi = np.floor(-TWIDDLE_ONE * np.sin(2 * np.pi * e / m) + 0.5).astype(np.int64)
    return wr, wi


def transform(re, im):
    """Bit-exact transform of symbols (..., 1024) of 16-bit parts; bins in natural order."""
    xr = np.asarray(re, dtype=np.int64) * 4
    xi = np.asarray(im, dtype=np.int64) * 4
    shape = xr.shape
    xr = xr.reshape(-1, N).copy()
    xi = xi.reshape(-1, N).copy()
    p = np.arange(N)
    for s in range(STAGES):
        delay = N >> (s + 1)
        upper = (p // delay) % 2 == 0
        ia = p[upper]
        ib = ia + delay
        ar, ai = xr[:, ia], xi[:, ia]
        br, bi = xr[:, ib], xi[:, ib]
        if s % 2:
            rot = (ia % (4 * delay)) >= 2 * delay
            br, bi = np.where(rot, bi, br), np.where(rot, -br, bi)
        sr, si = ar + br, ai + bi
        dr, di = ar - br, ai - bi
        if s % 2 == 0:
            sr, si = sat((sr + 1) >> 1, INTERNAL_W), sat((si + 1) >> 1, INTERNAL_W)
            dr, di = sat((dr + 1) >> 1, INTERNAL_W), sat((di + 1) >> 1, INTERNAL_W)
        else:
            sr, si, dr, di = (sat(v, INTERNAL_W) for v in (sr, si, dr, di))
        xr[:, ia], xi[:, ia] = sr, si
        xr[:, ib], xi[:, ib] = dr, di
        if s % 2 and s < STAGES - 1:
            wr, wi = twiddles(delay)
            w_r, w_i = wr[p % (4 * delay)], wi[p % (4 * delay)]
            mr = (xr * w_r - xi * w_i + 8192) >> 14
            mi = (xr * w_i + xi * w_r + 8192) >> 14
            xr, xi = sat(mr, INTERNAL_W), sat(mi, INTERNAL_W)
    yr = sat((xr + 2) >> 2, 16)
    yi = sat((xi + 2) >> 2, 16)
    out_r = np.empty_like(yr)
    out_i = np.empty_like(yi)
    out_r[:, bitrev(p)] = yr
    out_i[:, bitrev(p)] = yi
    return out_r.reshape(shape), out_i.reshape(shape)


def reorder(bins_r, bins_i, shift):
    """The 777 bins v = -4 .. 772 of one transformed symbol with bin shift q."""
    v = np.arange(-4, 773)
    index = (v - 384 + shift) % N
    return bins_r[..., index], bins_i[..., index]
