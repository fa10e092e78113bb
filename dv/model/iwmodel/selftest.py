import contextlib
import io
import json
import os
import sys
import tempfile

import numpy as np
from scipy import signal

from . import case as cases
from . import check
from . import ddc
from . import fe
from . import eq
from . import fft
from . import float_rx
from . import gen
from . import ideal_rx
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

    # counters at the end of the transmission as a correct design leaves them
    snapshot = dict.fromkeys(check.SNAPSHOT_FIELDS, 0)
    snapshot["frames"] = int(expected["c0_frames_low"])
    snapshot["slip"] = int(expected["c0_slips_low"])
    snapshot["out_drop"] = 0 if drop is None else 1
    with open(os.path.join(path, "snapshot_counters.txt"), "w", encoding="ascii") as handle:
        values = " ".join(str(snapshot[key]) for key in check.SNAPSHOT_FIELDS)
        handle.write(f"0 {int(expected['c0_snapshot_clock'])} {values}\n")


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
    design_error_checks(case_path, out, expected)
    write_axis(out, expected, drop=5, gap_on_next=False)
    verdict("checker_catches_loss", quiet(check.main, ["--case", case_path, "--dir", out]) != 0)
    os.remove(os.path.join(out, "axis.txt"))
    verdict("checker_missing_file", quiet(check.main, ["--case", case_path, "--dir", out]) != 0)

    # D1 to D3 of frame 0 after a delivered D0 and a restart 100 clocks before D2 leaves the
    # framer: D1 has surely left it, D2 may have, and D3 has not
    seg = {"n_data": 4, "values": np.zeros((2, 4, wf.NUM_ACTIVE)), "frame_start": np.array([0.0, 96768.0])}
    clock = check.window_clock(seg, 0, 2, 0.0) + check.FRAMER_CLOCKS - 100
    bounds = tuple(int(b) for b in check.in_flight_bounds(seg, (0, 0), clock, 0.0))
    verdict("checker_in_flight_bounds", bounds == (1, 2), f"{bounds}")


def design_error_checks(case_path, out, expected):
    # the written stream is about -45 dB from the transmitted values, so a double-precision
    # output at the transmitted values passes the -42 dB limit and one near -35 dB fails it
    case = json.load(open(case_path, encoding="utf-8"))
    case["targets"] = {"design_error_db_max": -42.0, "lost_symbols_max": 0}
    limited = os.path.join(out, "design_error.json")
    with open(limited, "w", encoding="utf-8") as handle:
        json.dump(case, handle)
    values = expected["c0s0_values"]
    frames, n_data = values.shape[:2]
    keys = np.array([(0, f, m) for f in range(frames) for m in range(n_data)])
    rng = np.random.default_rng(2)
    original = dict(expected)
    sim_log = os.path.join(out, "sim.log")
    with open(sim_log, "w", encoding="ascii") as handle:
        handle.write(f"MEASURED adc_first_clock {400 + float_rx.ADC_FIRST_CLOCK_PHASE}\n")
    for name, spread, passes in (("design_error_clean", 0.0, True), ("design_error_catches", 0.012, False)):
        rows = values.reshape(-1, wf.NUM_ACTIVE)
        rows = rows + spread * (rng.standard_normal(rows.shape) + 1j * rng.standard_normal(rows.shape))
        np.savez_compressed(os.path.join(out, "expected.npz"), **original, c0_float_keys=keys,
                            c0_float_values=rows)
        verdict(f"checker_{name}", (quiet(check.main, ["--case", limited, "--dir", out]) == 0) == passes)
    with open(sim_log, "w", encoding="ascii") as handle:
        handle.write(f"MEASURED adc_first_clock {401 + float_rx.ADC_FIRST_CLOCK_PHASE}\n")
    verdict("checker_replay_phase", quiet(check.main, ["--case", limited, "--dir", out]) != 0)
    os.remove(sim_log)
    np.savez_compressed(os.path.join(out, "expected.npz"), **original)
    verdict("checker_design_error_without_reference",
            quiet(check.main, ["--case", limited, "--dir", out]) != 0)


