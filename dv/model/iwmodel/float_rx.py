import numpy as np
from scipy import signal

from . import case as cases
from . import ddc
from . import detect as detection
from . import fe
from . import waveform as wf

K = (wf.V - wf.DC).astype(float)
CP_K = wf.CONT_PILOTS - wf.DC
UPPER = wf.CONT_PILOTS > wf.DC
GRID_V = 1 + 3 * np.arange(256)
GRID_K = GRID_V - wf.DC
WINDOW_ADVANCE = 16
SEGMENT = 5
SHIFTS = (-4, -2, 0, 2, 4)
MEAN_K = np.mean(np.abs(CP_K))
REF_LEAD_EXTRA = 24
REF_LEAD_ENTERED = 16
STEP_COARSE = 12
STEP_MAX = 96
RSEARCH_MARGIN = 2.0
DELAY_LIMIT = 128.0
# an R that fails in acquire restarts the carrier about this many samples after R's window ends:
# the framer's 1,024 samples, R's wait and transform, and the DDC settling
RESTART_AFTER_R = 2048
# one unit of the baseband in 12-bit correlator samples: the DDC gives 8 units, the correlator
# drops 4 bits
CORR_UNIT = 8 / 16


# front end
def halfband(numtaps, stop_hz, fs):
    return signal.remez(numtaps, [0, wf.HALF_BW, stop_hz, fs / 2], [1, 0], fs=fs) * 2


def frontend_ideal(adc, center_hz):
    n = np.arange(len(adc))
    z = adc * np.exp(-2j * np.pi * np.mod(center_hz / wf.FS_ADC * n, 1.0)) * 2
    h = signal.firwin(16 * 48 + 1, 9.6e6, fs=wf.FS_ADC, window=("kaiser", 11.0))
    y = signal.upfirdn(h, z, down=16)
    delay = (len(h) - 1) // 2
    return y, delay / 16.0


# carrier sample timing of the interface chapter: sample j of carrier c is the chain output at ADC
# index 16 j + 4 c - 248, counted from clock 0 after reset, and the testbench hands its first
# adc.hex line to the ADC port in a clock k with k mod 4 = ADC_FIRST_CLOCK_PHASE
ADC_FIRST_CLOCK_PHASE = 2
SAMPLE_INDEX_OFFSET = -248
SAMPLE_CLOCK_OFFSET = 62
VALID_AFTER_RESTART = 650
STAGE2_RESTART_SKIP = 10
HB_DELAY = 196


def sample_phase(cid):
    """adc.hex sample index, modulo 16, of the last input of carrier cid's samples."""
    return (4 * cid + SAMPLE_INDEX_OFFSET - 4 * ADC_FIRST_CLOCK_PHASE) % 16


def sample_clock(k, cid):
    """adc.hex line of the clock in which sample k of the receiver is formed."""
    return 4 * k + SAMPLE_CLOCK_OFFSET + sample_phase(cid) // 4


def allpass_cascade(x, coefs, order):
    for a in coefs:
        num = np.zeros(order + 1)
        den = np.zeros(order + 1)
        num[0], num[order] = a, 1.0
        den[0], den[order] = 1.0, a
        x = signal.lfilter(num, den, x)
    return x


def decimate_stage(x, kind):
    """One decimate-by-two stage of the front-end chapter in double precision, from zero state,
    output m taken at input index 2 m."""
    if kind == fe.BANDPASS:
        branches = [[c / 2 ** fe.COEF_BITS for c in b] for b in fe.FOURTHBAND]
        n = np.arange(len(x))
        y = np.zeros(len(x), complex)
        for k, coefs in enumerate(branches):
            shifted = np.concatenate([np.zeros(k), x[:len(x) - k]]) * (1j ** k)
            y += allpass_cascade(shifted.astype(complex), coefs, 4)
        return 2 * np.real(y / 4 * np.exp(-1j * np.pi * (n % 8) / 4))[0::2]
    branches = [[c / 2 ** fe.COEF_BITS for c in b] for b in fe.HALFBAND]
    y = allpass_cascade(x, branches[0], 2)
    delayed = np.concatenate([[0.0], x[:-1]])
    y = y + (-1.0 if kind == fe.HIGHPASS else 1.0) * allpass_cascade(delayed, branches[1], 2)
    return (y / 2)[0::2]


