"""Link-mode arithmetic: residual transform, inverse transform, predictions and the record format."""

import numpy as np
import pytest
from scipy.fft import dctn, idctn

from jv_model import dct, link, records
from jv_model.link_decoder import clamped, inverse_transform


def residual_blocks(rng):
    blocks = [np.full((8, 8), 255), np.full((8, 8), -255), np.zeros((8, 8))]
    y, x = np.mgrid[0:8, 0:8]
    blocks.append(np.where((x + y) % 2, 255, -255))
    blocks.append(np.where(x < 4, 255, -255))
    for u in range(8):
        for v in range(8):
            basis = np.outer(np.cos((2 * y[:, 0] + 1) * v * np.pi / 16), np.cos((2 * x[0] + 1) * u * np.pi / 16))
            blocks.append(np.where(basis >= 0, 255, -255))
            blocks.append(np.rint(255 * basis))
    blocks += list(rng.integers(-255, 256, (200, 8, 8)))
    blocks += list(rng.integers(-12, 13, (100, 8, 8)))
    return [np.asarray(block, dtype=np.int64) for block in blocks]


def link_tables(rng):
    tables = [[2] * 64, [255] * 64, list(range(2, 66)), [3] * 64]
    return tables + [list(rng.integers(2, 256, 64)) for _ in range(8)] + [list(rng.integers(2, 9, 64))
                                                                          for _ in range(8)]


def test_dc_only_inverse_is_flat():
    for dc in range(-2295, 2296):
        coefficients = np.zeros((8, 8), dtype=np.int64)
        coefficients[0, 0] = dc
        expected = (dc + 4) >> 3
        assert (dct.idct_int_blocks(coefficients) == expected).all(), dc
        assert (inverse_transform(coefficients.reshape(64)) == expected).all(), dc


def test_inverse_transforms_agree_and_fit_their_widths(rng):
    """The two integer inverse transforms agree, stay within 17 bits and near SciPy's inverse DCT."""
    worst = 0.0
    for _ in range(400):
        table = np.array(rng.integers(2, 256, 64)).reshape(8, 8)
        limit = 2295 // table
        quantized = rng.integers(-limit, limit + 1)
        quantized[rng.random((8, 8)) < 0.5] = 0
        coefficients = quantized * table
        assert np.abs(coefficients).max() <= 2295
        first = (dct.K.T @ coefficients + (1 << 12)) >> 13
        assert np.abs(first).max() < 1 << 19
        result = dct.idct_int_blocks(coefficients)
        assert np.abs(result).max() < 1 << 16
        assert (result == inverse_transform(coefficients.reshape(64))).all()
        worst = max(worst, float(np.abs(result - idctn(coefficients.astype(np.float64), norm="ortho")).max()))
    assert worst < 0.6


def test_residual_quantization_matches_double_precision(rng):
    """Quantized residual coefficients equal SciPy's double-precision DCT except within 1/64 of a rounding boundary."""
    checked = excluded = 0
    worst = 0.0
    for table in link_tables(rng):
        qtable = np.array(table, dtype=np.float64).reshape(8, 8)
        for block in residual_blocks(rng):
            exact = dctn(block.astype(np.float64), type=2, norm="ortho")
            coefficients = dct.fdct_signed_blocks(block)
            worst = max(worst, float(np.abs(coefficients / 256.0 - exact).max()))
            quotient = exact / qtable
            rounded = np.sign(quotient) * np.floor(np.abs(quotient) + 0.5)
            clear = np.abs(np.abs(quotient) - np.floor(np.abs(quotient)) - 0.5) >= 1 / 64
            quantized = dct.quantize_blocks(coefficients, table)
            mismatch = (quantized != rounded) & clear
            assert not mismatch.any(), f"block {block.tolist()} table {table}: {np.argwhere(mismatch)}"
            checked += int(clear.sum())
            excluded += int((~clear).sum())
            # DC categories 0 to 11 and AC sizes 1 to 10 of the JPEG alphabets
            assert abs(int(quantized[0, 0])).bit_length() <= 11
            assert int(np.abs(quantized).reshape(64)[1:].max()).bit_length() <= 10
    assert worst < 0.012
    assert excluded < checked / 15


