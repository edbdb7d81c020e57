"""Capture windows and buffer contents of the capture engine section."""

from dataclasses import dataclass

import numpy as np

from . import fixed
from .params import CAPTURE_COMPLETE_AFTER_WINDOW, CAPTURE_SAMPLES, SAMPLE_MASK


def trigger(start, settle, lanes):
    """Start plus settling offset, rounded up to lane 0 of a beat."""
    total = start + settle
    return (lanes * (-(-total // lanes))) & SAMPLE_MASK


def observation_shift(lanes, cap_delay, play_delay):
    """Sample offset S of the observation buffer against the reference.

    The testbench sends the observation of tap beat j in clock c_tap(j) + P, P the
    play delay. With the tap continuous over both windows, c_tap(j) = c_t + j - t/Lanes,
    and observation sample i sits in clock c_t + CAP_DELAY + floor(i/Lanes). So it is
    lane i mod Lanes of tap beat t/Lanes + CAP_DELAY - P + floor(i/Lanes), which gives
    observation buffer sample i = obs(t + S + i) with S = Lanes * (CAP_DELAY - P).
    """
    return lanes * (cap_delay - play_delay)


def window_beats(t, lanes, cap_delay, play_delay):
    """First and last tap beat whose observation falls in the observation window."""
    first = t // lanes + cap_delay - play_delay
    return first, first + CAPTURE_SAMPLES // lanes - 1


def observation(x_i, x_q):
    """What the testbench plays as the observation of actuator-input sample n.

    A rotation by -90 degrees at half scale, so it differs from the reference and
    never reaches a full-scale code.
    """
    x_i = fixed.as_int(x_i)
    x_q = fixed.as_int(x_q)
    return x_q >> 1, (-x_i) >> 1


def play_lines(obs_i, obs_q, lanes, beats, present=None):
    """obsplay file lines, one per tap beat, '-' where no beat is sent."""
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

    def reference(self, x_i, x_q):
        return buffer_words(x_i, x_q, self.t)

    def observation(self, obs_i, obs_q):
        return buffer_words(obs_i, obs_q, self.t + self.shift)

    def record(self, port, slot=None, generation=0):
        """CAP_SLOT_RECORD after the observation window opened."""
        slot = self.beam if slot is None else slot
        return (self.chain | (port << 2) | (self.beam << 4) | (slot << 12)
                | (generation << 24))

    def last_tap_sample(self):
        """Tap sample whose clock is the completion clock of the capture."""
        return self.t + CAPTURE_SAMPLES + self.lanes * (self.cap_delay
                                                        + CAPTURE_COMPLETE_AFTER_WINDOW)
