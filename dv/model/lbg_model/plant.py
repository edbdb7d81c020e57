"""Testbench plant of one chain: PA subarray, far-field combiner, coupler network and ADC."""

from dataclasses import dataclass

import numpy as np

from . import obs_model, stimulus
from .params import BUILDS

OVERSAMPLE = 2
FULL_SCALE = 32768.0

# Array of 8 x 8 elements at half a wavelength, four ports of one 4 x 4 quadrant each
ROWS = 8
COLUMNS = 8
ELEMENTS = ROWS * COLUMNS
PORTS = 4
PHASE_BITS = 6

# Memory-polynomial PA, odd orders, memory taps one DPD sample apart
PA_ORDERS = (1, 3, 5)
PA_MEMORY = 3
PA_NOMINAL = {
    1: (1.0, 0.025 * np.exp(-0.6j), 0.01 * np.exp(2.1j)),
    3: (-0.22 * np.exp(0.7j), 0.07 * np.exp(1.2j), -0.025 * np.exp(-0.4j)),
    5: (-0.05 * np.exp(1.0j), 0.015 * np.exp(-0.7j), 0.0),
}
# Element input per unit of DAC full scale, so -14 dBFS rms drives the PAs at 0.36 rms
DRIVE = 1.8

GAIN_SPREAD_DB = 1.0
PHASE_SPREAD_DEG = 10.0
NONLINEAR_SPREAD = 0.15
NONLINEAR_PHASE_DEG = 8.0
MEMORY_SPREAD = 0.2
# Active load pull from the four neighbours, on the orders 3 and 5
LOAD_PULL = 0.06
# Phase-shifter gain error over its states, the same curve in every shifter, plus a spread
SHIFTER_GAIN_DB = (0.8, 0.3)
SHIFTER_SPREAD_DB = 0.2
ELEMENT_PHASE_ERROR_DEG = 5.0
# Amplitude taper of the odd beams from the element VGAs, edge elements this far below
# the centre
TAPER_DB = 4.0
PATTERN_EXPONENT = 0.7

# Common analog chain after the DAC, at the plant rate
ANALOG_TAPS = (1.0, 0.05 * np.exp(-0.4j), -0.015)

# Coupler network
ROUTING_GAIN_DB = 0.5
ROUTING_PHASE_DEG = 20.0

# Observation receiver: rms of each port at calibration, and its noise
PORT_LEVEL_DBFS = -15.0
NOISE_DBFS = -75.0

# Beam directions (azimuth, elevation) in degrees. A port adds its 4 x 4 quadrant with the
# steering phases, so its linear signal has a null where they advance by 90 degrees an
# element (30 degrees off broadside), and no weight maps a port near it onto the main lobe.
# We keep the beams within 22 degrees.
DIRECTIONS = ((22.0, 6.0), (-14.0, -9.0), (8.0, 16.0), (-20.0, 3.0),
              (12.0, -13.0), (-6.0, 19.0), (17.0, -5.0), (-10.0, 11.0))


def lowpass(taps=95, beta=8.0):
    """Half-band low-pass at the plant rate, cut-off at half the DPD rate, unit DC gain."""
    n = np.arange(taps) - taps // 2
    h = 0.5 * np.sinc(n / 2) * np.kaiser(taps, beta)
    return h / np.sum(h)


RESAMPLE_FILTER = lowpass()


def interpolate(signal):
    """Zero-phase interpolation by two, the DAC's own filter and reconstruction."""
    up = np.zeros(OVERSAMPLE * len(signal), dtype=np.complex128)
    up[::OVERSAMPLE] = signal
    return OVERSAMPLE * np.convolve(up, RESAMPLE_FILTER, mode="same")


def decimate(signal):
    """Zero-phase anti-alias filter and decimation by two back to the DPD rate."""
    return np.convolve(signal, RESAMPLE_FILTER, mode="same")[::OVERSAMPLE]


def fir(signal, taps):
    """Causal FIR with zero history."""
    out = np.zeros(len(signal), dtype=np.complex128)
    for k, tap in enumerate(taps):
        if tap != 0:
            out[k:] += tap * signal[:len(signal) - k]
    return out


def uniform(rng, spread, size=None):
    return rng.uniform(-spread, spread, size)


@dataclass
class Transmission:
    """What one stream of u produced: the main lobe and the four ports."""
    main_lobe: np.ndarray        # plant rate
    main_lobe_dpd: np.ndarray    # DPD rate, through the measurement receiver's filter
    ports: np.ndarray            # (4, n) at the DPD rate, before the loop delay and the ADC


