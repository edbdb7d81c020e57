#!/usr/bin/env python3
"""Writes the binary32 FMA unit vectors with softfloatpy's f32_mul_add as the expected value.

Each line holds a class code and the hexadecimal a, b, c and a*b + c. The file ends with a
line of class END, which the testbench uses to find the count.
"""
import argparse
import random
import struct
import sys
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

DEFAULT_NAN = 0x7FC00000
SIGN = 0x80000000
EXP_MASK = 0x7F800000
FRAC_MASK = 0x007FFFFF
MAX_FINITE = 0x7F7FFFFF
END = 0xFF

# Classes, in the order the testbench reports them
CLASSES = ["uniform", "exponents", "cancel", "subnormal", "specials", "ties", "overflow",
           "zero_sign", "nan"]

SPECIAL_VALUES = [
    0x00000000, 0x00000001, 0x00000002, 0x007FFFFF, 0x00400000, 0x00800000, 0x00800001,
    0x3F800000, 0x3F800001, 0x3FFFFFFF, 0x3F000000, 0x40000000, 0x7F7FFFFF, 0x7F000000,
    0x0B800000, 0x33800000, 0x7F800000, 0x7FC00000, 0x7FC12345, 0x7F800001, 0x7FBFFFFF,
]


def to_float(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits))


def to_bits(value):
    return struct.unpack(">I", value.to_bytes())[0]


def fma(a, b, c):
    return to_bits(sf.f32_mul_add(to_float(a), to_float(b), to_float(c)))


def mul(a, b):
    return to_bits(sf.f32_mul(to_float(a), to_float(b)))


def is_nan(bits):
    return (bits & EXP_MASK) == EXP_MASK and (bits & FRAC_MASK) != 0


def exact(bits):
    """Value of a finite binary32 pattern as a fraction."""
    exp = (bits >> 23) & 0xFF
    frac = bits & FRAC_MASK
    mant = frac if exp == 0 else frac | (1 << 23)
    value = Fraction(mant) * Fraction(2) ** (max(exp, 1) - 150)
    return -value if bits & SIGN else value


def is_tie(a, b, c, result):
    """The exact a*b + c lies halfway between two binary32 neighbours."""
    if any((x & EXP_MASK) == EXP_MASK for x in (a, b, c, result)):
        return False
    err = abs(exact(a) * exact(b) + exact(c) - exact(result))
    if err == 0:
        return False
    exp = max((result >> 23) & 0xFF, 1)
    return err == Fraction(2) ** (exp - 150) / 2


def pattern(rng, exp):
    """A value of the given biased exponent with a random sign and a varied fraction."""
    frac = rng.choice([rng.getrandbits(23), rng.getrandbits(23), 0, 1, FRAC_MASK,
                       rng.getrandbits(4), rng.getrandbits(23) | 0x400000,
                       rng.getrandbits(23) & ~0xFFF])
    return (rng.getrandbits(1) << 31) | ((exp & 0xFF) << 23) | frac


def finite_exp(rng):
    return rng.choice([0, 1, 2, rng.randrange(0, 40), rng.randrange(40, 100),
                       rng.randrange(100, 155), rng.randrange(155, 215), rng.randrange(215, 255),
                       rng.randrange(1, 255)])


def gen_uniform(rng):
    return rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)


def gen_exponents(rng):
    return (pattern(rng, finite_exp(rng)), pattern(rng, finite_exp(rng)),
            pattern(rng, finite_exp(rng)))


def gen_cancel(rng):
    """c near -(a*b), so the sum loses most of its leading bits."""
    while True:
        a = pattern(rng, rng.randrange(1, 255))
        b = pattern(rng, rng.randrange(1, 255))
        product = mul(a, b)
        if (product & EXP_MASK) != EXP_MASK:
            break
    choice = rng.random()
    if choice < 0.5:
        c = (product ^ SIGN) + rng.randrange(-4, 5)
    elif choice < 0.8:
        c = (product ^ SIGN) + rng.randrange(-(1 << 12), 1 << 12)
    else:
        # Addend a few binades away, so the alignment sits near the product
        exp = max(0, min(254, ((product >> 23) & 0xFF) + rng.randrange(-30, 31)))
        sign = (product ^ SIGN ^ (SIGN if rng.random() < 0.3 else 0)) & SIGN
        c = sign | (exp << 23) | (product & FRAC_MASK)
    c &= 0xFFFFFFFF
    if (c & EXP_MASK) == EXP_MASK:
        c &= SIGN | 0x7F7FFFFF
    return a, b, c


def gen_subnormal(rng):
    """Products and addends around the subnormal boundary."""
    ea = rng.randrange(0, 127)
    eb = max(0, min(254, 127 - ea + rng.randrange(-30, 8)))
    a = pattern(rng, ea)
    b = pattern(rng, eb)
    c = pattern(rng, rng.choice([0, 0, 1, 2, rng.randrange(0, 30)]))
    if rng.random() < 0.2:
        c &= SIGN
    return a, b, c


