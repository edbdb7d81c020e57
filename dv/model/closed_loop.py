#!/usr/bin/env python3
"""Closed-loop adaptation of the reference model against the testbench plant.

Exit status: 0 when every beam meets both targets after its last iteration, 1 when a target
is missed, 2 when the run could not complete.
"""

import argparse
import multiprocessing
import sys
import time
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np
from scipy.signal import welch

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import (accum, adapt, adapt_ctrl, align, capture, chain, compiler,  # noqa: E402
                       farrow, fp32, gmp, hb, obs_model, plant, quality, solver, stimulus)
from lbg_model.beam import Command  # noqa: E402
from lbg_model.params import BUILDS, GMP_RESET_MAG_DELAY, GMP_RESET_X_DELAY  # noqa: E402

# Targets of the requirements
TARGET_NMSE_DB = -35.0
TARGET_ACLR_DB = -40.0
ITERATION_LIMIT = 6

# Carrier: channel bandwidth (adjacent-channel offset); the measurement bandwidth is the
# occupied one of the stimulus carrier
CHANNEL_BANDWIDTH = {"large": 400e6, "small": 200e6}

# Transmit chain setup, as the CFR case of the model
RMS_DBFS = -14.0
CFR_THRESHOLD_DB = (8.0, 7.7)
CFR_EDGE = 0.1934

# Capture setup
CAP_SETTLE = 64
FIRST_START = 1024
CAPTURE_SPACING = 8448
STREAM_TAIL = 512
LOOP_DELAY = {"large": 227.5, "small": 139.5}
# Stimulus seeds of the calibration dwells, beside the iteration numbers
CALIBRATION_DWELL = 1000

# Trial judgment as the control makes it: LOOP_TRIAL_CAPTURES captures of the trial set, one
# per port, each against its port's reference, no NMSE margin and an adjacent-channel allowance
# of 43/256 of a log2 step (0.5 dB) a capture
TRIAL_CAPTURES = 4
TRIAL_MARGIN_Q88 = 0
TRIAL_ACP_TOLERANCE_Q88 = 43

# Every set is measured on the main lobe over the same streams of OFDM, seeded from
# MEASURE_DWELL on, so that sets are compared on one signal. A set's own capture stream, with
# new OFDM, carries its trial captures (numbers 0 to 3) and the captures of the next
# iteration (numbers 4 to 7).
MEASURE_STREAMS = 8
MEASURE_DWELL = 2000
CAPTURE_POSITIONS = 8
COLLECT_FIRST = 4

DB_PER_LOG2_Q88 = 10 * np.log10(2) / 256
FLOAT_STAGES = ("farrow", "front", "weights", "noise", "accum", "solver", "oracle", "actuator")


def spectrum(main_lobe, rate):
    """Two-sided Welch power spectrum of the main lobe at the plant rate."""
    return welch(main_lobe, fs=rate, nperseg=8192, window="hann", return_onesided=False)


def aclr_db(frequency, power, carrier, build):
    """Worse adjacent channel against the carrier, both over the occupied bandwidth."""
    width = carrier.subcarriers * carrier.spacing
    offset = CHANNEL_BANDWIDTH[build]
    inside = np.sum(power[np.abs(frequency) <= width / 2])
    sides = [np.sum(power[np.abs(frequency - side) <= width / 2]) for side in (-offset, offset)]
    return 10 * np.log10(max(sides) / inside)


def adjacent_parts(frequency, power, signal_power, distortion_power, carrier, build, nyquist):
    """On the worse adjacent channel, relative to the carrier: the power of x itself and of the
    distortion below and beyond half the DPD rate, in dB."""
    width = carrier.subcarriers * carrier.spacing
    offset = CHANNEL_BANDWIDTH[build]
    inside = np.sum(power[np.abs(frequency) <= width / 2])
    side = max((-offset, offset),
               key=lambda f: np.sum(power[np.abs(frequency - f) <= width / 2]))
    band = np.abs(frequency - side) <= width / 2
    below = band & (np.abs(frequency) <= nyquist)
    return tuple(10 * np.log10(np.sum(part) / inside)
                 for part in (signal_power[band], distortion_power[below],
                              distortion_power[band & ~below]))


def measured(length):
    """Largest 5-smooth length up to length, which keeps the FFTs of the delay search fast."""
    best = 1
    power2 = 1
    while power2 <= length:
        power3 = power2
        while power3 <= length:
            power5 = power3
            while power5 <= length:
                best = max(best, power5)
                power5 *= 5
            power3 *= 3
        power2 *= 2
    return best


def log_db(value):
    return DB_PER_LOG2_Q88 * value


def threshold_code(above_db):
    return int(round(32768 * 10 ** ((RMS_DBFS + above_db) / 20)))


# The error low-pass replaced by the identity, so e is the raw error v of the same sample
# and the monitor takes x + v (a diagnosis of what the filter gains)
LOWPASS_BYPASS = (1 << obs_model.LOWPASS_FRAC,) + (0,) * obs_model.LOWPASS_HALF


def error_and_quality(x, u, o_d, alignment, settings, lowpass):
    """The error stage and the quality monitor on the apply pass's observation o_d, with the
    given low-pass coefficients (None for the engine's own)."""
    window = align.apply_window(settings.count)
    processed = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + settings.count)
    gain_inv = (alignment.gain_inv.re, alignment.gain_inv.im, alignment.gain_inv.exp)
    ml, e = obs_model.error_stage((x[0][window], x[1][window]), (u[0][window], u[1][window]),
                                  o_d, gain_inv, settings.weight, lowpass)
    figures = quality.measure((x[0][processed], x[1][processed]), ml, e, settings.filter_taps)
    return adapt.Measurement(alignment, figures, ml, e, o_d)


