"""Register map of Iwaki-OFDM, the one description read by gen_regs.py.

Access types:
  rw   read and write
  ro   read only, a write is refused with PSLVERR
  w1c  write one to clear
  w1p  write one to request an action, the read value shows status
"""
from collections import namedtuple

Field = namedtuple("Field", "name lsb width reset desc")
Reg = namedtuple("Reg", "name offset access desc fields")

NUM_CARRIERS = 4
CARRIER_BASE = 0x100
CARRIER_STRIDE = 0x100

IRQ_CAUSES = [
    ("frame", "frame detected"),
    ("lock_loss", "loss of lock"),
    ("out_drop", "data symbol refused at the output"),
    ("fft_drop", "symbol dropped at the FFT"),
    ("cfg_err", "apply refused or no stage plan"),
    ("rsearch_fail", "integer offset check failed"),
]
IRQ_CAUSE_STRIDE = 8

COUNTERS = [
    ("cnt_frames", "frames detected"),
    ("cnt_delivered", "data symbols delivered"),
    ("cnt_out_drop", "data symbols refused at the output"),
    ("cnt_fft_drop", "symbols dropped at the FFT"),
    ("cnt_discard", "data symbols discarded by a restart"),
    ("cnt_slip", "sample slips"),
    ("cnt_lock_loss", "losses of lock"),
    ("cnt_rsearch_fail", "failed integer offset checks"),
]


def _irq_fields(reset_desc):
    fields = []
    for carrier in range(NUM_CARRIERS):
        for bit, (name, desc) in enumerate(IRQ_CAUSES):
            fields.append(Field(f"c{carrier}_{name}", carrier * IRQ_CAUSE_STRIDE + bit, 1, 0,
                                f"carrier {carrier}, {desc}{reset_desc}"))
    return fields


GLOBAL = [
    Reg("id", 0x000, "ro", "identification and version", [
        Field("minor", 0, 8, 0x00, "minor version"),
        Field("major", 8, 8, 0x01, "major version"),
        Field("part", 16, 16, 0x4957, "part code"),
    ]),
    Reg("job_queue_max", 0x004, "ro", "channel estimation job queue high-water mark", [
        Field("level", 0, 8, 0, "most jobs queued at once since reset"),
    ]),
    Reg("irq_status", 0x010, "w1c", "pending interrupt causes", _irq_fields("")),
    Reg("irq_enable", 0x014, "rw", "interrupt enable mask", _irq_fields(", enable")),
    Reg("irq_pending", 0x018, "ro", "irq_status and irq_enable", _irq_fields(", enabled and pending")),
]

CARRIER = [
    Reg("ctrl", 0x00, "rw", "shadow enable", [
        Field("enable", 0, 1, 0, "carrier enable"),
    ]),
    Reg("center_freq", 0x04, "rw", "shadow center frequency", [
        Field("word", 0, 32, 0, "center frequency word of the front end"),
    ]),
    Reg("n_data", 0x08, "rw", "shadow data symbols per frame", [
        Field("count", 0, 8, 4, "N_D, a multiple of 4 from 4 to 252"),
    ]),
    Reg("detect", 0x0C, "rw", "shadow detection settings", [
        Field("threshold", 0, 16, 0x4000, "detection threshold"),
        Field("fail_limit", 16, 4, 3, "consecutive failed checks that end tracking"),
    ]),
    Reg("loop", 0x10, "rw", "shadow tracking loop gains", [
        Field("freq_kp_shift", 0, 4, 2, "frequency loop proportional shift"),
        Field("freq_ki_shift", 4, 4, 6, "frequency loop integral shift"),
        Field("time_kp_shift", 8, 4, 2, "timing loop proportional shift"),
        Field("time_ki_shift", 12, 4, 6, "timing loop integral shift"),
    ]),
    Reg("interp", 0x14, "rw", "shadow frequency interpolation set", [
        Field("set", 0, 2, 0, "interpolation coefficient set"),
    ]),
    Reg("apply", 0x18, "w1p", "apply the shadow configuration", [
        Field("apply", 0, 1, 0, "write one to apply, reads one while the apply waits"),
    ]),
    Reg("status", 0x1C, "ro", "carrier status", [
        Field("state", 0, 2, 0, "0 off, 1 search, 2 acquire, 3 track"),
        Field("plan_ok", 2, 1, 0, "a stage plan exists"),
        Field("plan_error", 3, 1, 0, "no stage plan for the center frequency"),
        Field("nd_error", 4, 1, 0, "the last apply was refused for N_D"),
        Field("enabled", 5, 1, 0, "applied enable"),
        Field("restart_pending", 6, 1, 0, "a restart request waits for the hold-off"),
        Field("stage1", 8, 2, 0, "stage-1 filter, 0 lowpass, 1 bandpass, 2 highpass"),
        Field("stage2", 10, 2, 0, "stage-2 filter, same coding"),
        Field("invert", 12, 1, 0, "odd number of spectral inversions"),
        Field("epoch", 16, 4, 0, "current epoch"),
    ]),
    Reg("frac_offset", 0x20, "ro", "fractional frequency offset", [
        Field("value", 0, 32, 0, "signed, sign-extended from 16 bits"),
    ]),
    Reg("int_offset", 0x24, "ro", "integer frequency offset", [
        Field("value", 0, 32, 0, "signed bin shift, sign-extended from 5 bits"),
    ]),
    Reg("freq_loop", 0x28, "ro", "frequency loop value", [
        Field("value", 0, 32, 0, "signed"),
    ]),
    Reg("time_loop", 0x2C, "ro", "timing loop value", [
        Field("value", 0, 32, 0, "signed, sign-extended from 16 bits"),
    ]),
    Reg("noise_var", 0x30, "ro", "noise variance", [
        Field("value", 0, 32, 0, "bin LSB squared"),
    ]),
    Reg("nco_word", 0x34, "ro", "residual frequency of the stage plan", [
        Field("value", 0, 32, 0, "fine NCO word"),
    ]),
    Reg("in_flight", 0x38, "ro", "data symbols in flight", [
        Field("count", 0, 8, 0, "started and not yet admitted, refused or dropped"),
    ]),
]
for index, (name, desc) in enumerate(COUNTERS):
    CARRIER.append(Reg(name, 0x40 + 4 * index, "ro", desc, [
        Field("count", 0, 32, 0, "saturating count"),
    ]))
CARRIER.append(Reg("cnt_clear", 0x60, "w1p", "counter clear", [
    Field(name, index, 1, 0, f"write one to clear {name}") for index, (name, _) in enumerate(COUNTERS)
]))


def carrier_base(carrier):
    return CARRIER_BASE + carrier * CARRIER_STRIDE


def reset_value(reg):
    return sum(field.reset << field.lsb for field in reg.fields)


def field_mask(reg):
    return sum(((1 << field.width) - 1) << field.lsb for field in reg.fields)


def all_registers():
    """Every register instance as (name, address, reg)."""
    out = [(reg.name, reg.offset, reg) for reg in GLOBAL]
    for carrier in range(NUM_CARRIERS):
        for reg in CARRIER:
            out.append((f"c{carrier}_{reg.name}", carrier_base(carrier) + reg.offset, reg))
    return out
