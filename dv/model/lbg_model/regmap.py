"""Register addresses and reset values of the register section."""

from dataclasses import dataclass

from .params import (BEAM_REG_BASE, PULSE_WINDOW_BASE, SLOT_BRANCH_STRIDE, SLOT_ENTRY_STRIDE,
                     SLOT_STATE_FREE, SLOT_STATE_MAPPED, SLOT_STRIDE,
                     SLOT_WINDOW_BASE, SLOT_WINDOW_CHAIN_STRIDE)

ID = 0x000
VERSION = 0x004
BUILD = 0x008
SCRATCH = 0x00C
CHAIN_ENABLE = 0x010
COMMIT = 0x014
COUNTER_CLEAR = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024

CHAIN_BASE = 0x01000
CHAIN_STRIDE = 0x1000

CFR_CTRL = 0x000
CFR_THRESH0 = 0x004
CFR_THRESH1 = 0x008
DPD_CTRL = 0x00C
GMP_X_DELAY = 0x010
GMP_MAG_DELAY = 0x014
CAP_SETTLE = 0x018
CAP_DELAY = 0x01C
STATUS = 0x100
SAMPLE_LO = 0x104
SAMPLE_HI = 0x108
SWITCH_COUNT = 0x110
LATE_COUNT = 0x114
INVALID_COUNT = 0x118
CFR_DROP0_COUNT = 0x11C
CFR_DROP1_COUNT = 0x120
DPD_SAT_COUNT = 0x124

MAP = 0x000
SLOT_STATE = 0x080
REMAP = 0x100
FORCE = 0x104
TRIAL = 0x180

IRQ_LATE = 0
IRQ_INVALID = 1
IRQ_CFR_DROP = 2
IRQ_DPD_SAT = 3


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    reset: int
    mask: int = 0xFFFFFFFF


def chain_reg(chain, offset):
    return CHAIN_BASE + chain * CHAIN_STRIDE + offset


def build_word(build):
    return build.chains | (build.lanes << 4) | (build.beams << 8) | (build.slots << 16)


def reset_values(build):
    """Every register of the register section with its reset value (write-only read as zero)."""
    registers = [
        Register("ID", ID, 0x4C424744),
        Register("VERSION", VERSION, 0x00010000),
        Register("BUILD", BUILD, build_word(build)),
        Register("SCRATCH", SCRATCH, 0),
        Register("CHAIN_ENABLE", CHAIN_ENABLE, 0),
        Register("COMMIT", COMMIT, 0),
        Register("COUNTER_CLEAR", COUNTER_CLEAR, 0),
        Register("IRQ_STATUS", IRQ_STATUS, 0),
        Register("IRQ_ENABLE", IRQ_ENABLE, 0),
    ]
    per_chain = [
        ("CFR_CTRL", CFR_CTRL, 0),
        ("CFR_THRESH0", CFR_THRESH0, 0x7FFF),
        ("CFR_THRESH1", CFR_THRESH1, 0x7FFF),
        ("DPD_CTRL", DPD_CTRL, 0),
        ("GMP_X_DELAY", GMP_X_DELAY, 0x21003210),
        ("GMP_MAG_DELAY", GMP_MAG_DELAY, 0x00213210),
        ("CAP_SETTLE", CAP_SETTLE, 0),
        ("CAP_DELAY", CAP_DELAY, 0),
        ("STATUS", STATUS, 0x0000001F),
        ("SAMPLE_LO", SAMPLE_LO, 0),
        ("SAMPLE_HI", SAMPLE_HI, 0),
        ("SWITCH_COUNT", SWITCH_COUNT, 0),
        ("LATE_COUNT", LATE_COUNT, 0),
        ("INVALID_COUNT", INVALID_COUNT, 0),
        ("CFR_DROP0_COUNT", CFR_DROP0_COUNT, 0),
        ("CFR_DROP1_COUNT", CFR_DROP1_COUNT, 0),
        ("DPD_SAT_COUNT", DPD_SAT_COUNT, 0),
    ]
    for chain in range(build.chains):
        for name, offset, reset in per_chain:
            registers.append(Register(f"{name}[{chain}]", chain_reg(chain, offset), reset))
        for beam in range(build.beams):
            registers.append(Register(f"MAP[{chain}][{beam}]", beam_reg(chain, MAP + 4 * beam),
                                      beam))
            registers.append(Register(f"TRIAL[{chain}][{beam}]",
                                      beam_reg(chain, TRIAL + 4 * beam), 0, 0x300))
        for slot in range(build.slots):
            state = SLOT_STATE_MAPPED if slot < build.beams else SLOT_STATE_FREE
            registers.append(Register(f"SLOT_STATE[{chain}][{slot}]",
                                      beam_reg(chain, SLOT_STATE + 4 * slot), state))
        registers.append(Register(f"REMAP[{chain}]", beam_reg(chain, REMAP), 0))
        registers.append(Register(f"FORCE[{chain}]", beam_reg(chain, FORCE), 0))
    return registers


def beam_reg(chain, offset):
    return BEAM_REG_BASE + chain * CHAIN_STRIDE + offset


def delay_word(delays):
    """GMP_X_DELAY / GMP_MAG_DELAY: delay of branch b in bits 4b+2:4b."""
    word = 0
    for branch, value in enumerate(delays):
        word |= (value & 0x7) << (4 * branch)
    return word


def slot_address(chain, slot, entry, branch):
    return (SLOT_WINDOW_BASE + chain * SLOT_WINDOW_CHAIN_STRIDE + slot * SLOT_STRIDE
            + entry * SLOT_ENTRY_STRIDE + branch * SLOT_BRANCH_STRIDE)


def pulse_address(chain, tap):
    return PULSE_WINDOW_BASE + chain * CHAIN_STRIDE + 4 * tap


# Capture registers at 0x00400 and buffers at 0x80000
CAP_BASE = 0x00400
CAP_WATCHDOG = CAP_BASE + 0x000
CAP_RELEASE = CAP_BASE + 0x004
CAP_COUNTER_CLEAR = CAP_BASE + 0x008
CAP_QUEUE = CAP_BASE + 0x00C
CAP_COMPLETE_COUNT = CAP_BASE + 0x040
CAP_DECLINE_COUNT = CAP_BASE + 0x044

CAP_BUFFER_BASE = 0x80000
CAP_BUFFER_SLOT_STRIDE = 0x20000
CAP_BUFFER_STRIDE = 0x8000
CAP_BUFFER_X = 0
CAP_BUFFER_U = 1
CAP_BUFFER_OBS = 2

IRQ_CAP_DONE = 16
IRQ_CAP_REJECT = 17
IRQ_CAP_DECLINE = 18


def cap_slot_status(slot):
    return CAP_BASE + 0x010 + 0x10 * slot


def cap_slot_record(slot):
    return CAP_BASE + 0x014 + 0x10 * slot


def cap_slot_trigger_lo(slot):
    return CAP_BASE + 0x018 + 0x10 * slot


def cap_slot_trigger_hi(slot):
    return CAP_BASE + 0x01C + 0x10 * slot


def cap_reject_count(code):
    return CAP_DECLINE_COUNT + 4 * code


def cap_buffer(slot, buffer, sample=0):
    """Buffer 0 is x, 1 is u and 2 the observation; 3 answers with an error."""
    return CAP_BUFFER_BASE + slot * CAP_BUFFER_SLOT_STRIDE + buffer * CAP_BUFFER_STRIDE + 4 * sample