def gen_ties(rng):
    """Short significands whose products land on halfway points."""
    choice = rng.random()
    if choice < 0.4:
        a = (rng.getrandbits(1) << 31) | (rng.randrange(1, 254) << 23) | (rng.getrandbits(23) | 1)
        exp = (a >> 23) & 0xFF
        b = 0x3F800000
        c_exp = exp - 24
        c = ((a & SIGN) ^ (rng.getrandbits(1) << 31)) | (max(c_exp, 0) << 23)
        if c_exp <= 0:
            c = (c & SIGN) | (1 << (c_exp + 22)) if c_exp > -23 else c & SIGN
        return a, b, c
    if choice < 0.6:
        a = (rng.getrandbits(1) << 31) | rng.randrange(1, 1 << 23)
        b = 0x3F000000 | (rng.getrandbits(1) << 31)
        return a, b, rng.choice([0, SIGN, 0x00000001, 0x80000001])
    mant_a = rng.randrange(1 << 12, 1 << 13) | 1
    mant_b = rng.randrange(1 << 12, 1 << 13) | 1
    ea = rng.randrange(1, 254)
    eb = max(1, min(253, rng.choice([127, 254 - ea, 127 - ea + rng.randrange(-40, 2)])))
    a = (rng.getrandbits(1) << 31) | (ea << 23) | ((mant_a << 11) & FRAC_MASK)
    b = (rng.getrandbits(1) << 31) | (eb << 23) | ((mant_b << 11) & FRAC_MASK)
    return a, b, rng.choice([0, SIGN, pattern(rng, max(1, ea + eb - 127 - 30))])


def gen_overflow(rng):
    """Results near the top of the range, on both sides of the rounding boundary."""
    choice = rng.random()
    if choice < 0.4:
        a = MAX_FINITE - rng.randrange(0, 4)
        b = 0x3F800000 + rng.randrange(-2, 3)
        c = (rng.randrange(100, 106) << 23) | rng.choice([0, rng.getrandbits(23)])
        c |= rng.getrandbits(1) << 31
        return a | (rng.getrandbits(1) << 31), b, c
    ea = rng.randrange(127, 255)
    eb = max(0, min(254, 254 - ea + 127 + rng.randrange(-2, 3)))
    return pattern(rng, ea), pattern(rng, eb), pattern(rng, rng.randrange(200, 255))


def gen_zero_sign(rng):
    """Exact zero products, zero addends and exact cancellation, in every sign."""
    zero = rng.getrandbits(1) << 31
    other = pattern(rng, finite_exp(rng))
    a, b = (zero, other) if rng.random() < 0.5 else (other, zero)
    c = rng.choice([rng.getrandbits(1) << 31, pattern(rng, finite_exp(rng))])
    if rng.random() < 0.3:
        a = pattern(rng, rng.randrange(1, 200))
        b = 0x3F800000 | (rng.getrandbits(1) << 31)
        c = (a & ~SIGN) | ((a ^ b ^ SIGN) & SIGN)
    return a, b, c


def gen_nan(rng):
    """Quiet and signalling NaNs of random sign and payload in each operand."""
    ops = [pattern(rng, finite_exp(rng)) for _ in range(3)]
    for index in range(3):
        if rng.random() < 0.5 or index == 2 and not any(is_nan(x) for x in ops):
            quiet = rng.getrandbits(1)
            payload = rng.getrandbits(22) | (0 if quiet else 1)
            ops[index] = (rng.getrandbits(1) << 31) | EXP_MASK | (quiet << 22) | payload
    return tuple(ops)


GENERATORS = {
    "uniform": gen_uniform,
    "exponents": gen_exponents,
    "cancel": gen_cancel,
    "subnormal": gen_subnormal,
    "ties": gen_ties,
    "overflow": gen_overflow,
    "zero_sign": gen_zero_sign,
    "nan": gen_nan,
}

# Shares of the random vectors
MIX = [("uniform", 0.25), ("exponents", 0.2), ("cancel", 0.25), ("subnormal", 0.2),
       ("ties", 0.04), ("overflow", 0.03), ("zero_sign", 0.02), ("nan", 0.01)]


def specials():
    """Every combination of the special values in both signs."""
    values = SPECIAL_VALUES + [v | SIGN for v in SPECIAL_VALUES]
    for a in values:
        for b in values:
            for c in values:
                yield a, b, c


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--count", type=int, default=200000, help="random vectors")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if sf.get_rounding_mode() != sf.RoundingMode.NEAR_EVEN:
        sys.exit("softfloatpy is not in round to nearest even")
    if sf.get_tininess_mode() != sf.TininessMode.AFTER_ROUNDING:
        sys.exit("softfloatpy does not detect tininess after rounding")

    rng = random.Random(args.seed)
    names = [name for name, _ in MIX]
    weights = [share for _, share in MIX]
    counts = dict.fromkeys(CLASSES, 0)
    ties = 0
    lines = []

    def emit(name, a, b, c):
        nonlocal ties
        result = fma(a, b, c)
        if is_nan(result) and result != DEFAULT_NAN:
            sys.exit(f"softfloatpy returned NaN {result:08x}, not the default NaN")
        if name == "ties" and is_tie(a, b, c, result):
            ties += 1
        counts[name] += 1
        lines.append(f"{CLASSES.index(name):02x}{a:08x}{b:08x}{c:08x}{result:08x}")

    for a, b, c in specials():
        emit("specials", a, b, c)
    for _ in range(args.count):
        name = rng.choices(names, weights)[0]
        a, b, c = GENERATORS[name](rng)
        emit(name, a & 0xFFFFFFFF, b & 0xFFFFFFFF, c & 0xFFFFFFFF)
    lines.append(f"{END:02x}" + "0" * 32)

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{name} {counts[name]}" for name in CLASSES)
    print(f"{len(lines) - 1} vectors ({summary}), {ties} exact ties")


if __name__ == "__main__":
    main()
