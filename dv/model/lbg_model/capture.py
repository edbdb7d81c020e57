"""Capture windows and buffer contents of the capture engine section."""

from dataclasses import dataclass

from . import fixed
from .params import CAPTURE_COMPLETE_AFTER_WINDOW, CAPTURE_SAMPLES, SAMPLE_MASK


def trigger(start, settle, lanes):
    """Start plus settling offset, rounded up to lane 0 of a beat."""
    total = start + settle
    return (lanes * (-(-total // lanes))) & SAMPLE_MASK


def observation_shift(lanes, cap_delay, play_delay):
    """Sample offset S of the observation buffer against the transmit buffer.

    The testbench sends the observation of DAC beat j in clock h(j) + P, P the
    play delay. With the DAC taking a beat on every clock of the window,
    h(j) = h_t + j - t/Lanes, and observation sample i sits in clock
    h_t + CAP_DELAY + floor(i/Lanes). So it is lane i mod Lanes of DAC beat
    t/Lanes + CAP_DELAY - P + floor(i/Lanes), which gives observation buffer
    sample i = obs(t + S + i) with S = Lanes * (CAP_DELAY - P). A DAC stall
    before h_t moves h_t and the observation alike, so S stays.
    """
    return lanes * (cap_delay - play_delay)


def window_beats(t, lanes, cap_delay, play_delay):
    """First and last DAC beat whose observation falls in the observation window."""
    first = t // lanes + cap_delay - play_delay
    return first, first + CAPTURE_SAMPLES // lanes - 1


def observation(u_i, u_q):
    """What the testbench plays as the observation of chain sample n, from u.

    A rotation by -90 degrees at half scale, so it differs from x and u and
    never reaches a full-scale code.
    """
    u_i = fixed.as_int(u_i)
    u_q = fixed.as_int(u_q)
    return u_q >> 1, (-u_i) >> 1


def play_lines(obs_i, obs_q, lanes, beats, present=None):
    """obsplay file lines, one per DAC beat, '-' where no beat is sent."""
    words = fixed.pack_iq(obs_i, obs_q)
    lines = []
    for j in range(beats):
        if present is not None and not present(j):
            lines.append("-")
            continue
        word = 0
        for lane in range(lanes):
            n = lanes * j + lane
            word |= (int(words[n]) if n < len(words) else 0) << (32 * lane)
        lines.append(f"{word:0{8 * lanes}X}")
    return lines


def buffer_words(v_i, v_q, first):
    """The packed samples of one buffer, from stream sample first on."""
    if first < 0 or first + CAPTURE_SAMPLES > len(v_i):
        raise ValueError(f"capture window {first}.. is outside the stream of {len(v_i)} samples")
    return fixed.pack_iq(v_i[first:first + CAPTURE_SAMPLES], v_q[first:first + CAPTURE_SAMPLES])


def ends_capture(t, next_start):
    """A later command with s' - t below 8192, as a signed 48-bit difference, rejects."""
    diff = (next_start - t) & SAMPLE_MASK
    if diff >= 1 << 47:
        diff -= 1 << 48
    return diff < CAPTURE_SAMPLES


@dataclass
class Stream:
    """What one chain sent: actuator input x, output u and the played observation."""
    x: tuple
    u: tuple
    obs: tuple
    result: object = None


@dataclass
class Window:
    """One capture as the testbench sets it up: trigger, shift and window beats."""
    chain: int
    beam: int
    start: int
    settle: int
    cap_delay: int
    play_delay: int
    lanes: int

    @property
    def t(self):
        return trigger(self.start, self.settle, self.lanes)

    @property
    def shift(self):
        return observation_shift(self.lanes, self.cap_delay, self.play_delay)

    @property
    def beats(self):
        return window_beats(self.t, self.lanes, self.cap_delay, self.play_delay)

    @property
    def trigger_beat(self):
        return self.t // self.lanes

    @property
    def last_dac_beat(self):
        """Last beat of the DAC window."""
        return self.trigger_beat + CAPTURE_SAMPLES // self.lanes - 1

    def buffers(self, stream):
        """x, u and observation words of the three register-window buffers."""
        return (buffer_words(*stream.x, self.t), buffer_words(*stream.u, self.t),
                buffer_words(*stream.obs, self.t + self.shift))

    def record(self, port, slot=None, generation=0):
        """CAP_SLOT_RECORD after the observation window opened."""
        slot = self.beam if slot is None else slot
        return (self.chain | (port << 2) | (self.beam << 4) | (slot << 12)
                | (generation << 24))

    def complete_beat(self):
        """DAC beat whose handshake falls in the completion clock, with no DAC stall
        from the trigger beat on."""
        return (self.trigger_beat + self.cap_delay + CAPTURE_SAMPLES // self.lanes
                + CAPTURE_COMPLETE_AFTER_WINDOW)

