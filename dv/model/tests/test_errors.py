import copy

import numpy as np
import pytest

from jv_model import decoder, encoder, huffman, libjpeg, records
from jv_model.regs import EVENT_NAMES
from helpers import QT_ONES, assert_same_coefficients, desc, encode, expected_histogram, reencode_result


def assert_events(result, **expected):
    expected.setdefault("FRAME_DONE", 1)
    for name in EVENT_NAMES:
        assert result.events[name] == expected.get(name, 0), f"{name}: {result.events[name]}"


def with_fills(clean, fills):
    """Coefficients of a clean frame with fill MCUs at the given positions.

    A fill codes DC category 0 and EOB and leaves the predictors alone, so a
    decoder repeats the predicted DC in each of its blocks.
    """
    components = [plane for plane, _, _ in records.block_layout(clean.chroma)]
    changed = copy.copy(clean)
    changed.quantized = []
    for position, blocks in enumerate(clean.quantized):
        if position % clean.columns == 0:
            predictors = {"Y": 0, "Cb": 0, "Cr": 0}
        new_blocks = []
        for component, block in zip(components, blocks):
            if position in fills:
                block = np.zeros(64, dtype=np.int64)
                block[0] = predictors[component]
            predictors[component] = int(block[0])
            new_blocks.append(block)
        changed.quantized.append(new_blocks)
    return changed.coefficients()


def frame_setup(rng, chroma, width=64, height=48, kind="random"):
    planes = records.make_frame_planes(width, height, chroma, rng, kind)
    clean_records = records.frame_records(planes, chroma, width, height)
    frame = desc(width, height, chroma, rows_per_slice=2)
    clean = encoder.Encoder().encode_frame(frame, QT_ONES, clean_records)
    return frame, clean_records, clean


def check_decodes(build_dir, result, expected):
    assert_same_coefficients(decoder.decode_coefficients(result.jpeg), expected, "model decoder")
    assert_same_coefficients(libjpeg.read_coefficients(result.jpeg, build_dir), expected, "libjpeg-turbo")
    assert [data for _, data in result.packets[1:]] == reencode_result(result, 2)


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
def test_record_errors(build_dir, rng, chroma):
    frame, clean_records, clean = frame_setup(rng, chroma)
    total = len(clean_records)
    columns = clean.columns
    sent = list(clean_records[:3])
    sent.append(records.short(clean_records[3], 2))
    sent.append(clean_records[4])
    sent.append(records.overlong(clean_records[5], 3))
    sent.append(clean_records[6])
    # 7 and 8 skipped, 9 ahead and short
    sent.append(records.short(clean_records[9], 1))
    sent.append(clean_records[10])
    sent.append(clean_records[2])
    sent.append(records.record_at(clean_records[11], columns + 1, 0))
    sent.append(records.record_at(clean_records[11], 0, clean.rows))
    sent += clean_records[11:]
    sent.append(clean_records[4])
    sent.append(records.short(clean_records[4], 1))
    result = encoder.Encoder().encode_frame(frame, QT_ONES, sent)
    assert_events(result, SHORT_REC=2, LONG_REC=1, ORDER=4, EXTRA_REC=2)
    assert [index for index, kind in enumerate(result.mcu_kinds) if kind == "fill"] == [3, 5, 7, 8, 9]
    assert len(result.mcu_kinds) == total
    check_decodes(build_dir, result, with_fills(clean, {3, 5, 7, 8, 9}))


