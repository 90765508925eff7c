import numpy as np

from jv_model import dct


def random_tables(rng, count):
    tables = [[1] * 64, [255] * 64, list(range(1, 65)), list(range(255, 191, -1))]
    tables += [list(rng.integers(1, 256, 64)) for _ in range(count)]
    tables += [list(rng.integers(1, 9, 64)) for _ in range(count)]
    return tables


def extreme_blocks(rng):
    blocks = [np.zeros((8, 8)), np.full((8, 8), 255), np.full((8, 8), 128)]
    y, x = np.mgrid[0:8, 0:8]
    blocks.append(np.where((x + y) % 2, 255, 0))
    blocks.append(np.where(x < 4, 255, 0))
    blocks.append(np.where(y < 4, 0, 255))
    blocks.append(x * 32 + 3)
    for u in range(8):
        for v in range(8):
            basis = np.outer(np.cos((2 * y[:, 0] + 1) * v * np.pi / 16), np.cos((2 * x[0] + 1) * u * np.pi / 16))
            blocks.append(np.clip(np.rint(128 + 127 * basis), 0, 255))
            blocks.append(np.where(basis >= 0, 255, 0))
    blocks += list(rng.integers(0, 256, (200, 8, 8)))
    return [np.asarray(block, dtype=np.int64) for block in blocks]


def test_constants():
    assert np.all(dct.K[0] == 1 << 17)
    assert set(np.abs(dct.K[4]).tolist()) == {1 << 17}
    assert np.abs(dct.K).max() < 1 << 18
    for u in range(1, 8):
        for x in range(8):
            exact = (1 << 17) * np.sqrt(2) * np.cos((2 * x + 1) * u * np.pi / 16)
            assert abs(dct.K[u][x] - exact) <= 0.5


def test_reciprocal():
    assert dct.rcp(1) == 1 << 20
    assert dct.rcp(2) == 1 << 19
    for q in range(1, 256):
        value = dct.rcp(q)
        assert value < 1 << 21
        assert abs(value * q - (1 << 20)) <= q / 2


def test_zigzag_is_a_permutation():
    assert sorted(dct.ZIGZAG) == list(range(64))
    assert dct.ZIGZAG[:6] == (0, 1, 8, 16, 9, 2)
    assert dct.ZIGZAG[-4:] == (47, 55, 62, 63)


def test_dc_is_block_sum(rng):
    for block in extreme_blocks(rng):
        coefficients = dct.fdct_int_blocks(block)
        assert coefficients[0, 0] == 32 * int((block - 128).sum())


def test_intermediate_widths(rng):
    for block in extreme_blocks(rng):
        shifted = block - 128
        rows = (shifted @ dct.K.T + 256) >> 9
        assert np.abs(rows).max() < 1 << 19
        coefficients = dct.fdct_int_blocks(block)
        assert np.abs(coefficients).max() < 1 << 19


def test_quantized_range():
    for block in extreme_blocks(np.random.default_rng(7)):
        q = dct.quantize_blocks(dct.fdct_int_blocks(block), [1] * 64).reshape(64)
        assert abs(q[0]) <= 1024
        assert np.abs(q[1:]).max(initial=0) <= 1023


def test_against_double_precision(rng):
    """Quantized coefficients equal SciPy's double-precision DCT except within 1/64 of a rounding boundary."""
    checked = excluded = 0
    worst = 0.0
    for table in random_tables(rng, 12):
        for block in extreme_blocks(rng):
            exact = dct.fdct_double(block)
            worst = max(worst, float(np.abs(dct.fdct_int_blocks(block) / 256.0 - exact).max()))
            rounded, distance = dct.quantize_double(exact, table)
            quantized = dct.quantize_blocks(dct.fdct_int_blocks(block), table)
            clear = distance >= 1 / 64
            mismatch = (quantized != rounded) & clear
            assert not mismatch.any(), f"block {block.tolist()} table {table}: {np.argwhere(mismatch)}"
            checked += int(clear.sum())
            excluded += int((~clear).sum())
    assert worst < 0.012
    # about 2/64 of the quotients lie inside the excluded band
    assert excluded < checked / 20
