"""One measurement of the adaptation engine and its per-slot result registers."""

from dataclasses import dataclass

from . import align, obs_model, quality
from .params import CAPTURE_SAMPLES

PROC_MIN = 1024
PROC_MAX = 8064
PROC_REF_START = align.PROC_REF_START

# Register window of the adaptation engine section
ADAPT_BASE = 0x08000
ADAPT_CTRL = ADAPT_BASE + 0x000
ADAPT_STATUS = ADAPT_BASE + 0x004
ADAPT_COUNT = ADAPT_BASE + 0x008
SOLVE_REGULARIZATION = ADAPT_BASE + 0x010
SOLVE_STEP = ADAPT_BASE + 0x014
SOLVE_PIVOT = ADAPT_BASE + 0x018
SOLVE_REFINE = ADAPT_BASE + 0x01C
ACCUM_SHIFT = ADAPT_BASE + 0x020
ACCUM_STATUS = ADAPT_BASE + 0x024

ADAPT_CTRL_MEASURE = 1
ADAPT_COUNT_RESET = 0x1F80
SOLVE_STEP_RESET = 0x3F800000
SOLVE_REFINE_RESET = 2

RES_STATUS = 0x100
RES_ALIGN = 0x104
RES_GAIN_I = 0x108
RES_GAIN_Q = 0x10C
RES_GAIN_EXP = 0x110
RES_NMSE = 0x114
RES_ACP = 0x118
RES_ENERGY = 0x11C
RES_STRIDE = 0x20
RES_VALID = 1 << 0
RES_BUSY = 1 << 1
RES_NO_PEAK = 1 << 2
RES_NO_GAIN = 1 << 3
RES_EDGE = 1 << 4


def step_refused(value):
    """SOLVE_STEP refuses NaN, infinities and negative values, and takes -0."""
    exponent = (value >> 23) & 0xFF
    return exponent == 0xFF or (value >> 31 == 1 and value & 0x7FFFFFFF != 0)


def result_reg(slot, offset):
    return ADAPT_BASE + offset + RES_STRIDE * slot


def eq_tap_address(chain, port, tap):
    return 0x09000 + chain * 0x80 + port * 0x20 + 4 * tap


def weight_address(chain, beam, port):
    return 0x0A000 + chain * 0x100 + beam * 0x10 + 4 * port


def filter_address(k):
    return 0x0B000 + 4 * k


def iq_word(value):
    """A complex register value, I in 15:0 and Q in 31:16."""
    return (value[0] & 0xFFFF) | ((value[1] & 0xFFFF) << 16)


@dataclass
class Settings:
    count: int = ADAPT_COUNT_RESET
    eq_taps: tuple = obs_model.IDENTITY_TAPS
    weight: tuple = (obs_model.ONE_Q14, 0)
    filter_taps: tuple = quality.SUGGESTED_FILTER


@dataclass
class Measurement:
    """The figures of a capture, ml (the monitor's main-lobe signal x + e) and e of the
    processed samples as the quality monitor and the accumulator see them, and o_d of the apply
    pass's beats."""
    alignment: object
    quality: object
    ml: tuple
    e: tuple
    o_d: tuple

    @property
    def edge(self):
        """An edge capture has no apply pass, so it has no quality figures, ml or e."""
        return self.alignment.edge

    def status(self):
        """RES_STATUS once the results are written."""
        flags = ((RES_NO_PEAK, self.alignment.no_peak), (RES_NO_GAIN, self.alignment.no_gain),
                 (RES_EDGE, self.edge))
        return RES_VALID | sum(bit for bit, on in flags if on)

    def registers(self):
        """(offset, value) of every result register but RES_STATUS."""
        gain = self.alignment.gain
        nmse, acp, energy = (0, 0, 0) if self.edge else self.quality.words()
        return [
            (RES_ALIGN, self.alignment.lag | (self.alignment.frac << 8)),
            (RES_GAIN_I, gain.re & 0x3FFFF),
            (RES_GAIN_Q, gain.im & 0x3FFFF),
            (RES_GAIN_EXP, gain.exp & 0xFF),
            (RES_NMSE, nmse),
            (RES_ACP, acp),
            (RES_ENERGY, energy),
        ]


def measure(x, u, o, settings=Settings()):
    """The figures of one capture from its three buffers, each an (I, Q) pair of 8192 samples."""
    if not PROC_MIN <= settings.count <= PROC_MAX:
        raise ValueError(f"processed count {settings.count} outside {PROC_MIN}..{PROC_MAX}")
    for buffer in (x, u, o):
        if len(buffer[0]) != CAPTURE_SAMPLES:
            raise ValueError("a capture buffer holds 8192 samples")
    q = obs_model.equalize(*o, settings.eq_taps)
    found = align.align(*u, *q, settings.count)
    if found.edge:
        return Measurement(found, None, None, None, None)
    o_d = align.apply_pass(*q, found.lag, found.frac, settings.count)
    window = align.apply_window(settings.count)
    x_a = (x[0][window], x[1][window])
    u_a = (u[0][window], u[1][window])
    gain_inv = (found.gain_inv.re, found.gain_inv.im, found.gain_inv.exp)
    ml, e = obs_model.error_stage(x_a, u_a, o_d, gain_inv, settings.weight)
    processed = slice(PROC_REF_START, PROC_REF_START + settings.count)
    figures = quality.measure((x[0][processed], x[1][processed]), ml, e, settings.filter_taps)
    return Measurement(found, figures, ml, e, o_d)
