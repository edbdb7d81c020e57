"""The transmit chain as the composition of its stages."""

from dataclasses import dataclass, field

import numpy as np

from . import cfr, fixed, gmp, hb
from .beam import BLANK, schedule
from .params import (BUILDS, CFR_CPG_BUSY_AFTER_CENTRE, CFR_STAGE_DELAY, CFR_TEST_LAG,
                     DPD_SAT_COUNTS_BLANKED,
                     GMP_RESET_MAG_DELAY, GMP_RESET_X_DELAY)


@dataclass
class ChainConfig:
    build: str
    hb_coeffs: list
    pulse: np.ndarray = None
    cfr_threshold: tuple = (0x7FFF, 0x7FFF)
    cfr_enable: tuple = (False, False)
    x_delay: tuple = GMP_RESET_X_DELAY
    mag_delay: tuple = GMP_RESET_MAG_DELAY
    dpd_bypass: bool = False
    luts: dict = field(default_factory=dict)   # beam -> LUT set at its preload
    commands: list = field(default_factory=list)


@dataclass
class ChainResult:
    h: tuple
    c1: tuple
    c2: tuple
    a: tuple
    y: tuple
    saturated: np.ndarray
    select: np.ndarray
    switched: int
    invalid: int
    cfr_dropped: tuple
    cfr_peaks: tuple
    plan: object = None


def run(x_i, x_q, config):
    """DPD-rate output y[0..2K-1] of a chain fed K input samples after enable."""
    build = BUILDS[config.build]
    h = hb.interpolate(x_i, x_q, config.hb_coeffs)

    stages = []
    data = h
    for index in range(2):
        result = cfr.stage(data[0], data[1], config.pulse, config.cfr_threshold[index],
                           config.cfr_enable[index], CFR_STAGE_DELAY[build.name], build.lanes,
                           CFR_CPG_BUSY_AFTER_CENTRE[build.name], CFR_TEST_LAG[build.name])
        stages.append(result)
        data = (result.y_i, result.y_q)

    plan = schedule(config.commands, len(h[0]), build.beams)
    beams = sorted(config.luts)
    luts = [config.luts[beam] for beam in beams] or [gmp.identity_lut()]
    lut_index = np.full(len(plan.select), -1, dtype=np.int64)
    for position, beam in enumerate(beams):
        lut_index[plan.select == beam] = position
    used = np.unique(plan.select[plan.select != BLANK])
    missing = [int(beam) for beam in used if int(beam) not in config.luts]
    if missing:
        raise ValueError(f"beams {missing} are scheduled without a LUT set")

    a_i, a_q, saturated = gmp.actuate(data[0], data[1], luts, lut_index, config.x_delay,
                                      config.mag_delay, config.dpd_bypass)
    blank = plan.select == BLANK
    y_i = np.where(blank, 0, a_i)
    y_q = np.where(blank, 0, a_q)
    counted = saturated if DPD_SAT_COUNTS_BLANKED else saturated & ~blank
    return ChainResult(h, (stages[0].y_i, stages[0].y_q), data, (a_i, a_q), (y_i, y_q),
                       counted, plan.select, plan.switched, plan.invalid,
                       tuple(s.dropped for s in stages), tuple(s.peaks for s in stages), plan)


def dac_beats(y_i, y_q, lanes):
    """Expected m_axis_dac words, lane 0 in the low 32 bits."""
    words = fixed.pack_iq(y_i, y_q)
    if lanes == 1:
        return words
    return words[0::2] | (words[1::2] << 32)