def measure_ideal_delay(x, u, o, settings, lowpass=None):
    """adapt.measure with the apply pass and the gain fit on an ideal fractional delay at the
    position the engine found instead of the Farrow filter, the lag search left bit-exact."""
    count = settings.count
    q = obs_model.equalize(*o, settings.eq_taps)
    found = align.align(*u, *q, count)
    if found.edge:
        return adapt.Measurement(found, None, None, None, None)
    position = found.lag + found.frac / farrow.PHASES
    moved = stimulus.fractional_delay(q[0] + 1j * q[1], -position, half_width=64)
    window = align.apply_window(count)
    o_d = tuple(np.clip(np.round(part[window]), -32768, 32767).astype(np.int64)
                for part in (moved.real, moved.imag))
    inner = slice(align.APPLY_MARGIN, align.APPLY_MARGIN + count)
    processed = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + count)
    o_p = (o_d[0][inner], o_d[1][inner])
    u_p = (u[0][processed], u[1][processed])
    g_sum = (int(np.sum(o_p[0] * u_p[0] + o_p[1] * u_p[1])),
             int(np.sum(o_p[1] * u_p[0] - o_p[0] * u_p[1])))
    energy = int(np.sum(u_p[0] ** 2 + u_p[1] ** 2))
    gain, gain_inv, no_gain = align.gain_fit(g_sum, energy)
    fitted = replace(found, gain=gain, gain_inv=gain_inv, no_gain=no_gain, g_sum=g_sum,
                     energy=energy)
    return error_and_quality(x, u, o_d, fitted, settings, lowpass)


def processed_part(o_d, count):
    """The processed samples 0 to count - 1 of the apply pass's beats, as complex values."""
    inner = slice(align.APPLY_MARGIN, align.APPLY_MARGIN + count)
    return o_d[0][inner] + 1j * o_d[1][inner]


def farrow_compensated(taps, frac, band, points=961, inside=30.0):
    """Equalizer taps g with Farrow(g) at phase frac closest to the ideal delay of the given
    taps over |F| <= band, so that the alignment's delay no longer filters the observation.
    The occupied band is weighted by inside, which keeps its error below that of the Farrow
    filter alone."""
    grid = np.linspace(-band, band, points)
    weight = np.where(np.abs(grid) <= farrow.BAND_EDGE, inside, 1.0)[:, None]
    shifts = obs_model.EQ_CENTRE - np.arange(obs_model.EQ_TAPS)
    basis = np.exp(2j * np.pi * np.outer(grid, shifts))
    phase = np.asarray(farrow.phase_taps()[frac], dtype=float) / 65536.0
    farrow_response = np.exp(2j * np.pi * np.outer(grid, farrow.OFFSETS)) @ phase
    wanted = (basis @ np.asarray(taps)) * np.exp(2j * np.pi * grid * frac / farrow.PHASES)
    compensated, *_ = np.linalg.lstsq(weight * basis * farrow_response[:, None],
                                      weight[:, 0] * wanted, rcond=None)
    return compensated / np.sum(compensated)


@dataclass
class Target:
    chain: int
    beam: int
    lut: np.ndarray = field(default_factory=gmp.identity_lut)


@dataclass
class Stream:
    x: np.ndarray                # complex actuator input
    u: np.ndarray                # complex actuator output
    x_parts: tuple
    u_parts: tuple
    triggers: list
    sent: object                 # plant.Transmission
    aligned: object = None       # ML(n + d) / G, kept once computed


