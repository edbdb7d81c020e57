"""binary32 arithmetic on 32-bit patterns, computed by Berkeley SoftFloat (softfloatpy)."""

import struct

import softfloatpy as sf

MASK = 0xFFFFFFFF
SIGN = 0x80000000
EXP_MASK = 0x7F800000
MANT_MASK = 0x007FFFFF
POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000
ONE = 0x3F800000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
DEFAULT_NAN = 0x7FC00000

_F32 = sf.Float32


def configure():
    """Round to nearest even, tininess after rounding, flags cleared."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)


configure()


def _f(bits):
    return _F32.from_bytes((bits & MASK).to_bytes(4, "big"))


def _b(value):
    return int.from_bytes(value.to_bytes(), "big")


# Classification
def is_nan(a):
    return (a & EXP_MASK) == EXP_MASK and (a & MANT_MASK) != 0


def is_inf(a):
    return (a & ~SIGN & MASK) == POS_INF


def is_zero(a):
    return (a & ~SIGN & MASK) == 0


def is_subnormal(a):
    return (a & EXP_MASK) == 0 and (a & MANT_MASK) != 0


def sign(a):
    return (a >> 31) & 1


def exponent(a):
    """Biased exponent field."""
    return (a >> 23) & 0xFF


def neg(a):
    return (a ^ SIGN) & MASK


def absolute(a):
    return a & ~SIGN & MASK


# Arithmetic, every result rounded once to nearest even
def fma(a, b, c):
    """a*b + c with one rounding."""
    return _b(sf.f32_mul_add(_f(a), _f(b), _f(c)))


def add(a, b):
    return _b(sf.f32_add(_f(a), _f(b)))


def sub(a, b):
    return _b(sf.f32_sub(_f(a), _f(b)))


def mul(a, b):
    return _b(sf.f32_mul(_f(a), _f(b)))


def div(a, b):
    return _b(sf.f32_div(_f(a), _f(b)))


def sqrt(a):
    return _b(sf.f32_sqrt(_f(a)))


def lt(a, b):
    return sf.f32_lt(_f(a), _f(b))


def le(a, b):
    return sf.f32_le(_f(a), _f(b))


# Conversions
def from_int(value):
    """Signed integer (up to 64 bits) rounded to nearest even."""
    return _b(sf.i64_to_f32(sf.Int64.from_bytes(
        (value & ((1 << 64) - 1)).to_bytes(8, "big"))))


def from_double(value):
    """Python float rounded to nearest even."""
    bits = struct.unpack(">Q", struct.pack(">d", value))[0]
    return _b(sf.f64_to_f32(sf.Float64.from_bytes(bits.to_bytes(8, "big"))))


def to_double(a):
    """Exact value of a binary32 pattern."""
    return struct.unpack(">f", (a & MASK).to_bytes(4, "big"))[0]


def to_fraction(a):
    """Exact value as a Python Fraction (None for NaN and infinities)."""
    from fractions import Fraction
    if is_nan(a) or is_inf(a):
        return None
    return Fraction(to_double(a))


def scale_pow2(a, k):
    """a * 2^k with one rounding."""
    k = int(k)
    result = a
    while k != 0:
        step = max(-126, min(127, k))
        result = mul(result, (step + 127) << 23)
        k -= step
    return result


# Error-free transformations
def two_sum(a, b):
    """s + e == a + b exactly, s = fl(a + b) (Knuth, six additions)."""
    s = add(a, b)
    b_virtual = sub(s, a)
    a_virtual = sub(s, b_virtual)
    b_error = sub(b, b_virtual)
    a_error = sub(a, a_virtual)
    return s, add(a_error, b_error)


def fast_two_sum(a, b):
    """s + e == a + b exactly, for |a| >= |b| (Dekker, three additions)."""
    s = add(a, b)
    return s, sub(b, sub(s, a))


def two_product(a, b):
    """p + e == a*b exactly, p = fl(a*b), e from one FMA."""
    p = mul(a, b)
    return p, fma(a, b, neg(p))


def split_int(value):
    """Signed integer of up to 48 bits as hi + lo, both binary32, hi = fl(value)."""
    hi = from_int(value)
    lo = from_int(value - int(to_double(hi)))
    return hi, lo


# Double-binary32 helpers, a value is a pair (hi, lo) with |lo| <= ulp(hi)/2
def db_value(x):
    """Exact value of a pair as a Fraction."""
    return to_fraction(x[0]) + to_fraction(x[1])


def db_normalize(hi, lo):
    return fast_two_sum(hi, lo)


def db_add(x, y):
    """Pair sum, accurate two-sum of the high parts and of the low parts."""
    s, e = two_sum(x[0], y[0])
    t, f = two_sum(x[1], y[1])
    e = add(e, t)
    s, e = fast_two_sum(s, e)
    e = add(e, f)
    return fast_two_sum(s, e)


def db_add_f(x, b):
    """Pair plus a binary32 value."""
    s, e = two_sum(x[0], b)
    e = add(e, x[1])
    return fast_two_sum(s, e)


def db_mul_f(x, b):
    """Pair times a binary32 value."""
    p, e = two_product(x[0], b)
    e = fma(x[1], b, e)
    return fast_two_sum(p, e)


def db_to_f32(x):
    return add(x[0], x[1])


def hexs(a):
    return f"{a & MASK:08x}"
