import heapq
import itertools

import pytest

from jv_model import huffman, libjpeg
from jv_model.decoder import decode_jpeg


def codes_of(table):
    return {symbol: format(table.code[symbol], f"0{table.length[symbol]}b") for symbol in table.huffval}


def assert_valid_code(table, alphabet, complete=True):
    codes = codes_of(table)
    assert sorted(codes) == sorted(alphabet)
    words = sorted(codes.values())
    for first, second in zip(words, words[1:]):
        assert not second.startswith(first), f"{first} is a prefix of {second}"
    assert all(len(word) <= 16 for word in words)
    assert not any(set(word) == {"1"} for word in words), "the all-ones code is used"
    if not complete:
        return
    kraft = sum(2.0 ** -len(word) for word in words)
    longest = max(len(word) for word in words)
    assert kraft + 2.0 ** -longest == pytest.approx(1.0), "the code with the reserved word is not complete"


def huffman_cost(weights):
    """Total weighted length of an unlimited Huffman code, and its depth."""
    heap = [(weight, index, 0) for index, weight in enumerate(weights)]
    heapq.heapify(heap)
    counter = itertools.count(len(weights))
    cost = 0
    while len(heap) > 1:
        first = heapq.heappop(heap)
        second = heapq.heappop(heap)
        cost += first[0] + second[0]
        heapq.heappush(heap, (first[0] + second[0], next(counter), max(first[2], second[2]) + 1))
    return cost, heap[0][2]


def coin_collector_cost(weights, limit):
    """Optimal length-limited cost by a plain package-merge on weights alone (independent of tie order)."""
    leaves = sorted(weights)
    current = list(leaves)
    for _ in range(limit - 1):
        packages = [current[2 * i] + current[2 * i + 1] for i in range(len(current) // 2)]
        current = sorted(leaves + packages)
    return sum(current[:2 * len(weights) - 2])


def test_first_codes_recurrence():
    bits = (0, 2, 1, 3, 3, 2) + (0,) * 10
    assert huffman.first_codes(bits)[:6] == [0, 0, 4, 10, 26, 58]


def test_default_codes_from_t81():
    default = huffman.DEFAULT_SET
    luma_dc = codes_of(default[huffman.TABLE_DC_LUMA])
    assert luma_dc[0] == "00" and luma_dc[5] == "110" and luma_dc[11] == "111111110"
    chroma_dc = codes_of(default[huffman.TABLE_DC_CHROMA])
    assert chroma_dc[0] == "00" and chroma_dc[2] == "10" and chroma_dc[11] == "11111111110"
    luma_ac = codes_of(default[huffman.TABLE_AC_LUMA])
    assert luma_ac[0x00] == "1010" and luma_ac[0x01] == "00" and luma_ac[0xF0] == "11111111001"
    assert luma_ac[0xFA] == "1111111111111110"
    chroma_ac = codes_of(default[huffman.TABLE_AC_CHROMA])
    assert chroma_ac[0x00] == "00" and chroma_ac[0xF0] == "1111111010"
    side = codes_of(default[huffman.TABLE_SIDE])
    assert all(side[symbol] == format(symbol, "07b") for symbol in range(64))
    for table_id, alphabet in enumerate(huffman.ALPHABETS):
        assert_valid_code(default[table_id], alphabet, complete=table_id != huffman.TABLE_SIDE)


def test_default_tables_equal_libjpeg_turbo(build_dir):
    """libjpeg-turbo's standard tables are those of T.81 Annex K."""
    sample = libjpeg.write_sample(build_dir, 24, 16, gray=False, restart_rows=0, name="annex_k")
    tables = decode_jpeg(sample).headers.huffman
    numbering = {(0, 0): huffman.TABLE_DC_LUMA, (1, 0): huffman.TABLE_AC_LUMA,
                 (0, 1): huffman.TABLE_DC_CHROMA, (1, 1): huffman.TABLE_AC_CHROMA}
    assert sorted(tables) == sorted(numbering)
    for key, table_id in numbering.items():
        bits, huffval = tables[key]
        assert bits == huffman.ANNEX_K_BITS[table_id]
        assert huffval == huffman.ANNEX_K_HUFFVAL[table_id]


def histogram_cases(rng):
    cases = {
        "empty": {},
        "one symbol": {0x00: 1000},
        "saturated": {symbol: (1 << 24) + 5 for symbol in range(0, 256, 3)},
        "fibonacci": {},
        "uniform": {symbol: 50 for symbol in range(256)},
    }
    first, second = 1, 1
    for symbol in huffman.AC_ALPHABET:
        cases["fibonacci"][symbol] = first
        first, second = second, min(first + second, (1 << 24) - 1)
    for index in range(20):
        scale = 10 ** rng.integers(0, 7)
        cases[f"random {index}"] = {symbol: int(rng.exponential(scale) ** rng.uniform(0.5, 2.5))
                                    for symbol in range(256)}
    return cases


def test_builder_codes(rng):
    """Prefix-free, at most 16 bits, the all-ones word unused, and optimal for the 16-bit limit."""
    limited = 0
    for name, histogram in histogram_cases(rng).items():
        for table_id, alphabet in enumerate(huffman.ALPHABETS):
            counts = {symbol: count for symbol, count in histogram.items() if symbol in alphabet}
            table, pseudo_length = huffman.build_table(counts, alphabet)
            assert_valid_code(table, alphabet)
            assert pseudo_length == max(table.length.values()), name
            assert sum(table.bits) == len(alphabet)
            assert list(table.huffval) == sorted(alphabet, key=lambda symbol: (table.length[symbol], symbol))
            weights = [min(counts.get(symbol, 0), (1 << 24) - 1) + 1 for symbol in alphabet]
            cost = sum(weight * table.length[symbol] for weight, symbol in zip(weights, alphabet))
            assert cost == coin_collector_cost(weights + [0], 16), f"{name} table {table_id}"
            unlimited, depth = huffman_cost(weights + [0])
            if depth <= 16:
                assert cost == unlimited, f"{name} table {table_id}"
            else:
                limited += 1
                assert cost > unlimited
    assert limited, "no case needed length limiting"


def test_builder_tie_order():
    """Equal weights: later symbols in the sorted order get the shorter codes, the pseudo-symbol the longest."""
    table, pseudo_length = huffman.build_table({}, huffman.DC_ALPHABET)
    assert table.bits[:4] == (0, 0, 3, 9)
    assert table.huffval == (9, 10, 11, 0, 1, 2, 3, 4, 5, 6, 7, 8)
    assert pseudo_length == 4
    assert table.code[9] == 0b000 and table.code[8] == 0b1110


def test_fallback_bound_of_default_set():
    default = huffman.DEFAULT_SET
    assert huffman.fallback_bound(default, [False]) == 48
    assert huffman.fallback_bound(default, [False, True, True]) == 144
    assert huffman.fallback_bound(default, [False, False, True, True]) == 192
    assert huffman.fallback_bound(default, [False] * 4 + [True] * 2) == 288