class Loop:
    def __init__(self, args):
        self.args = args
        self.recorded = []
        self.build = BUILDS[args.build]
        self.carrier = stimulus.CARRIERS[args.build]
        self.coeffs = hb.coefficients_from_spec()
        self.pulse = stimulus.cfr_pulse(CFR_EDGE)
        self.thresholds = tuple(threshold_code(db) for db in CFR_THRESHOLD_DB)
        self.floats = set(args.float)
        self.lowpass = LOWPASS_BYPASS if args.lowpass_bypass else None
        self.x_delay = tuple(args.x_delay)
        self.mag_delay = tuple(args.mag_delay)
        needed = FIRST_START + CAPTURE_POSITIONS * CAPTURE_SPACING + 8192 + STREAM_TAIL
        symbol = 2 * (self.carrier.fft_size + self.carrier.cp_length)
        self.symbols = -(-needed // symbol)
        chains = {}
        self.targets = []
        for index in range(args.beams):
            chain_index = index % self.build.chains
            self.targets.append(Target(chain_index, index))
            chains.setdefault(chain_index, []).append(index)
        delay = LOOP_DELAY[args.build] if args.loop_delay is None else args.loop_delay
        self.subarrays = {c: plant.Subarray(args.build, c, args.seed, beams, delay)
                          for c, beams in chains.items()}
        self.eq = {}
        self.weight = {}
        self.weight_float = {}

    # Transmit side

    def stream(self, target, tag, lut=None, captures=None, transmit=True):
        """One stream of OFDM through the chain model and the plant, with capture triggers."""
        seed = [self.args.seed, target.chain, target.beam, tag]
        signal, _, _ = stimulus.ofdm(self.carrier, self.symbols, seed=seed)
        x_i, x_q = stimulus.quantize(signal, RMS_DBFS)
        captures = CAPTURE_POSITIONS if captures is None else captures
        starts = [FIRST_START + c * CAPTURE_SPACING for c in range(captures)]
        commands = [Command(1, target.beam)]
        commands += [Command(start, target.beam, capture=True) for start in starts]
        lut = target.lut if lut is None else lut
        config = chain.ChainConfig(build=self.args.build, hb_coeffs=self.coeffs,
                                   pulse=self.pulse, cfr_threshold=self.thresholds,
                                   cfr_enable=(True, True), luts={target.beam: lut},
                                   x_delay=self.x_delay, mag_delay=self.mag_delay,
                                   commands=commands)
        result = chain.run(x_i, x_q, config)
        x_parts = result.c2
        if "actuator" in self.floats:
            u_float = gmp.actuate_float(x_parts[0] + 1j * x_parts[1], lut, self.x_delay,
                                        self.mag_delay)
            u_parts = (np.clip(np.round(u_float.real), -32768, 32767).astype(np.int64),
                       np.clip(np.round(u_float.imag), -32768, 32767).astype(np.int64))
        else:
            u_parts = result.a
        x = x_parts[0] + 1j * x_parts[1]
        u = u_parts[0] + 1j * u_parts[1]
        sent = self.subarrays[target.chain].transmit(u, target.beam) if transmit else None
        triggers = [capture.trigger(start, CAP_SETTLE, self.build.lanes) for start in starts]
        return Stream(x, u, x_parts, u_parts, triggers, sent)

    def buffers(self, target, stream, number, port):
        """x, u and o of one capture, and the over-range flag of its observation window."""
        t = stream.triggers[number]
        window = slice(t, t + capture.CAPTURE_SAMPLES)
        x = (stream.x_parts[0][window], stream.x_parts[1][window])
        u = (stream.u_parts[0][window], stream.u_parts[1][window])
        subarray = self.subarrays[target.chain]
        o_i, o_q, over = subarray.observe(stream.sent.ports[port], target.beam, port, t,
                                          noise="noise" not in self.floats)
        return x, u, (o_i, o_q), over

    # What the user receives

    def main_lobe_figures(self, stream):
        """Normalized main-lobe error of one stream, and the power spectra of its main lobe, of
        x on the main lobe's gain and delay, and of what the main lobe holds beyond that."""
        inner = slice(FIRST_START, FIRST_START + measured(len(stream.x) - FIRST_START
                                                          - STREAM_TAIL))
        delay, gain, error = plant.best_delay(stream.x[inner], stream.sent.main_lobe_dpd[inner])
        rate = plant.OVERSAMPLE * self.build.dpd_rate
        plant_rate = slice(plant.OVERSAMPLE * inner.start, plant.OVERSAMPLE * inner.stop)
        frequency, power = spectrum(stream.sent.main_lobe[plant_rate], rate)

        # x and the distortion at the plant rate, on the main lobe's delay and gain
        wanted = gain * plant.interpolate(stream.x)
        moved = plant.shift(stream.sent.main_lobe, plant.OVERSAMPLE * delay)
        _, signal_power = spectrum(wanted[plant_rate], rate)
        _, distortion_power = spectrum((moved - wanted)[plant_rate], rate)
        return error, frequency, power, signal_power, distortion_power

    def dwell(self, target, lut, tag):
        """The capture stream of a set and the set's main-lobe NMSE and ACLR over the
        measurement streams."""
        work = [(target, MEASURE_DWELL + number, lut)
                for number in range(self.args.measure_streams)]
        pool = None
        if self.args.jobs > 1:
            pool = multiprocessing.get_context("fork").Pool(min(self.args.jobs, len(work)),
                                                            initializer=_adopt, initargs=(self,))
            pending = pool.map_async(_measure_stream, work)
        first = self.stream(target, tag, lut)
        if pool is None:
            results = [_measure_stream(item, self) for item in work]
        else:
            results = pending.get()
            pool.close()
            pool.join()
        frequency = results[0][1]
        power, signal_power, distortion_power = (
            np.mean([result[k] for result in results], axis=0) for k in (2, 3, 4))
        nmse = 10 * np.log10(np.mean([result[0] for result in results]))
        self.parts = adjacent_parts(frequency, power, signal_power, distortion_power,
                                    self.carrier, self.args.build, self.build.dpd_rate / 2)
        return first, nmse, aclr_db(frequency, power, self.carrier, self.args.build)

    def parts_note(self):
        """The last measured set's adjacent-channel power split by origin."""
        return ("adjacent channel: x itself {:.1f}, distortion below half the DPD rate {:.1f}, "
                "beyond it {:.1f} dBc".format(*self.parts))

    def aligned_main_lobe(self, target, stream):
        """ML(n + d) / G with d and G the main lobe's best delay and gain against u, and d."""
        inner = slice(FIRST_START, FIRST_START + measured(len(stream.u) - FIRST_START
                                                          - STREAM_TAIL))
        delay, gain, _ = plant.best_delay(stream.u[inner], stream.sent.main_lobe_dpd[inner])
        return plant.shift(stream.sent.main_lobe_dpd, delay) / gain, delay

    def operating_point(self):
        """1e-4 CCDF peak of the PAs' input without DPD over the measurement streams, and the
        main lobe's gain for a constant envelope at that peak against its small-signal gain."""
        magnitude = []
        for target in self.targets:
            for number in range(self.args.measure_streams):
                stream = self.stream(target, MEASURE_DWELL + number, gmp.identity_lut(), 0,
                                     transmit=False)
                magnitude.append(np.abs(stream.u[FIRST_START:len(stream.u) - STREAM_TAIL]))
        magnitude = np.concatenate(magnitude)
        rms = np.sqrt(np.mean(magnitude ** 2))
        peak = np.quantile(magnitude, 1 - 1e-4)
        print(f"Operating point without DPD: u at {20 * np.log10(rms / 32768):.2f} dBFS rms, "
              f"1e-4 CCDF peak {20 * np.log10(peak / 32768):.2f} dBFS "
              f"({20 * np.log10(peak / rms):.2f} dB above rms) over {len(magnitude)} samples")
        for target in self.targets:
            gains = []
            for level in (1.0, peak):
                sent = self.subarrays[target.chain].transmit(np.full(4096, level + 0j),
                                                             target.beam)
                gains.append(np.mean(sent.main_lobe_dpd[1024:3072]) / level)
            ratio = gains[1] / gains[0]
            print(f"  chain {target.chain} beam {target.beam}: main-lobe gain at the peak "
                  f"{20 * np.log10(abs(ratio)):+.2f} dB and {np.degrees(np.angle(ratio)):+.1f} "
                  "deg against small signal")

    # Firmware calibration

    def calibrate(self):
        print("Calibration (identity LUTs)")
        measured = {}
        for target in self.targets:
            subarray = self.subarrays[target.chain]
            stream = self.stream(target, CALIBRATION_DWELL, gmp.identity_lut(), plant.PORTS)
            inner = slice(FIRST_START, len(stream.u) - STREAM_TAIL)
            for port in range(plant.PORTS):
                rms = np.sqrt(np.mean(np.abs(stream.sent.ports[port][inner]) ** 2))
                subarray.set_receiver(target.beam, port, rms)
            measured[target.beam] = (stream, self.aligned_main_lobe(target, stream)[0])

        # equalizer of each port from every beam of its chain, at unit DC gain
        fits = {}
        fracs = {}
        for target in self.targets:
            stream, aligned = measured[target.beam]
            for port in range(plant.PORTS):
                number = port
                x, u, o, _ = self.buffers(target, stream, number, port)
                found = adapt.measure(x, u, o, adapt.Settings(count=self.args.count))
                lag = found.alignment.lag + found.alignment.frac / 64
                t = stream.triggers[number]
                moved = plant.shift(aligned, -lag)[t:t + capture.CAPTURE_SAMPLES]
                if self.args.eq_through_farrow:
                    taps = self.fit_through_farrow(o, found.alignment, aligned, t)
                else:
                    taps = plant.fit_equalizer(o[0] + 1j * o[1], moved)
                fits.setdefault((target.chain, port), []).append(taps / np.sum(taps))
                fracs.setdefault((target.chain, port), []).append(found.alignment.frac)
        for key, taps in fits.items():
            mean = np.mean(taps, axis=0)
            if self.args.eq_farrow is not None:
                frac = int(round(np.mean(fracs[key])))
                mean = farrow_compensated(mean, frac, self.args.eq_farrow)
                print(f"  chain {key[0]} port {key[1]}: equalizer fitted through the Farrow "
                      f"filter at {frac}/64 up to {self.args.eq_farrow} of the DPD rate")
            self.eq[key] = tuple(plant.quantize_q14(tap) for tap in mean)

        # weights from new captures with the loaded equalizers
        for target in self.targets:
            stream = self.stream(target, CALIBRATION_DWELL + 1, gmp.identity_lut(), plant.PORTS)
            aligned, _ = self.aligned_main_lobe(target, stream)
            for port in range(plant.PORTS):
                number = port
                x, u, o, _ = self.buffers(target, stream, number, port)
                settings = adapt.Settings(count=self.args.count,
                                          eq_taps=self.eq[target.chain, port])
                found = adapt.measure(x, u, o, settings)
                processed = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + self.args.count)
                u_p = u[0][processed] + 1j * u[1][processed]
                o_d = processed_part(found.o_d, self.args.count)
                d_p = o_d * found.alignment.gain_inv.value - u_p
                t = stream.triggers[number]
                d_ml = aligned[t + processed.start:t + processed.stop] - u_p
                weight, rest = plant.fit_weight(d_p, d_ml)
                self.weight_float[target.beam, port] = weight
                self.weight[target.beam, port] = plant.quantize_q14(weight)
                level = 20 * np.log10(np.sqrt(np.mean(np.abs(o[0] + 1j * o[1]) ** 2)) / 32768)
                print(f"  chain {target.chain} beam {target.beam} port {port}: w = "
                      f"{abs(weight):.3f} at {np.degrees(np.angle(weight)):+6.1f} deg "
                      f"(Q2.14 {self.weight[target.beam, port]}), model residual "
                      f"{10 * np.log10(rest):6.1f} dB of d_ml, lag {found.alignment.lag} "
                      f"frac {found.alignment.frac}, port at {level:.1f} dBFS")
        for (chain_index, port), taps in sorted(self.eq.items()):
            print(f"  chain {chain_index} port {port}: equalizer {taps}")
        if self.args.weight is not None:
            self.weight_float = dict.fromkeys(self.weight_float, self.args.weight)
            self.weight = dict.fromkeys(self.weight, plant.quantize_q14(self.args.weight))
            print(f"  every weight replaced by {abs(self.args.weight):.3f} at "
                  f"{np.degrees(np.angle(self.args.weight)):+.1f} deg (Q2.14 "
                  f"{plant.quantize_q14(self.args.weight)})")

    def fit_through_farrow(self, o, alignment, aligned, t):
        """Equalizer taps whose output, delayed by the alignment's Farrow filter at the found
        position, comes closest to the main lobe over the processed samples."""
        count = self.args.count
        columns = []
        for k in range(obs_model.EQ_TAPS):
            unit = tuple((obs_model.ONE_Q14, 0) if j == k else (0, 0)
                         for j in range(obs_model.EQ_TAPS))
            q = obs_model.equalize(*o, unit)
            o_d = align.apply(*q, alignment.lag, alignment.frac, count)
            columns.append(o_d[0] + 1j * o_d[1])
        start = t + adapt.PROC_REF_START
        taps, *_ = np.linalg.lstsq(np.stack(columns, axis=1), aligned[start:start + count],
                                   rcond=None)
        return taps

    # Adaptation engine

    def regularization(self, shifts):
        """lambda as a fraction of the expected order-1 diagonal of the iteration."""
        x_rms = 32768 * 10 ** (RMS_DBFS / 20)
        diagonal = self.args.captures * self.args.count * (x_rms * 2 ** shifts[0]) ** 2
        return fp32.from_double(self.args.regularization * diagonal)

    def shifts_for_peak(self, peak):
        return [max(0, min(15, int(np.floor(p * np.log2(32767 / peak))))) for p in range(1, 6)]

    def shift_rule(self):
        if self.args.shifts:
            return ", ".join(map(str, self.args.shifts))
        offset = f" {self.args.shift_offset:+d}" if self.args.shift_offset else ""
        return f"from the capture peak{offset}"

    def column_shifts(self, peak):
        """ACCUM_SHIFT per order: given, or the accumulator section's rule plus an offset."""
        if self.args.shifts:
            return list(self.args.shifts)
        return [max(0, min(15, s + self.args.shift_offset)) for s in self.shifts_for_peak(peak)]

    def error_float(self, target, stream, number, x, u, o, port, aligned):
        """Stand-in error in float: the plant's own main lobe (oracle), or the front end with
        the float equalizer, the best delay and gain by least squares and the float weight."""
        processed = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + self.args.count)
        x_p = x[0][processed] + 1j * x[1][processed]
        if aligned is not None:
            t = stream.triggers[number]
            return aligned[t + processed.start:t + processed.stop] - x_p
        window = align.apply_window(self.args.count)
        x_a = x[0][window] + 1j * x[1][window]
        u_a = u[0][window] + 1j * u[1][window]
        taps = np.array([complex(*tap) for tap in self.eq[target.chain, port]]) / 2 ** 14
        o_c = o[0] + 1j * o[1]
        padded = np.concatenate((np.zeros(2), o_c, np.zeros(2)))
        equalized = sum(taps[k] * padded[4 - k:4 - k + len(o_c)] for k in range(5))
        delay, gain, _ = plant.best_delay(u[0] + 1j * u[1], equalized, margin=64, span=70)
        o_d = plant.shift(equalized, delay)[window]
        coefficients = self.lowpass or obs_model.lowpass_coefficients()
        _, e = obs_model.error_float(x_a, u_a, o_d, gain, self.weight_float[target.beam, port],
                                     coefficients)
        return e

    def measure_capture(self, target, stream, number, port=None):
        """Engine measurement of capture number of a stream, on the given port or port number
        mod 4, or None and the reason for which the capture is rejected."""
        port = number % plant.PORTS if port is None else port
        x, u, o, over = self.buffers(target, stream, number, port)
        if over:
            return None, port, (x, u, o), "over range"
        settings = adapt.Settings(count=self.args.count, eq_taps=self.eq[target.chain, port],
                                  weight=self.weight[target.beam, port])
        if "weights" in self.floats:
            settings = self.exact_settings(target, stream, number, x, u, o, settings)
        if "farrow" in self.floats:
            found = measure_ideal_delay(x, u, o, settings, self.lowpass)
        else:
            found = adapt.measure(x, u, o, settings)
            if self.lowpass is not None and not found.edge:
                found = error_and_quality(x, u, found.o_d, found.alignment, settings,
                                          self.lowpass)
        if found.edge:
            return None, port, (x, u, o), f"edge lag {found.alignment.search.integer_lag}"
        return found, port, (x, u, o), None

    def exact_settings(self, target, stream, number, x, u, o, settings):
        """Equalizer and weight of this capture fitted against the plant's own main lobe, the
        way calibration fits them, so they match the set on air."""
        if stream.aligned is None:
            stream.aligned = self.aligned_main_lobe(target, stream)[0]
        t = stream.triggers[number]
        found = adapt.measure(x, u, o, settings)
        lag = found.alignment.lag + found.alignment.frac / 64
        moved = plant.shift(stream.aligned, -lag)[t:t + capture.CAPTURE_SAMPLES]
        taps = plant.fit_equalizer(o[0] + 1j * o[1], moved)
        eq = tuple(plant.quantize_q14(tap) for tap in taps / np.sum(taps))
        found = adapt.measure(x, u, o, adapt.Settings(count=self.args.count, eq_taps=eq))
        processed = slice(adapt.PROC_REF_START, adapt.PROC_REF_START + self.args.count)
        u_p = u[0][processed] + 1j * u[1][processed]
        d_p = processed_part(found.o_d, self.args.count) * found.alignment.gain_inv.value - u_p
        d_ml = stream.aligned[t + processed.start:t + processed.stop] - u_p
        weight, _ = plant.fit_weight(d_p, d_ml)
        return adapt.Settings(count=self.args.count, eq_taps=eq,
                              weight=plant.quantize_q14(weight))

    def iterate(self, target, stream):
        """One iteration from the stream's collection captures: accumulate, solve and compile.
        The engine list holds (NMSE, ACP, port) of every used capture, Q8.8 log2."""
        args = self.args
        numbers = range(COLLECT_FIRST, COLLECT_FIRST + args.captures)
        peak = max(np.max(np.abs(stream.x[t:t + capture.CAPTURE_SAMPLES]))
                   for t in (stream.triggers[number] for number in numbers))
        shifts = self.column_shifts(peak)
        float_sums = "accum" in self.floats
        aligned = self.aligned_main_lobe(target, stream)[0] if "oracle" in self.floats else None
        accumulator = accum.Accumulator()
        rows = []
        engine = []
        rejected = []
        k_max = 0
        for number in numbers:
            found, port, (x, u, o), reason = self.measure_capture(target, stream, number)
            if found is None:
                rejected.append(f"port {port} {reason}")
                continue
            engine.append((found.quality.nmse, found.quality.acp, port))
            if self.floats & {"front", "oracle"}:
                e = self.error_float(target, stream, number, x, u, o, port, aligned)
                e_parts = (np.clip(np.round(e.real), -32768, 32767).astype(np.int64),
                           np.clip(np.round(e.imag), -32768, 32767).astype(np.int64))
            else:
                e_parts = found.e
                e = found.e[0] + 1j * found.e[1]
            if float_sums:
                rows.append((x, e))
                processed = range(adapt.PROC_REF_START, adapt.PROC_REF_START + args.count)
                k_max = max([k_max] + [accum.lut_index(int(x[0][n]), int(x[1][n]))
                                       for n in processed])
            else:
                self.feed(accumulator, x, e_parts, shifts)
                k_max = accumulator.k_max
        if not engine:
            return None, engine, rejected, shifts, "every capture rejected"

        lam = self.regularization(shifts)
        if float_sums or "solver" in self.floats:
            coef = self.solve_float(accumulator, rows, shifts, lam)
        else:
            config = solver.SolveConfig(regularization=lam, step_size=fp32.from_double(args.step),
                                        refine_steps=args.refine, shifts=accumulator.shifts())
            result = solver.solve([int(v) for v in accumulator.acc_re],
                                  [int(v) for v in accumulator.acc_im], config)
            if result.pivot_fail:
                return None, engine, rejected, shifts, f"pivot failed at {result.fail_column}"
            if result.nonfinite:
                return None, engine, rejected, shifts, "non-finite coefficient"
            coef = result.coef
        old_words = [[(int(target.lut[b, k, 0]), int(target.lut[b, k, 1]))
                      for b in range(gmp.NUM_BRANCHES)] for k in range(gmp.LUT_ENTRIES)]
        words, saturated = compiler.compile_slot(old_words, coef, k_max=k_max)
        lut = np.zeros_like(target.lut)
        for k, word in enumerate(words):
            for b, (i, q) in enumerate(word):
                lut[b, k] = (i, q)
        note = [f"k_max {k_max}"]
        if accumulator.clipped:
            note.append("basis clipped")
        if accumulator.overflow:
            note.append("accumulator overflow")
        if saturated:
            note.append(f"{saturated} LUT components saturated")
        return lut, engine, rejected, shifts, ", ".join(note)

    def feed(self, accumulator, x, e, shifts):
        """The seven history beats and the processed samples of one capture."""
        for x_beat, e_beat, history in adapt_ctrl.xe_beats(x, e, self.args.count):
            accumulator.beat(x_beat, e_beat, history, self.x_delay, self.mag_delay, shifts)

    def solve_float(self, accumulator, rows, shifts, lam):
        """Stand-in normal equations (float64 basis) and solve, or only the solve."""
        lam = fp32.to_double(lam)
        if "accum" in self.floats:
            blocks = []
            errors = []
            for x, e in rows:
                x_c = np.asarray(x[0]) + 1j * np.asarray(x[1])
                magnitude = np.minimum(np.abs(x_c), 32767) / 32768
                n = adapt.PROC_REF_START + np.arange(self.args.count)
                columns = []
                for b in range(gmp.NUM_BRANCHES):
                    for p in range(1, 6):
                        columns.append(x_c[n - self.x_delay[b]]
                                       * magnitude[n - self.mag_delay[b]] ** (p - 1)
                                       * 2.0 ** shifts[p - 1])
                blocks.append(np.stack(columns, axis=1))
                errors.append(np.asarray(e))
            basis = np.concatenate(blocks)
            error = np.concatenate(errors)
            matrix = basis.conj().T @ basis
            vector = basis.conj().T @ error
        else:
            matrix, vector = accumulator.matrix()
        solution = np.linalg.solve(matrix + lam * np.eye(accum.NUM_BASIS), vector)
        scale = self.args.step * 2.0 ** np.array([shifts[c % 5] for c in range(accum.NUM_BASIS)])
        coef = solution * scale
        return [(fp32.from_double(v.real), fp32.from_double(v.imag)) for v in coef]

    def describe(self):
        args = self.args
        subarray = next(iter(self.subarrays.values()))
        stand_ins = ", ".join(sorted(self.floats)) or "none"
        print(f"Build {args.build}: {self.carrier.subcarriers * self.carrier.spacing / 1e6:.2f} "
              f"MHz occupied in {CHANNEL_BANDWIDTH[args.build] / 1e6:.0f} MHz at "
              f"{self.build.dpd_rate / 1e6:.2f} Msps, x at {RMS_DBFS} dBFS rms after CFR "
              f"({CFR_THRESHOLD_DB[0]} and {CFR_THRESHOLD_DB[1]} dB thresholds), "
              f"{self.symbols} OFDM symbols a stream, seed {args.seed}")
        print(f"Plant: 8 x 8 PAs a chain, orders {plant.PA_ORDERS}, {plant.PA_MEMORY} memory "
              f"taps, spread +-{plant.GAIN_SPREAD_DB} dB and +-{plant.PHASE_SPREAD_DEG} deg, "
              f"nonlinear spread +-{plant.NONLINEAR_SPREAD:.0%}; loop delay "
              f"{subarray.loop_delay} samples (CAP_DELAY {subarray.cap_delay}), ports at "
              f"{plant.PORT_LEVEL_DBFS} dBFS with noise at {plant.NOISE_DBFS} dBFS")
        print(f"Engine: N = {args.count}, captures an iteration {args.captures} on ports "
              f"{', '.join(str(n % plant.PORTS) for n in range(args.captures))}, SOLVE_STEP "
              f"{args.step}, SOLVE_REGULARIZATION {args.regularization:g} of the order-1 "
              f"diagonal, SOLVE_REFINE {args.refine}, ACCUM_SHIFT {self.shift_rule()}")
        lowpass = "bypassed" if self.lowpass else f"{2 * obs_model.LOWPASS_HALF + 1} taps"
        print(f"Error low-pass: {lowpass}")
        print("Branches (GMP_X_DELAY, GMP_MAG_DELAY): "
              + ", ".join(f"({d}, {e})" for d, e in zip(self.x_delay, self.mag_delay)))
        length = measured(self.symbols * 2 * (self.carrier.fft_size + self.carrier.cp_length)
                          - FIRST_START - STREAM_TAIL)
        print(f"Trial: {TRIAL_CAPTURES} captures on the ports with a reference, each against its "
              f"port's, LOOP_MARGIN {TRIAL_MARGIN_Q88}, LOOP_ACP_TOL "
              f"{TRIAL_ACP_TOLERANCE_Q88}; every set measured on the main lobe over the same "
              f"{args.measure_streams} streams of {length} samples")
        print(f"Float stand-ins: {stand_ins}; every other stage of the engine and the chain "
              "is the bit-exact model")

    def judge(self, target, stream, references):
        """Trial captures of a stream against the references of their ports: the differences
        (NMSE, ACP, port) in Q8.8 log2, the captures not judged, and the decision."""
        differences = []
        skipped = []
        for number in range(TRIAL_CAPTURES):
            port = trial_port(number, references)
            found, port, _, reason = self.measure_capture(target, stream, number, port)
            if found is None:
                skipped.append(f"port {port} {reason}")
            elif port not in references:
                skipped.append(f"port {port} without reference")
            else:
                reference = references[port]
                differences.append((found.quality.nmse - reference[0],
                                    found.quality.acp - reference[1], port))
        if len(differences) < TRIAL_CAPTURES:
            return differences, skipped, False
        sum_nmse = sum(v[0] for v in differences)
        sum_acp = sum(v[1] for v in differences)
        accepted = adapt_ctrl.accepts(sum_nmse, sum_acp, TRIAL_CAPTURES, TRIAL_MARGIN_Q88,
                                      TRIAL_ACP_TOLERANCE_Q88)
        return differences, skipped, accepted

    def adapt_beam(self, target):
        """Iterations of one beam; True when both targets hold with the set on air after the
        last one."""
        args = self.args
        print(f"\nChain {target.chain} beam {target.beam}")
        print("  iter  trial NMSE  trial ACLR  decision   on-air NMSE  on-air ACLR  engine "
              "figures of the iteration's captures by port, trial differences, solve")
        tag = 0
        stream, nmse, aclr = self.dwell(target, target.lut, tag)
        print(f"  {0:4d}  {'':10s}  {'':10s}  {'':9s}  {nmse:11.2f}  {aclr:11.2f}  identity set; "
              + self.parts_note())
        met_at = 0 if nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB else None
        for iteration in range(1, args.iterations + 1):
            lut, engine, rejected, shifts, note = self.iterate(target, stream)
            for engine_nmse, engine_acp, port in engine:
                self.recorded.append((target.chain, target.beam, iteration, port, engine_nmse,
                                      engine_acp))
            notes = ["NMSE " + "/".join(f"{log_db(v[0]):.1f}" for v in engine),
                     "ACP " + "/".join(f"{log_db(v[1]):.1f}" for v in engine)]
            if rejected:
                notes.append("rejected " + ", ".join(rejected))
            if lut is None:
                print(f"  ERROR: no set from iteration {iteration} ({note}); "
                      + "; ".join(notes))
                return False
            references = {port: (n, a) for n, a, port in engine}
            tag += CAPTURE_POSITIONS
            trial_stream, trial_nmse, trial_aclr = self.dwell(target, lut, tag)
            trial_parts = "trial set's " + self.parts_note()
            differences, skipped, accepted = self.judge(target, trial_stream, references)
            notes.append("trial dNMSE " + "/".join(f"{log_db(v[0]):+.1f}" for v in differences)
                         + f" sum {log_db(sum(v[0] for v in differences)):+.2f}")
            notes.append("dACP " + "/".join(f"{log_db(v[1]):+.1f}" for v in differences)
                         + f" sum {log_db(sum(v[1] for v in differences)):+.2f}")
            notes += skipped
            notes.append(f"shifts {shifts}")
            if note:
                notes.append(note)
            notes.append(trial_parts)
            if accepted:
                target.lut = lut
                stream, nmse, aclr = trial_stream, trial_nmse, trial_aclr
            else:
                # The predecessor stays on air with its figures, and its next iteration needs
                # new captures.
                tag += CAPTURE_POSITIONS
                stream = self.stream(target, tag, target.lut)
            print(f"  {iteration:4d}  {trial_nmse:10.2f}  {trial_aclr:10.2f}  "
                  f"{'accepted' if accepted else 'rollback':9s}  {nmse:11.2f}  {aclr:11.2f}  "
                  + "; ".join(notes), flush=True)
            if nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB and met_at is None:
                met_at = iteration
        passed = nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB
        first = "" if met_at is None else f", first met after iteration {met_at}"
        print(f"  NMSE <= {TARGET_NMSE_DB} dB and ACLR <= {TARGET_ACLR_DB} dBc on air after "
              f"iteration {args.iterations}: {'met' if passed else 'MISSED'}{first}")
        return passed

    def record(self, path):
        """The engine's figures of every capture, one line each, in the result registers'
        Q8.8 log2 units."""
        args = self.args
        lines = [f"# Engine figures (Q8.8 log2) of every capture of the model's closed loop, "
                 f"written by python3 dv/model/closed_loop.py --build {args.build} --beams "
                 f"{args.beams} --iterations {args.iterations} --count {args.count} --seed "
                 f"{args.seed} --record {path}",
                 "chain,beam,set,port,nmse,acp"]
        lines += [",".join(str(v) for v in row) for row in self.recorded]
        Path(path).write_text("\n".join(lines) + "\n")
        print(f"Recorded {len(self.recorded)} captures in {path}")

    def run(self):
        start = time.time()
        self.describe()
        self.calibrate()
        print(f"Calibrated in {time.time() - start:.0f} s")
        chosen = self.args.adapt or [target.beam for target in self.targets]
        results = [self.adapt_beam(target) for target in self.targets if target.beam in chosen]
        if self.args.record:
            self.record(self.args.record)
        print(f"\nRun time {time.time() - start:.0f} s")
        return all(results)


