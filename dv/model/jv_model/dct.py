"""Bit-exact forward DCT, quantizer and link-mode inverse transform of the specification."""

import functools
import math

import numpy as np

K_FRAC = 17
ROW_SHIFT = 9
COL_SHIFT = 20
F_FRAC = 8
RCP_SHIFT = 20
QUANT_SHIFT = RCP_SHIFT + F_FRAC
INV_FIRST_SHIFT = 13
INV_SECOND_SHIFT = 24

# natural index of each zigzag position (T.81 figure A.6)
ZIGZAG = (
    0, 1, 8, 16, 9, 2, 3, 10,
    17, 24, 32, 25, 18, 11, 4, 5,
    12, 19, 26, 33, 40, 48, 41, 34,
    27, 20, 13, 6, 7, 14, 21, 28,
    35, 42, 49, 56, 57, 50, 43, 36,
    29, 22, 15, 23, 30, 37, 44, 51,
    58, 59, 52, 45, 38, 31, 39, 46,
    53, 60, 61, 54, 47, 55, 62, 63,
)


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def dct_constant(u, x):
    if u == 0:
        return 1 << K_FRAC
    exact = (1 << K_FRAC) * math.sqrt(2.0) * math.cos((2 * x + 1) * u * math.pi / 16)
    # the constants are irrational apart from u = 4, so a float rounding cannot flip them
    assert abs(abs(exact - math.trunc(exact)) - 0.5) > 1e-6
    return round_half_away(exact)


# K[u][x]
K = np.array([[dct_constant(u, x) for x in range(8)] for u in range(8)], dtype=np.int64)


def rcp(q):
    """Reciprocal of a quantization entry, as computed by the divider in jv_regs."""
    if not 1 <= q <= 255:
        raise ValueError(f"quantization entry {q} outside 1 to 255")
    return ((1 << RCP_SHIFT) + (q >> 1)) // q


def fdct_int_blocks(blocks):
    """Integer DCT of an array (..., 8, 8) of samples 0-255 indexed [y][x].

    Returns F indexed [v][u] (row v, column u, natural index 8v + u), with 8
    fractional bits, as int64.
    """
    samples = np.asarray(blocks, dtype=np.int64)
    if samples.shape[-2:] != (8, 8):
        raise ValueError("blocks must be 8x8")
    if samples.min(initial=0) < 0 or samples.max(initial=0) > 255:
        raise ValueError("samples outside 0 to 255")
    return fdct_signed_blocks(samples - 128)


def fdct_signed_blocks(blocks):
    """Integer DCT of signed samples (..., 8, 8), level-shifted samples or link residuals, F[v][u]."""
    shifted = np.asarray(blocks, dtype=np.int64)
    if shifted.shape[-2:] != (8, 8):
        raise ValueError("blocks must be 8x8")
    if shifted.min(initial=0) < -255 or shifted.max(initial=0) > 255:
        raise ValueError("signed samples outside -255 to 255")

    # row pass, A[y][u]
    rows = (shifted @ K.T + (1 << (ROW_SHIFT - 1))) >> ROW_SHIFT

    # column pass, F[v][u] = sum over y of K[v][y] A[y][u]
    return (K @ rows + (1 << (COL_SHIFT - 1))) >> COL_SHIFT


def dequantize_blocks(quantized, qtable):
    """G(k) = q(k) Q(k) for blocks (..., 8, 8) and a 64-entry table in natural order."""
    return np.asarray(quantized, dtype=np.int64) * table_array(table_key(qtable))


def idct_int_blocks(coefficients):
    """Inverse transform of the link mode: G[v][u] (..., 8, 8) to the residual r[y][x]."""
    values = np.asarray(coefficients, dtype=np.int64)

    # first pass, H[y][u] = sum over v of K[v][y] G[v][u]
    first = (K.T @ values + (1 << (INV_FIRST_SHIFT - 1))) >> INV_FIRST_SHIFT

    # second pass, r[y][x] = sum over u of H[y][u] K[u][x]
    return (first @ K + (1 << (INV_SECOND_SHIFT - 1))) >> INV_SECOND_SHIFT


def fdct_int(block8x8):
    """Integer DCT of one 8x8 block, F[v][u] as a nested list of ints."""
    return fdct_int_blocks(np.asarray(block8x8)).tolist()


def table_key(qtable):
    if isinstance(qtable, tuple) and len(qtable) == 64:
        return qtable
    return tuple(int(entry) for entry in np.asarray(qtable).reshape(64))


@functools.lru_cache(maxsize=64)
def reciprocals(qtable):
    return np.array([rcp(int(entry)) for entry in qtable], dtype=np.int64).reshape(8, 8)


@functools.lru_cache(maxsize=64)
def table_array(qtable):
    return np.array(qtable, dtype=np.int64).reshape(8, 8)


def quantize_blocks(coefficients, qtable):
    """Quantize F (..., 8, 8) with a 64-entry table in natural order."""
    reciprocal = reciprocals(table_key(qtable))
    values = np.asarray(coefficients, dtype=np.int64)
    magnitude = (np.abs(values) * reciprocal + (1 << (QUANT_SHIFT - 1))) >> QUANT_SHIFT
    return np.where(values < 0, -magnitude, magnitude)


def quantize(coefficients, qtable):
    """Quantize one block F[v][u]; returns q[v][u] as a nested list of ints."""
    return quantize_blocks(np.asarray(coefficients), qtable).tolist()


def fdct_double(block):
    """T.81 DCT of one block in double precision, indexed [v][u]."""
    from scipy.fft import dctn

    shifted = np.asarray(block, dtype=np.float64) - 128.0
    return dctn(shifted, type=2, norm="ortho")


def quantize_double(coefficients, qtable):
    """Rounded quotients of a double-precision DCT and the distance of each from a rounding boundary."""
    table = np.asarray(qtable, dtype=np.float64).reshape(8, 8)
    quotient = np.asarray(coefficients, dtype=np.float64) / table
    rounded = np.sign(quotient) * np.floor(np.abs(quotient) + 0.5)
    boundary_distance = np.abs(np.abs(quotient) - np.floor(np.abs(quotient)) - 0.5)
    return rounded.astype(np.int64), boundary_distance
