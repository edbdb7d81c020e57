"""Writer of top-level test cases: a script and its hex data files."""

from pathlib import Path

import numpy as np

from . import fixed, regmap
from .params import LUT_ENTRIES, NUM_BRANCHES


class Case:
    def __init__(self, name, build, description):
        self.name = name
        self.build = build
        self.lines = [f"# {description}"]
        self.files = {}

    def op(self, text, comment=None):
        self.lines.append(text if comment is None else f"{text}  # {comment}")

    def wr(self, address, data, comment=None):
        self.op(f"wr {address:05X} {data & 0xFFFFFFFF:08X}", comment)

    def rd(self, address, expected, mask=0xFFFFFFFF, comment=None):
        self.op(f"rd {address:05X} {expected & mask:08X} {mask:08X}", comment)

    def wait(self, clocks):
        self.op(f"wait {int(clocks)}")

    def hexfile(self, filename, words, digits):
        text = "".join(f"{int(w) & ((1 << (4 * digits)) - 1):0{digits}X}\n" for w in words)
        self.files[filename] = text

    def tx(self, chain, name, x_i, x_q):
        self.hexfile(f"tx_{name}_{chain}.hex", fixed.pack_iq(x_i, x_q), 8)
        self.op(f"tx {chain} {name}")

    def beams(self, chain, name, commands):
        self.hexfile(f"beam_{name}_{chain}.hex", [c.word() for c in commands], 16)
        self.op(f"beam {chain} {name}")

    def expect_file(self, chain, name, beats, suffix=""):
        self.hexfile(f"dac_{name}_{chain}{suffix}.hex", beats, 8 * self.build.lanes)

    def expect(self, chain, name, beats):
        self.expect_file(chain, name, beats)
        self.op(f"expect {chain} {name}")

    def load_lut(self, chain, slot, lut):
        """Writes every branch and entry of one slot through the slot window."""
        words = fixed.pack_iq(lut[..., 0], lut[..., 1])
        for entry in range(LUT_ENTRIES):
            for branch in range(NUM_BRANCHES):
                self.wr(regmap.slot_address(chain, slot, entry, branch), int(words[branch, entry]))

    def read_lut(self, chain, slot, lut, entries=range(LUT_ENTRIES)):
        words = fixed.pack_iq(lut[..., 0], lut[..., 1])
        for entry in entries:
            for branch in range(NUM_BRANCHES):
                self.rd(regmap.slot_address(chain, slot, entry, branch), int(words[branch, entry]))

    def read_pulse(self, chain, pulse, taps):
        words = fixed.pack_iq(pulse[:, 0], pulse[:, 1])
        for tap in taps:
            self.rd(regmap.pulse_address(chain, tap), int(words[tap]))

    def load_pulse(self, chain, pulse):
        words = fixed.pack_iq(pulse[:, 0], pulse[:, 1])
        for tap, word in enumerate(words):
            self.wr(regmap.pulse_address(chain, tap), int(word))

    def write(self, root):
        folder = Path(root) / self.build.name / self.name
        folder.mkdir(parents=True, exist_ok=True)
        for old in folder.iterdir():
            old.unlink()
        (folder / "script.txt").write_text("\n".join(self.lines + ["end"]) + "\n")
        for filename, text in self.files.items():
            (folder / filename).write_text(text)
        return folder


def counter_checks(case, chain, result, check_sat=True):
    """Reads the chain's event counters against the model."""
    case.rd(regmap.chain_reg(chain, regmap.SWITCH_COUNT), result.switched, comment="switches")
    case.rd(regmap.chain_reg(chain, regmap.INVALID_COUNT), result.invalid, comment="invalid ids")
    case.rd(regmap.chain_reg(chain, regmap.LATE_COUNT), 0, comment="no late switch")
    case.rd(regmap.chain_reg(chain, regmap.CFR_DROP0_COUNT), result.cfr_dropped[0])
    case.rd(regmap.chain_reg(chain, regmap.CFR_DROP1_COUNT), result.cfr_dropped[1])
    if check_sat:
        case.rd(regmap.chain_reg(chain, regmap.DPD_SAT_COUNT), int(np.sum(result.saturated)),
                comment="saturated samples")
    samples = len(result.y[0])
    case.rd(regmap.chain_reg(chain, regmap.SAMPLE_LO), samples & 0xFFFFFFFF, comment="samples")
    case.rd(regmap.chain_reg(chain, regmap.SAMPLE_HI), samples >> 32)
    status, mask = result.plan.status()
    case.rd(regmap.chain_reg(chain, regmap.STATUS), status, mask, "final state")
