"""Link frame-start check, fallback bound and rate guard."""

import copy

import numpy as np
import pytest

from jv_model import encoder, huffman, link, records
from jv_model.link_decoder import LinkDecoder
from jv_model.regs import EVENT_NAMES
from test_link_sequences import Sequence, check_frame, link_banks, link_desc


def annex_k_lengths(table):
    """Code length of each symbol of a T.81 Annex K table, read from BITS and HUFFVAL."""
    lengths = {}
    position = 0
    for length, count in enumerate(huffman.ANNEX_K_BITS[table], start=1):
        for symbol in huffman.ANNEX_K_HUFFVAL[table][position:position + count]:
            lengths[symbol] = length
        position += count
    return lengths


def default_bound():
    """F of the default set: type 3 in 7 bits, then the worst DC and EOB of four luma and two chroma blocks."""
    luma_dc, luma_ac = annex_k_lengths(0), annex_k_lengths(1)
    chroma_dc, chroma_ac = annex_k_lengths(2), annex_k_lengths(3)
    luma = max(luma_dc[c] + c for c in range(12)) + luma_ac[0x00]
    chroma = max(chroma_dc[c] + c for c in range(12)) + chroma_ac[0x00]
    return 7 + 4 * luma + 2 * chroma


def random_frame(rng, width, height, reference=None):
    planes = records.make_frame_planes(width, height, 1, rng, "random")
    return planes, link.frame_records(planes, reference)


