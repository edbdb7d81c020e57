"""Half-band 2x interpolator."""

import re

import numpy as np

from . import fixed
from .params import SPEC_DIR

COEFF_FRAC_BITS = 17


def odd_phase(values, coeffs):
    """sat16(floor((sum c[j] x[k-j] + 2^16) / 2^17)) with zero history."""
    x = fixed.as_int(values)
    c = fixed.as_int(coeffs)
    acc = np.convolve(x, c)[: len(x)]
    return fixed.sat16(fixed.round_shift(acc, COEFF_FRAC_BITS))


def interpolate(x_i, x_q, coeffs):
    """Returns the DPD-rate samples h[0..2K-1] for K input samples."""
    taps = len(coeffs)
    h_i = np.empty(2 * len(x_i), dtype=np.int64)
    h_q = np.empty_like(h_i)
    h_i[0::2] = fixed.delay(x_i, taps // 2)
    h_q[0::2] = fixed.delay(x_q, taps // 2)
    h_i[1::2] = odd_phase(x_i, coeffs)
    h_q[1::2] = odd_phase(x_q, coeffs)
    return h_i, h_q


def impulse_response(coeffs):
    """The interpolator as one filter on the zero-stuffed input, gain 2 in the passband."""
    taps = len(coeffs)
    response = np.zeros(2 * taps + 1)
    response[taps] = 1.0
    response[1::2][:taps] = np.asarray(coeffs, dtype=np.float64) / 2**COEFF_FRAC_BITS
    return response


def coefficients_from_spec(path=None):
    """Reads N and c[0..N/2-1] from the interpolator section and mirrors them.

    The coefficients come from the list-table whose first column is the tap
    index j (optionally followed by its mirror "(N-1-j)") and whose second is
    c[j]. A sentence "N = <taps>" gives the tap count.
    """
    text = (path or SPEC_DIR / "hb_interp.rst").read_text()
    taps_match = re.search(r"\bN\s*=\s*(\d+)", text)
    if not taps_match:
        raise ValueError("interpolator section gives no tap count N")
    taps = int(taps_match.group(1))
    half = {}
    for row in _list_table_rows(text):
        if len(row) < 2:
            continue
        index = re.fullmatch(r"(\d+)(?:\s*\((\d+)\))?", row[0])
        value = re.fullmatch(r"-?\d+", row[1])
        if index and value:
            j = int(index.group(1))
            if index.group(2) is not None and int(index.group(2)) != taps - 1 - j:
                raise ValueError(f"interpolator table row {j} names mirror {index.group(2)}")
            half[j] = int(row[1])
    if sorted(half) != list(range(taps // 2)):
        raise ValueError(f"interpolator table does not hold c[0..{taps // 2 - 1}]")
    first = [half[j] for j in range(taps // 2)]
    return first + first[::-1]


def _list_table_rows(text):
    rows = []
    for line in text.splitlines():
        stripped = line.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:].strip().strip("`")])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:].strip().strip("`"))
    return rows
