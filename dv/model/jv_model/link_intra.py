"""Residual coding of one link-mode block and the intra candidate of a macroblock."""

import numpy as np

from . import dct

MODE_DC = 0
MODE_HORIZONTAL = 1
MODE_VERTICAL = 2
MODE_GRADIENT = 3

# row and column of Y0 to Y3 inside the MB
LUMA_BLOCKS = ((0, 0), (0, 8), (8, 0), (8, 8))


def code_block(source, prediction, qtable, dc_only=False):
    """Transform, quantize and reconstruct 8x8 blocks (..., 8, 8) with one table.

    Returns the quantized blocks (natural order) and their reconstruction
    clip(P + r). dc_only keeps q(0) alone, as a fallback block does.
    """
    residual = np.asarray(source, dtype=np.int64) - np.asarray(prediction, dtype=np.int64)
    quantized = dct.quantize_blocks(dct.fdct_signed_blocks(residual), qtable)
    if dc_only:
        quantized = np.where((np.arange(64) == 0).reshape(8, 8), quantized, 0)
    return quantized, reconstruct_block(prediction, quantized, qtable)


def reconstruct_block(prediction, quantized, qtable):
    residual = dct.idct_int_blocks(dct.dequantize_blocks(quantized, qtable))
    return np.clip(np.asarray(prediction, dtype=np.int64) + residual, 0, 255)


def dc_value(above, left):
    """DC predictor from the available neighbors, each an array or None."""
    present = [samples for samples in (above, left) if samples is not None]
    if len(present) == 2:
        return (int(above.sum()) + int(left.sum()) + 8) >> 4
    if len(present) == 1:
        return (int(present[0].sum()) + 4) >> 3
    return 128


def luma_predictions(above, left, corner):
    """{mode: 8x8 prediction} of every mode that the available samples allow."""
    predictions = {MODE_DC: np.full((8, 8), dc_value(above, left), dtype=np.int64)}
    if left is not None:
        predictions[MODE_HORIZONTAL] = np.repeat(left.reshape(8, 1), 8, axis=1)
    if above is not None:
        predictions[MODE_VERTICAL] = np.repeat(above.reshape(1, 8), 8, axis=0)
    if above is not None and left is not None:
        predictions[MODE_GRADIENT] = np.clip(left.reshape(8, 1) + above.reshape(1, 8) - corner, 0, 255)
    return predictions


def choose_mode(source, predictions):
    """The mode with the smallest SAD, the smaller mode value on equal sums."""
    source = np.asarray(source, dtype=np.int64)
    best = None
    for mode in sorted(predictions):
        sad = int(np.abs(source - predictions[mode]).sum())
        if best is None or sad < best[0]:
            best = (sad, mode)
    return best[1]


def intra_candidate(source, frame, mb_x, mb_y, top_ok, qtables, left_ok=None):
    """Intra candidate of an MB from the current frame's reconstruction so far.

    source and frame are dicts of planes, source holding the MB's own samples
    (Y 16x16, Cb and Cr 8x8) and frame the whole reconstruction. top_ok is
    False in the first MB row of a slice, and left_ok False where the
    samples of the MB to the left may not be used (column 0, or the left rule
    of the refresh band), which also takes the corners that need them.
    Returns (modes, quantized blocks in coding order, reconstruction dict).
    """
    if left_ok is None or mb_x == 0:
        left_ok = mb_x > 0
    top, left = 16 * mb_y, 16 * mb_x

    # luma neighbors around the MB, row 0 and column 0 of work
    work = np.zeros((17, 17), dtype=np.int64)
    luma = frame["Y"]
    if top_ok:
        work[0, 1:] = luma[top - 1, left:left + 16]
    if left_ok:
        work[1:, 0] = luma[top:top + 16, left - 1]
    if top_ok and left_ok:
        work[0, 0] = luma[top - 1, left - 1]

    modes = []
    quantized = []
    for row, column in LUMA_BLOCKS:
        has_above = row > 0 or top_ok
        has_left = column > 0 or left_ok
        above = work[row, column + 1:column + 9].copy() if has_above else None
        beside = work[row + 1:row + 9, column].copy() if has_left else None
        corner = int(work[row, column])
        predictions = luma_predictions(above, beside, corner)
        block = source["Y"][row:row + 8, column:column + 8]
        mode = choose_mode(block, predictions)
        coded, rebuilt = code_block(block, predictions[mode], qtables[0])
        work[row + 1:row + 9, column + 1:column + 9] = rebuilt
        modes.append(mode)
        quantized.append(coded)
    rebuilt_planes = {"Y": work[1:, 1:].copy()}

    # chroma DC on each plane
    for name in ("Cb", "Cr"):
        plane = frame[name]
        above = plane[8 * mb_y - 1, 8 * mb_x:8 * mb_x + 8].astype(np.int64) if top_ok else None
        beside = plane[8 * mb_y:8 * mb_y + 8, 8 * mb_x - 1].astype(np.int64) if left_ok else None
        prediction = np.full((8, 8), dc_value(above, beside), dtype=np.int64)
        coded, rebuilt = code_block(source[name], prediction, qtables[1])
        quantized.append(coded)
        rebuilt_planes[name] = rebuilt
    return tuple(modes), quantized, rebuilt_planes
