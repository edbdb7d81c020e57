#!/usr/bin/env python3
"""Self-tests of the reference model. Run as python3 dv/model/test_model.py."""

import math
import re
import sys
import traceback
from dataclasses import replace
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import (accum, adapt, adapt_ctrl, align, beam, capture, cfr, chain,  # noqa: E402
                       compiler, farrow, fixed, fp32, gmp, hb, job_timing, obs_model, primitives,
                       quality, regmap, solver, stimulus, update_bound)
from lbg_model.beam import Command  # noqa: E402
from lbg_model.params import BEAM_TX_OFF, REPO_ROOT  # noqa: E402

TESTS = []


class Skip(Exception):
    pass


def test(function):
    TESTS.append(function)
    return function


def design_halfband(taps=40):
    """A half-band design of our own, so the tests do not depend on the table in the spec."""
    full = signal.remez(2 * taps - 1, [0, 0.19335, 0.30665, 0.5], [1, 0], fs=1.0)
    odd = full[0::2]
    return [int(v) for v in np.round(odd / odd.sum() * 2**17)]


@test
def hb_matches_upfirdn():
    rng = np.random.default_rng(1)
    coeffs = design_halfband()
    x_i, x_q = stimulus.random_samples(rng, 3000, 20000)
    h_i, h_q = hb.interpolate(x_i, x_q, coeffs)
    ref_i = signal.upfirdn(hb.impulse_response(coeffs), x_i.astype(float), up=2)[: len(h_i)]
    ref_q = signal.upfirdn(hb.impulse_response(coeffs), x_q.astype(float), up=2)[: len(h_q)]
    assert np.max(np.abs(h_i - ref_i)) <= 0.5 + 1e-9
    assert np.max(np.abs(h_q - ref_q)) <= 0.5 + 1e-9
    assert np.array_equal(h_i[0::2], fixed.delay(x_i, len(coeffs) // 2))


@test
def hb_saturates():
    coeffs = design_halfband()
    x = np.full(200, 32767)
    x[::2] = -32768
    odd = hb.odd_phase(x, coeffs)
    assert odd.max() <= 32767 and odd.min() >= -32768


@test
def hb_spec_table_when_present():
    try:
        coeffs = hb.coefficients_from_spec()
    except ValueError:
        raise Skip("the interpolator section has no coefficient table yet")
    assert coeffs == coeffs[::-1]
    assert abs(sum(coeffs) - 2**17) < 64
    rng = np.random.default_rng(11)
    x_i, x_q = stimulus.random_samples(rng, 2000, 30000)
    h_i, _ = hb.interpolate(x_i, x_q, coeffs)
    ref = signal.upfirdn(hb.impulse_response(coeffs), x_i.astype(float), up=2)[: len(h_i)]
    assert np.max(np.abs(h_i - np.clip(ref, -32768.5, 32767.5))) <= 0.5 + 1e-9


@test
def recip_spec_examples():
    assert primitives.seed_recip()[0] == 65408
    assert primitives.seed_recip()[255] == 32800
    assert primitives.seed_rsqrt()[0] == 65472
    assert primitives.seed_rsqrt()[511] == 32784
    assert primitives.recip(1, True) == (262143, 1)
    assert primitives.recip(2, True) == (185364, 1)
    assert primitives.recip(1, False) == (262143, 1)
    assert primitives.recip(3, False) == (174762, 2)
    assert primitives.recip(0, True) == (262143, 0)
    assert primitives.recip(0, False) == (262143, 0)


@test
def recip_accuracy():
    rng = np.random.default_rng(2)
    operands = list(rng.integers(1, 2**32, 20000)) + [2**k for k in range(32)] + [2**32 - 1]
    worst = 0.0
    for x in operands:
        x = int(x)
        for rsqrt in (True, False):
            mant, shift = primitives.recip(x, rsqrt)
            assert 2**17 <= mant < 2**18
            exact = x ** -0.5 if rsqrt else 1.0 / x
            worst = max(worst, abs(mant * 2.0 ** -(17 + shift) / exact - 1))
    assert worst < 2**-17.5, worst


@test
def magnitude_exact():
    rng = np.random.default_rng(3)
    i = rng.integers(-32768, 32768, 5000)
    q = rng.integers(-32768, 32768, 5000)
    mag = primitives.magnitude(i, q)
    for a, b, m in zip(i, q, mag):
        assert m == min(math.isqrt(int(a) ** 2 + int(b) ** 2), 32767)
    assert primitives.magnitude([-32768], [-32768])[0] == 32767


def actuate_scalar(x, lut, x_delay, mag_delay):
    """Per-sample integer actuator written straight from the actuator section."""
    out = []
    for n in range(len(x)):
        acc_i = acc_q = 0
        for b in range(8):
            dn = n - x_delay[b]
            en = n - mag_delay[b]
            xi, xq = (x[dn] if dn >= 0 else (0, 0))
            mi, mq = (x[en] if en >= 0 else (0, 0))
            m = min(math.isqrt(mi * mi + mq * mq), 32767)
            k, f = m >> 9, m & 511
            gain = []
            for comp in range(2):
                base = int(lut[b, k, comp])
                if k < 63:
                    diff = int(lut[b, k + 1, comp]) - base
                else:
                    diff = int(lut[b, 63, comp]) - int(lut[b, 62, comp])
                slope = min(max((diff + 1) // 2, -32768), 32767)
                gain.append(base + (f * slope + 128) // 256)
            acc_i += xi * gain[0] - xq * gain[1]
            acc_q += xi * gain[1] + xq * gain[0]
        out.append((min(max((acc_i + 8192) // 16384, -32768), 32767),
                    min(max((acc_q + 8192) // 16384, -32768), 32767)))
    return out


@test
def gmp_matches_scalar():
    rng = np.random.default_rng(4)
    lut = stimulus.random_lut(rng, full_scale_steps=12)
    x_i, x_q = stimulus.random_samples(rng, 400, 30000)
    delays = tuple(int(v) for v in rng.integers(0, 8, 8))
    mags = tuple(int(v) for v in rng.integers(0, 8, 8))
    a_i, a_q, _ = gmp.actuate(x_i, x_q, [lut], np.zeros(400, dtype=np.int64), delays, mags)
    ref = actuate_scalar(list(zip(x_i.tolist(), x_q.tolist())), lut, delays, mags)
    assert [tuple(v) for v in zip(a_i.tolist(), a_q.tolist())] == ref


@test
def gmp_full_scale_step_slope():
    lut = np.zeros((8, 64, 2), dtype=np.int64)
    lut[0, 10, 0] = -32768
    lut[0, 11, 0] = 32767
    lut[0, 20, 1] = 32767
    lut[0, 21, 1] = -32768
    slope = gmp.halved_slopes(lut)
    assert slope[0, 10, 0] == 32767
    assert slope[0, 20, 1] == -32767
    assert np.array_equal(slope[:, 63], slope[:, 62])


@test
def gmp_identity_and_bypass():
    rng = np.random.default_rng(5)
    x_i, x_q = stimulus.random_samples(rng, 1000, 32767)
    a_i, a_q, sat = gmp.actuate(x_i, x_q, [gmp.identity_lut()], np.zeros(1000, dtype=np.int64))
    assert np.array_equal(a_i, x_i) and np.array_equal(a_q, x_q) and not sat.any()
    b_i, b_q, _ = gmp.actuate(x_i, x_q, [stimulus.random_lut(rng)], np.zeros(1000, np.int64),
                              x_delay=(3, 0, 0, 0, 0, 0, 0, 0), bypass=True)
    assert np.array_equal(b_i, fixed.delay(x_i, 3))


@test
def gmp_float_agreement():
    rng = np.random.default_rng(6)
    lut = stimulus.pa_inverse_lut(rng)
    sig, _, _ = stimulus.ofdm(stimulus.CARRIERS["small"], 2, 9)
    for level in (-32.0, -22.0, -12.0):
        x_i, x_q = stimulus.quantize(sig, level)
        f_i, f_q, _ = gmp.actuate(x_i, x_q, [lut], np.zeros(len(x_i), dtype=np.int64))
        ref = gmp.actuate_float(x_i + 1j * x_q, lut)
        err = 10 * np.log10(np.mean(np.abs(f_i + 1j * f_q - ref) ** 2) / np.mean(np.abs(ref) ** 2))
        assert err < -60, (level, err)


@test
def gmp_saturates_never_wraps():
    lut = np.zeros((8, 64, 2), dtype=np.int64)
    lut[:4, :, 0] = 32767
    x_i = np.full(50, 32767)
    x_q = np.zeros(50, dtype=np.int64)
    a_i, _, sat = gmp.actuate(x_i, x_q, [lut], np.zeros(50, dtype=np.int64))
    assert np.all(a_i[5:] == 32767) and sat[5:].all()


def cfr_signal(seed=8, level=-14.0):
    sig, _, _ = stimulus.ofdm(stimulus.CARRIERS["small"], 3, seed)
    return stimulus.quantize(sig, level)


@test
def cfr_below_threshold_is_delay():
    x_i, x_q = cfr_signal()
    pulse = stimulus.cfr_pulse(0.1934)
    result = cfr.stage(x_i, x_q, pulse, 32767, True, 69, 2, 126)
    assert not result.peaks
    assert np.array_equal(result.y_i, fixed.delay(x_i, 69))
    disabled = cfr.stage(x_i, x_q, pulse, 100, False, 67, 1, 126)
    assert np.array_equal(disabled.y_q, fixed.delay(x_q, 67))


@test
def cfr_reduces_papr():
    x_i, x_q = cfr_signal()
    pulse = stimulus.cfr_pulse(0.1934)
    threshold = int(32768 * 10 ** ((-14 + 7.5) / 20))
    result = cfr.stage(x_i, x_q, pulse, threshold, True, 69, 2, 126)

    def papr(i, q):
        p = i.astype(float) ** 2 + q.astype(float) ** 2
        return 10 * np.log10(p.max() / p.mean())

    assert result.peaks
    assert papr(result.y_i, result.y_q) < papr(x_i, x_q) - 1.0


@test
def cfr_single_peak_lands_on_threshold():
    x_i = np.zeros(400, dtype=np.int64)
    x_q = np.zeros(400, dtype=np.int64)
    x_i[200] = 20000
    x_q[200] = -9000
    threshold = 8000
    pulse = np.zeros((127, 2), dtype=np.int64)
    pulse[63, 0] = 0x7FFF
    result = cfr.stage(x_i, x_q, pulse, threshold, True, 69, 2, 126)
    assert len(result.peaks) == 1 and result.peaks[0][1] == 200
    peak = abs(complex(result.y_i[269], result.y_q[269]))
    assert abs(peak - threshold) < 4, peak


@test
def cfr_allocation_runs_out():
    # nine isolated peaks 10 samples apart: the ninth finds all CPGs busy
    count = 600
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    centres = [100 + 10 * k for k in range(9)] + [100 + 127 + 2]
    for c in centres:
        x_i[c] = 10000
    pulse = np.zeros((127, 2), dtype=np.int64)
    pulse[63, 0] = 0x7FFF
    result = cfr.stage(x_i, x_q, pulse, 5000, True, 69, 2, 126)
    taken = [p[1] for p in result.peaks]
    assert taken == centres[:8] + [centres[9]], taken
    assert result.dropped == 1
    assert [p[2] for p in result.peaks] == list(range(8)) + [0]


@test
def cfr_one_peak_per_group():
    x_i = np.zeros(300, dtype=np.int64)
    x_q = np.zeros(300, dtype=np.int64)
    # samples 100 and 102 are both local maxima; with one lane they are separate groups,
    # with two lanes they fall in groups 50 and 51
    x_i[100] = 9000
    x_i[101] = -9000
    x_i[102] = 12000
    pulse = np.zeros((127, 2), dtype=np.int64)
    pulse[63, 0] = 0x7FFF
    one = cfr.stage(x_i, x_q, pulse, 4000, True, 67, 1, 126)
    grid = cfr.grid_power(x_i, x_q)[0]
    maxima = cfr.local_maxima(grid, 4000)
    groups = maxima // 2
    assert len(one.peaks) + one.dropped == len(maxima)
    assert len(one.peaks) == len(set(groups))


@test
def schedule_rules():
    cmds = [Command(10, 2), Command(20, BEAM_TX_OFF), Command(30, 9), Command(40, 1)]
    plan = beam.schedule(cmds, 60, beams=8)
    assert np.all(plan.select[:10] == beam.BLANK)
    assert np.all(plan.select[10:20] == 2)
    assert np.all(plan.select[20:40] == beam.BLANK)
    assert np.all(plan.select[40:] == 1)
    assert plan.invalid == 1 and plan.switched == 3
    assert Command(0x123456789ABC, 5, True).word() == 0x0025123456789ABC


@test
def chain_blanks_until_first_switch():
    coeffs = design_halfband()
    rng = np.random.default_rng(10)
    x_i, x_q = stimulus.random_samples(rng, 500, 20000)
    config = chain.ChainConfig(build="large", hb_coeffs=coeffs, luts={0: gmp.identity_lut()},
                               commands=[Command(301, 0)])
    result = chain.run(x_i, x_q, config)
    assert not result.y[0][:301].any()
    assert np.array_equal(result.y[0][301:], result.c2[0][301:])
    beats = chain.dac_beats(*result.y, 2)
    assert len(beats) == 500
    # start 301 is lane 1 of beat 150
    assert int(beats[149]) == 0 and (int(beats[150]) & 0xFFFFFFFF) == 0
    assert (int(beats[150]) >> 32) == int(fixed.pack_iq(result.y[0][301], result.y[1][301]))



@test
def capture_trigger_and_windows():
    # the capture section's example, and no rounding in the small build
    assert capture.trigger(1001, 20, 2) == 1022
    assert capture.trigger(1000, 20, 2) == 1020
    assert capture.trigger(1001, 20, 1) == 1021
    assert capture.trigger((1 << 48) - 1, 0, 2) == 0
    assert capture.ends_capture(100, 100 + 8191)
    assert not capture.ends_capture(100, 100 + 8192)
    assert capture.ends_capture(100, 60)
    assert capture.ends_capture(5, (1 << 48) - 3)
    # a loop delay of 3 clocks beyond the play delay shows 3 beats later
    win = capture.Window(0, 1, 301, 0, 27, 24, 2)
    assert win.t == 302 and win.shift == 6 and win.beats == (151 + 3, 151 + 3 + 4095)
    assert win.trigger_beat == 151 and win.last_dac_beat == 151 + 4095
    assert win.complete_beat() == 151 + 27 + 4096 + 5
    x_i = np.arange(20000) - 10000
    x_q = 3 * np.arange(20000) % 30000 - 15000
    u_i, u_q = x_q // 2, x_i // 3
    obs_i, obs_q = capture.observation(u_i, u_q)
    stream = capture.Stream((x_i, x_q), (u_i, u_q), (obs_i, obs_q))
    x_words, u_words, obs_words = win.buffers(stream)
    assert int(x_words[0]) == int(fixed.pack_iq(x_i[302:303], x_q[302:303])[0])
    assert int(u_words[5]) == int(fixed.pack_iq(u_i[307:308], u_q[307:308])[0])
    assert int(obs_words[0]) == int(fixed.pack_iq(obs_i[308:309], obs_q[308:309])[0])
    assert np.max(np.abs(obs_i)) < 0x7FFF and np.max(np.abs(obs_q)) < 0x7FFF
    assert regmap.cap_buffer(1, regmap.CAP_BUFFER_X, 5) == 0xA0014
    assert regmap.cap_buffer(1, regmap.CAP_BUFFER_U, 5) == 0xA8014
    assert regmap.cap_buffer(1, regmap.CAP_BUFFER_OBS, 5) == 0xB0014
    assert regmap.cap_reject_count(7) == 0x460
    lines = capture.play_lines(obs_i, obs_q, 2, 4, present=lambda j: j != 2)
    assert lines[2] == "-" and len(lines[0]) == 16


def band_limited(rng, count, edge=0.19, rms_dbfs=-14.0):
    """Complex noise band-limited to |F| <= edge, quantized to 16 bits."""
    spectrum = rng.normal(size=count) + 1j * rng.normal(size=count)
    spectrum[np.abs(np.fft.fftfreq(count)) > edge] = 0
    return np.fft.ifft(spectrum), stimulus.quantize(np.fft.ifft(spectrum), rms_dbfs)


def quantize_complex(signal):
    i = np.clip(np.round(signal.real), -32767, 32766).astype(np.int64)
    q = np.clip(np.round(signal.imag), -32767, 32766).astype(np.int64)
    return i, q


@test
def farrow_identity_and_one_sample_shift():
    taps = farrow.phase_taps()
    centre = farrow.CENTRE
    assert farrow.TAPS == 16 and centre == 7
    assert taps[0] == tuple(65536 if t == centre else 0 for t in range(farrow.TAPS))
    # the polynomials at f = 64 are the shift by one sample, tap 8, before the gain correction
    assert farrow.polynomial_taps(64) == tuple((65536 << 18) if t == centre + 1 else 0
                                               for t in range(farrow.TAPS))
    # so the delay by 64/64 is the next sample, as the refinement's grid needs
    rng = np.random.default_rng(20)
    o_i, o_q = stimulus.random_samples(rng, 400, 32767)
    m = np.arange(farrow.CENTRE, 400 - farrow.TAPS)
    assert np.array_equal(farrow.delay(o_i, o_q, m, 0)[0], o_i[m])
    assert np.array_equal(farrow.delay4(o_i, o_q, m, 0)[1], 4 * o_q[m])
    shifted = [(h * (1 << 17) + (1 << 34)) >> 35 for h in farrow.polynomial_taps(64)]
    total = sum(tap * o_i[m - centre + t] for t, tap in enumerate(shifted))
    assert np.array_equal(fixed.sat16((total + (1 << 15)) >> 16), o_i[m + 1])


@test
def farrow_table_meets_its_targets():
    # the phase filters of the section's formula are the package's table
    assert farrow.phase_taps() == farrow.package_phase_taps()
    assert [farrow.phase_gain_design(f) for f in range(64)] == list(farrow.PHASE_GAIN)
    assert farrow.PHASE_GAIN[0] == 1 << 17
    figures = [farrow.band_error_db(f) for f in range(1, 64)]
    assert max(mean for mean, _ in figures) <= -46.0, figures
    assert max(peak for _, peak in figures) <= -40.0, figures
    # the four-tap cubic Lagrange interpolator, for comparison, misses both by far
    lagrange = farrow.band_error_db(32, farrow.lagrange_taps(32))
    assert lagrange[0] > -40.0 and lagrange[1] > -30.0, lagrange


@test
def farrow_delays_a_band_limited_signal():
    rng = np.random.default_rng(21)
    ideal, (o_i, o_q) = band_limited(rng, 4096, edge=0.30)
    for f in (0, 13, 32, 63):
        m = np.arange(100, 3900)
        y_i, y_q = farrow.delay(o_i, o_q, m, f)
        exact = stimulus.fractional_delay(o_i + 1j * o_q, -f / 64)[m]
        err = np.mean(np.abs(y_i + 1j * y_q - exact) ** 2) / np.mean(np.abs(exact) ** 2)
        # the error up to 0.30 of the rate plus the rounding of y
        limit = -40.0 if f else -80.0
        assert 10 * np.log10(err) < limit, (f, 10 * np.log10(err))
    y_i, y_q = farrow.delay(o_i, o_q, np.arange(7, 4000), 0)
    assert np.array_equal(y_i, o_i[7:4000]) and np.array_equal(y_q, o_q[7:4000])


@test
def select_rule():
    assert align.select([(0, 0), (0, 0)]) == 0
    assert align.select([(3, 4), (4, 3), (5, 0)]) == 0
    assert align.select([(1, 1), (-2, 0)]) == 1
    # after the common shift 2^20 + 1 and 2^20 compare equal, so the first wins
    assert align.select([(1 << 20, 0), ((1 << 20) + 1, 0)]) == 0
    assert align.select([(1 << 20, 0), ((1 << 20) + 16, 0)]) == 1
    assert align.width(-1) == 0 and align.width(-2) == 1 and align.width(131071) == 17


def delayed_capture(rng, delay, gain, noise_db=None, size=8192):
    """u band-limited and an observation of g * u delayed by a real number of samples."""
    _, (u_i, u_q) = band_limited(rng, size, rms_dbfs=-14.0)
    obs = gain * stimulus.fractional_delay(u_i + 1j * u_q, delay)
    if noise_db is not None:
        scale = np.sqrt(np.mean(np.abs(obs) ** 2) / 2 * 10 ** (noise_db / 10))
        obs = obs + scale * (rng.normal(size=size) + 1j * rng.normal(size=size))
    return (u_i, u_q), quantize_complex(obs)


@test
def alignment_finds_known_delays():
    rng = np.random.default_rng(22)
    gain = 0.7 * np.exp(0.6j)
    # the edge flag follows the integer lag of the search, not the refined position
    for delay, edge in ((0.0, True), (5.0, False), (20 + 37 / 64, False), (33.5, False),
                        (62.45, False), (62.8, True), (63.0, True), (0.25, True), (0.6, False)):
        u, o = delayed_capture(rng, delay, gain, noise_db=-50)
        found = align.align(*u, *o, 8064)
        position = 64 * found.lag + found.frac
        assert abs(position - 64 * delay) <= 1, (delay, found.lag, found.frac)
        assert found.edge == edge and found.search.integer_lag in ((0, 63) if edge else
                                                                  range(1, 63)), delay
        assert abs(found.gain.value / gain - 1) < 2e-3, (delay, found.gain.value)
        assert abs(found.gain_inv.value * gain - 1) < 2e-3, (delay, found.gain_inv.value)
        assert not found.no_peak and not found.no_gain


@test
def gain_fit_within_stated_error():
    rng = np.random.default_rng(23)
    for _ in range(3000):
        energy = int(rng.integers(1, 2 ** 44))
        g = (int(rng.integers(-2 ** 43, 2 ** 43)) >> int(rng.integers(0, 43)),
             int(rng.integers(-2 ** 43, 2 ** 43)) >> int(rng.integers(0, 43)))
        if g == (0, 0):
            continue
        gain, gain_inv, low = align.gain_fit(g, energy)
        exact = complex(*g) / energy
        assert not low
        for value in (gain, gain_inv):
            assert 2 ** 16 <= max(abs(value.re), abs(value.im)) < 2 ** 17
            assert -62 <= value.exp <= 45, value
        assert abs(gain.value / exact - 1) < 2 ** -13
        assert abs(gain_inv.value * exact - 1) < 2 ** -13
    gain, gain_inv, low = align.gain_fit((0, 0), 12345)
    assert low and (gain.re, gain.im, gain.exp) == (0, 0, 0)
    assert (gain_inv.re, gain_inv.im, gain_inv.exp) == (131071, 0, 127)
    assert align.gain_fit((5, 5), 0)[2]


@test
def alignment_of_a_silent_observation():
    rng = np.random.default_rng(24)
    _, u = band_limited(rng, 8192)
    zero = (np.zeros(8192, np.int64), np.zeros(8192, np.int64))
    found = align.align(*u, *zero, 1024)
    assert (found.lag, found.frac) == (0, 0) and found.no_peak and found.no_gain


@test
def equalizer_formula():
    rng = np.random.default_rng(25)
    o_i, o_q = stimulus.random_samples(rng, 300, 32767)
    q_i, q_q = obs_model.equalize(o_i, o_q)
    assert np.array_equal(q_i, o_i) and np.array_equal(q_q, o_q)
    taps = [tuple(int(v) for v in rng.integers(-20000, 20000, 2)) for _ in range(5)]
    q_i, q_q = obs_model.equalize(o_i, o_q, taps)
    for n in (0, 1, 2, 150, 298, 299):
        t_i = t_q = 0
        for k, (h_i, h_q) in enumerate(taps):
            m = n + 2 - k
            a, b = (int(o_i[m]), int(o_q[m])) if 0 <= m < 300 else (0, 0)
            t_i += (a * h_i) // 8 - (b * h_q) // 8
            t_q += (a * h_q) // 8 + (b * h_i) // 8
        assert q_i[n] == min(max((t_i + 1024) // 2048, -32768), 32767)
        assert q_q[n] == min(max((t_q + 1024) // 2048, -32768), 32767)


@test
def error_stage_unit_gain():
    rng = np.random.default_rng(26)
    x = stimulus.random_samples(rng, 500, 16000)
    u = stimulus.random_samples(rng, 500, 16000)
    o = stimulus.random_samples(rng, 500, 16000)
    ml = obs_model.main_lobe(u, o, (65536, 0, -16), (0x4000, 0))
    assert np.array_equal(ml[0], o[0]) and np.array_equal(ml[1], o[1])
    ml = obs_model.main_lobe(u, o, (65536, 0, -16), (0, 0))
    assert np.array_equal(ml[0], u[0]) and np.array_equal(ml[1], u[1])
    # g_inv = 2 and w = 0.5j: d = 2o - u saturated at 32767, r = floor((t + 8192)/16384)
    v = obs_model.raw_error(x, u, o, (65536, 0, -15), (0, 0x2000))
    d_i = np.clip(2 * o[0] - u[0], -32767, 32767)
    d_q = np.clip(2 * o[1] - u[1], -32767, 32767)
    assert np.array_equal(v[0], np.clip(u[0] - x[0] + ((-d_q * 0x2000 + 8192) >> 14),
                                        -32768, 32767))
    assert np.array_equal(v[1], np.clip(u[1] - x[1] + ((d_i * 0x2000 + 8192) >> 14),
                                        -32768, 32767))
    # ml is never saturated on its own: u + r past full scale with x near it leaves v exact
    far = (np.array([30000, -30000, 32767, -32768]), np.array([0, 0, 32767, -32768]))
    near = (np.array([30000, -30000, -32768, 32767]), np.array([0, 0, 0, 0]))
    v = obs_model.raw_error(near, far, far, (65536, 0, -15), (0x4000, 0))
    assert list(v[0]) == [30000, -30000, 32767, -32768], v
    assert list(v[1]) == [0, 0, 32767, -32768], v


@test
def error_lowpass_hand_cases():
    c = obs_model.lowpass_coefficients()
    half = obs_model.LOWPASS_HALF
    assert len(c) == half + 1 and c[0] == 113543
    # an impulse of 2^14 gives c_|k| / 8 rounded, halves upward, on both sides alike
    ml = np.zeros(2 * half + 1 + 2 * half, np.int64)
    ml[2 * half] = 1 << 14
    out = obs_model.lowpass((ml, -ml))[0]
    assert len(out) == 2 * half + 1
    expected = [(c[abs(k)] * (1 << 14) + (1 << 16)) >> 17 for k in range(-half, half + 1)]
    assert list(out) == expected[::-1], (list(out), expected)
    assert (obs_model.lowpass((ml, -ml))[1] == [(-c[abs(k)] * (1 << 14) + (1 << 16)) >> 17
                                                for k in range(-half, half + 1)]).all()
    # a constant comes out scaled by the DC gain, and full scale saturates
    dc = sum(c) + sum(c[1:])
    flat = np.full(40, 1000, np.int64)
    assert list(obs_model.lowpass((flat, flat))[0]) == [(dc * 1000 + (1 << 16)) >> 17] * 4
    alternating = np.array([32767 if (n % 2) == 0 else -32768 for n in range(60)], np.int64)
    peak = obs_model.lowpass((alternating, alternating))[0]
    total = sum(c[abs(k)] * int(alternating[half + k]) for k in range(-half, half + 1))
    assert peak[0] == min(max((total + (1 << 16)) >> 17, -32768), 32767)
    # one hand-computed sample of a ramp: S(i) = sum_k c_|k| (i + k) = i * DC gain
    ramp = np.arange(-100, -100 + 37, dtype=np.int64)
    assert obs_model.lowpass((ramp, ramp))[0][0] == (dc * -82 + (1 << 16)) >> 17
    # e = lowpass(v) and ml_q = x + e with x delayed to the filter's centre and never filtered
    rng = np.random.default_rng(27)
    x = stimulus.random_samples(rng, 136, 16000)
    u = stimulus.random_samples(rng, 136, 16000)
    o = stimulus.random_samples(rng, 136, 16000)
    ml_q, e = obs_model.error_stage(x, u, o, (65536, 0, -16), (0x4000, 0))
    assert len(e[0]) == 100 and len(ml_q[0]) == 100
    v = tuple(np.clip(o[k] - x[k], -32768, 32767) for k in range(2))
    assert np.array_equal(e[0], obs_model.lowpass(v)[0])
    assert np.array_equal(ml_q[1], np.clip(e[1] + x[1][half:half + 100], -32768, 32767))
    # with o = u the weight acts on nothing, so v = u - x, and with u = x as well e = 0 and
    # ml_q = x, whatever the filter
    ml_q, e = obs_model.error_stage(x, u, u, (65536, 0, -16), (0x2000, 0x1000))
    v = tuple(u[k] - x[k] for k in range(2))
    assert np.array_equal(e[0], obs_model.lowpass(v)[0])
    ml_q, e = obs_model.error_stage(x, x, x, (65536, 0, -16), (0x2000, 0x1000))
    assert not e[0].any() and not e[1].any()
    assert np.array_equal(ml_q[0], x[0][half:half + 100])
    # the identity as coefficients gives e = v of the same sample
    identity = (1 << obs_model.LOWPASS_FRAC,) + (0,) * half
    ml_q, e = obs_model.error_stage(x, u, o, (65536, 0, -16), (0x4000, 0), identity)
    assert np.array_equal(e[0], np.clip(o[0] - x[0], -32768, 32767)[half:half + 100])


@test
def error_lowpass_response_and_tones():
    flat = obs_model.lowpass_response(np.linspace(0, 0.40, 4001))
    assert np.max(np.abs(20 * np.log10(flat))) <= 0.05
    stop = obs_model.lowpass_response(np.linspace(0.46, 0.50, 401))
    assert 20 * np.log10(np.max(np.abs(stop))) <= -30.0
    # tones through the integer filter: inside 0.40 they pass within the rounding, at 0.47
    # of the DPD rate they come out at least 30 dB down
    n = np.arange(2400)
    for frequency, low, high in ((0.05, -0.06, 0.06), (0.25, -0.06, 0.06), (0.39, -0.06, 0.06),
                                 (0.47, -200.0, -30.0)):
        tone = 12000 * np.exp(2j * np.pi * frequency * n)
        ml = (np.round(tone.real).astype(np.int64), np.round(tone.imag).astype(np.int64))
        out = obs_model.lowpass(ml)
        gain = np.vdot(tone[18:-18], out[0] + 1j * out[1]) / np.vdot(tone[18:-18], tone[18:-18])
        level = 20 * np.log10(abs(gain))
        assert low <= level <= high, (frequency, level)


@test
def quality_logarithm_examples():
    table = quality.log_table()
    assert table[:5] == (0, 182, 358, 530, 696) and table[-4:] == (3812, 3908, 4003, 4096)
    for energy, value in ((1, 0), (2, 256), (3, 406), (10, 850), (1000, 2551),
                          (2 ** 48 - 1, 12288)):
        assert quality.log2_q88(energy) == value, (energy, quality.log2_q88(energy))
    assert quality.log2_q88(0) == -0x8000
    rng = np.random.default_rng(27)
    for energy in rng.integers(1, 2 ** 48, 20000):
        assert abs(quality.log2_q88(int(energy)) - 256 * math.log2(int(energy))) < 0.58 + 0.5
    assert quality.ratio(5, 0) == 0x7FFF and quality.ratio(0, 5) == -0x8000


@test
def quality_suggested_filter():
    passband = np.linspace(0, 0.1934, 2000)
    stopband = np.linspace(0.25, 0.5, 2000)
    leak = quality.filter_response(quality.SUGGESTED_FILTER, passband)
    stop = quality.filter_response(quality.SUGGESTED_FILTER, stopband)
    # the section gives both figures to a tenth of a dB
    assert round(20 * np.log10(np.max(np.abs(1 - leak))), 1) <= -63.5
    assert round(20 * np.log10(np.max(np.abs(stop))), 1) <= -42.9
    taps = quality.SUGGESTED_FILTER
    assert (2 * sum(abs(v) for v in taps[:-1]) + abs(taps[-1])) / 2 ** 17 < 2


@test
def quality_figures_of_known_signals():
    rng = np.random.default_rng(28)
    _, x = band_limited(rng, 4000, edge=0.15)
    e = (x[0] >> 4, x[1] >> 4)
    result = quality.measure(x, x, e)
    assert abs(result.nmse - 256 * math.log2(1 / 256)) < 8, result.nmse
    assert result.acp < 256 * math.log2(10 ** -5.5), result.acp
    tone = quantize_complex(np.exp(2j * np.pi * 0.35 * np.arange(4000)) * 8000)
    result = quality.measure(x, tone, e)
    assert result.acp > 256 * math.log2(10 ** 3.5), result.acp
    zero = (np.zeros(4000, np.int64), np.zeros(4000, np.int64))
    result = quality.measure(zero, zero, zero)
    assert result.words() == (0x7FFF, 0x7FFF, 0x8000)


# DR-13 example: port signal u - 0.12 u|u|^2, main lobe u - 0.09 u|u|^2, so the
# calibrated weight is 0.75. Amplitudes are in units of full scale. Each DPD
# keeps the actuator's linear gain at one, u = x + c (x|x|^2 - beta x) with
# beta = <|x|^4>/<|x|^2>: the loop holds that gain through e = ml - x, and the
# plain u = x + c x|x|^2 leaves a gain term c*beta*x in e.
PORT_COEF = 0.12
MAIN_LOBE_COEF = 0.09
CALIBRATED_WEIGHT = MAIN_LOBE_COEF / PORT_COEF


def dr13_signals(rng, count, power, coef, orthogonal=True):
    x = (rng.normal(size=count) + 1j * rng.normal(size=count)) * np.sqrt(power / 2)
    beta = np.mean(np.abs(x) ** 4) / np.mean(np.abs(x) ** 2)
    u = x + coef * (x * np.abs(x) ** 2 - (beta * x if orthogonal else 0))
    o = u - PORT_COEF * u * np.abs(u) ** 2
    return x, u, o, beta


def nmse_db(error, reference):
    return 10 * np.log10(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2))


@test
def dr13_error_measures_the_main_lobe_in_float():
    rng = np.random.default_rng(31)
    power = 0.01
    results = {}
    for name, coef in (("main lobe", MAIN_LOBE_COEF), ("port", PORT_COEF)):
        x, u, o, _ = dr13_signals(rng, 200000, power, coef)
        gain = obs_model.ls_gain(o, u)
        _, e = obs_model.error_float(x, u, o, gain, CALIBRATED_WEIGHT)
        old = CALIBRATED_WEIGHT * (o / gain - x)
        results[name] = (nmse_db(e, x), nmse_db(old, x))
    # near zero at the main-lobe DPD, only second-order terms remain
    assert results["main lobe"][0] < -85, results
    # at the port DPD the residual is 0.03 x|x|^2 without its linear part, whose
    # NMSE is 0.0018 P^2, that is -27.4 dB at unit power
    assert abs(results["port"][0] - 20 * np.log10(power) + 27.4) < 1.0, results
    # the old rule w (o/g - x) vanishes at the port DPD instead
    assert results["port"][1] < -85, results
    assert results["main lobe"][1] > -75, results

    # the plain first-order DPD leaves only a linear gain error in e
    x, u, o, beta = dr13_signals(rng, 200000, power, MAIN_LOBE_COEF, orthogonal=False)
    _, e = obs_model.error_float(x, u, o, obs_model.ls_gain(o, u), CALIBRATED_WEIGHT)
    linear = obs_model.ls_gain(e, x)
    assert abs(linear / (MAIN_LOBE_COEF * beta) - 1) < 0.05, (linear, beta)
    assert nmse_db(e - linear * x, x) < -85


@test
def dr13_error_measures_the_main_lobe_in_fixed_point():
    rng = np.random.default_rng(32)
    power = 0.03
    weight = (round(CALIBRATED_WEIGHT * obs_model.ONE_Q14), 0)
    results = {}
    for name, coef in (("main lobe", MAIN_LOBE_COEF), ("port", PORT_COEF)):
        signals = dr13_signals(rng, 8064, power, coef)[:3]
        x, u, o = (quantize_complex(v * 32768) for v in signals)
        g_sum = (int(np.sum(o[0] * u[0] + o[1] * u[1])), int(np.sum(o[1] * u[0] - o[0] * u[1])))
        gain, gain_inv, _ = align.gain_fit(g_sum, int(np.sum(u[0] ** 2 + u[1] ** 2)))
        # the stage before its low-pass, which DR-13 is about
        v = obs_model.raw_error(x, u, o, (gain_inv.re, gain_inv.im, gain_inv.exp), weight)
        figures = quality.measure(x, tuple(fixed.sat16(a + b) for a, b in zip(x, v)), v)
        x_c, o_c = x[0] + 1j * x[1], o[0] + 1j * o[1]
        old = CALIBRATED_WEIGHT * (o_c / gain.value - x_c)
        results[name] = (10 * math.log10(2) * figures.nmse / 256, nmse_db(old, x_c))
    # quantization-limited at -15 dBFS: second-order terms and 16-bit rounding
    assert results["main lobe"][0] < -70, results
    assert abs(results["port"][0] - 20 * np.log10(power) + 27.4) < 2.0, results
    assert results["port"][1] < -70, results


@test
def measurement_of_a_clean_capture():
    # a refinement one 1/64 step aside would cost about -39 dB on this band
    rng = np.random.default_rng(33)
    for k in range(12):
        delay = float(rng.integers(1, 62)) + (rng.integers(0, 64) / 64 if k % 2 else 0.0)
        u, o = delayed_capture(rng, delay, 0.6 * np.exp(1j * rng.uniform(0, 6)), noise_db=-75)
        result = adapt.measure(u, u, o)
        position = 64 * result.alignment.lag + result.alignment.frac
        assert position == 64 * delay, (delay, position)
        nmse = 10 * math.log10(2) * result.quality.nmse / 256
        assert nmse < -44.0, (delay, nmse)
        words = dict(result.registers())
        assert words[adapt.RES_ALIGN] == result.alignment.lag | (result.alignment.frac << 8)
        assert words[adapt.RES_GAIN_EXP] == result.alignment.gain.exp & 0xFF
        assert 0 <= words[adapt.RES_GAIN_I] < 1 << 18
    # the counts outside 1024..8064 are not accepted
    for count in (1023, 8065):
        try:
            adapt.measure(u, u, o, adapt.Settings(count=count))
        except ValueError:
            continue
        raise AssertionError(count)


# Adaptation control
CTRL_REGULARIZATION = 0x4B800000  # 2^24, about 1e-3 of the diagonal at -14 dBFS and N = 1024


def ctrl_capture(rng, lut, distortion, delay=12.25, gain=0.8 * np.exp(0.4j), seed=3,
                 noise_db=-65.0, buffers=False):
    """One capture of an OFDM dwell through lut, observed through a memoryless plant, and with
    buffers its u and o as well."""
    build = "small"
    win = capture.Window(0, 2, 1001, 256, 27, 24, 1)
    carrier = stimulus.CARRIERS[build]
    count = (win.t + 8192 + 2000) // 2
    symbols = -(-count // (carrier.fft_size + carrier.cp_length))
    sig, _, _ = stimulus.ofdm(carrier, symbols, seed=seed)
    x_i, x_q = stimulus.quantize(sig, -14.0)
    config = chain.ChainConfig(build=build, hb_coeffs=hb.coefficients_from_spec(),
                               commands=[Command(win.start, 2, True)], luts={2: lut})
    result = chain.run(x_i[:count], x_q[:count], config)
    u = (fixed.as_int(result.a[0]) + 1j * fixed.as_int(result.a[1])) / 32768.0
    driven = u - distortion * u * np.abs(u) ** 2
    obs = gain * stimulus.fractional_delay(driven, delay + win.shift) * 32768.0
    if noise_db is not None:
        noise = 10 ** (noise_db / 20) * np.sqrt(np.mean(np.abs(obs) ** 2) / 2)
        obs = obs + noise * (rng.normal(size=len(obs)) + 1j * rng.normal(size=len(obs)))
    o = (np.clip(np.round(obs.real), -32767, 32766).astype(np.int64),
         np.clip(np.round(obs.imag), -32767, 32766).astype(np.int64))
    stream = capture.Stream(result.c2, result.a, o, result)
    x, u_b, o_b = (fixed.unpack_iq(words) for words in win.buffers(stream))
    measurement = adapt.measure(x, u_b, o_b, adapt.Settings(count=1024))
    return (x, measurement, u_b, o_b) if buffers else (x, measurement)


def ctrl_config(**fields):
    base = dict(count=1024, refine=0, accum_shift=0x43210, regularization=CTRL_REGULARIZATION)
    base.update(fields)
    return adapt_ctrl.Config(**base)


def fake_measurement(nmse, acp, energy, count=1024, seed=0, edge=False):
    """Figures for the job rules, with a small random error so a solve succeeds."""
    rng = np.random.default_rng(seed)
    e = (rng.integers(-64, 64, count), rng.integers(-64, 64, count))
    figures = quality.Quality(nmse, acp, energy, 0, 0, 0, 0)
    return type("Measurement", (), {"quality": figures, "e": e, "edge": edge})()


def fake_x(seed=1):
    rng = np.random.default_rng(seed)
    return (rng.integers(-8000, 8000, 8192), rng.integers(-8000, 8000, 8192))


@test
def ctrl_store_ops():
    store = adapt_ctrl.Store("small")
    assert store.state == [2] * 8 + [0, 0]
    assert store.reserve() == 8 and store.state[8] == adapt_ctrl.SLOT_TARGET
    assert not store.remap_allowed(1, 8, False), "a reserved spare is not FREE"
    store.map_trial(3, 8)
    assert store.map_word(3) == 8 | (1 << 8) and store.state[3] == adapt_ctrl.SLOT_HELD
    assert store.trial_word(3) == 3 | (1 << 8)
    assert not store.remap_allowed(3, 9, False), "no remap on trial"
    store.rollback(3)
    assert store.map_word(3) == 3 | (2 << 8) and store.state[3] == 2 and store.state[8] == 0
    store.locked.add(8)
    assert store.reserve() == 9, "a locked slot is passed over"
    store.locked.clear()
    store.map_trial(5, 9)
    store.accept(5)
    assert store.state[5] == 0 and store.map[5] == 9 and not store.on_trial(5)
    assert store.reserve() == 5, "the freed predecessor is the lowest FREE slot"


@test
def ctrl_iteration_improves_and_is_deterministic():
    rng = np.random.default_rng(5)
    lut = stimulus.pa_inverse_lut(rng)
    x, first = ctrl_capture(rng, lut, 0.05)
    control = adapt_ctrl.Control("small", ctrl_config())
    control.load(0, 2, lut)
    outcome = control.job(adapt_ctrl.Capture(0, 2, 0, x, first))
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.opened, outcome.kind
    assert (outcome.target, outcome.source) == (8, 2)
    store = control.stores[0]
    assert store.map_word(2) == 8 | (1 << 8) and store.state[2] == adapt_ctrl.SLOT_HELD
    assert control.beam_state(0, 2) == adapt_ctrl.TRIAL
    new = adapt_ctrl.words_lut(outcome.words)
    assert np.abs(new - lut).max() > 100, "the update is not zero"
    # the same sums give the same slot, and the trial measures better
    again = adapt_ctrl.Control("small", ctrl_config())
    again.load(0, 2, lut)
    assert again.job(adapt_ctrl.Capture(0, 2, 0, x, first)).words == outcome.words
    x2, trial = ctrl_capture(np.random.default_rng(6), new, 0.05)
    assert trial.quality.nmse < first.quality.nmse - 256, "at least 3 dB better"
    judged = control.job(adapt_ctrl.Capture(0, 2, 1, x2, trial))
    assert judged.judged and judged.accepted and judged.kind == adapt_ctrl.ACCEPTED
    assert judged.opened and judged.target == 2, "the predecessor is the next TARGET"
    assert control.iteration.captures == 0, "the trial capture is not accumulated"
    assert control.beam_state(0, 2) == adapt_ctrl.COLLECTING and control.valid_bits(0, 2) == 0


@test
def ctrl_distortion_free_plant_gives_no_update():
    # u delayed by 12.25 samples and scaled, without noise: e holds only the rounding and the
    # Farrow filter's error at 16/64, and every LUT component of the update stays within the
    # bound that these give
    lut = gmp.identity_lut()
    x, first, u, o = ctrl_capture(None, lut, 0.0, noise_db=None, buffers=True)
    assert (first.alignment.lag, first.alignment.frac) == (12, 16)
    cfg = ctrl_config()
    control = adapt_ctrl.Control("small", cfg)
    control.load(0, 2, lut)
    outcome = control.job(adapt_ctrl.Capture(0, 2, 0, x, first))
    assert outcome.kind == adapt_ctrl.ON_TRIAL
    change = adapt_ctrl.words_lut(outcome.words) - lut
    bound = update_bound.distortion_free_bound(x, u, o, first, adapt.Settings(count=1024), cfg)
    beyond = bound.check(change)
    assert not len(beyond), [(tuple(k), change[tuple(k)], bound.limit[tuple(k)]) for k in beyond]
    assert bound.residual_db < -70.0 and bound.limit.max() < 30, (bound.residual_db,
                                                                 bound.limit.max())
    assert 0 < np.abs(change).max(), "the residual gives some update"
    # the bound's linear map on the model's own e gives the compiled update
    mapping, _ = update_bound.update_map(x, cfg, adapt_ctrl.Capture.x_delay,
                                         adapt_ctrl.Capture.mag_delay)
    linear = mapping @ (first.e[0] + 1j * first.e[1])
    assert np.abs(np.stack((linear.real, linear.imag), axis=-1) - change).max() <= 1.0

    # the low-pass on ml alone, e = LP(ml) - x, puts its ripple on x into e and breaks the bound
    window = align.apply_window(1024)
    gain_inv = first.alignment.gain_inv
    ml = obs_model.main_lobe(tuple(v[window] for v in u), first.o_d,
                             (gain_inv.re, gain_inv.im, gain_inv.exp), (obs_model.ONE_Q14, 0))
    filtered = obs_model.lowpass(tuple(fixed.sat16(v) for v in ml))
    centre = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + 1024)
    ripple = replace(first, e=tuple(fixed.sat16(f - v[centre]) for f, v in zip(filtered, x)))
    control = adapt_ctrl.Control("small", cfg)
    control.load(0, 2, lut)
    outcome = control.job(adapt_ctrl.Capture(0, 2, 0, x, ripple))
    assert len(bound.check(adapt_ctrl.words_lut(outcome.words) - lut)), "the ripple fits in"


@test
def ctrl_job_rules():
    x = fake_x()
    control = adapt_ctrl.Control("small", ctrl_config(captures=2, margin=64, tolerance=32,
                                                      floor=-2000))
    for slot in range(8):
        control.load(0, slot, gmp.identity_lut())
    good = fake_measurement(-2560, -3000, 6000)
    # first capture of a beam opens an iteration and is the reference of its port (DR-2)
    first = control.job(adapt_ctrl.Capture(0, 1, 0, x, good, port=0))
    assert first.kind == adapt_ctrl.COLLECTED and first.opened and first.target == 8
    assert control.reference == {(0, 1, 0): (-2560, -3000)}
    assert control.beam_state_word(0, 1) == 1 | (1 << 4)
    # another beam is discarded while the iteration is open (DR-17), a stale one too
    assert control.job(adapt_ctrl.Capture(0, 4, 0, x, good)).kind == adapt_ctrl.OTHER_BEAM
    assert control.job(adapt_ctrl.Capture(0, 1, 5, x, good)).kind == adapt_ctrl.STALE
    assert control.counts["DISCARD_COUNT"] == 2 and control.valid_bits(0, 4) == 0
    # a low-power capture drops the iteration that holds its sums
    low = control.job(adapt_ctrl.Capture(0, 1, 0, x, fake_measurement(0, 0, -3000)))
    assert low.kind == adapt_ctrl.LOW_POWER and control.iteration is None
    assert control.stores[0].state[8] == 0 and control.beam_state(0, 1) == adapt_ctrl.IDLE
    # the next iteration clears the valid bits when it opens (DR-20, DR-22)
    assert control.job(adapt_ctrl.Capture(0, 1, 0, x, good, port=3)).opened
    assert control.valid_bits(0, 1) == 1 << 3
    second = control.job(adapt_ctrl.Capture(0, 1, 0, x, fake_measurement(-2600, -3010, 6000),
                                            port=2))
    samples = range(adapt.PROC_REF_START, adapt.PROC_REF_START + 1024)
    k_max = max(accum.lut_index(int(x[0][n]), int(x[1][n])) for n in samples)
    assert second.kind == adapt_ctrl.ON_TRIAL and second.target == 8 and second.k_max == k_max
    assert control.reference == {(0, 1, 3): (-2560, -3000), (0, 1, 2): (-2600, -3010)}
    assert control.beam_state_word(0, 1) == 3 | (0xC << 4) | (1 << 8) | (1 << 16)
    # a second beam takes the other spare and trial record 1, a third is declined (DR-4)
    control.job(adapt_ctrl.Capture(0, 2, 0, x, good))
    assert control.job(adapt_ctrl.Capture(0, 2, 0, x, good)).kind == adapt_ctrl.ON_TRIAL
    assert control.stores[0].state[8:] == [2, 2]
    assert control.beam_state_word(0, 2) == 3 | (1 << 4) | (2 << 8) | (1 << 16) | (1 << 27)
    declined = control.job(adapt_ctrl.Capture(0, 3, 0, x, good))
    assert declined.kind == adapt_ctrl.NO_SPARE and not declined.results_written
    assert control.counts["DECLINE_COUNT"] == 1
    # a low-power capture of a trial leaves it on trial
    assert control.job(adapt_ctrl.Capture(0, 2, 1, x, fake_measurement(0, 0, -3000))).kind \
        == adapt_ctrl.LOW_POWER
    assert control.beam_state(0, 2) == adapt_ctrl.TRIAL
    # a trial capture on a port that the iteration did not measure is discarded and counted
    noref = control.job(adapt_ctrl.Capture(0, 2, 1, x, good, port=1))
    assert noref.kind == adapt_ctrl.NO_REFERENCE and control.counts["TRIAL_NOREF_COUNT"] == 1
    assert control.beam_state(0, 2) == adapt_ctrl.TRIAL
    # judged against its own port: short of the margin rolls back
    short = fake_measurement(-2560 - 63, -3000, 6000)
    rolled = control.job(adapt_ctrl.Capture(0, 2, 1, x, short))
    assert rolled.kind == adapt_ctrl.ROLLED_BACK and rolled.sums == (-63, 0)
    assert control.stores[0].map_word(2) == 2 | (2 << 8)
    assert control.reference[(0, 2, 0)] == (-2560, -3000), "a trial is never a reference"
    # margin met on port 2 but the adjacent power grew past the tolerance
    worse = fake_measurement(-2600 - 64, -3010 + 33, 6000)
    assert control.job(adapt_ctrl.Capture(0, 1, 1, x, worse, port=2)).kind \
        == adapt_ctrl.ROLLED_BACK
    assert control.counts["ROLLBACK_COUNT"] == 2
    assert control.stores[0].state[8:] == [0, 0] and control.records[0] == [None, None]
    assert not control.force(0, 1, True), "a force needs a trial"
    # acceptance frees the predecessor, and Reserve opens the next iteration with no capture
    control.job(adapt_ctrl.Capture(0, 1, 2, x, good))
    control.job(adapt_ctrl.Capture(0, 1, 2, x, good))
    better = fake_measurement(-2560 - 64, -3000 + 32, 6000)
    accepted = control.job(adapt_ctrl.Capture(0, 1, 3, x, better))
    assert accepted.kind == adapt_ctrl.ACCEPTED and accepted.opened and accepted.target == 1
    assert control.stores[0].map_word(1) == 8 | (3 << 8) and control.counts["ACCEPT_COUNT"] == 1
    assert control.loop_status() == 2 | (1 << 4), "open, no capture accumulated"
    assert control.beam_state_word(0, 1) == 1 | (3 << 16), "valid bits cleared at the open"
    # beams outside LOOP_BEAM_ENABLE are measured only
    only = adapt_ctrl.Control("small", ctrl_config(adapt_enable={(0, 5)}))
    assert only.job(adapt_ctrl.Capture(0, 6, 0, x, good)).kind == adapt_ctrl.NOT_ADAPTED
    assert only.stores[0].state[8:] == [0, 0] and not only.reference


@test
def ctrl_edge_rejection():
    x = fake_x()
    control = adapt_ctrl.Control("small", ctrl_config(captures=2, floor=-2000))
    for slot in range(8):
        control.load(0, slot, gmp.identity_lut())
    good = fake_measurement(-2560, -3000, 6000)
    edge = fake_measurement(0, 0, -9000, edge=True)
    # an edge capture that opens the iteration leaves it open with no capture and its spare
    first = control.job(adapt_ctrl.Capture(0, 1, 0, x, edge, port=0))
    assert first.kind == adapt_ctrl.EDGE and first.opened and first.results_written
    assert control.counts["EDGE_LAG_COUNT"] == 1 and control.counts["LOW_POWER_COUNT"] == 0
    assert control.iteration.captures == 0 and control.stores[0].state[8] == adapt_ctrl.SLOT_TARGET
    assert control.beam_state(0, 1) == adapt_ctrl.COLLECTING and not control.reference
    assert control.loop_status() == 2 | (1 << 4)
    # the next capture joins it, an edge capture in between keeps what it holds
    assert control.job(adapt_ctrl.Capture(0, 1, 0, x, good, port=2)).kind == adapt_ctrl.COLLECTED
    sums = control.iteration.acc.acc_re.copy()
    assert control.job(adapt_ctrl.Capture(0, 1, 0, x, edge, port=3)).kind == adapt_ctrl.EDGE
    assert np.array_equal(control.iteration.acc.acc_re, sums) and control.iteration.captures == 1
    assert control.valid_bits(0, 1) == 1 << 2, "no reference from an edge capture"
    # so the solve is that of the two used captures alone
    done = control.job(adapt_ctrl.Capture(0, 1, 0, x, good, port=2))
    plain = adapt_ctrl.Control("small", ctrl_config(captures=2, floor=-2000))
    for slot in range(8):
        plain.load(0, slot, gmp.identity_lut())
    plain.job(adapt_ctrl.Capture(0, 1, 0, x, good, port=2))
    assert done.kind == adapt_ctrl.ON_TRIAL
    assert done.words == plain.job(adapt_ctrl.Capture(0, 1, 0, x, good, port=2)).words
    # a trial capture at an edge lag is not judged, and the trial goes on unchanged
    t, record = control.record_of(0, 1)
    judged = control.job(adapt_ctrl.Capture(0, 1, 1, x, edge, port=2))
    assert judged.kind == adapt_ctrl.EDGE and not judged.judged and record.counted == 0
    assert control.beam_state(0, 1) == adapt_ctrl.TRIAL and control.counts["EDGE_LAG_COUNT"] == 3
    assert control.counts["ROLLBACK_COUNT"] == 0 and control.counts["ACCEPT_COUNT"] == 0
    # a measured-only edge capture is not counted
    only = adapt_ctrl.Control("small", ctrl_config(adapt_enable={(0, 5)}))
    assert only.job(adapt_ctrl.Capture(0, 6, 0, x, edge)).kind == adapt_ctrl.NOT_ADAPTED
    assert only.counts["EDGE_LAG_COUNT"] == 0
    assert adapt_ctrl.COUNTER_ADDRESS["EDGE_LAG_COUNT"] == 0x080B0
    assert adapt_ctrl.COUNTER_ADDRESS["REFUSED_COUNT"] == 0x080B4


@test
def edge_capture_results():
    rng = np.random.default_rng(34)
    u, o = delayed_capture(rng, 63.3, 0.6 * np.exp(0.5j), noise_db=-60)
    result = adapt.measure(u, u, o, adapt.Settings(count=1024))
    assert result.edge and result.quality is None and result.e is None
    assert result.status() == adapt.RES_VALID | adapt.RES_EDGE
    words = dict(result.registers())
    assert words[adapt.RES_NMSE] == words[adapt.RES_ACP] == words[adapt.RES_ENERGY] == 0
    assert words[adapt.RES_ALIGN] == result.alignment.lag | (result.alignment.frac << 8)
    assert result.alignment.search.integer_lag == 63
    # a silent observation has its peak at lag 0, so it is an edge capture too
    silent = adapt.measure(u, u, (np.zeros(8192, np.int64), np.zeros(8192, np.int64)))
    assert silent.status() == adapt.RES_VALID | adapt.RES_NO_PEAK | adapt.RES_NO_GAIN | \
        adapt.RES_EDGE


@test
def job_clock_count_matches_the_total():
    # the sum of the steps against the total that the adaptation control section states
    text = (REPO_ROOT / "doc" / "spec" / "job_flow.rst").read_text()
    pattern = r"([\d,]+) \+ 28N \+ ([\d,]+) \* `*SOLVE_REFINE`* \+ sum of d"
    totals = [tuple(int(v.replace(",", "")) for v in m) for m in re.findall(pattern, text)]
    assert len(totals) == 2, totals
    for (base, per_refine), opens in zip(totals, (True, False)):
        for count, refine, sum_d in ((1024, 0, 1), (8064, 2, 6), (3000, 3, 0)):
            assert job_timing.take_to_commit(count, refine, sum_d, opens=opens) == \
                base + 28 * count + per_refine * refine + sum_d, (opens, count, refine)
    # and the alignment section's W for R = 23
    assert job_timing.search_clocks(8064, 0) == 10 * 1024 + 11 * 23 + 8064 + 512


@test
def ctrl_abort_and_timeouts():
    x = fake_x()
    control = adapt_ctrl.Control("small", ctrl_config())
    for slot in range(8):
        control.load(0, slot, gmp.identity_lut())
    good = fake_measurement(-2560, -3000, 6000)
    control.job(adapt_ctrl.Capture(0, 1, 0, x, good))
    control.job(adapt_ctrl.Capture(0, 2, 0, x, good))
    assert not control.remap(0, 3, 8), "both spares are MAPPED by trials"
    control.abort()
    store = control.stores[0]
    assert store.map[:3] == [0, 1, 2] and store.state[8:] == [0, 0]
    assert store.generation[1] == 2 and not store.on_trial(1)
    assert not control.reference and control.records[0] == [None, None]
    # an iteration dropped by its timer frees its reservation
    slow = adapt_ctrl.Control("small", ctrl_config(captures=3))
    slow.job(adapt_ctrl.Capture(0, 1, 0, x, good))
    assert slow.stores[0].state[8] == adapt_ctrl.SLOT_TARGET
    assert not slow.remap(0, 4, 8) and not slow.remap(0, 1, 9), "reserved spare, open beam"
    slow.iteration_timeout()
    assert slow.stores[0].state[8] == 0 and slow.iteration is None
    assert slow.remap(0, 4, 8) and slow.stores[0].map_word(4) == 8 | (1 << 8)
    # a zero regularization with the reset delays has equal columns, so the pivot fails
    failing = adapt_ctrl.Control("small", ctrl_config(regularization=0))
    failing.load(0, 1, gmp.identity_lut())
    outcome = failing.job(adapt_ctrl.Capture(0, 1, 0, x, good))
    assert outcome.kind == adapt_ctrl.PIVOT_FAIL and failing.stores[0].state[8] == 0
    assert failing.stores[0].map_word(1) == 1


def trial_control(trial_captures, margin=0, tolerance=0, ports=(0,)):
    """A control whose beam 1 is on trial after an iteration with one capture per port."""
    control = adapt_ctrl.Control("small", ctrl_config(captures=len(ports), margin=margin,
                                                      tolerance=tolerance,
                                                      trial_captures=trial_captures))
    for slot in range(8):
        control.load(0, slot, gmp.identity_lut())
    x = fake_x()
    for port in ports:
        outcome = control.job(adapt_ctrl.Capture(0, 1, 0, x, fake_measurement(-2560, -3000, 6000),
                                                 port=port))
    assert outcome.kind == adapt_ctrl.ON_TRIAL
    return control, x


def trial_job(control, x, nmse, acp, port=0, kill=None):
    generation = control.stores[0].generation[1]
    figures = fake_measurement(-2560 + nmse, -3000 + acp, 6000)
    return control.job(adapt_ctrl.Capture(0, 1, generation, x, figures, port=port), kill=kill)


@test
def ctrl_trial_decision_spec_example():
    # K = 2, a margin of 0.5 and no tolerance; 0.4, 0.7 and 0.5 are taken as 102, 179 and 128
    # in Q8.8, and 0.1 and 0.2 as 26 and 51
    assert adapt_ctrl.accepts(-102 - 179, -26 - 51, 2, 0x80, 0)
    assert not adapt_ctrl.accepts(-102 - 128, -26 - 51, 2, 0x80, 0), "each better, sum short"
    control, x = trial_control(2, margin=0x80, ports=(0, 2))
    counted = trial_job(control, x, -102, -26, port=0)
    assert counted.kind == adapt_ctrl.COUNTED and counted.sums == (-102, -26)
    assert control.trial_sums(0, 0) == (-102, -26) and control.beam_state_word(0, 1) >> 24 == 1
    decided = trial_job(control, x, -179, -51, port=2)
    assert decided.kind == adapt_ctrl.ACCEPTED and decided.sums == (-281, -77)
    assert control.trial_sums(0, 0) == (0, 0), "the record is freed with the decision"
    control, x = trial_control(2, margin=0x80, ports=(0, 2))
    trial_job(control, x, -102, -26, port=0)
    assert trial_job(control, x, -128, -51, port=2).kind == adapt_ctrl.ROLLED_BACK


@test
def ctrl_trial_decision_needs_the_improvement():
    # DR-21: a margin of 0.5 and two captures 0.4 and 0.5 worse sum to +0.9, which a test of
    # "at most K times the margin" passed
    assert 102 + 128 <= 2 * 0x80
    control, x = trial_control(2, margin=0x80)
    trial_job(control, x, 102, 0)
    assert trial_job(control, x, 128, 0).kind == adapt_ctrl.ROLLED_BACK
    # at the boundary on one and on four captures
    for captures in (1, 4):
        for nmse, kind in ((-0x80, adapt_ctrl.ACCEPTED), (-0x80 + 1, adapt_ctrl.ROLLED_BACK)):
            control, x = trial_control(captures, margin=0x80, tolerance=3)
            for _ in range(captures - 1):
                assert trial_job(control, x, -0x80, 3).kind == adapt_ctrl.COUNTED
            outcome = trial_job(control, x, nmse, 3)
            assert outcome.kind == kind, (captures, nmse, outcome.kind)
        control, x = trial_control(captures, margin=0, tolerance=3)
        for _ in range(captures - 1):
            trial_job(control, x, 0, 3)
        assert trial_job(control, x, 0, 4).kind == adapt_ctrl.ROLLED_BACK, "ACP past K * tol"
    # the sums are 20-bit two's complement in their registers
    assert adapt_ctrl.sum_word(-281) == 0xFFEE7


@test
def ctrl_trial_records_and_timers():
    # DR-23: a 2-capture trial on one port finds the iteration's reference twice
    control, x = trial_control(2, margin=0x10)
    assert trial_job(control, x, -0x20, 0).kind == adapt_ctrl.COUNTED
    assert control.reference[(0, 1, 0)] == (-2560, -3000), "trial figures are not stored"
    assert trial_job(control, x, -0x20, 0).kind == adapt_ctrl.ACCEPTED
    # a timeout after one counted capture frees the record, so a bad set starts from zero
    control, x = trial_control(2, margin=0x10)
    trial_job(control, x, -0x400, 0)
    control.trial_timeout(0, 1)
    assert control.records[0] == [None, None] and control.counts["TRIAL_TIMEOUT_COUNT"] == 1
    assert control.beam_state_word(0, 1) & 0xF0 == 0x10, "the reference stays until the open"
    generation = control.stores[0].generation[1]
    control.job(adapt_ctrl.Capture(0, 1, generation, x, fake_measurement(-2560, -3000, 6000)))
    assert control.beam_state(0, 1) == adapt_ctrl.TRIAL
    trial_job(control, x, 0x40, 0)
    assert trial_job(control, x, 0x40, 0).kind == adapt_ctrl.ROLLED_BACK
    # K is sampled when the set goes on trial
    control, x = trial_control(1)
    control.config.trial_captures = 3
    assert trial_job(control, x, -1, 0).kind == adapt_ctrl.ACCEPTED


@test
def ctrl_force_beside_timer_rollback():
    # a FORCE that the store executes before the timer's Rollback leaves that Rollback nothing
    # to act on, so it counts nothing
    for accept in (True, False):
        control, x = trial_control(1)
        store = control.stores[0]
        assert control.force(0, 1, accept)
        counts = dict(control.counts)
        control.trial_timeout(0, 1)
        assert control.counts == counts and not control.irq - {adapt_ctrl.IRQ_LOOP_TRIAL}
        assert store.map[1] == (8 if accept else 1) and store.state[8:] == [2 if accept else 0, 0]
        assert store.generation[1] == (1 if accept else 2) and control.records[0] == [None, None]
        assert control.valid_bits(0, 1) == 1, "the reference stays until the next open"
        outcome = trial_job(control, x, 0, 0)
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == (1 if accept else 8)
    # the Rollback first, then the FORCE finds no trial
    control, x = trial_control(1)
    control.trial_timeout(0, 1)
    assert not control.force(0, 1, True)
    assert control.counts["TRIAL_TIMEOUT_COUNT"] == 1 and adapt_ctrl.IRQ_LOOP_TIMEOUT in control.irq
    assert control.stores[0].map[1] == 1 and control.stores[0].generation[1] == 2


@test
def ctrl_force_in_the_take_clock():
    # a FORCE executed in T is followed after the classification, so the capture is classified
    # as a trial capture and is discarded at its decision, with its results written
    for accept in (True, False):
        control, x = trial_control(1)
        store = control.stores[0]
        control.force_at_take(0, 1, accept)
        outcome = trial_job(control, x, -0x100, 0)
        assert outcome.kind == adapt_ctrl.STALE_AT_DECISION and outcome.results_written
        assert control.counts["DISCARD_COUNT"] == 1 and control.beam_state(0, 1) == adapt_ctrl.IDLE
        assert control.counts["ACCEPT_COUNT"] == 0 and control.counts["ROLLBACK_COUNT"] == 0
        assert store.map[1] == (8 if accept else 1) and store.generation[1] == (1 if accept else 2)
        assert control.records[0] == [None, None] and control.iteration is None
        assert control.take_force is None, "the FORCE meets one take only"
        assert trial_job(control, x, 0, 0).kind == adapt_ctrl.ON_TRIAL
    # a FORCE of a beam that is not on trial is refused and changes nothing
    control, x = trial_control(1)
    control.force_at_take(0, 2, True)
    assert trial_job(control, x, -0x100, 0).kind == adapt_ctrl.ACCEPTED
    assert control.take_force is None


@test
def ctrl_references_cleared_by_disable_and_abort():
    # DR-22: a slot reloaded while the chain is disabled leaves no reference behind
    control, x = trial_control(1, ports=(0, 1))
    control.disable(0)
    assert control.valid_bits(0, 1) == 0 and control.beam_state(0, 1) == adapt_ctrl.IDLE
    assert control.records[0] == [None, None]
    control.config.captures = 1
    generation = control.stores[0].generation[1]
    control.job(adapt_ctrl.Capture(0, 1, generation, x, fake_measurement(-2560, -3000, 6000),
                                   port=1))
    assert trial_job(control, x, -0x100, 0, port=2).kind == adapt_ctrl.NO_REFERENCE
    assert trial_job(control, x, 0x100, 0, port=1).kind == adapt_ctrl.ROLLED_BACK
    control, x = trial_control(1, ports=(0, 3))
    control.abort()
    assert not control.reference and control.records[0] == [None, None]


@test
def ctrl_nonfinite_solve():
    x = fake_x()
    control = adapt_ctrl.Control("small", ctrl_config(step=0x7F7FFFFF))
    control.load(0, 1, gmp.identity_lut())
    outcome = control.job(adapt_ctrl.Capture(0, 1, 0, x, fake_measurement(-2560, -3000, 6000)))
    assert outcome.kind == adapt_ctrl.NONFINITE and outcome.solve.nonfinite
    assert not outcome.solve.pivot_fail and outcome.words is None
    assert control.counts["NONFINITE_COUNT"] == 1 and control.irq == {24}
    assert control.solve_status == adapt_ctrl.SOLVE_STATUS_NONFINITE
    assert control.stores[0].state[8] == 0 and control.stores[0].map_word(1) == 1
    for value, refused in ((0x7FC00000, True), (0x7F800000, True), (0xFF800000, True),
                           (0xBF800000, True), (0x80000001, True), (0x80000000, False),
                           (0x7F7FFFFF, False), (0x00000001, False)):
        assert adapt.step_refused(value) == refused, hex(value)


@test
def ctrl_refused_store_ops():
    x = fake_x()
    measurement = fake_measurement(-2560, -3000, 6000)
    lut = gmp.identity_lut()
    spare = adapt_ctrl.lut_words(stimulus.pa_inverse_lut(np.random.default_rng(2)))
    plain = adapt_ctrl.Control("small", ctrl_config())
    plain.load(0, 1, lut)
    full = plain.job(adapt_ctrl.Capture(0, 1, 0, x, measurement)).words
    for op, entry in ((adapt_ctrl.REFUSE_WRITE, 37), (adapt_ctrl.REFUSE_WRITE, 0),
                      (adapt_ctrl.REFUSE_MAP_TRIAL, 0)):
        control = adapt_ctrl.Control("small", ctrl_config())
        control.load(0, 1, lut)
        control.stores[0].contents[8] = list(spare)
        control.refuse(0, op, entry)
        outcome = control.job(adapt_ctrl.Capture(0, 1, 0, x, measurement))
        assert outcome.kind == adapt_ctrl.REFUSED and outcome.target == 8, outcome.kind
        # the compile wrote entries 0 to entry-1 before the refused Write, and all of them
        # before a refused MapTrial
        written = 64 if op == adapt_ctrl.REFUSE_MAP_TRIAL else entry
        assert outcome.words == full[:written] + spare[written:]
        assert control.stores[0].contents[8] == outcome.words
        store = control.stores[0]
        assert store.state[8] == adapt_ctrl.SLOT_FREE and store.map_word(1) == 1
        assert not store.on_trial(1) and control.beam_state(0, 1) == adapt_ctrl.IDLE
        assert control.iteration is None and control.valid_bits(0, 1) == 1
        assert {k: v for k, v in control.counts.items() if v} == {"REFUSED_COUNT": 1}
        assert not control.irq and control.solve_status == 0 and not control.refusals
        # the next iteration reserves the same spare and goes on trial
        again = control.job(adapt_ctrl.Capture(0, 1, 0, x, measurement))
        assert again.kind == adapt_ctrl.ON_TRIAL and again.target == 8 and again.words == full
        assert control.counts["TRIAL_COUNT"] == 1 and control.counts["REFUSED_COUNT"] == 1


@test
def ctrl_refused_saturating_compile():
    # a saturating compile stopped by a refused Write counts the saturated components of the
    # entries written, and the control ignores that count
    x = fake_x()
    measurement = fake_measurement(-2560, -3000, 6000)
    plain = adapt_ctrl.Control("small", ctrl_config(step=0x48000000))
    plain.load(0, 1, gmp.identity_lut())
    full = plain.job(adapt_ctrl.Capture(0, 1, 0, x, measurement))
    assert full.kind == adapt_ctrl.ON_TRIAL and full.saturated > 0
    assert plain.counts["SATURATION_COUNT"] == 1 and adapt_ctrl.IRQ_LOOP_SATURATION in plain.irq
    spare = adapt_ctrl.lut_words(stimulus.pa_inverse_lut(np.random.default_rng(2)))
    for entry in (0, 10, 63):
        control = adapt_ctrl.Control("small", ctrl_config(step=0x48000000))
        control.load(0, 1, gmp.identity_lut())
        control.stores[0].contents[8] = list(spare)
        control.refuse(0, adapt_ctrl.REFUSE_WRITE, entry)
        outcome = control.job(adapt_ctrl.Capture(0, 1, 0, x, measurement))
        assert outcome.kind == adapt_ctrl.REFUSED
        assert outcome.words == full.words[:entry] + spare[entry:]
        _, written = compiler.compile_slot(adapt_ctrl.lut_words(gmp.identity_lut()),
                                           full.solve.coef, full.k_max, entry)
        assert outcome.saturated == written <= full.saturated
        assert {k: v for k, v in control.counts.items() if v} == {"REFUSED_COUNT": 1}
        assert not control.irq
    assert compiler.compile_slot(adapt_ctrl.lut_words(gmp.identity_lut()), full.solve.coef,
                                 full.k_max, 0)[1] == 0


def kill_control(**fields):
    control = adapt_ctrl.Control("small", ctrl_config(**fields))
    for slot in range(8):
        control.load(0, slot, gmp.identity_lut())
    return control


def nonzero_counts(control):
    return {k: v for k, v in control.counts.items() if v}


@test
def ctrl_kills_drop_the_waiting_op():
    x = fake_x()
    good = fake_measurement(-2560, -3000, 6000)
    capture_1 = adapt_ctrl.Capture(0, 1, 0, x, good)

    # during the measurement the Reserve has opened the iteration, which the cleanup drops
    control = kill_control()
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_MEASUREMENT)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == 8 and outcome.opened
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_TARGET
    assert control.valid_bits(0, 1) == 0, "nothing of the capture is used"
    control.abort()
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_FREE and control.iteration is None
    assert control.beam_state(0, 1) == adapt_ctrl.IDLE and not nonzero_counts(control)

    # a dropped Reserve reserves nothing
    control = kill_control()
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_OPEN)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target is None
    assert control.iteration is None and control.stores[0].state[8:] == [0, 0]
    control.abort()
    assert control.beam_state(0, 1) == adapt_ctrl.IDLE and not nonzero_counts(control)

    # a dropped MapTrial leaves the compiled words in the spare that the cleanup frees
    full = kill_control().job(capture_1).words
    control = kill_control()
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_MAP_TRIAL)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.words == full
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_TARGET
    control.disable(0)
    store = control.stores[0]
    assert store.state[8] == adapt_ctrl.SLOT_FREE and store.contents[8] == full
    assert store.map_word(1) == 1 and control.valid_bits(0, 1) == 0
    assert not nonzero_counts(control) and not control.irq

    # a Reserve answered after the kill opens an iteration for the cleanup to free
    control = kill_control()
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_OPEN_ANSWERED)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == 8
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_TARGET
    control.abort()
    assert control.stores[0].state[8:] == [0, 0] and not nonzero_counts(control)

    # a MapTrial answered after the kill puts the set on trial, uncounted, and the cleanup
    # rolls it back, which advances the generation twice
    control = kill_control()
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_MAP_TRIAL_ANSWERED)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.words == full
    assert control.beam_state(0, 1) == adapt_ctrl.TRIAL and control.records[0][0] is not None
    control.disable(0)
    store = control.stores[0]
    assert store.map_word(1) == 1 | (2 << 8) and store.state[8] == adapt_ctrl.SLOT_FREE
    assert store.contents[8] == full and control.records[0] == [None, None]
    assert not nonzero_counts(control) and not control.irq

    # the Free of a low-power drop is left to the cleanup, and the cause is counted
    control = kill_control(floor=0x7FFF)
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_DROP)
    assert outcome.kind == adapt_ctrl.LOW_POWER
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_TARGET
    control.abort()
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_FREE
    assert nonzero_counts(control) == {"LOW_POWER_COUNT": 1}

    # an accepted trial whose Reserve is dropped stays accepted, with no iteration open
    control, x = trial_control(1, tolerance=0x1000)
    outcome = trial_job(control, x, -0x100, 0, kill=adapt_ctrl.KILL_REOPEN)
    assert outcome.kind == adapt_ctrl.ACCEPTED and not outcome.opened and outcome.target is None
    control.disable(0)
    store = control.stores[0]
    assert store.map_word(1) == 8 | (1 << 8) and store.state[1] == adapt_ctrl.SLOT_FREE
    assert store.state[8] == adapt_ctrl.SLOT_MAPPED and control.iteration is None
    assert nonzero_counts(control) == {"TRIAL_COUNT": 1, "ACCEPT_COUNT": 1}

    # a kill in the clock of the decision counts nothing, and the cleanup rolls the trial back
    for nmse in (-0x100, 0x100):
        control, x = trial_control(1, tolerance=0x1000)
        outcome = trial_job(control, x, nmse, 0, kill=adapt_ctrl.KILL_DECISION)
        assert outcome.kind == adapt_ctrl.INTERRUPTED
        assert control.records[0][0] is not None and control.records[0][0].counted == 0
        control.abort()
        store = control.stores[0]
        assert store.map_word(1) == 1 | (2 << 8) and store.state[8] == adapt_ctrl.SLOT_FREE
        assert control.records[0] == [None, None] and control.beam_state(0, 1) == adapt_ctrl.IDLE
        assert nonzero_counts(control) == {"TRIAL_COUNT": 1}

    # an iteration dropped by its timer and then killed ends with its spare FREE once
    control = kill_control(captures=2)
    assert control.job(capture_1).kind == adapt_ctrl.COLLECTED
    control.iteration_timeout()
    control.disable(0)
    assert control.stores[0].state[8:] == [0, 0] and control.iteration is None
    assert nonzero_counts(control) == {"ITER_TIMEOUT_COUNT": 1}
    assert control.loop_status() == 0
    assert control.loop_status(job=True, cleanup=True, latched=[0]) == 0x11001


@test
def ctrl_kill_at_the_solver_start():
    # a shift of 3 on order 1 clips the basis values of fake_x
    x = fake_x()
    capture_1 = adapt_ctrl.Capture(0, 1, 0, x, fake_measurement(-2560, -3000, 6000))

    # killed in the solver start clock, the saturated accumulator is not counted
    control = kill_control(accum_shift=0x43213)
    outcome = control.job(capture_1, kill=adapt_ctrl.KILL_SOLVE_START)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == 8
    assert control.iteration.acc.clipped and control.valid_bits(0, 1) == 1
    assert control.beam_state(0, 1) == adapt_ctrl.SOLVING
    control.abort()
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_FREE and control.iteration is None
    assert control.beam_state(0, 1) == adapt_ctrl.IDLE and control.valid_bits(0, 1) == 0
    assert not nonzero_counts(control) and not control.irq and control.solve_status == 0

    # killed a clock later, during the solve, it is counted and flagged
    control = kill_control(accum_shift=0x43213)
    outcome = control.job(capture_1, interrupted=True)
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == 8
    control.abort()
    assert control.stores[0].state[8] == adapt_ctrl.SLOT_FREE and control.iteration is None
    assert nonzero_counts(control) == {"SATURATION_COUNT": 1}
    assert control.irq == {adapt_ctrl.IRQ_LOOP_SATURATION}


@test
def compiler_holds_the_update_above_k_max():
    rng = np.random.default_rng(11)
    old = [[(int(rng.integers(-20000, 20000)), int(rng.integers(-20000, 20000)))
            for _ in range(8)] for _ in range(64)]
    coef = [(fp32.from_double(float(rng.normal(0, 1e-3))),
             fp32.from_double(float(rng.normal(0, 1e-3)))) for _ in range(40)]
    full, _ = compiler.compile_slot(old, coef)
    assert compiler.compile_slot(old, coef, 63)[0] == full
    held, _ = compiler.compile_slot(old, coef, 20)
    assert held[:22] == full[:22], "entries 0 to h = 21 use their own ratio"
    for k in (22, 40, 63):
        _, _, ops = compiler.compile_entry(old[k], coef, k, hold=21)
        _, _, at_h = compiler.compile_entry(old[21], coef, 21)
        for chain in range(16):
            assert [op[3] for op in ops[chain][:4]] == [op[3] for op in at_h[chain][:4]]
    # a coefficient large enough to saturate everything is counted on entries 0 to h only
    big = [(fp32.from_double(10.0), fp32.from_double(-10.0))] * 40
    assert compiler.compile_slot(old, big, 9)[1] == 16 * 11
    assert compiler.compile_slot(old, big, 62)[1] == 16 * 64
    assert compiler.hold_index(63) == 63 and compiler.hold_index(0) == 1


@test
def accumulator_k_max():
    acc = accum.Accumulator()
    shifts = [0] * 5
    delays = [0] * 8
    assert acc.k_max == 0
    acc.beat((32767, 0), (0, 0), True, delays, delays, shifts)
    assert acc.k_max == 0, "a history beat is not accumulated"
    acc.beat((3 * 512 + 511, 0), (1, 1), False, delays, delays, shifts)
    acc.beat((1000, 1000), (1, 1), False, delays, delays, shifts)
    assert acc.k_max == 3
    acc.beat((23170, 23170), (1, 1), False, delays, delays, shifts)
    assert acc.k_max == min(accum.magnitude(23170, 23170) >> 9, 63) == 63
    acc.clear()
    assert acc.k_max == 0


@test
def solver_flags_a_nonfinite_coefficient():
    rng = np.random.default_rng(4)
    basis = rng.normal(size=(200, 40)) + 1j * rng.normal(size=(200, 40))
    matrix = basis.conj().T @ basis * 2 ** 20
    vector = basis.conj().T @ rng.normal(size=200) * 2 ** 30
    re, im = accum.entries_from_system(matrix, vector)
    finite = solver.solve(re, im, solver.SolveConfig(refine_steps=0))
    assert not finite.nonfinite and not finite.pivot_fail
    huge = solver.solve(re, im, solver.SolveConfig(refine_steps=0, step_size=0x7F7FFFFF))
    assert huge.nonfinite and not huge.pivot_fail
    assert any(fp32.is_inf(part) for pair in huge.coef for part in pair)
    failed = solver.solve([0] * accum.ENTRIES, [0] * accum.ENTRIES,
                          solver.SolveConfig(refine_steps=0))
    assert failed.pivot_fail and not failed.nonfinite


def main():
    failed = 0
    skipped = 0
    for function in TESTS:
        try:
            function()
            print(f"PASS {function.__name__}")
        except Skip as reason:
            skipped += 1
            print(f"SKIP {function.__name__}: {reason}")
        except Exception:  # noqa: BLE001
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc()
    print(f"{len(TESTS) - failed - skipped} passed, {failed} failed, {skipped} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