def limit(width, height, rows_per_slice, bound):
    columns, rows = -(-width // 16), -(-height // 16)
    return 135 + min(rows_per_slice, rows) * columns * bound


def assert_rejected(result, record_count):
    assert result.rejected and not result.packets
    for name in EVENT_NAMES:
        expected = {"REJECT": 1, "EXTRA_REC": record_count}.get(name, 0)
        assert result.events[name] == expected, name


def test_default_bound():
    assert link.fallback_bound(huffman.DEFAULT_SET) == default_bound() == 151


@pytest.mark.parametrize("rows_per_slice", [1, 2, 5])
def test_budget_at_the_limit_forces_fallback_from_the_first_mb(rng, rows_per_slice):
    width, height = 64, 48
    planes, frame_records = random_frame(rng, width, height)
    budget = limit(width, height, rows_per_slice, 151)
    frame = link_desc(width, height, rows_per_slice, budget=budget)
    result = encoder.Encoder().encode_frame(frame, link_banks(rng), frame_records)
    assert not result.rejected and result.fb_bound == 151
    assert result.mcu_kinds == ["fallback"] * 12
    assert result.events["FALLBACK"] == 12 and result.fallback_mcus[0] == (0, 0)
    assert all(decision.allowed == (3,) for decision in result.decisions)
    check_frame(result, frame, LinkDecoder(), planes, None, {"types": set(), "modes": set()})


def test_budget_one_bit_below_the_limit_is_rejected(rng):
    width, height, rows_per_slice = 48, 40, 2
    state = encoder.Encoder()
    planes, frame_records = random_frame(rng, width, height)
    banks = link_banks(rng)
    at_limit = limit(width, height, rows_per_slice, 151)

    result = state.encode_frame(link_desc(width, height, rows_per_slice, budget=at_limit - 1), banks, frame_records)
    assert_rejected(result, len(frame_records))
    assert result.fb_bound == 151 and state.intra_req and not state.ref_written

    frame = link_desc(width, height, rows_per_slice, budget=at_limit)
    result = state.encode_frame(frame, banks, frame_records)
    assert not result.rejected and result.intra_frame and result.frame_num == 1
    check_frame(result, frame, LinkDecoder(), planes, None, {"types": set(), "modes": set()})


def test_limit_uses_the_larger_bound_of_current_and_default(rng):
    """After a build from skewed counts the current set's F differs from the default's."""
    width, height, rows_per_slice = 64, 32, 1
    state = encoder.Encoder()
    decoder = LinkDecoder()
    banks = link_banks(rng)
    planes, frame_records = random_frame(rng, width, height)
    first = link_desc(width, height, rows_per_slice, adapt=True)
    check_frame(state.encode_frame(first, banks, frame_records), first, decoder, planes, None,
                {"types": set(), "modes": set()})
    current = link.fallback_bound(state.pending)
    assert current != 151
    bound = max(current, 151)
    at_limit = limit(width, height, rows_per_slice, bound)

    reference = decoder.reference
    planes, frame_records = random_frame(rng, width, height, reference)
    probe = copy.deepcopy(state)
    result = probe.encode_frame(link_desc(width, height, rows_per_slice, at_limit - 1, adapt=True), banks,
                                frame_records)
    assert_rejected(result, len(frame_records))
    assert (result.fb_current, result.fb_default, result.fb_bound) == (current, 151, bound)

    frame = link_desc(width, height, rows_per_slice, at_limit, adapt=True)
    result = state.encode_frame(frame, banks, frame_records)
    assert not result.rejected and result.set_id == 1 and result.fb_bound == bound
    assert result.lengths_carried and not result.intra_frame
    check_frame(result, frame, decoder, planes, reference, {"types": set(), "modes": set()})


@pytest.mark.parametrize("table, index", [(0, 0), (0, 63), (1, 17)])
def test_quantization_entry_of_one_is_rejected(rng, table, index):
    width, height = 32, 32
    banks = link_banks(rng)
    banks[1][table][index] = 1
    _, frame_records = random_frame(rng, width, height)
    state = encoder.Encoder()
    assert_rejected(state.encode_frame(link_desc(width, height, qbank=1), banks, frame_records), len(frame_records))
    result = state.encode_frame(link_desc(width, height, qbank=0), banks, frame_records)
    assert not result.rejected and result.intra_frame


@pytest.mark.parametrize("field, value", [
    ("chroma", 0), ("chroma", 2), ("chroma", 3), ("width", 0), ("width", 4097), ("height", 0),
    ("height", 2177), ("rows_per_slice", 0),
])
def test_descriptor_reasons(rng, field, value):
    _, frame_records = random_frame(rng, 32, 16)
    frame = dict(link_desc(32, 16), **{field: value})
    assert_rejected(encoder.Encoder().encode_frame(frame, link_banks(rng), frame_records), len(frame_records))


def test_largest_size_is_accepted():
    planes = {"Y": np.full((16, 16), 90, np.uint8), "Cb": np.full((8, 8), 100, np.uint8),
              "Cr": np.full((8, 8), 110, np.uint8)}
    record = link.make_link_record(planes, planes, planes, 0, 0, True, (0, 0))
    frame = link_desc(4096, 2176, rows_per_slice=1023)
    state = encoder.Encoder()
    probe = copy.deepcopy(state)
    result = probe.encode_frame(dict(frame, budget=limit(4096, 2176, 1023, 151) - 1), [[[2] * 64] * 2] * 2,
                                [record])
    assert result.rejected
    result = state.encode_frame(dict(frame, budget=limit(4096, 2176, 1023, 151)), [[[2] * 64] * 2] * 2, [record])
    assert not result.rejected and result.events["CUT_SHORT"] == 1
    assert result.mcu_kinds.count("drop") == 256 * 136 - 1
    assert [(outcome.kind, outcome.coded) for outcome in result.slices] == [("ended", 1)]


@pytest.mark.parametrize("rows_per_slice", [1, 2, 3])
def test_no_slice_exceeds_its_budget(rng, rows_per_slice):
    """P frames at budgets from the limit up to about the unguarded size."""
    columns, rows = 5, 4
    width, height = 16 * columns, 16 * rows
    banks = link_banks(rng)
    state = encoder.Encoder()
    decoder = LinkDecoder()
    content = Sequence(rng, columns, rows)
    kinds = set()
    fallbacks = 0
    for index, step in enumerate([(0, 0), (2, 0), (0, 2), (-2, 0), (2, 2), (4, 0), (0, -4), (-2, 2)]):
        source, vectors = content.next_source(step, cut=(index % columns, index % rows) if index else None)
        reference = decoder.reference
        frame_records = link.frame_records(source, reference, vectors)
        free = link_desc(width, height, rows_per_slice, adapt=index % 3 == 1, weight=int(rng.integers(0, 300)))
        unguarded = copy.deepcopy(state).encode_frame(free, banks, frame_records)
        low = limit(width, height, rows_per_slice, unguarded.fb_bound)
        largest = max(8 * len(data) for data in unguarded.link_packets[1:])
        frame = dict(free, budget=int(rng.integers(low, max(low + 1, largest))))
        result = state.encode_frame(frame, banks, frame_records)
        check_frame(result, frame, decoder, source, reference, {"types": kinds, "modes": set()})
        fallbacks += result.events["FALLBACK"]
    assert fallbacks and {"skip", "inter", "intra"} <= kinds