def float_checks():
    case = cases.load(os.path.join(CASES, "top_one_carrier.json"))
    samples, expected = gen.build(case)
    evm = float_rx.reference_evm(samples, case, expected)[0]
    print(f"MEASURED float_evm_noiseless_db {evm:.2f}")
    verdict("float_noiseless", evm <= -38)

    # chain delay against the interface chapter's table, and a tone through the receiver's front
    # end read at the sample instants of that chapter
    n = np.arange(16 * 12000)
    for centre, table in ((30e6, 217.48), (76.8e6, 216.79), (130e6, 209.16)):
        tau, _, delay = float_rx.chain_delay(centre)
        turns = []
        for offset in (0.0, 20e3):
            tone = centre + 0.3e6 + offset
            r, _ = float_rx.baseband(100 * np.cos(2 * np.pi * tone / wf.FS_ADC * n), centre, 1)
            k = np.arange(4000, 11000)
            at = 16 * k + float_rx.sample_phase(1)
            mixed = tone - wf.center_word(centre) * wf.FS_ADC / 2 ** 32
            turns.append(np.mean(r[k] * np.exp(-2j * np.pi * mixed / wf.FS_ADC * at)))
        measured = -np.angle(turns[1] * np.conj(turns[0])) / (2 * np.pi * 20e3) * wf.FS_ADC
        tau_tone = float_rx.chain_delay(centre + 0.3e6 + 10e3)[0] + float_rx.HB_DELAY
        print(f"MEASURED float_chain_delay {centre / 1e6:.1f} MHz D {delay:.2f} table {table:.2f}, "
              f"tone group delay {measured:.2f} model {tau_tone:.2f} ADC samples, gain {abs(turns[0]) / 100:.4f}")
        verdict(f"float_chain_delay_{centre / 1e6:.0f}", abs(delay - table) < 0.05
                and abs(measured - tau_tone) < 0.1 and abs(abs(turns[0]) / 100 - 1) < 1e-3)
    case = cases.load(os.path.join(CASES, "top_offsets.json"))
    case["n_frames"] = 2
    samples, expected = gen.build(case)
    for carrier in case["carriers"]:
        _, rx = float_rx.run_carrier(samples, carrier)
        shift = rx.trace[0][1]
        want = int(round(carrier["cfo_spacings"]))
        ok = shift == want or (abs(carrier["cfo_spacings"] % 2 - 1) < 0.01 and abs(shift - want) == 1)
        verdict(f"float_integer_offset_{carrier['cfo_spacings']:+.0f}", ok, f"q' {shift}")


def ideal_checks():
    # without an offset only the converter is left; at 50 ppm the floor is the analytic
    # intercarrier interference, the mean of (pi k eps)^2 / 3 over the active bins
    case = cases.load(os.path.join(CASES, "top_sco.json"), 2)
    k = (wf.V - wf.DC)[wf.ACTIVE]
    for ppm in (0.0, 50.0, -50.0):
        for carrier in case["carriers"]:
            carrier["sco_ppm"] = ppm
        samples, expected = gen.build(case)
        floor = ideal_rx.reference_evm(samples, case, expected)[0]
        print(f"MEASURED ideal_evm_db {ppm:+.0f} ppm {floor:.2f}")
        if ppm == 0.0:
            verdict("ideal_no_offset", floor <= -55)
        else:
            ici = 10 * np.log10(np.mean((np.pi * k * ppm * 1e-6) ** 2 / 3))
            verdict(f"ideal_ici_{ppm:+.0f}ppm", abs(floor - ici) <= 1.0, f"analytic {ici:.2f}")


def ddc_filter_checks():
    rate = 76.8e6
    edge = 7.275e6
    for name, taps, fir_rate, stop, attenuation, gain in (
            ("hb1", ddc.HB1, rate, 31.125e6, 90.2, 1 << ddc.HB1_FRAC),
            ("hb2", ddc.HB2, rate / 2, 11.925e6, 87.1, 318388)):
        h = np.array(taps)
        middle = len(h) // 2
        zeros = [h[k] == 0 for k in range(len(h)) if (k - middle) % 2 == 0 and k != middle]
        verdict(f"ddc_{name}_halfband_form", np.array_equal(h, h[::-1]) and all(zeros) and h.sum() == gain)
        freqs, resp = signal.freqz(h / h.sum(), worN=1 << 16, fs=fir_rate)
        stop_db = -20 * np.log10(np.max(np.abs(resp[freqs >= stop])))
        pass_dev = np.max(np.abs(np.abs(resp[freqs <= edge]) - 1))
        own = ddc.response(h, freqs, fir_rate)
        print(f"MEASURED ddc_{name}_stopband_db {stop_db:.2f}")
        print(f"MEASURED ddc_{name}_passband_ripple {pass_dev:.1e}")
        verdict(f"ddc_{name}_stopband", stop_db >= attenuation - 0.05)

        # the passband error of a halfband mirrors its stopband, plus the error of the rounded center tap
        center = abs(2 * h[middle] - h.sum()) / h.sum()
        verdict(f"ddc_{name}_ripple", pass_dev <= 10 ** (-stop_db / 20) + center + 1e-7)
        verdict(f"ddc_{name}_response_vs_scipy", np.max(np.abs(own - resp)) < 1e-9)
    verdict("ddc_hb2_cordic_gain", abs(318388 / (2 / ddc.CORDIC_GAIN * 2 ** ddc.HB2_FRAC) - 1) < 7e-5)
    angles = [round(np.arctan(2.0 ** -i) / (2 * np.pi) * 2 ** 24) for i in range(18)]
    verdict("ddc_cordic_angles", angles == ddc.ATAN)