def draw(rng):
    """Random parameters of one subarray, in the order the default generator gives them."""
    values = {"gain_db": uniform(rng, GAIN_SPREAD_DB, ELEMENTS),
              "phase_deg": uniform(rng, PHASE_SPREAD_DEG, ELEMENTS)}
    for order in PA_ORDERS[1:]:
        values[f"nonlinear_spread_{order}"] = uniform(rng, NONLINEAR_SPREAD, ELEMENTS)
        values[f"nonlinear_phase_deg_{order}"] = uniform(rng, NONLINEAR_PHASE_DEG, ELEMENTS)
        values[f"memory_spread_{order}"] = uniform(rng, MEMORY_SPREAD, (ELEMENTS, PA_MEMORY))
    values["element_phase_deg"] = uniform(rng, ELEMENT_PHASE_ERROR_DEG, ELEMENTS)
    values["shifter_spread_db"] = uniform(rng, SHIFTER_SPREAD_DB, ELEMENTS)
    values["routing_gain_db"] = uniform(rng, ROUTING_GAIN_DB, ELEMENTS)
    values["routing_phase_deg"] = uniform(rng, ROUTING_PHASE_DEG, ELEMENTS)
    values["coupling_gain_db"] = uniform(rng, 2.0, PORTS)
    values["coupling_phase"] = rng.uniform(0, 2 * np.pi, PORTS)
    magnitude = np.ones((PORTS, 3))
    phase = np.zeros((PORTS, 3))
    for port in range(PORTS):
        magnitude[port, 1] = rng.uniform(0.05, 0.12)
        phase[port, 1] = rng.uniform(0, 2 * np.pi)
        magnitude[port, 2] = rng.uniform(0.01, 0.03)
        phase[port, 2] = rng.uniform(0, 2 * np.pi)
    values["path_magnitude"] = magnitude
    values["path_phase"] = phase
    return values


