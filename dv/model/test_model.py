#!/usr/bin/env python3
"""Self-tests of the reference model. Run as python3 dv/model/test_model.py."""

import math
import sys
import traceback
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import beam, capture, cfr, chain, fixed, gmp, hb, primitives, stimulus  # noqa: E402
from lbg_model.beam import Command  # noqa: E402
from lbg_model.params import BEAM_TX_OFF  # noqa: E402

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
    x_i = np.arange(20000) - 10000
    x_q = 3 * np.arange(20000) % 30000 - 15000
    ref = win.reference(x_i, x_q)
    obs_i, obs_q = capture.observation(x_i, x_q)
    obs = win.observation(obs_i, obs_q)
    assert int(ref[0]) == int(fixed.pack_iq(x_i[302:303], x_q[302:303])[0])
    assert int(obs[0]) == int(fixed.pack_iq(obs_i[308:309], obs_q[308:309])[0])
    assert np.max(np.abs(obs_i)) < 0x7FFF and np.max(np.abs(obs_q)) < 0x7FFF
    lines = capture.play_lines(obs_i, obs_q, 2, 4, present=lambda j: j != 2)
    assert lines[2] == "-" and len(lines[0]) == 16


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
