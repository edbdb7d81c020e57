"""Build constants and the model's reading of the specification.

Every number the model takes from the specification, and every point where the
specification is silent and the model had to assume something, is kept here.
"""

import re
from dataclasses import dataclass
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
SPEC_DIR = REPO_ROOT / "doc" / "spec"


@dataclass(frozen=True)
class Build:
    name: str
    chains: int
    lanes: int
    beams: int
    input_interval: int
    dpd_rate: float

    @property
    def slots(self):
        return self.beams + 2


BUILDS = {
    "large": Build("large", chains=4, lanes=2, beams=16, input_interval=1, dpd_rate=983.04e6),
    "small": Build("small", chains=1, lanes=1, beams=8, input_interval=2, dpd_rate=491.52e6),
}

BEAM_TX_OFF = 31
NUM_BRANCHES = 8
LUT_ENTRIES = 64
PULSE_TAPS = 127
PULSE_CENTRE = 63

# Reset delays (d_b, e_b) of GMP_X_DELAY and GMP_MAG_DELAY
GMP_RESET_X_DELAY = (0, 1, 2, 3, 0, 0, 1, 2)
GMP_RESET_MAG_DELAY = (0, 1, 2, 3, 1, 2, 0, 0)

# Numbers and rules of the unit sections

# CFR stage delay D and CPG busy span K (CFR section).  A pulse centred on
# input sample c lands on output samples c - 63 + D to c + 63 + D, and its CPG
# is free again for a group that starts at c + K + 1 or later.
CFR_STAGE_DELAY = {"large": 69, "small": 67}
CFR_CPG_BUSY_AFTER_CENTRE = {"large": 126, "small": 126}

# Group g is tested with the threshold of stage input beat g + G
CFR_TEST_LAG = {"large": 2, "small": 3}

# SWITCH_COUNT adds one for every command the switcher executes, TX off included.
SWITCH_COUNT_INCLUDES_TX_OFF = True

# Coefficient slot word as written through the slot window: Q in 31:16, I in 15:0.
# Address = base + slot*0x800 + entry*0x20 + branch*4.
SLOT_WINDOW_BASE = 0x40000
SLOT_WINDOW_CHAIN_STRIDE = 0x10000
SLOT_STRIDE = 0x800
SLOT_ENTRY_STRIDE = 0x20
SLOT_BRANCH_STRIDE = 0x4

# Beam registers: MAP, SLOT_STATE and TRIAL at 0x01400 + c*0x1000
BEAM_REG_BASE = 0x01400
SLOT_STATE_FREE = 0
SLOT_STATE_MAPPED = 2

# Pulse window: tap t at 0x01800 + c*0x1000 + 4*t
PULSE_WINDOW_BASE = 0x01800

# Start spacings that are never late, in samples (switcher section)
BEAM_AFTER_BEAM = {"large": 135, "small": 67}
TX_OFF_AFTER_BEAM = {"large": 9, "small": 4}
BEAM_AFTER_TX_OFF = {"large": 103, "small": 51}

# At full rate the beam command after a switch takes 19 clocks after the switch
# beat and is eligible 48 clocks later.  The section gives these as earliest
# times, and we take them as exact for the latest switch of a late command,
# 67 beats after the previous beam's switch beat.
LATE_SWITCH_BEATS = 67

# DPD_SAT_COUNT counts only lanes that are neither blanked nor bypassed.
DPD_SAT_COUNTS_BLANKED = False

# Capture engine (capture section and chain timing)
CAPTURE_SAMPLES = 8192
CAPTURE_SLOTS = 2
SAMPLE_MASK = (1 << 48) - 1

# An input beat accepted in clock a reaches the actuator input in clock a + 89
# (chain timing), and the small build's second beat one clock later. The tap
# presents a beat 37 clocks after the actuator input (capture section). The
# chain timing section still says a + 90 for the tap; we follow the capture
# section.
ACTUATOR_INPUT_LATENCY = 89
TAP_AFTER_ACTUATOR_INPUT = 37
TAP_LATENCY = ACTUATOR_INPUT_LATENCY + TAP_AFTER_ACTUATOR_INPUT

# A slot is COMPLETE in clock h_t + CAP_DELAY + 8192/Lanes + 5, h_t the clock of
# the DAC handshake of the trigger beat.
CAPTURE_COMPLETE_AFTER_WINDOW = 5

CAP_WATCHDOG_RESET = 0x00040000

# Rejection codes of CAP_SLOT_STATUS
REJECT_NEXT_COMMAND = 1
REJECT_REFERENCE_MISSING = 2
REJECT_OBSERVATION_MISSING = 3
REJECT_PORT_CHANGE = 4
REJECT_SATURATION = 5
REJECT_WATCHDOG = 6
REJECT_DAC_MISS = 7
REJECT_CODES = range(1, 8)

CAPTURE_STATE_IDLE = 0
CAPTURE_STATE_ARMED = 1
CAPTURE_STATE_FILLING = 2
CAPTURE_STATE_COMPLETE = 3

# The switch beat at the actuator input in clock c gives the execution record
# in clock E = c + 4, a request is decided in A = E + 3, and the watchdog of a
# slot allocated in A is decided in A + 1 + W.
EXEC_AFTER_SWITCH_BEAT = 4
DECIDE_AFTER_EXEC = 3
WATCHDOG_AFTER_DECIDE = 1

# A missing or faulty observation beat, or a DAC miss, of top-level clock p is
# decided in p + 3, and a missing tap beat of clock p in p + 2.
OBS_DECIDE_DELAY = 3
DAC_DECIDE_DELAY = 3
TAP_DECIDE_DELAY = 2

# The chain's output FIFO and output register take at least 4 clocks after the
# tap. The exact latency with an unstalled DAC is not stated, so cases that
# need it have the testbench measure it (wrlat), and other cases only assume
# the bound below.
DAC_AFTER_TAP_MIN = 4
DAC_AFTER_TAP_MAX = 300

# Generated constant tables of rtl/ that the model reads, as the specification allows
RTL_DIR = REPO_ROOT / "rtl"
LITERAL = re.compile(r"(-)?\s*(?:\d+'s?([dhb])([0-9a-fA-F_]+)|(\d+))")


def package_constant(package, name):
    """The integer literals of localparam name of a generated package, in source order."""
    text = (RTL_DIR / package).read_text()
    match = re.search(rf"\b{name}\s*=(.*?);", text, re.S)
    if match is None:
        raise ValueError(f"{package} has no localparam {name}")
    values = []
    for sign, base, digits, plain in LITERAL.findall(match.group(1)):
        radix = {"d": 10, "h": 16, "b": 2}.get(base, 10)
        value = int(plain or digits.replace("_", ""), radix)
        values.append(-value if sign else value)
    return values