@pytest.mark.parametrize("chroma", [0, 1])
def test_lost_tlast_swallows_the_next_record(build_dir, rng, chroma):
    frame, clean_records, clean = frame_setup(rng, chroma)
    sent = list(clean_records)
    sent[4] = records.drop_tlast(sent[4])
    result = encoder.Encoder().encode_frame(frame, QT_ONES, sent)
    # record 4 runs on through record 5 (overlong), so 6 arrives ahead of position 5
    assert_events(result, LONG_REC=1, ORDER=1)
    check_decodes(build_dir, result, with_fills(clean, {4, 5}))


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
@pytest.mark.parametrize("where", ["first", "middle", "last"])
def test_cut_short(build_dir, rng, chroma, where):
    frame, clean_records, clean = frame_setup(rng, chroma)
    cut = {"first": 1, "middle": len(clean_records) // 2 + 1, "last": len(clean_records) - 1}[where]
    result = encoder.Encoder().encode_frame(frame, QT_ONES, clean_records[:cut])
    assert_events(result, CUT_SHORT=1)
    assert result.jpeg.endswith(b"\xff\xd9")
    assert len(result.packets) == len(clean.packets)
    check_decodes(build_dir, result, with_fills(clean, set(range(cut, len(clean_records)))))


def test_sof_record_out_of_place(build_dir, rng):
    frame, clean_records, clean = frame_setup(rng, 0)
    ahead = [records.record_at(clean_records[2], 2, 0, sof=True)] + clean_records[3:]
    result = encoder.Encoder().encode_frame(frame, QT_ONES, ahead)
    assert_events(result, ORDER=1)
    check_decodes(build_dir, result, with_fills(clean, {0, 1}))

    # the start record is discarded, then record 1 is ahead of position 0
    outside = [records.record_at(clean_records[0], 0, 100, sof=True)] + clean_records[1:]
    result = encoder.Encoder().encode_frame(frame, QT_ONES, outside)
    assert_events(result, ORDER=2)
    check_decodes(build_dir, result, with_fills(clean, {0}))


def test_next_frame_records_are_refused(rng):
    frame, clean_records, _ = frame_setup(rng, 0)
    with pytest.raises(ValueError):
        encoder.Encoder().encode_frame(frame, QT_ONES, clean_records + clean_records[:1])
    with pytest.raises(ValueError):
        encoder.Encoder().encode_frame(frame, QT_ONES, clean_records[1:])


def test_leading_records_are_discarded(rng):
    _, clean_records, _ = frame_setup(rng, 0)
    events = encoder.Encoder().discard_leading(clean_records[1:4])
    assert events["EXTRA_REC"] == 3 and sum(events.values()) == 3


@pytest.mark.parametrize("frame_fields", [
    {"width": 0}, {"height": 0}, {"width": 4097}, {"height": 2177}, {"rows_per_slice": 0},
])
def test_rejected_frames(rng, frame_fields):
    frame, clean_records, _ = frame_setup(rng, 1)
    frame.update(frame_fields)
    state = encoder.Encoder()
    result = state.encode_frame(frame, QT_ONES, clean_records)
    assert result.rejected and result.packets == []
    assert_events(result, REJECT=1, EXTRA_REC=len(clean_records), FRAME_DONE=0)
    assert result.fb_bound == 288
    assert state.next_frame_num == 1
    follow = state.encode_frame(desc(64, 48, 1), QT_ONES, clean_records)
    assert follow.frame_num == 1 and not follow.rejected


def test_largest_size_is_accepted():
    result = encoder.FrameResult(0)
    state = encoder.Encoder()
    frame = encoder.FrameDesc.from_dict(desc(4096, 2176, 1, rows_per_slice=1023))
    assert state.check_frame(frame, result) is None
    frame.width = 4097
    assert state.check_frame(frame, result) == "size"


def fallback_bound_by_hand(table_set, chroma):
    total = 0
    for is_chroma in records.block_is_chroma(chroma):
        dc, ac = (table_set[2], table_set[3]) if is_chroma else (table_set[0], table_set[1])
        total += max(dc.length[c] + c for c in range(12)) + ac.length[0]
    return total + 8 * -(-total // 8)


@pytest.mark.parametrize("skew", ["long codes", "short codes"])
def test_budget_check_uses_the_larger_bound(rng, skew):
    """The frame-start check takes the larger F of the current and the default set."""
    histogram = [dict() for _ in range(5)]
    if skew == "long codes":
        histogram[0] = {0: 1 << 20}
        histogram[1] = {0x01: 1 << 20, 0x11: 1 << 19}
        histogram[2] = {0: 1 << 20}
        histogram[3] = {0x01: 1 << 20}
    else:
        histogram[0] = {category: 1000 for category in range(12)}
        histogram[1] = {0x00: 1 << 20}
        histogram[2] = {category: 1000 for category in range(12)}
        histogram[3] = {0x00: 1 << 20}
    width, height, chroma = 48, 64, 1
    frame, clean_records, _ = frame_setup(rng, chroma, width, height)
    for offset, rejected in ((0, False), (-1, True)):
        state = encoder.Encoder()
        state.pending = huffman.build_set(histogram, "half0")
        probe = state.encode_frame(dict(frame, adapt=True, budget=0), QT_ONES, clean_records)
        assert probe.table_set.name == "half0", "a pending set is installed at a rejected ADAPT frame start"
        assert probe.fb_current == fallback_bound_by_hand(probe.table_set, chroma)
        assert probe.fb_default == 288
        if skew == "long codes":
            assert probe.fb_current > probe.fb_default
        else:
            assert probe.fb_current < probe.fb_default
        limit = 31 * 2 + 2 * 3 * max(probe.fb_current, probe.fb_default)
        state = encoder.Encoder()
        state.pending = probe.table_set
        result = state.encode_frame(dict(frame, adapt=True, budget=limit + offset), QT_ONES, clean_records)
        assert result.rejected == rejected
        assert result.fb_bound == max(probe.fb_current, probe.fb_default)


def prepare_built_set(rng, chroma):
    """An encoder whose next ADAPT frame installs a set built from real content."""
    state = encoder.Encoder()
    encode(64, 48, chroma, rng, "random", encoder_state=state, adapt=True)
    return state


@pytest.mark.parametrize("table", [0, 1, 2, 3])
@pytest.mark.parametrize("pick", ["most common", "least common"])
def test_parity_error(build_dir, rng, table, pick):
    chroma = 1
    state = prepare_built_set(rng, chroma)
    frame, clean_records, _ = frame_setup(rng, chroma, 64, 64, "smooth")
    frame["adapt"] = True
    dry = copy.deepcopy(state).encode_frame(frame, QT_ONES, clean_records)
    used = expected_histogram(dry.coefficients(), chroma)[table].most_common()
    symbol = used[0][0] if pick == "most common" else used[-1][0]
    result = state.encode_frame(frame, QT_ONES, clean_records, parity_fail=(table, symbol))
    assert result.table_set.name == "half0" and result.aborted

    assert result.events["PARITY"] == 1 and result.events["FRAME_DONE"] == 0
    assert result.events["BUILD_DONE"] == 1
    failing = result.abort_position
    slice_index = failing // (2 * result.columns)
    assert len(result.packets) == 2 + slice_index
    assert [packet[0] for packet in result.packets] == [packet[0] for packet in dry.packets[:2 + slice_index]]
    assert result.packets[:-1] == dry.packets[:1 + slice_index]
    aborted = result.packets[-1][1]
    assert aborted.endswith(b"\xff\xd9")
    kept = aborted[:-2]
    assert dry.packets[1 + slice_index][1].startswith(kept[:-2])
    assert result.slice_bits == dry.slice_bits[:slice_index]

    # records after the failing MCU are discarded unless they reached the intake first
    after = len(clean_records) - failing - 1
    assert result.events["EXTRA_REC"] == after
    assert result.event_range("EXTRA_REC") == (0, after)

    with pytest.raises(decoder.JpegError):
        decoder.decode_coefficients(result.jpeg)
    with pytest.raises(ValueError):
        libjpeg.read_coefficients(result.jpeg, build_dir)

    # the next frame starts with the default set and the set built from the aborted frame is dropped
    assert state.parity_pending and state.set_pending
    following = state.encode_frame(frame, QT_ONES, clean_records)
    assert following.table_set.name == "default" and following.events["PARITY"] == 0
    # with the default set current, the build goes to the half that the aborted frame's build did not write
    assert state.set_pending and state.pending.name == "half0"
    again = state.encode_frame(frame, QT_ONES, clean_records)
    assert again.table_set.name == "half0"
    assert_same_coefficients(libjpeg.read_coefficients(again.jpeg, build_dir), again.coefficients())


def test_parity_error_without_adapt_keeps_pending_rule(rng):
    state = prepare_built_set(rng, 1)
    frame, clean_records, _ = frame_setup(rng, 1, 32, 32, "smooth")
    state.encode_frame(dict(frame, adapt=True), QT_ONES, clean_records)
    discarded = state.pending.name
    result = state.encode_frame(frame, QT_ONES, clean_records, parity_fail=(1, 0x00))
    assert result.aborted and result.table_set.name == "half0" and result.events["BUILD_DONE"] == 0
    assert state.set_pending
    following = state.encode_frame(dict(frame, adapt=True), QT_ONES, clean_records)
    assert following.table_set.name == "default"
    assert state.pending.name != discarded, "a build after the frame start replaces the default set"


def test_parity_needs_a_built_set(rng):
    frame, clean_records, _ = frame_setup(rng, 0)
    with pytest.raises(ValueError):
        encoder.Encoder().encode_frame(frame, QT_ONES, clean_records, parity_fail=(1, 0))


def test_parity_on_an_unused_symbol_changes_nothing(rng):
    state = prepare_built_set(rng, 0)
    frame, clean_records, _ = frame_setup(rng, 0, 16, 8)
    frame["adapt"] = True
    flat = [records.Record(record.mcu_x, record.mcu_y, record.sof,
                           [record.beats[0]] + [int.from_bytes(bytes([128] * 16), "little")] * 4, 4)
            for record in clean_records]
    result = state.encode_frame(frame, QT_ONES, flat, parity_fail=(1, 0xFA))
    assert not result.aborted and result.events["PARITY"] == 0 and result.events["FRAME_DONE"] == 1