def naive_prediction(reference, mb_x, mb_y, mv):
    columns, rows = reference["Y"].shape[1] // 16, reference["Y"].shape[0] // 16
    luma = np.zeros((16, 16), dtype=np.uint8)
    for j in range(16):
        for i in range(16):
            row = min(max(16 * mb_y + j + mv[1], 0), 16 * rows - 1)
            column = min(max(16 * mb_x + i + mv[0], 0), 16 * columns - 1)
            luma[j, i] = reference["Y"][row, column]
    chroma = []
    for name in ("Cb", "Cr"):
        plane = np.zeros((8, 8), dtype=np.uint8)
        for j in range(8):
            for i in range(8):
                row = min(max(8 * mb_y + j + int(np.floor(mv[1] / 2)), 0), 8 * rows - 1)
                column = min(max(8 * mb_x + i + int(np.floor(mv[0] / 2)), 0), 8 * columns - 1)
                plane[j, i] = reference[name][row, column]
        chroma.append(plane)
    return luma, chroma[0], chroma[1]


def test_prediction_clamps_at_the_reference_edges(rng):
    reference = records.make_frame_planes(48, 32, 1, rng, "random")
    vectors = [(0, 0), (-1, -1), (-3, 5), (7, -9), (-255, 255), (255, -255), (-300, 0), (0, 33), (-17, -16)]
    vectors += [tuple(int(value) for value in rng.integers(-40, 41, 2)) for _ in range(20)]
    for mv in vectors:
        for mb_y in range(2):
            for mb_x in range(3):
                got = link.predict(reference, mb_x, mb_y, mv)
                want = naive_prediction(reference, mb_x, mb_y, mv)
                for part, expected in zip(got, want):
                    assert part.dtype == np.uint8 and (part == expected).all(), (mv, mb_x, mb_y)
                top, left = 16 * mb_y + mv[1], 16 * mb_x + mv[0]
                assert (clamped(reference["Y"], top, left, 16) == got[0]).all()
                assert (clamped(reference["Cb"], 8 * mb_y + (mv[1] >> 1), 8 * mb_x + (mv[0] >> 1), 8)
                        == got[1]).all()


@pytest.mark.parametrize("mv", [(0, 0), (-1, 2), (-32768, 32767), (255, -255)])
def test_record_layout(rng, mv):
    source = records.make_frame_planes(48, 32, 1, rng, "random")
    reference = records.make_frame_planes(48, 32, 1, rng, "random")
    prediction = link.predict(reference, 2, 1, mv)
    colocated = link.predict(reference, 2, 1, (0, 0))
    record = link.make_link_record(source, prediction, colocated, 2, 1, False, mv)
    assert len(record.beats) == 73 and record.tlast_index == 72
    header = record.beats[0]
    assert records.parse_header(header) == (False, 2, 1)
    assert (header >> 64) & 0xFFFF == mv[0] & 0xFFFF and (header >> 80) & 0xFFFF == mv[1] & 0xFFFF
    assert records.parse_vector(header) == mv
    assert header >> 96 == 0 and (header >> 42) & ((1 << 22) - 1) == 0
    expected = [source["Y"][16:32, 32:48], source["Cb"][8:16, 16:24], source["Cr"][8:16, 16:24],
                *prediction, *colocated]
    beat = 1
    for part in expected:
        height = part.shape[0] if part.shape[1] == 16 else part.shape[0] // 2
        assert records.unpack_samples(record.beats[beat:beat + height], part.shape[1], part.shape[0]).tolist() \
            == part.tolist()
        beat += height
    assert beat == 73

    # whole-frame planes give the same record as the MB's own parts
    same = link.make_link_record(source, reference, reference, 2, 1, False, mv)
    parts = link.make_link_record(link.mb_parts(source, 2, 1), link.mb_parts(reference, 2, 1),
                                  link.mb_parts(reference, 2, 1), 2, 1, False, mv)
    assert same.beats == parts.beats


def test_intra_dc_predictor():
    from jv_model.link_intra import dc_value

    above = np.arange(8)
    beside = np.full(8, 200)
    assert dc_value(above, beside) == (28 + 1600 + 8) >> 4
    assert dc_value(above, None) == (28 + 4) >> 3
    assert dc_value(None, beside) == 200
    assert dc_value(None, None) == 128
