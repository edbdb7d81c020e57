"""Beam schedule: the coefficient set and blanking of every output sample."""

from dataclasses import dataclass

import numpy as np

from .params import BEAM_TX_OFF, SWITCH_COUNT_INCLUDES_TX_OFF

BLANK = -1


@dataclass(frozen=True)
class Command:
    start: int
    beam: int
    capture: bool = False

    def word(self):
        """tdata of s_axis_beam: start in 47:0, beam in 52:48, capture in 53."""
        start = self.start & ((1 << 48) - 1)
        return start | ((self.beam & 0x1F) << 48) | (int(self.capture) << 53)


@dataclass
class Schedule:
    select: np.ndarray     # index of the beam whose set sample n uses, BLANK when blanked
    switched: int
    invalid: int
    beam_switches: int = 0
    last_beam: int = BEAM_TX_OFF
    tx_off: bool = True

    def status(self):
        """STATUS after every command has executed, and the mask of its known fields."""
        word = (BEAM_TX_OFF if self.tx_off else self.last_beam)
        mask = 0x1F | (1 << 5) | (1 << 6) | (0xF << 8) | (1 << 12)
        if self.beam_switches:
            word |= 1 << 5
            word |= (self.beam_switches % 2) << 6
            if not self.tx_off:
                word |= self.last_beam << 16
                mask |= 0x1F << 16
        return word, mask


def schedule(commands, samples, beams):
    """Resolves an in-order command list that is never late.

    Each command takes effect on its own start sample. A TX-off command blanks
    until the next beam command, and an invalid id is dropped.
    """
    select = np.full(samples, BLANK, dtype=np.int64)
    switched = 0
    invalid = 0
    effective = []
    for command in commands:
        if command.beam == BEAM_TX_OFF:
            effective.append((command.start, BLANK))
            switched += int(SWITCH_COUNT_INCLUDES_TX_OFF)
        elif command.beam >= beams:
            invalid += 1
        else:
            effective.append((command.start, command.beam))
            switched += 1
    beam_switches = sum(1 for _, beam in effective if beam != BLANK)
    last_beam = next((beam for _, beam in reversed(effective) if beam != BLANK), BEAM_TX_OFF)
    tx_off = not effective or effective[-1][1] == BLANK
    for position, (start, beam) in enumerate(effective):
        stop = effective[position + 1][0] if position + 1 < len(effective) else samples
        if start < samples:
            select[max(start, 0):min(stop, samples)] = beam
    return Schedule(select, switched, invalid, beam_switches, last_beam, tx_off)