def frontend_chain(adc, center_hz, cid, restart_clock=None):
    """Carrier baseband from the plan's allpass stages, the NCO and the two DDC halfbands in double
    precision, sample k formed from the adc.hex samples up to 16 k + sample_phase(cid).

    The NCO phase starts at an arbitrary point, which turns the whole stream by a constant and
    leaves the receiver's output unchanged. After a restart stage 2 starts from zero state.
    """
    ok, _, kind1, kind2, invert, word = fe.plan_word(1, wf.center_word(center_hz))
    if not ok:
        raise ValueError(f"no stage plan for {center_hz} Hz")

    # lead the vectors by zeros so that their indices agree with the ADC index modulo 16
    lead = 4 * ADC_FIRST_CLOCK_PHASE % 16
    x = np.concatenate([np.zeros(lead), np.asarray(adc, float)])
    first = decimate_stage(x, kind1)
    if restart_clock is not None:
        first[:max(0, 2 * (restart_clock - STAGE2_RESTART_SKIP) + lead // 2)] = 0.0
    z = decimate_stage(first, kind2)

    # mixer, with the spectrum turned back where the plan inverts it
    r = np.arange(len(z))
    w = 2 * z * np.exp(-2j * np.pi * ((word * r) % 2 ** 32) / 2 ** 32)
    if invert:
        w = np.conj(w)

    # HB1 output r on r mod 2 and HB2 output on r mod 4 of the carrier's phase
    offset = (sample_phase(cid) + lead) // 4
    hb1 = np.array(ddc.HB1, float) / sum(ddc.HB1)
    hb2 = np.array(ddc.HB2, float) / sum(ddc.HB2)
    half = signal.lfilter(hb1, 1.0, w)[offset % 2::2]
    return signal.lfilter(hb2, 1.0, half)[offset // 2::2]


def group_delay(response, freqs, rate, step=1e3):
    turn = np.angle(response(freqs + step) * np.conj(response(freqs - step)))
    return -turn / (2 * np.pi * 2 * step) * rate


def chain_delay(center_hz):
    """tau(f_c), tau_mean and D of the interface chapter, in ADC samples."""
    _, _, kind1, kind2, _, _ = fe.plan_word(1, wf.center_word(center_hz))
    hb = [[c / 2 ** fe.COEF_BITS for c in b] for b in fe.HALFBAND]
    bp = [[c / 2 ** fe.COEF_BITS for c in b] for b in fe.FOURTHBAND]
    rate1 = wf.FS_ADC
    rate2 = rate1 / 2

    def stage(kind, rate):
        if kind == fe.BANDPASS:
            return lambda f: fe.bandpass_response(bp, f, rate)
        return lambda f: fe.halfband_response(hb, f, rate, kind == fe.HIGHPASS)

    def onward(kind, f):
        if kind == fe.BANDPASS:
            return f - rate1 / 8
        return rate1 / 2 - f if kind == fe.HIGHPASS else f

    freqs = center_hz + np.linspace(-7.2e6, 7.2e6, 577)
    tau = group_delay(stage(kind1, rate1), freqs, rate1) \
        + 2 * group_delay(stage(kind2, rate2), onward(kind1, freqs), rate2)
    at_centre = tau[len(freqs) // 2]
    mean = float(np.mean(tau))
    return at_centre, mean, HB_DELAY + mean


def baseband(adc, center_hz, cid, restart_clock=None):
    """Receiver samples and their delay in samples: sample k carries the carrier's envelope at
    adc.hex sample 16 k - 16 delay, to within the spread of the front end's group delay."""
    r = frontend_chain(adc, center_hz, cid, restart_clock)
    return r, (chain_delay(center_hz)[2] - sample_phase(cid)) / wf.OVERSAMPLE


# interpolation rows
def wiener_row(offset, taps, half_width):
    # grid spacing 3 bins; correlation of a uniform delay profile of +-half_width samples about
    # the set's centre, which the grid has been turned by
    pos = 3.0 * np.asarray(taps, float)

    def corr(dv):
        return np.sinc(2 * half_width * dv / wf.FFT_N)

    r_pp = corr(pos[:, None] - pos[None, :]) + 1e-3 * np.eye(len(pos))
    r_p = corr(pos - offset)
    return np.linalg.solve(r_pp, r_p)


# taps, centre and half-width of the delay range in samples; set 0 is linear
INTERP_SETS = {0: (2, 16, None), 1: (12, 20, 20), 2: (12, 32, 32), 3: (12, 64, 64)}
FIR_WINDOW = (-5, 6)


def interp_matrix(interp_set):
    """Maps the 256 grid values to the 769 bins v."""
    n_taps, centre, half_width = INTERP_SETS[interp_set]
    mat = np.zeros((wf.NUM_V, 256), complex)
    for v in range(wf.NUM_V):
        g0 = (v - 1) // 3
        offset = (v - 1) / 3.0
        window = np.arange(max(g0 + FIR_WINDOW[0], 0), min(g0 + FIR_WINDOW[1], 255) + 1)
        if half_width is None:
            x0 = min(max(g0, window[0]), window[-1] - 1)
            frac = offset - x0
            taps = np.array([x0, x0 + 1])
            row = np.array([1 - frac, frac])
        else:
            order = np.argsort(np.abs(window - offset), kind="stable")
            taps = np.sort(window[order[:n_taps]])
            row = wiener_row(3 * (offset - taps[0]), taps - taps[0], half_width)
        # the grid is turned by the centre delay before the row and the estimate turned back
        turn = np.exp(2j * np.pi * centre * (GRID_K[taps] - (v - wf.DC)) / wf.FFT_N)
        mat[v, taps] = row * turn
    return mat


# synchronization
def integer_search(y_r, lead=40):
    # the ramp matches the lead of the first R window
    z = wf.zc_values() * np.exp(-2j * np.pi * lead * (wf.V - wf.DC) / wf.FFT_N)
    scores = []
    for s in SHIFTS:
        prod = np.zeros(wf.NUM_V, complex)
        v = wf.V[wf.ACTIVE]
        prod[v] = y_r(v + s) * np.conj(z[v])
        total = 0.0
        for lo in range(0, wf.NUM_V - SEGMENT + 1, SEGMENT):
            seg = np.arange(lo, lo + SEGMENT)
            if wf.DC in seg:
                continue
            total += abs(prod[seg].sum()) ** 2
        scores.append(total)
    order = np.argsort(scores)[::-1]
    return SHIFTS[order[0]], scores[order[0]] / max(scores[order[1]], 1e-30)


class Symbol:
    def __init__(self, frame, index, values, cycle):
        self.frame = frame
        self.index = index
        self.values = values
        self.cycle = cycle
        self.gap = False
        self.errors = []
        self.pilot = wf.pilot_mask(index)[wf.ACTIVE]


class FloatRx:
    def __init__(self, n_data, interp_set=1, freq_kp=15, freq_ki=4, time_kp=2, time_ki=6,
                 det_threshold=cases.DEFAULT_CFG["det_threshold"], ref_delay=2):
        self.n_data = n_data
        # slots from R to the period whose step carries R's correction; 2 is the shortest that
        # the synchronization chapter allows
        self.ref_delay = ref_delay
        self.threshold = det_threshold / 65536
        self.interp = interp_matrix(interp_set)

        # a shift of 15 disables its path
        def gain(shift):
            return 0.0 if shift >= 15 else 2.0 ** -shift

        self.freq_kp = gain(freq_kp)
        self.freq_ki = gain(freq_ki)
        self.time_kp = gain(time_kp)
        self.time_ki = gain(time_ki)
        self.trace = []
        self.windows = []

    def run(self, r, restart=0):
        # an R that fails in acquire restarts the carrier, and none of that acquisition's symbols
        # leaves
        while True:
            stored = self.acquire(r, restart)
            if stored is None:
                return []
            if stored[0] == "restart":
                restart = stored[1]
                continue
            return self.equalize(stored)

    def acquire(self, r, restart):
        # the detection rule of the synchronization chapter
        found = detection.detect(r, restart, self.threshold, unit=CORR_UNIT)
        self.windows = []
        if found is None:
            return None
        start, frac = found
        word_frac = frac / wf.FFT_N
        freq_int = 0.0
        freq = word_frac

        # framer starts 24 samples early; the first R enters 16 of them, so D0 is stepped near its place
        pos = start - wf.CP_LEN - REF_LEAD_EXTRA + wf.SYM_LEN
        slot = 1
        theta = 0.0
        tau = 0.0
        jump = 0.0
        rho = 0.0
        tau_ref = 0.0
        q = 0
        zc = wf.zc_values()
        pilots = wf.pilot_values()
        stored = []
        frame = 0
        pending = []
        step = 0
        settle = False
        # tag.uncorrected: from the first R's window until a correction from R has been entered
        awaiting = False
        self.entries = []
        while pos + wf.SYM_LEN + 2 < len(r):
            kind = slot % (self.n_data + 2)
            uncorrected = awaiting
            n = np.arange(wf.SYM_LEN)
            rot = r[pos:pos + wf.SYM_LEN] * np.exp(-1j * (theta + 2 * np.pi * freq * n))
            period_freq = freq
            win = rot[wf.CP_LEN - WINDOW_ADVANCE:wf.CP_LEN - WINDOW_ADVANCE + wf.FFT_N]
            bins = np.fft.fft(8 * win) / 32
            w_off = jump - tau
            self.windows.append((slot, kind, pos + wf.CP_LEN - WINDOW_ADVANCE, step, rho))

            def y_at(v, shift):
                return bins[(np.asarray(v) - wf.DC + shift) % wf.FFT_N]

            if kind == 1:
                shift, ratio = integer_search(lambda v: y_at(v, q))
                self.trace.append(("rsearch", shift, ratio))
                if slot == 1:
                    if ratio < RSEARCH_MARGIN:
                        self.trace.append(("restart", frame))
                        return ("restart", pos + wf.CP_LEN - WINDOW_ADVANCE + wf.FFT_N + RESTART_AFTER_R)
                    passed = True
                    q += shift
                    tau += REF_LEAD_ENTERED
                    jump += REF_LEAD_ENTERED
                    w_off = jump - tau
                    awaiting = True
                else:
                    # in track candidate 0 must win with the margin
                    passed = shift == 0 and ratio >= RSEARCH_MARGIN
                tau_ref = tau
                y = y_at(wf.V, q)
                stored.append({"kind": "R", "y": y, "w": w_off, "frame": frame, "q": q,
                               "x": zc, "cycle": pos * 4, "passed": passed})

                # every passed R corrects the delay estimate and leaves its placement for the
                # windows of its frame that were placed before the correction
                if passed:
                    g = y[GRID_V] * np.conj(zc[GRID_V])
                    slope = np.angle(np.sum(g[1:] * np.conj(g[:-1]))) / (2 * np.pi)
                    window_pos = min(max(slope * wf.FFT_N / 3, -DELAY_LIMIT), DELAY_LIMIT - 1 / 256)
                    pending.append((slot + self.ref_delay, ("ref", -WINDOW_ADVANCE - window_pos - tau_ref,
                                                            slot == 1)))
                    self.entries.append((slot + 1, frame, w_off - window_pos - WINDOW_ADVANCE))
                    self.trace.append(("ref_delay", window_pos))
            elif kind >= 2:
                m = kind - 2
                y = y_at(wf.V, q)
                x = np.where(wf.pilot_mask(m), pilots, 0)
                stored.append({"kind": "D", "m": m, "y": y, "w": w_off, "frame": frame, "q": q,
                               "x": x, "cycle": pos * 4, "slot": slot, "uncorrected": uncorrected})
                meas = self.measure(stored)
                if meas is not None:
                    pending.append((slot + 2, meas))

            # loops act two slots after the measured symbol
            for _, meas in [p for p in pending if p[0] == slot + 1]:
                if meas[0] == "ref":
                    tau += meas[1]
                    jump += meas[1]
                    settle = settle or meas[2]
                    awaiting = False
                    continue
                inc, delay = meas
                u = 1.125 * inc / (2 * np.pi) / wf.SYM_LEN
                freq_int += self.freq_ki * u
                freq = word_frac + freq_int + self.freq_kp * u
                rho += self.time_ki * -delay
                tau += self.time_kp * -delay
            pending = [p for p in pending if p[0] > slot + 1]

            # period start of the next slot, single slips and large steps
            period = wf.SYM_LEN
            whole = int(np.floor(tau + rho + 0.5))
            # the first R's correction after the detection is stepped whole
            if settle or abs(whole) >= STEP_COARSE:
                step = max(-STEP_MAX, min(STEP_MAX, whole))
            else:
                step = int(np.sign(whole))
            settle = False
            tau += rho - step
            period += step

            # the derotator turns every sample the framer counts, so a step carries the phase on
            theta = np.mod(theta + 2 * np.pi * period_freq * period, 2 * np.pi)
            pos += period
            slot += 1
            if kind == self.n_data + 1:
                frame += 1
        return stored

    def measure(self, stored):
        cur = stored[-1]
        prev = stored[-2] if len(stored) > 1 else None
        # a failed R leaves D0 without a previous symbol
        if prev is None or prev["frame"] != cur["frame"] or not prev.get("passed", True):
            cur["phi"] = 0.0
            cur["t"] = cur["w"]
            return None
        prev.setdefault("t", prev["w"])
        if prev["kind"] == "D" and prev["m"] != cur["m"] - 1:
            cur["phi"] = prev.get("phi", 0.0)
            cur["t"] = prev["t"] + cur["w"] - prev["w"]
            return None
        v = wf.CONT_PILOTS
        ratio = (cur["y"][v] / cur["x"][v]) * np.conj(prev["y"][v] / prev["x"][v])
        ratio *= np.abs(cur["x"][v]) * np.abs(prev["x"][v])
        ratio *= np.exp(-2j * np.pi * CP_K * (cur["w"] - prev["w"]) / wf.FFT_N)
        upper = ratio[UPPER].sum()
        lower = ratio[~UPPER].sum()
        total = upper + lower
        dphi = np.angle(total)
        prev.setdefault("phi", 0.0)
        cur["phi"] = prev["phi"] + dphi
        if prev["kind"] == "D":
            energy = np.sum(np.abs(cur["y"][v]) ** 2) + np.sum(np.abs(prev["y"][v]) ** 2)
            noise = max(0.0, energy - 2 * abs(total)) / 32
            cur["noise"] = noise
        delay = np.angle(upper * np.conj(lower)) / (2 * np.pi) * wf.FFT_N / (2 * MEAN_K)
        # the measured delay change follows the signal, where the window offset follows the loop
        cur["t"] = prev["t"] + cur["w"] - prev["w"] + delay
        distance = wf.SYM_LEN + round(cur["w"]) - round(prev["w"])
        inc = np.angle(np.exp(1j * (dphi - 2 * np.pi * cur["q"] * distance / wf.FFT_N)))
        return inc, delay

    def equalize(self, stored):
        out = []
        noise_avg = None
        by_frame = {}
        for s in stored:
            by_frame.setdefault(s["frame"], []).append(s)
            if "noise" in s:
                noise_avg = s["noise"] if noise_avg is None else noise_avg + (s["noise"] - noise_avg) / 16
            s["noise_avg"] = noise_avg
        for frame, syms in sorted(by_frame.items()):
            ref = next((s for s in syms if s["kind"] == "R" and s["passed"]), None)
            data = {s["m"]: s for s in syms if s["kind"] == "D"}
            for m, sym in sorted(data.items()):
                shift = self.window_correction(sym)
                grid = self.grid(sym, m, ref, data, shift)
                h = (self.interp @ grid) * np.exp(-2j * np.pi * shift * K / wf.FFT_N)
                y = sym["y"]
                sigma = sym["noise_avg"] if sym["noise_avg"] is not None else 0.0
                x = y * np.conj(h) / (np.abs(h) ** 2 + sigma)
                out.append(Symbol(frame, m, x[wf.ACTIVE], sym["cycle"]))
                out[-1].slot = sym["slot"]
                out[-1].correction = shift
        return out

    def window_correction(self, sym):
        """Whole samples X_n by which an uncorrected window is interpolated as if placed from R."""
        if not sym["uncorrected"]:
            return 0

        # the job is triggered when the symbol three positions on has been written
        trigger = sym["slot"] + 3
        made = [e for e in self.entries if e[1] % 2 == sym["frame"] % 2 and e[0] <= trigger]
        if not made or made[-1][1] != sym["frame"]:
            return 0
        diff = made[-1][2] - sym["t"] + 0.5
        return int(np.floor((diff + 128) % 256 - 128))

    def pilot_estimate(self, sym, m_src, ref, data):
        if m_src < 0:
            if ref is None:
                return None
            g = ref["y"][GRID_V] * np.conj(wf.zc_values()[GRID_V])
            return g, ref
        src = data.get(m_src)
        if src is None:
            return None
        return src["y"][GRID_V] / wf.pilot_values()[GRID_V], src

    def grid(self, sym, m, ref, data, shift=0):
        out = np.zeros(256, complex)
        phase = np.arange(256) % 4
        for r in range(4):
            sel = phase == r
            m_e = m - ((m - r) % 4)
            w = (m - m_e) / 4
            earlier = self.pilot_estimate(sym, m_e, ref, data)
            later = self.pilot_estimate(sym, m_e + 4, ref, data) if m_e < m and m_e + 4 < self.n_data else None
            if later is None:
                w = 0.0
            if earlier is None:
                w = 1.0
            acc = np.zeros(sel.sum(), complex)
            for est, weight in ((earlier, 1 - w), (later, w)):
                if est is None or weight == 0:
                    continue
                values, src = est
                turn = (sym["phi"] - src["phi"]) + GRID_K[sel] * (sym["t"] + shift - src["t"]) / wf.FFT_N * 2 * np.pi
                acc += weight * values[sel] * np.exp(1j * turn)
            out[sel] = acc
        return out


def run_carrier(samples, seg, interp_set=None, restart_clock=None, ref_delay=2):
    """Symbols of one carrier; after a restart clock the receiver starts again from zero with the
    first sample that the interface chapter makes valid."""
    r, _ = baseband(samples.astype(float), seg["center_hz"], seg["id"], restart_clock)
    rx = FloatRx(seg["n_data"], seg["interp_set"] if interp_set is None else interp_set,
                 seg["freq_kp"], seg["freq_ki"], seg["time_kp"], seg["time_ki"], seg["det_threshold"],
                 ref_delay)
    if restart_clock is None:
        return rx.run(r), rx
    first = restart_clock + VALID_AFTER_RESTART - sample_clock(0, seg["id"])
    return rx.run(r, -(-first // 4)), rx


def reference(samples, case, expected):
    """EVM and aligned equalized symbols per carrier, as (evm, keys, values); keys hold the
    segment, frame and data index of each row of values."""
    from . import check
    result = {}
    clocks = int(expected["clocks"])
    for carrier in case["carriers"]:
        segs = check.load_segments(expected, carrier["id"])
        if not segs or carrier.get("retune"):
            continue
        symbols, _ = run_carrier(samples, carrier)
        parts = [(symbols, segs, 0)]

        # a restarted carrier detects S again, as the design does; each acquisition is aligned
        # with its own segment, because the new one may go on at the very symbol where the old
        # one stops
        restart = carrier.get("restart")
        if restart:
            again, _ = run_carrier(samples, carrier, restart_clock=restart["clock"])
            parts = [([s for s in symbols if s.cycle < restart["clock"]], segs[:1], 0), (again, segs[1:], 1)]
        err = ref = 0.0
        aligned = []
        for found, part_segs, first in parts:
            res = check.check_carrier(carrier["id"], found, part_segs, carrier["sco_ppm"], clocks)
            err += res.err
            ref += res.ref
            aligned += [(seg_index + first, frame, index, values)
                        for seg_index, frame, index, values in res.aligned]
        evm = 10 * np.log10(err / ref) if ref else np.inf
        keys = np.array([a[:3] for a in aligned], dtype=np.int64).reshape(-1, 3)
        values = np.array([a[3] for a in aligned], dtype=np.complex64).reshape(-1, wf.NUM_ACTIVE)
        result[carrier["id"]] = (evm, keys, values)
    return result


def reference_evm(samples, case, expected):
    return {cid: found[0] for cid, found in reference(samples, case, expected).items()}


def window_errors(rx, carrier, delay):
    """Window start minus its nominal place 16 samples before the useful part, per slot."""
    eps = carrier["sco_ppm"] * 1e-6
    errors = {}
    since = {}
    count = 0
    for slot, _, first, step, _ in rx.windows:
        count = 0 if step else count + 1
        useful = slot * wf.SYM_LEN + wf.CP_LEN
        nominal = carrier["start_sample"] / wf.OVERSAMPLE + useful * (1 + eps) + delay - WINDOW_ADVANCE
        errors[slot] = first - nominal
        since[slot] = count
    return errors, since


def main(argv=None):
    import argparse
    from . import check
    from . import gen
    parser = argparse.ArgumentParser(description="per-symbol EVM and window error of the model")
    parser.add_argument("--case", required=True)
    parser.add_argument("--frames", type=int)
    args = parser.parse_args(argv)
    case = cases.load(args.case, args.frames)
    samples, expected = gen.build(case)
    for carrier in case["carriers"]:
        segs = check.load_segments(expected, carrier["id"])
        if not segs or carrier.get("retune"):
            continue
        seg = segs[0]
        r, delay = baseband(samples.astype(float), carrier["center_hz"], carrier["id"])
        rx = FloatRx(carrier["n_data"], carrier["interp_set"], carrier["freq_kp"], carrier["freq_ki"],
                     carrier["time_kp"], carrier["time_ki"], carrier["det_threshold"])
        symbols = rx.run(r)
        errors, since = window_errors(rx, carrier, delay)
        print(f"carrier {carrier['id']}: slot frame m window_error_samples slots_since_slip x_n evm_db")
        by_index = {}
        for sym in symbols:
            if sym.frame >= len(seg["values"]):
                continue
            ref = seg["values"][sym.frame, sym.index]
            data = ~seg["pilot"][sym.index]
            evm = 10 * np.log10(np.sum(np.abs(sym.values[data] - ref[data]) ** 2) / np.sum(np.abs(ref[data]) ** 2))
            by_index.setdefault(sym.index, []).append(evm)
            print(f"  {sym.slot:5d} {sym.frame:4d} {sym.index:3d} {errors[sym.slot]:8.3f} "
                  f"{since[sym.slot]:4d} {sym.correction:4d} {evm:7.2f}")
        for m, values in sorted(by_index.items()):
            print(f"MEASURED float_evm_db_by_index carrier {carrier['id']} m {m} {np.mean(values):.2f}")


if __name__ == "__main__":
    import sys
    sys.exit(main())