_WORKER_LOOP = None


def _adopt(loop):
    global _WORKER_LOOP
    _WORKER_LOOP = loop


def _measure_stream(work, loop=None):
    """Main-lobe figures of one measurement stream, without captures."""
    target, tag, lut = work
    loop = _WORKER_LOOP if loop is None else loop
    return loop.main_lobe_figures(loop.stream(target, tag, lut, 0))


def trial_port(number, references):
    """Port of trial capture number: the first from port number on, in turn, that has a
    reference, as the testbench firmware asks for them."""
    for k in range(plant.PORTS):
        port = (number + k) % plant.PORTS
        if port in references:
            return port
    return number % plant.PORTS


def integers(text, count, low, high):
    values = tuple(int(v) for v in text.split(","))
    if len(values) != count or not all(low <= v <= high for v in values):
        raise argparse.ArgumentTypeError(f"{count} integers from {low} to {high}")
    return values


def polar(text):
    parts = [float(v) for v in text.split(",")]
    if not 1 <= len(parts) <= 2:
        raise argparse.ArgumentTypeError("MAG or MAG,DEG")
    return parts[0] * np.exp(1j * np.deg2rad(parts[1] if len(parts) == 2 else 0.0))


def delays(text):
    return integers(text, 8, 0, 7)


def order_shifts(text):
    return integers(text, 5, 0, 15)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--beams", type=int, default=2)
    parser.add_argument("--adapt", type=int, action="append",
                        help="adapt only this beam of the calibrated ones (repeatable)")
    parser.add_argument("--iterations", type=int, default=ITERATION_LIMIT)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--captures", type=int, default=4, choices=range(1, 5),
                        help="captures per iteration, on ports 0, 1, 2, 3 in turn")
    parser.add_argument("--count", type=int, default=adapt.PROC_MAX,
                        help="processed samples N per capture")
    parser.add_argument("--step", type=float, default=1.0, help="SOLVE_STEP")
    parser.add_argument("--regularization", type=float, default=1e-6,
                        help="SOLVE_REGULARIZATION as a fraction of the order-1 diagonal")
    parser.add_argument("--refine", type=int, default=2, help="SOLVE_REFINE")
    parser.add_argument("--x-delay", type=delays, default=GMP_RESET_X_DELAY,
                        help="GMP_X_DELAY of branches 0 to 7, comma separated")
    parser.add_argument("--mag-delay", type=delays, default=GMP_RESET_MAG_DELAY,
                        help="GMP_MAG_DELAY of branches 0 to 7, comma separated")
    parser.add_argument("--shifts", type=order_shifts,
                        help="ACCUM_SHIFT of orders 1 to 5, comma separated, instead of the rule")
    parser.add_argument("--shift-offset", type=int, default=0,
                        help="added to every order's shift of the rule")
    parser.add_argument("--record", help="write the engine figures of every capture to this "
                        "file (CSV)")
    parser.add_argument("--eq-farrow", type=float, metavar="BAND",
                        help="fit the equalizers through the Farrow filter's phase up to BAND "
                        "of the DPD rate")
    parser.add_argument("--eq-through-farrow", action="store_true",
                        help="fit the equalizers on the capture through the Farrow filter")
    parser.add_argument("--measure-streams", type=int, default=MEASURE_STREAMS,
                        help="streams over which a set's NMSE and ACLR are measured")
    parser.add_argument("--operating-point", action="store_true",
                        help="print the plant's operating point without DPD and stop")
    parser.add_argument("--jobs", type=int, default=1,
                        help="processes that measure the streams of a set")
    parser.add_argument("--loop-delay", type=float,
                        help="loop delay from the DAC to the ADC in samples (default "
                        + ", ".join(f"{v} {k}" for k, v in LOOP_DELAY.items()) + ")")
    parser.add_argument("--unit-weight", dest="weight", action="store_const", const=1.0,
                        help="load w = 1 instead of the calibrated weights (diagnosis)")
    parser.add_argument("--weight", type=polar,
                        help="load w = MAG or MAG,DEG instead of the calibrated weights")
    parser.add_argument("--lowpass-bypass", action="store_true",
                        help="replace the error low-pass by the identity, e = ml - x "
                        "unfiltered (diagnosis)")
    parser.add_argument("--float", action="append", default=[],
                        choices=FLOAT_STAGES,
                        help="replace a bit-exact stage by a float stand-in (diagnosis)")
    args = parser.parse_args()
    if args.iterations < 1 or args.beams < 1:
        parser.error("at least one beam and one iteration")
    try:
        if args.operating_point:
            Loop(args).operating_point()
            return 0
        passed = Loop(args).run()
    except (OSError, ValueError) as failure:
        print(f"ERROR: {failure}")
        return 2
    if not passed:
        print("ERROR: closed-loop target missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