class Subarray:
    """The 64 elements behind one chain, with their steering for the beams of a run.

    The random parameters come from (seed, chain), or from draws given in the layout of
    draw(), which is how the testbench's own plant is checked against this one.
    """

    def __init__(self, build, chain, seed, beams, loop_delay, draws=None):
        self.build = BUILDS[build]
        self.chain = chain
        self.beams = list(beams)
        self.loop_delay = loop_delay
        if draws is None:
            draws = draw(np.random.default_rng([seed, chain, 0x5eed]))

        rows, columns = np.divmod(np.arange(ELEMENTS), COLUMNS)
        self.rows = rows
        self.columns = columns
        self.port_of = 2 * (rows // 4) + columns // 4

        # PAs with their gain, phase and nonlinear spread
        gain = 10 ** (draws["gain_db"] / 20)
        phase = np.deg2rad(draws["phase_deg"])
        self.element_gain = gain * np.exp(1j * phase)
        self.pa = np.zeros((ELEMENTS, len(PA_ORDERS), PA_MEMORY), dtype=np.complex128)
        for index, order in enumerate(PA_ORDERS):
            nominal = np.asarray(PA_NOMINAL[order], dtype=np.complex128)
            if order == 1:
                self.pa[:, index, :] = nominal
                continue
            spread = ((1 + draws[f"nonlinear_spread_{order}"])
                      * np.exp(1j * np.deg2rad(draws[f"nonlinear_phase_deg_{order}"])))
            memory = 1 + draws[f"memory_spread_{order}"]
            memory[:, 0] = 1.0
            self.pa[:, index, :] = nominal[None, :] * memory * spread[:, None]
        self.pa *= self.element_gain[:, None, None]

        # far-field errors of each element and the phase shifters' gain error
        self.element_error = np.exp(1j * np.deg2rad(draws["element_phase_deg"]))
        self.shifter_spread = draws["shifter_spread_db"]

        # coupler network
        self.routing = (10 ** (draws["routing_gain_db"] / 20)
                        * np.exp(1j * np.deg2rad(draws["routing_phase_deg"])))
        self.coupling = (10 ** ((-20 + draws["coupling_gain_db"]) / 20)
                         * np.exp(1j * draws["coupling_phase"]))
        self.port_path = []
        for port in range(PORTS):
            first = draws["path_magnitude"][port, 1] * np.exp(1j * draws["path_phase"][port, 1])
            second = draws["path_magnitude"][port, 2] * np.exp(1j * draws["path_phase"][port, 2])
            self.port_path.append(np.array([1.0, first, second]))
        self.receiver_gain = {}
        self.noise_rng = np.random.default_rng([seed, chain, 0xad0])

        self.steering = {}
        self.response = {}
        self.load = {}
        for beam in self.beams:
            self._point(beam, DIRECTIONS[(beam + 3 * chain) % len(DIRECTIONS)])

    def _point(self, beam, direction):
        azimuth, elevation = np.deg2rad(direction)
        u_x = np.sin(azimuth) * np.cos(elevation)
        u_y = np.sin(elevation)
        geometric = np.pi * (self.columns * u_x + self.rows * u_y)
        theta = np.arccos(np.cos(azimuth) * np.cos(elevation))
        pattern = np.cos(theta) ** PATTERN_EXPONENT
        self.response[beam] = pattern * np.exp(1j * geometric) * self.element_error

        step = 2 * np.pi / (1 << PHASE_BITS)
        state = np.round(np.mod(-geometric, 2 * np.pi) / step).astype(int) % (1 << PHASE_BITS)
        phase = state * step
        shifter_db = (SHIFTER_GAIN_DB[0] * np.cos(phase + 0.7)
                      + SHIFTER_GAIN_DB[1] * np.cos(2 * phase - 1.9) + self.shifter_spread)
        shifter_gain = 10 ** (shifter_db / 20)
        radius = np.hypot(self.rows - (ROWS - 1) / 2, self.columns - (COLUMNS - 1) / 2)
        taper = 10 ** (-(beam % 2) * TAPER_DB * (radius / np.max(radius)) ** 2 / 20)
        self.steering[beam] = taper * shifter_gain * np.exp(1j * phase)

        # neighbours' coupled waves seen by each element's output
        weights = self.steering[beam]
        pull = np.zeros(ELEMENTS, dtype=np.complex128)
        for d_row, d_column in ((0, 1), (0, -1), (1, 0), (-1, 0)):
            rows = self.rows + d_row
            columns = self.columns + d_column
            inside = (rows >= 0) & (rows < ROWS) & (columns >= 0) & (columns < COLUMNS)
            neighbour = np.where(inside, rows * COLUMNS + columns, 0)
            pull += np.where(inside, weights[neighbour] / weights, 0)
        self.load[beam] = 1 + LOAD_PULL * pull

    def element_outputs(self, drive, beam):
        """Output of every PA for the common analog signal at the plant rate, (64, n)."""
        outputs = np.zeros((ELEMENTS, len(drive)), dtype=np.complex128)
        span = OVERSAMPLE
        for k in range(ELEMENTS):
            z = self.steering[beam][k] * drive
            total = np.zeros(len(z), dtype=np.complex128)
            for index, order in enumerate(PA_ORDERS):
                term = z * np.abs(z) ** (order - 1)
                coefficients = self.pa[k, index] * (self.load[beam][k] if order > 1 else 1)
                for m, coefficient in enumerate(coefficients):
                    if coefficient != 0:
                        total[m * span:] += coefficient * term[:len(term) - m * span]
            outputs[k] = total
        return outputs

    def transmit(self, u, beam):
        """Main lobe and port signals for the actuator output u (complex, in LSB)."""
        drive = fir(interpolate(np.asarray(u, dtype=np.complex128) / FULL_SCALE * DRIVE),
                    ANALOG_TAPS)
        outputs = self.element_outputs(drive, beam)
        main_lobe = (self.response[beam] @ outputs) / ELEMENTS
        ports = np.zeros((PORTS, len(u)), dtype=np.complex128)
        for port in range(PORTS):
            members = self.port_of == port
            summed = self.coupling[port] * (self.routing[members] @ outputs[members])
            ports[port] = fir(decimate(summed), self.port_path[port])
        return Transmission(main_lobe, decimate(main_lobe), ports)

    def set_receiver(self, beam, port, rms):
        """Receiver gain that puts a port of the given analog rms at PORT_LEVEL_DBFS.

        The port level moves by more than 20 dB between beams, because the coupler adds the
        elements with their steering phases, so firmware sets the gain per beam and port.
        """
        self.receiver_gain[beam, port] = FULL_SCALE * 10 ** (PORT_LEVEL_DBFS / 20) / rms

    def observe(self, port_signal, beam, port, first, count=8192, noise=True):
        """ADC samples of observation buffer i = 0..count-1 whose trigger sample is first.

        Buffer sample i holds the port at chain sample first + i - k, k the part of the loop
        delay beyond CAP_DELAY, with noise, rounding and clipping. Returns I, Q and whether
        the window reached full scale, which sets the over-range flag and rejects the capture.
        Without noise (a diagnosis of the model's loop) only the rounding is left.
        """
        lanes = self.build.lanes
        lag = self.loop_delay - lanes * self.cap_delay
        delayed = stimulus.fractional_delay(port_signal, lag, half_width=64)
        analog = self.receiver_gain[beam, port] * delayed[first:first + count]
        sigma = FULL_SCALE * 10 ** (NOISE_DBFS / 20) / np.sqrt(2) if noise else 0.0
        analog = analog + sigma * (self.noise_rng.normal(size=count)
                                   + 1j * self.noise_rng.normal(size=count))
        i = np.round(analog.real)
        q = np.round(analog.imag)
        i = np.clip(i, -32768, 32767).astype(np.int64)
        q = np.clip(q, -32768, 32767).astype(np.int64)
        over = bool(np.any(np.isin(i, (-32768, 32767))) or np.any(np.isin(q, (-32768, 32767))))
        return i, q, over

    @property
    def cap_delay(self):
        """CAP_DELAY in clocks that leaves the integer part of the loop delay beyond the window
        start at about 20 samples, well inside the 64 lags."""
        lanes = self.build.lanes
        return int((self.loop_delay - 20) // lanes)


# Firmware calibration of the observation model

def shift(signal, delay):
    """signal(n + delay) by a linear phase (circular, so the ends are not used)."""
    spectrum = np.fft.fft(signal)
    frequency = np.fft.fftfreq(len(signal))
    return np.fft.ifft(spectrum * np.exp(2j * np.pi * frequency * delay))


def best_delay(reference, signal, margin=256, span=48):
    """Delay d and gain G with signal(n + d) closest to G reference(n), by least squares."""
    ref = np.asarray(reference, dtype=np.complex128)
    sig = np.asarray(signal, dtype=np.complex128)
    corr = np.fft.ifft(np.fft.fft(sig) * np.conj(np.fft.fft(ref)))
    lags = np.r_[0:span, -span:0]
    coarse = lags[np.argmax(np.abs(corr[lags]))]
    inner = slice(margin, len(ref) - margin)

    def residual(delay):
        moved = shift(sig, delay)[inner]
        r = ref[inner]
        gain = np.vdot(r, moved) / np.vdot(r, r)
        return np.sum(np.abs(moved - gain * r) ** 2) / np.sum(np.abs(gain * r) ** 2), gain

    low, high = coarse - 1.0, coarse + 1.0
    golden = (np.sqrt(5) - 1) / 2
    a = high - golden * (high - low)
    b = low + golden * (high - low)
    fa, fb = residual(a)[0], residual(b)[0]
    for _ in range(40):
        if fa < fb:
            high, b, fb = b, a, fa
            a = high - golden * (high - low)
            fa = residual(a)[0]
        else:
            low, a, fa = a, b, fb
            b = low + golden * (high - low)
            fb = residual(b)[0]
    delay = (low + high) / 2
    error, gain = residual(delay)
    return delay, gain, error


def fit_equalizer(observation, target, first=16, last=8176):
    """LS taps h_0..h_4 with sum_k h_k o(n + 2 - k) closest to target(n), n in first..last."""
    o = np.asarray(observation, dtype=np.complex128)
    n = np.arange(first, last)
    columns = np.stack([o[n + 2 - k] for k in range(obs_model.EQ_TAPS)], axis=1)
    taps, *_ = np.linalg.lstsq(columns, np.asarray(target)[n], rcond=None)
    return taps


def quantize_q14(value):
    """Complex value as the (I, Q) pair of a Q2.14 register."""
    word = np.round(np.asarray(value) * obs_model.ONE_Q14)
    return (int(np.clip(word.real, -32768, 32767)), int(np.clip(word.imag, -32768, 32767)))


def fit_weight(port_distortion, main_lobe_distortion):
    """w = <d_p, d_ml> / <d_p, d_p> and the NMSE of what it leaves, against d_ml."""
    d_p = np.asarray(port_distortion)
    d_ml = np.asarray(main_lobe_distortion)
    weight = np.vdot(d_p, d_ml) / np.vdot(d_p, d_p)
    rest = np.sum(np.abs(d_ml - weight * d_p) ** 2) / np.sum(np.abs(d_ml) ** 2)
    return weight, rest
