"""Integer forward DCT and quantizer of the specification, and the double-precision check."""

import math

import numpy as np
from scipy.fft import dctn

K_FRAC = 17
ROW_SHIFT = 9
COLUMN_SHIFT = 20
RCP_SHIFT = 20
QUANT_SHIFT = 28
BOUNDARY_MARGIN = 1 / 64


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


def rcp(q):
    """Reciprocal of one quantization entry, as jv_regs computes it."""
    if not 1 <= q <= 255:
        raise ValueError(f"quantization entry {q} outside 1 to 255")
    return ((1 << RCP_SHIFT) + q // 2) // q


def fdct_int(block):
    """F of a block of samples p[y][x] (0 to 255), returned in natural order [v][u]."""
    samples = np.asarray(block, dtype=np.int64) - 128
    rows = (samples @ K.T + (1 << (ROW_SHIFT - 1))) >> ROW_SHIFT
    columns = (rows.T @ K.T + (1 << (COLUMN_SHIFT - 1))) >> COLUMN_SHIFT
    return columns.T


def fdct_int_loops(block):
    """The same transform written as the plain sums of the specification."""
    samples = [[int(block[y][x]) - 128 for x in range(8)] for y in range(8)]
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


def reference(block, table):
    return quantize(fdct_int(block), table)


def compare_double(block, table, quantized):
    """Compare q with the rounded quotient of a double-precision DCT.

    Returns (excluded, mismatches), where excluded counts coefficients whose
    quotient lies within 1/64 of a rounding boundary and mismatches lists the
    (v, u, q, expected) of the others that differ.
    """
    samples = np.asarray(block, dtype=np.float64) - 128.0
    coefs = dctn(samples, norm="ortho")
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
