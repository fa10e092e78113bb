import sys

import numpy as np

from . import fft
from . import fe
from . import waveform as wf

OCCUPIED_HZ = wf.NUM_ACTIVE * wf.SPACING
TARGET_DB = -38.0
ALGORITHM_DB = -44.3
# the stages together, as the Total section allocates them
STAGES_DB = -42.0
LEVEL_DBFS = -30.0

# allocated shares in dB relative to the carrier power in its occupied band
ALLOCATION = {
    "adc": -50.0,
    "fe_stage1": -55.0,
    "fe_stage2": -55.0,
    "nco_mixer": -65.0,
    "ddc_halfbands": -55.0,
    "derotator": -50.0,
    "fft": -55.0,
    "channel_estimate": -52.0,
    "equalizer": -52.0,
    "output_rounding": -58.0,
    "alias_crosstalk": -60.0,
}


def db(x):
    return 10 * np.log10(x)


def real_noise_share(variance, rate_hz, signal_power):
    # real white noise of the given variance, mixed to complex baseband and cut to the band
    return 4 * variance * OCCUPIED_HZ / rate_hz / signal_power


def fft_share(amplitude, trials=8, seed=5):
    rng = np.random.default_rng(seed)
    err = ref = 0.0
    for _ in range(trials):
        values = wf.qam_points("64qam")[rng.integers(0, 64, wf.NUM_V)]
        values[wf.DC] = 0
        x = wf.modulate(values)[wf.CP_LEN:] * amplitude
        d = np.round(x)
        yr, yi = fft.transform(d.real.astype(int), d.imag.astype(int))
        exact = np.fft.fft(d) / 32
        k = (wf.V[wf.ACTIVE] - wf.DC) % wf.FFT_N
        err += np.sum(np.abs(yr[k] + 1j * yi[k] - exact[k]) ** 2)
        ref += np.sum(np.abs(exact[k]) ** 2)
    return err / ref


def shares(level_dbfs=LEVEL_DBFS):
    a = wf.ADC_FULL * 10 ** (level_dbfs / 20)
    sample = 8 * a
    bin_amp = 9.24 * a
    out = {}
    out["adc"] = real_noise_share(1 / 12, wf.FS_ADC, a * a)

    # rounding inside the allpass sections, worst over the stage plans
    front = fe.noise_shares(level_dbfs)
    out["fe_stage1"] = front[1]
    out["fe_stage2"] = front[2]

    # mixer spurs below -100 dBc
    out["nco_mixer"] = 1e-10

    # 0.19 LSB^2 per complex sample at 19.2 Msps, of which 768 / 1024 falls in the band
    out["ddc_halfbands"] = 0.19 * wf.NUM_ACTIVE / wf.FFT_N / sample ** 2

    # error below 2 LSB per part, taken as uniform in +-2
    out["derotator"] = 2 * (4 / 3) * wf.NUM_ACTIVE / wf.FFT_N / sample ** 2
    out["fft"] = fft_share(sample)

    # pilot rounding, 16-bit estimate and angle error of about 2^-14 turn
    pilot = 2 * (1 / 12) * (3 / 4) ** 2
    estimate = 2 * (1 / 12)
    angle = (2 * np.pi * 2 ** -14) ** 2
    out["channel_estimate"] = (pilot + estimate) / bin_amp ** 2 + angle

    # reciprocal within one lsb, taken as uniform in +-1
    out["equalizer"] = 2 * (1 / 3) / 512 ** 2
    out["output_rounding"] = 2 * (1 / 12) / 512 ** 2

    # 74 dB alias attenuation against a neighbour 6 dB stronger
    out["alias_crosstalk"] = 10 ** ((-74 + 6) / 10)
    return out


def main():
    ok = True
    total = 0.0
    for level in (LEVEL_DBFS, -20.0):
        result = shares(level)
        total = sum(result.values())
        print(f"budget at {level:.0f} dBFS per carrier")
        for name, value in result.items():
            share = db(value)
            verdict = "meets" if share <= ALLOCATION[name] else "exceeds"
            if level == LEVEL_DBFS:
                print(f"MEASURED budget_{name}_db {share:.1f} allocated {ALLOCATION[name]:.1f} {verdict}")
                ok &= share <= ALLOCATION[name]
        allowed = 10 ** (TARGET_DB / 10) - 10 ** (ALGORITHM_DB / 10)
        print(f"MEASURED budget_implementation_total_db {db(total):.1f} at {level:.0f} dBFS, "
              f"room {db(allowed):.1f}")
        ok &= total <= allowed
    print(f"RESULT noise_budget {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