def ddc_mixer_checks():
    # grid-aligned full-scale tone, so every error bin is a spur
    length = 4096
    n = np.arange(length)
    x = np.round(32767 * np.cos(2 * np.pi * 611 * n / length)).astype(np.int64)
    word = np.full(length, 1437 * (1 << 32) // length)
    p = ddc.phases(word, np.zeros(length, bool))
    w_re, w_im, overflow = ddc.cordic(x, p)
    ideal = ddc.CORDIC_GAIN * 16 * x * np.exp(-2j * np.pi * (p >> 8) / 2 ** 24)
    error = np.abs(np.fft.fft(w_re + 1j * w_im - ideal)) ** 2
    carrier_power = np.max(np.abs(np.fft.fft(ideal)) ** 2)
    spur = 10 * np.log10(np.max(error) / carrier_power)
    print(f"MEASURED ddc_mixer_worst_spur_dbc {spur:.1f}")
    verdict("ddc_mixer_spur", spur < -100 and not overflow)

    # halfband chain against scipy's polyphase decimator, slot 3 decimates on phase 0
    rng = np.random.default_rng(6)
    x = rng.integers(-12000, 12000, length)
    word = np.full(length, 0x2345_6789)
    y2_re, y2_im, _ = ddc.carrier(x, word, np.zeros(length, bool), np.zeros(length, bool), 3)
    p = ddc.phases(word, np.zeros(length, bool))
    w_re, w_im, _ = ddc.cordic(x, p)
    y1 = signal.upfirdn(ddc.HB1, (w_re + 1j * w_im).astype(complex), down=2)[:length // 2] / 2 ** 18
    y2 = signal.upfirdn(ddc.HB2, y1, down=2)[:length // 4] / 2 ** 20
    deviation = np.max(np.abs(y2_re[0::4] + 1j * y2_im[0::4] - y2))
    print(f"MEASURED ddc_halfbands_vs_upfirdn_lsb {deviation:.3f}")
    verdict("ddc_halfbands_vs_upfirdn", deviation < 1.0)


def ddc_tone_checks():
    # carrier, nco step, tone and interferer after mixing, in bins of an 8,192-point input grid
    length = 2048
    grid = 76.8e6 / (4 * length)
    plans = ((1500, 200, 1600), (2500, -300, -3627), (1100, 700, 1700), (3000, -650, 3700))
    cycles = 300 + 4 * length
    n = np.arange(cycles)
    shape = (cycles, 4)
    valid, ok = np.ones(shape, np.int64), np.ones(shape, np.int64)
    invert, restart = np.zeros(shape, np.int64), np.zeros(shape, np.int64)
    word, data = np.zeros(shape, np.int64), np.zeros(shape, np.int64)
    for c, (step, tone, interferer) in enumerate(plans):
        word[:, c] = step << 19
        data[:, c] = np.round(9600 * np.cos(2 * np.pi * (step + tone) * n / (4 * length) + c)
                              + 9600 * np.cos(2 * np.pi * (step + interferer) * n / (4 * length)))
    invert[:, 2] = 1
    out_valid, _, out_re, out_im, overflow = ddc.run(valid, data, ok, invert, word, restart)
    freqs = np.fft.fftfreq(length, 4 / 76.8e6)
    worst_gain = worst_alias = -999.0
    placed = True
    for c, (step, tone, interferer) in enumerate(plans):
        picks = np.arange(300 + c, 300 + c + 4 * length, 4)
        placed &= bool(np.all(out_valid[picks]))
        spectrum = np.fft.fft(out_re[picks] + 1j * out_im[picks]) / length
        power = np.abs(spectrum) ** 2
        want = (-tone if c == 2 else tone) % length
        placed &= int(np.argmax(power)) == want
        worst_gain = max(worst_gain, abs(20 * np.log10(np.abs(spectrum[want]) / 9600)))
        band = np.abs(freqs) <= 7.275e6
        band[want] = False
        worst_alias = max(worst_alias, 10 * np.log10(np.max(power[band]) / 9600 ** 2))
    print(f"MEASURED ddc_model_gain_error_db {worst_gain:.4f}")
    print(f"MEASURED ddc_model_worst_inband_dbc {worst_alias:.1f}")
    verdict("ddc_model_tone_placement", placed and not overflow, f"grid {grid:.0f} Hz")
    verdict("ddc_model_gain", worst_gain < 0.01)
    verdict("ddc_model_alias", worst_alias <= -74)


def fe_checks():
    halfband = [[c / 2 ** fe.COEF_BITS for c in b] for b in fe.HALFBAND]
    fourthband = [[c / 2 ** fe.COEF_BITS for c in b] for b in fe.FOURTHBAND]
    for name, kind, branches in (("lowpass", fe.LOWPASS, halfband), ("highpass", fe.HIGHPASS, halfband),
                                 ("bandpass", fe.BANDPASS, fourthband)):
        attenuation = fe.alias_attenuation(kind, branches)
        print(f"MEASURED fe_{name}_alias_attenuation_db {attenuation:.2f}")
        verdict(f"fe_{name}_alias", attenuation >= 74)

    # branch-rate structures against scipy.signal.lfilter at the input rate
    rng = np.random.default_rng(7)
    x = rng.standard_normal(4000)
    worst = max(np.max(np.abs(fe.direct_decimator(x, kind, branches) - fe.polyphase_decimator(x, kind, branches)))
                for kind, branches in ((fe.LOWPASS, halfband), (fe.HIGHPASS, halfband), (fe.BANDPASS, fourthband)))
    verdict("fe_polyphase_vs_lfilter", worst < 1e-9, f"max {worst:.1e}")

    # look-ahead and serial sections agree without quantization
    from fractions import Fraction
    a = Fraction(fe.HALFBAND[1][2], 2 ** fe.COEF_BITS)
    samples = [Fraction(int(v)) for v in rng.integers(-1000, 1000, 60)]
    serial, ahead = [], []
    x1 = x2 = y1 = y2 = Fraction(0)
    for sample in samples:
        serial.append(a * sample + x1 - a * (serial[-1] if serial else 0))
        ahead.append(a * sample + (1 - a * a) * x1 - a * x2 + a * a * y2)
        x1, x2, y1, y2 = sample, x1, ahead[-1], y1
    verdict("fe_lookahead_exact", serial == ahead)

    # bit-exact chain against double precision with the same coefficients
    clocks = 3000
    n = np.arange(4 * clocks)
    adc = np.clip(np.round(900 * np.cos(2 * np.pi * 0.0731 * n) + 200 * rng.standard_normal(n.size)), -2048, 2047)
    first = fe.stage1(adc.reshape(clocks, 4).astype(np.int64))
    deviation = 0.0
    for kind1 in (fe.LOWPASS, fe.BANDPASS, fe.HIGHPASS):
        reference1 = fe.direct_decimator(64 * adc, kind1, fourthband if kind1 == fe.BANDPASS else halfband)
        deviation = max(deviation, np.max(np.abs(np.array(first[kind1]) - reference1)[200:]) / 8)
        z = np.array(fe.stage2(first[kind1], fe.BANDPASS))
        reference2 = fe.direct_decimator(np.array(first[kind1]) / 8, fe.BANDPASS, fourthband)
        deviation = max(deviation, np.max(np.abs(z - reference2)[200:]))
    print(f"MEASURED fe_model_vs_double_lsb {deviation:.2f}")
    verdict("fe_model_vs_double", deviation < 2)

    # centers without a plan, against the table of the front-end page
    table = [(0.0, 9.6), (27.4875, 29.625), (47.175, 49.3125), (65.8875, 68.025), (85.575, 87.7125),
             (104.2875, 106.425), (123.975, 126.1125), (144.0, 153.6)]
    found = fe.gaps()
    close = len(found) == len(table) and all(abs(f[0] - t[0]) < 2e-3 and abs(f[1] - t[1]) < 2e-3
                                             for f, t in zip(found, table))
    verdict("fe_plan_gaps", close, " ".join(f"{low:.4f}-{high:.4f}" for low, high in found))

    shares = fe.noise_shares()
    for stage, share in shares.items():
        print(f"MEASURED fe_stage{stage}_rounding_share_db {10 * np.log10(share):.1f}")
    verdict("fe_rounding_shares", max(shares.values()) <= 10 ** -5.5)


def main():
    with tempfile.TemporaryDirectory(dir=os.environ.get("IW_MODEL_BUILD")) as work:
        waveform_checks()
        fft_checks()
        eq_checks()
        checker_checks(work)
        float_checks()
        ideal_checks()
        ddc_filter_checks()
        ddc_mixer_checks()
        ddc_tone_checks()
        fe_checks()
    failed = results.count(False)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
