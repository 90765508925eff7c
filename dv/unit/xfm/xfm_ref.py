"""Integer transform, quantizer, dequantizer and inverse of the specification, and the double checks."""

import math

import numpy as np
from scipy.fft import dctn, idctn

K_FRAC = 17
ROW_SHIFT = 9
COLUMN_SHIFT = 20
RCP_SHIFT = 20
QUANT_SHIFT = 28
INV_FIRST_SHIFT = 13
INV_SECOND_SHIFT = 24
LEVEL_SHIFT = 128
BOUNDARY_MARGIN = 1 / 64

# signed widths of the specification
ROW_W = 20
COEF_F_W = 20
Q_COEF_W = 12
DEQ_W = 13
INV_H_W = 20
INV_W = 17


def round_half_away(value):
    magnitude = math.floor(abs(value) + 0.5)
    return magnitude if value >= 0 else -magnitude


def dct_constants():
    """K(u, x) as a list of rows u, each of eight entries x."""
    table = []
    for u in range(8):
        row = []
        for x in range(8):
            if u == 0:
                row.append(1 << K_FRAC)
            else:
                angle = (2 * x + 1) * u * math.pi / 16
                row.append(round_half_away((1 << K_FRAC) * math.sqrt(2) * math.cos(angle)))
        table.append(row)
    return table


K = np.array(dct_constants(), dtype=np.int64)


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def level_shift(block):
    """Signed samples s = p - 128 of a block of pixels, as the caller forms them in the JPEG mode."""
    return [[int(p) - LEVEL_SHIFT for p in row] for row in block]


def rcp(q):
    """Reciprocal of one quantization entry, as jv_regs computes it."""
    if not 1 <= q <= 255:
        raise ValueError(f"quantization entry {q} outside 1 to 255")
    return ((1 << RCP_SHIFT) + q // 2) // q


def row_pass(samples):
    """A[y][u] of a block of signed samples s[y][x]."""
    samples = np.asarray(samples, dtype=np.int64)
    return (samples @ K.T + (1 << (ROW_SHIFT - 1))) >> ROW_SHIFT


def fdct_int(samples):
    """F of a block of signed samples s[y][x], returned in natural order [v][u]."""
    rows = row_pass(samples)
    columns = (rows.T @ K.T + (1 << (COLUMN_SHIFT - 1))) >> COLUMN_SHIFT
    return columns.T


def fdct_int_loops(samples):
    """The same transform written as the plain sums of the specification."""
    k = dct_constants()
    rows = [[(sum(samples[y][x] * k[u][x] for x in range(8)) + (1 << 8)) >> 9 for u in range(8)]
            for y in range(8)]
    result = [[0] * 8 for _ in range(8)]
    for u in range(8):
        for v in range(8):
            result[v][u] = (sum(rows[y][u] * k[v][y] for y in range(8)) + (1 << 19)) >> 20
    return result


def quantize_one(coef, q):
    magnitude = (abs(coef) * rcp(q) + (1 << (QUANT_SHIFT - 1))) >> QUANT_SHIFT
    return -magnitude if coef < 0 else magnitude


def quantize(coefs, table):
    """q[v][u] of F[v][u] with a 64-entry table in natural order k = 8v + u."""
    return [[quantize_one(int(coefs[v][u]), table[8 * v + u]) for u in range(8)] for v in range(8)]


def forward(samples, table):
    """q[v][u] of a block of signed samples."""
    return quantize(fdct_int(samples), table)


def reference(block, table):
    """q[v][u] of a block of pixels, level-shifted by the caller."""
    return forward(level_shift(block), table)


def dequantize(quantized, table):
    """G[v][u] = q[v][u] Q(8v + u)."""
    return [[quantized[v][u] * table[8 * v + u] for u in range(8)] for v in range(8)]


def idct_int(coefs):
    """r[y][x] of dequantized coefficients G[v][u], as the plain sums of the specification.

    Returns (H, r) with H[u][y] the first pass on column u.
    """
    k = dct_constants()
    first = [
        [
            (sum(coefs[v][u] * k[v][y] for v in range(8)) + (1 << (INV_FIRST_SHIFT - 1))) >> INV_FIRST_SHIFT
            for y in range(8)
        ]
        for u in range(8)
    ]
    residual = [
        [
            (sum(first[u][y] * k[u][x] for u in range(8)) + (1 << (INV_SECOND_SHIFT - 1))) >> INV_SECOND_SHIFT
            for x in range(8)
        ]
        for y in range(8)
    ]
    return first, residual


def inverse(samples, table):
    """Every intermediate of a residual block through the forward and inverse paths."""
    rows = row_pass(samples)
    coefs = fdct_int(samples)
    quantized = quantize(coefs, table)
    dequantized = dequantize(quantized, table)
    first, residual = idct_int(dequantized)
    return {
        "A": rows.tolist(),
        "F": coefs.tolist(),
        "q": quantized,
        "G": dequantized,
        "H": first,
        "r": residual,
    }


WIDTHS = {"A": ROW_W, "F": COEF_F_W, "q": Q_COEF_W, "G": DEQ_W, "H": INV_H_W, "r": INV_W}


def largest(values):
    return max(abs(int(value)) for row in values for value in row)


def check_widths(stages):
    """The stage names whose values do not fit the widths of the specification."""
    return [
        name
        for name, width in WIDTHS.items()
        if not all(fits(int(value), width) for row in stages[name] for value in row)
    ]


def compare_double(samples, table, quantized):
    """Compare q with the rounded quotient of a double-precision DCT.

    Returns (excluded, mismatches), where excluded counts coefficients whose
    quotient lies within 1/64 of a rounding boundary and mismatches lists the
    (v, u, q, expected) of the others that differ.
    """
    coefs = dctn(np.asarray(samples, dtype=np.float64), norm="ortho")
    excluded = 0
    mismatches = []
    for v in range(8):
        for u in range(8):
            quotient = coefs[v][u] / table[8 * v + u]
            fraction = abs(quotient) - math.floor(abs(quotient))
            if abs(fraction - 0.5) < BOUNDARY_MARGIN:
                excluded += 1
                continue
            expected = round_half_away(quotient)
            if quantized[v][u] != expected:
                mismatches.append((v, u, quantized[v][u], expected))
    return excluded, mismatches


def inverse_error(dequantized, residual):
    """Largest distance of r from the double-precision inverse DCT of G."""
    exact = idctn(np.asarray(dequantized, dtype=np.float64), norm="ortho")
    return float(np.max(np.abs(np.asarray(residual, dtype=np.float64) - exact)))
