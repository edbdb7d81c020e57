"""Bound on the update of an identity set from a distortion-free observation."""

from dataclasses import dataclass

import numpy as np

from . import accum, adapt, adapt_ctrl, align, compiler, farrow, fp32, gmp, obs_model

ROUNDING = 1 / 12
SIGMAS = 6
COMPILE_LSB = 1


def equalize_float(o, taps):
    """q(n) = sum_k h_k o(n + 2 - k) in floating point, o zero outside the buffer."""
    h = np.array([complex(*tap) for tap in taps]) / obs_model.ONE_Q14
    padded = np.concatenate((np.zeros(2), o, np.zeros(2)))
    return sum(h[k] * padded[4 - k:4 - k + len(o)] for k in range(obs_model.EQ_TAPS))


def farrow_float(q, lag, frac, count):
    """o_d of the apply pass's beats through the phase taps of the table, unrounded."""
    taps = np.asarray(farrow.phase_taps()[frac], dtype=float) / 65536.0
    m = align.PROC_REF_START - align.APPLY_MARGIN + np.arange(count + 2 * align.APPLY_MARGIN) + lag
    return sum(tap * q[m - farrow.CENTRE + t] for t, tap in enumerate(taps))


def as_complex(pair):
    return np.asarray(pair[0], dtype=float) + 1j * np.asarray(pair[1], dtype=float)


def alignment_residual(x, u, o, alignment, settings):
    """e of a capture with every rounding of the error stage, the Farrow filter and the
    equalizer left out: the low-pass of u - x + w (o_d g_inv - u), with o_d the float Farrow
    filter of the table at the found delay on the float equalizer's output, and the engine's
    own g_inv. x, u and o are the (I, Q) buffers."""
    count = settings.count
    q = equalize_float(as_complex(o), settings.eq_taps)
    o_d = farrow_float(q, alignment.lag, alignment.frac, count)
    window = align.apply_window(count)
    x_a = as_complex(x)[window]
    u_a = as_complex(u)[window]
    weight = complex(*settings.weight) / obs_model.ONE_Q14
    raw = u_a - x_a + weight * (o_d * alignment.gain_inv.value - u_a)
    half = np.asarray(obs_model.lowpass_coefficients(), dtype=float) / 2 ** obs_model.LOWPASS_FRAC
    return np.convolve(raw, np.concatenate((half[:0:-1], half)), mode="valid")


def rounding_variance(alignment, settings):
    """Variance per component (LSB^2) of the rounding that reaches e, as white noise of the
    same density in the low-pass's passband: the equalizer (unless it is the identity) through
    the Farrow taps, the Farrow filter (unless the phase is the identity) and y, each through
    1/g and w, then r, all through the low-pass at its largest passband gain, and e's own
    rounding."""
    taps = np.asarray(farrow.phase_taps()[alignment.frac], dtype=float) / 65536.0
    identity_phase = np.count_nonzero(taps) == 1 and 1.0 in taps
    gain_inv = abs(alignment.gain_inv.value) ** 2
    weight = abs(complex(*settings.weight) / obs_model.ONE_Q14) ** 2
    identity_taps = tuple(settings.eq_taps) == obs_model.IDENTITY_TAPS
    equalizer = 0.0 if identity_taps else np.sum(taps ** 2)
    farrow_rounding = 0.0 if identity_phase else 1.0
    shift = -(alignment.gain_inv.exp + 2)
    y_rounding = 1.0 if shift >= 1 else 0.0
    raw = ROUNDING * (weight * ((equalizer + farrow_rounding) * gain_inv + y_rounding) + 1.0)
    grid = np.linspace(0.0, 0.5, 2001)
    passband = np.max(obs_model.lowpass_response(grid) ** 2)
    return passband * raw + ROUNDING


def basis_rows(x, count, x_delay, mag_delay, shifts):
    """The accumulator's 40 basis values of every processed sample, as an N x 40 array."""
    acc = accum.Accumulator()
    rows = []
    zeros = (np.zeros(len(x[0]), np.int64), np.zeros(len(x[0]), np.int64))
    for x_beat, _, history in adapt_ctrl.xe_beats(x, zeros, count):
        acc.beat(x_beat, (0, 0), history, x_delay, mag_delay, shifts)
        if not history:
            phi, _ = acc.operands()
            rows.append([complex(*v) for v in phi])
    return np.array(rows), acc.k_max


def update_map(x, cfg, x_delay, mag_delay):
    """The linear map from e of the processed samples to the compiled update of every LUT
    entry, (8, 64, N), in float64, with the solve's regularization, step and column shifts."""
    shifts = adapt_ctrl.order_shifts(cfg.accum_shift)
    basis, k_max = basis_rows(x, cfg.count, x_delay, mag_delay, shifts)
    matrix = basis.conj().T @ basis + fp32.to_double(cfg.regularization) * np.eye(accum.NUM_BASIS)
    solve = np.linalg.solve(matrix, basis.conj().T)
    scale = fp32.to_double(cfg.step) * 2.0 ** np.array(
        [shifts[c % accum.NUM_ORDERS] for c in range(accum.NUM_BASIS)])
    coefficients = (scale[:, None] * solve).reshape(accum.NUM_BRANCHES, accum.NUM_ORDERS, -1)
    hold = compiler.hold_index(k_max)
    ratio = np.minimum(np.arange(compiler.LUT_ENTRIES), hold) / 64.0
    powers = ratio[:, None] ** np.arange(accum.NUM_ORDERS)[None, :]
    return -gmp.GAIN_ONE * np.einsum("kp,bpn->bkn", powers, coefficients), k_max


@dataclass
class Bound:
    """Per LUT component (8, 64, 2): the update of the alignment residual, the rounding's
    standard deviation and the bound, with the residual's level in dB of x."""
    residual_update: np.ndarray
    sigma: np.ndarray
    limit: np.ndarray
    residual_db: float
    rounding_db: float
    k_max: int

    def check(self, change):
        """The components of change (8, 64, 2) beyond the bound."""
        return np.argwhere(np.abs(change) > self.limit)


def distortion_free_bound(x, u, o, measurement, settings, cfg, x_delay=None, mag_delay=None):
    """The bound of every LUT component of the update that one capture of a distortion-free
    observation gives: |U(r)| + SIGMAS sigma + COMPILE_LSB, r the alignment residual."""
    x_delay = tuple(x_delay or adapt_ctrl.Capture.x_delay)
    mag_delay = tuple(mag_delay or adapt_ctrl.Capture.mag_delay)
    mapping, k_max = update_map(x, cfg, x_delay, mag_delay)
    residual = alignment_residual(x, u, o, measurement.alignment, settings)
    update = mapping @ residual
    residual_update = np.stack((update.real, update.imag), axis=-1)
    variance = rounding_variance(measurement.alignment, settings)
    norm = np.sqrt(np.sum(np.abs(mapping) ** 2, axis=-1))
    sigma = np.stack((norm, norm), axis=-1) * np.sqrt(variance)
    limit = np.abs(residual_update) + SIGMAS * sigma + COMPILE_LSB
    processed = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + settings.count)
    power = np.mean(np.abs(as_complex(x)[processed]) ** 2)
    residual_db = 10 * np.log10(np.mean(np.abs(residual) ** 2) / power)
    rounding_db = 10 * np.log10(2 * variance / power)
    return Bound(residual_update, sigma, limit, residual_db, rounding_db, k_max)
