"""Reference map, region checks and the errors of the link mode, worked by hand on small frames."""

import copy
import zlib

import numpy as np
import pytest

from jv_model import encoder, huffman, link, records, regs
from jv_model.link_decoder import LinkDecoder, LinkError
from helpers import desc as jpeg_desc
from test_link_sequences import Sequence, link_banks, link_desc

COLUMNS, ROWS = 3, 4


def parsed(x, y, beats=link.RECORD_BEATS, sof=False):
    """A record as the intake parses it, of any length; its samples are 0."""
    return records.ParsedRecord(sof, x, y, [records.header_beat(x, y, sof)] + [0] * (beats - 1))


def at(*positions, columns=COLUMNS):
    return [parsed(position % columns, position // columns, sof=position == 0) for position in positions]


def intake(stream, rows_per_slice=1):
    return link.link_intake(stream, COLUMNS, ROWS, rows_per_slice)


def event_counts(result):
    return {name: count for name, count in result.events.items() if count}


# record intake, 3 columns by 4 rows, one row per slice: slices 0-2, 3-5, 6-8, 9-11

def test_short_record_at_the_first_mb_of_a_slice():
    # slice 1 ends before its first MB, and the rest of its records are discarded silently
    result = intake(at(0, 1, 2) + [parsed(0, 1, 40)] + at(4, 5, 6, 7, 8, 9, 10, 11))
    assert result.coded == [3, 0, 3, 3]
    assert event_counts(result) == {"SHORT_REC": 1}
    assert sorted(result.blocks) == [0, 1, 2, 6, 7, 8, 9, 10, 11]


def test_overlong_record_mid_slice():
    result = intake(at(0, 1, 2, 3) + [parsed(1, 1, link.RECORD_BEATS + 3)] + at(5, 6, 7, 8, 9, 10, 11))
    assert result.coded == [3, 1, 3, 3]
    assert event_counts(result) == {"LONG_REC": 1}


def test_short_record_at_the_last_mb_of_a_slice_and_of_the_frame():
    result = intake(at(0, 1, 2, 3, 4) + [parsed(2, 1, 2)] + at(6, 7, 8, 9, 10) + [parsed(2, 3, 72)])
    assert result.coded == [3, 2, 3, 2]
    assert event_counts(result) == {"SHORT_REC": 2}
    assert not result.cut_short


def test_record_ahead_inside_its_slice():
    # 5 ends slice 1 after MB 3 and is discarded; the late 4 lies at or after the end
    result = intake(at(0, 1, 2, 3, 5, 4, 6, 7, 8, 9, 10, 11))
    assert result.coded == [3, 1, 3, 3]
    assert event_counts(result) == {"ORDER": 1}
    assert 5 not in result.blocks and 4 not in result.blocks


def test_record_ahead_onto_the_first_mb_of_the_next_slice():
    result = intake(at(0, 1, 2, 3, 6, 7, 8, 9, 10, 11))
    assert result.coded == [3, 1, 3, 3]
    assert event_counts(result) == {"ORDER": 1}


def test_record_ahead_across_two_boundaries_onto_a_later_mb():
    # slice 0 ends after MB 0, slices 1 and 2 are empty and 7 is discarded; 8 is one of the rest of slice 2
    result = intake(at(0, 7, 8, 9, 10, 11))
    assert result.coded == [1, 0, 0, 3]
    assert event_counts(result) == {"ORDER": 1}


def test_record_ahead_across_two_boundaries_onto_a_first_mb():
    result = intake(at(0, 1, 9, 10, 11))
    assert result.coded == [2, 0, 0, 3]
    assert event_counts(result) == {"ORDER": 1}


def test_short_record_ahead_onto_a_first_mb():
    result = intake(at(0, 1, 2) + [parsed(0, 2, 30)] + at(9, 10, 11))
    assert result.coded == [3, 0, 0, 3]
    assert event_counts(result) == {"ORDER": 1, "SHORT_REC": 1}


def test_records_behind_and_outside():
    stream = at(0, 1, 2, 3, 4, 1) + [parsed(3, 0), parsed(0, 4), parsed(1023, 1023)] + at(5, 6, 7, 8, 9, 10, 11)
    result = intake(stream)
    assert result.coded == [3, 3, 3, 3]
    assert event_counts(result) == {"ORDER": 4}


def test_record_behind_the_position_where_a_slice_ended():
    # slice 1 ended at 4, so 2 is an ordinary record behind P while 5 and 4 belong to the ended slice
    result = intake(at(0, 1, 2, 3) + [parsed(1, 1, 10)] + at(2, 5, 4, 6, 7, 8, 9, 10, 11))
    assert result.coded == [3, 1, 3, 3]
    assert event_counts(result) == {"SHORT_REC": 1, "ORDER": 1}


def test_record_after_the_last_slice_ended_early():
    # the frame has no position left, so the rest of its last slice follows its last position
    result = intake(at(0, 1, 2, 3, 4, 5, 6, 7, 8, 9) + [parsed(1, 3, 5)] + at(11))
    assert result.coded == [3, 3, 3, 1]
    assert event_counts(result) == {"SHORT_REC": 1, "EXTRA_REC": 1}


@pytest.mark.parametrize("kept, coded", [(5, [3, 2, 0, 0]), (6, [3, 3, 0, 0]), (1, [1, 0, 0, 0])])
def test_cut_short(kept, coded):
    result = intake(at(*range(kept)))
    assert result.cut_short and result.coded == coded
    assert event_counts(result) == {"CUT_SHORT": 1}


def test_two_rows_per_slice():
    # slices 0-5 and 6-11: 4 ahead of 2 ends slice 0 after MB 1 and is discarded
    result = intake(at(0, 1, 4, 2, 3, 5, 6, 7, 8, 9, 10, 11), rows_per_slice=2)
    assert result.coded == [2, 6]
    assert event_counts(result) == {"ORDER": 1}


# region checks

@pytest.mark.parametrize("mb_y, mv_y, rows", [
    (0, -40, [0]), (3, 40, [3]), (1, 16, [2]), (1, 17, [2, 3]), (1, -1, [0, 1]), (1, 0, [1]),
    (1, -16, [0]), (1, -17, [0]), (2, -32, [0]), (2, -33, [0]), (0, 33, [2, 3]), (3, -17, [1, 2]),
    (0, 200, [3]), (3, -200, [0]), (2, 15, [2, 3]),
])
def test_region_rows(mb_y, mv_y, rows):
    assert list(link.region_rows(mb_y, mv_y, ROWS)) == rows


def test_region_checks_against_the_map():
    valid = [True, False, True, True]
    assert link.region_checks(valid, 1, (0, 0), ROWS) == (False, False)
    assert link.region_checks(valid, 1, (5, 16), ROWS) == (False, True)
    assert link.region_checks(valid, 0, (0, 0), ROWS) == (True, True)
    assert link.region_checks(valid, 0, (0, 1), ROWS) == (True, False)
    assert link.region_checks(valid, 0, (-300, -40), ROWS) == (True, True)
    assert link.region_checks(valid, 3, (70, -17), ROWS) == (True, False)
    assert link.region_checks(valid, 3, (0, -16), ROWS) == (True, True)
    assert link.region_checks(valid, 2, (0, -32), ROWS) == (True, True)
    assert link.region_checks(valid, 2, (0, -17), ROWS) == (True, False)


# frames

class Frames:
    """An encoder and a decoder on a 3x4 MB frame whose content only moves where asked."""

    def __init__(self, rng, rows_per_slice=1):
        self.rng = rng
        self.state = encoder.Encoder()
        self.decoder = LinkDecoder()
        self.banks = link_banks(rng)
        self.rows_per_slice = rows_per_slice
        self.content = Sequence(rng, COLUMNS, ROWS, still_columns=COLUMNS)

    def desc(self, **fields):
        fields.setdefault("weight", 400)
        fields.setdefault("range_x", 64)
        fields.setdefault("range_y", 64)
        return link_desc(16 * COLUMNS, 16 * ROWS, self.rows_per_slice, **fields)

    def records(self, source=None, vectors=None):
        if source is None:
            source, _ = self.content.next_source((0, 0))
        return link.frame_records(source, self.decoder.reference, vectors)

    def still(self):
        """Records whose source is the decoder's reference, so skip costs no distortion."""
        return self.records(copy.deepcopy(self.decoder.reference))

    def encode(self, frame_records, decode=True, **kwargs):
        fields = {key: kwargs.pop(key) for key in list(kwargs) if key not in ("parity_fail", "default_from",
                                                                              "lost_rows")}
        result = self.state.encode_frame(self.desc(**fields), self.banks, frame_records, **kwargs)
        if decode and not result.rejected and not result.aborted:
            self.decoder.decode_frame(result.packets, partial=True)
        return result


def kinds(result, row):
    return [decision.type_name for decision in result.decisions[COLUMNS * row:COLUMNS * (row + 1)]]


def test_map_after_reset_is_invalid_and_nothing_is_pending():
    state = encoder.Encoder()
    assert state.ref_valid == [False] * 136 and not state.pending_rows


def test_write_error_rows_leave_the_map_for_one_frame(rng):
    frames = Frames(rng)
    first = frames.encode(frames.records(), lost_rows=[1])
    assert first.intra_frame and first.ref_valid == [True] * 136
    assert frames.state.pending_rows == {1}

    second = frames.encode(frames.still())
    assert second.ref_valid[:4] == [True, False, True, True]
    assert kinds(second, 0) == kinds(second, 2) == kinds(second, 3) == ["skip"] * 3
    for decision in second.decisions[COLUMNS:2 * COLUMNS]:
        assert not decision.skip_ok and not decision.inter_ok
        assert set(decision.costs) == {link.MB_INTRA, link.MB_FALLBACK}

    third = frames.encode(frames.still())
    assert third.ref_valid == [True] * 136
    assert all(kind == "skip" for kind in third.mcu_kinds)


def test_vectors_into_an_invalid_row(rng):
    frames = Frames(rng)
    frames.encode(frames.records(), lost_rows=[2])
    vectors = {(0, 0): (0, 17), (1, 0): (0, 16), (2, 0): (3, 0), (0, 3): (0, -16), (1, 3): (0, -1),
               (2, 3): (-40, 40), (0, 1): (0, 1), (1, 1): (0, -40), (2, 1): (60, 0)}
    result = frames.encode(frames.records(copy.deepcopy(frames.decoder.reference), vectors))
    inter = {(decision.x, decision.y): link.MB_INTER in decision.costs for decision in result.decisions}
    assert inter[(0, 0)] is False and inter[(1, 0)] is True and inter[(2, 0)] is True
    assert inter[(0, 3)] is False and inter[(1, 3)] is False and inter[(2, 3)] is True
    assert inter[(0, 1)] is False and inter[(1, 1)] is True and inter[(2, 1)] is True
    assert all(not decision.skip_ok for decision in result.decisions[2 * COLUMNS:3 * COLUMNS])
    assert all(decision.skip_ok for decision in result.decisions[3 * COLUMNS:])


def test_jpeg_and_rejected_frames_keep_pending_rows_and_map(rng):
    frames = Frames(rng)
    frames.encode(frames.records(), lost_rows=[0, 3])
    planes = records.make_frame_planes(32, 16, 1, rng, "random")
    frames.state.encode_frame(jpeg_desc(32, 16, 1), [[[1] * 64] * 2] * 2, records.frame_records(planes, 1, 32, 16))
    assert frames.encode(frames.still(), budget=10).rejected
    assert frames.state.pending_rows == {0, 3}
    result = frames.encode(frames.still())
    assert result.ref_valid[:4] == [False, True, True, False]
    assert kinds(result, 1) == kinds(result, 2) == ["skip"] * 3
    assert "skip" not in kinds(result, 0) + kinds(result, 3)


def test_an_ended_slice_marks_its_rows_and_skips_its_rest(rng):
    frames = Frames(rng, rows_per_slice=2)
    frames.encode(frames.records())
    clean = frames.still()
    damaged = clean[:2] + [records.short(clean[2], 30)] + clean[3:]
    probe = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, clean)
    result = frames.encode(damaged)

    # slice 0 (MBs 0 to 5) keeps MBs 0 and 1, slice 1 is whole
    assert [(outcome.kind, outcome.coded) for outcome in result.slices] == [("ended", 2), ("whole", 6)]
    assert result.marked_rows == [0, 1] and frames.state.pending_rows == {0, 1}
    assert result.written == [True, True] + [False] * 4 + [True] * 6
    assert result.mcu_kinds[2:6] == ["drop"] * 4 and result.mcu_bits[2:6] == [0] * 4
    assert result.slice_bits == [sum(probe.mcu_bits[:2]), sum(probe.mcu_bits[6:])]
    assert result.events["SHORT_REC"] == 1 and result.events["FRAME_DONE"] == 1
    assert result.packets[2] == probe.packets[2]
    assert result.packets[1][1] == slice_prefix(probe.packets[1][1], sum(probe.mcu_bits[:2]))
    assert [address for address, _ in link.reference_writes(result, frames.desc())] == \
        [address for address, _ in link.reference_writes(probe, frames.desc())][:4] + \
        [address for address, _ in link.reference_writes(probe, frames.desc())][12:]

    decoded = frames.decoder.slices
    assert [(item.end, item.mbs) for item in decoded] == [("ended", 2), ("whole", 6)]
    assert frames.decoder.decoded == result.written
    assert_decoded_match(frames.decoder, result)

    after = frames.encode(frames.still())
    assert after.ref_valid[:4] == [False, False, True, True]
    assert "skip" not in kinds(after, 0) + kinds(after, 1)
    assert kinds(after, 2) == kinds(after, 3) == ["skip"] * 3


def assert_decoded_match(decoder, result):
    """Every MB that the decoder decoded equals the encoder's reconstruction."""
    for position, decoded in enumerate(decoder.decoded):
        if decoded:
            mb_y, mb_x = divmod(position, COLUMNS)
            for got, want in zip(link.mb_parts(decoder.reference, mb_x, mb_y),
                                 link.mb_parts(result.reconstruction, mb_x, mb_y)):
                assert (got == want).all(), f"MB ({mb_x}, {mb_y})"


def slice_prefix(packet, bits):
    """A slice packet holding only the first bits of another's MB data, padded with ones."""
    data = np.unpackbits(np.frombuffer(packet[8:-8], dtype=np.uint8))[:bits]
    data = np.concatenate([data, np.ones(-bits % 8, dtype=np.uint8)])
    body = packet[:8] + np.packbits(data).tobytes() + (len(data) // 8).to_bytes(4, "big")
    return body + zlib.crc32(body).to_bytes(4, "big")


def test_empty_slices_and_a_cut_frame(rng):
    frames = Frames(rng)
    frames.encode(frames.records())
    clean = frames.still()
    result = frames.encode(clean[:1] + clean[7:8] + clean[8:10])
    # slice 0 ends after MB 0, slices 1 and 2 are empty, 7 is discarded, 8 follows the ended slice,
    # 9 starts slice 3 and the frame is cut after it
    assert [(outcome.kind, outcome.coded) for outcome in result.slices] == \
        [("ended", 1), ("empty", 0), ("empty", 0), ("ended", 1)]
    assert event_counts(result) == {"ORDER": 1, "CUT_SHORT": 1, "FRAME_DONE": 1}
    assert result.marked_rows == [0, 1, 2, 3]
    for index in (1, 2):
        tuser_value, packet = result.packets[1 + index]
        assert tuser_value == 3 | (result.frame_num << 4) | (index << 20)
        body = b"\x4a\x56\x01" + result.frame_num.to_bytes(2, "big") + index.to_bytes(2, "big") + b"\x00" + \
            bytes(4)
        assert packet == body + zlib.crc32(body).to_bytes(4, "big")
    assert [(item.end, item.mbs) for item in frames.decoder.slices] == \
        [("ended", 1), ("ended", 0), ("ended", 0), ("ended", 1)]
    assert result.slice_bits[1:3] == [0, 0]


def test_strict_decoding_refuses_a_slice_that_ended_early(rng):
    frames = Frames(rng)
    frames.encode(frames.records())
    clean = frames.still()
    result = frames.encode(clean[:4], decode=False)
    with pytest.raises(LinkError):
        copy.deepcopy(frames.decoder).decode_frame(result.packets)
    frames.decoder.decode_frame(result.packets, partial=True)
    assert [item.mbs for item in frames.decoder.slices] == [3, 1, 0, 0]


# parity errors on MB data

def built_set_frames(rng, rows_per_slice=1):
    """Frames whose next frame runs on set 1 without carrying its lengths, with a set pending."""
    frames = Frames(rng, rows_per_slice)
    frames.encode(frames.records(), adapt=True)
    second = frames.encode(frames.records(), adapt=True)
    assert second.set_id == 1 and second.lengths_carried
    return frames


def side_entry_of_mb(result, position):
    return (huffman.TABLE_SIDE, result.decisions[position].mb_type)


def test_parity_error_truncates_the_slice_and_later_slices_switch(rng):
    frames = built_set_frames(rng)
    frame_records = frames.records()
    probe = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, frame_records)
    assert probe.set_id == 1 and not probe.lengths_carried
    # the type of MB 1 fails where it is first looked up
    entry = side_entry_of_mb(probe, 1)
    failing = next(position for position, decision in enumerate(probe.decisions)
                   if decision.mb_type == entry[1])
    failing_slice = failing // COLUMNS
    result = frames.encode(frame_records, parity_fail=entry, default_from=failing_slice + 1)

    outcome = result.slices[failing_slice]
    assert outcome.kind == "parity" and outcome.parity_at == failing
    assert outcome.whole_mbs == failing - outcome.first and outcome.coded == COLUMNS
    offset = sum(probe.mcu_bits[outcome.first:failing])
    assert result.packets[1 + failing_slice][1] == slice_prefix(probe.packets[1 + failing_slice][1], offset)
    assert result.packets[:1 + failing_slice] == probe.packets[:1 + failing_slice]
    assert [outcome.set_id for outcome in result.slices] == [1] * (failing_slice + 1) + [0] * (3 - failing_slice)
    assert all(decision.table_set == "default" for decision in result.decisions[(failing_slice + 1) * COLUMNS:])
    assert result.events["PARITY"] == 1 and result.events["FRAME_DONE"] == 1
    assert result.written == [True] * 12
    assert result.marked_rows == [failing_slice]

    # the slice's remaining MBs are decided and written as without the error
    for position in range(outcome.first, outcome.first + COLUMNS):
        assert result.decisions[position].mb_type == probe.decisions[position].mb_type
    area = slice(16 * failing_slice, 16 * failing_slice + 16)
    assert (result.reconstruction["Y"][area] == probe.reconstruction["Y"][area]).all()

    decoded = frames.decoder.slices
    assert decoded[failing_slice].mbs == outcome.whole_mbs
    assert [item.end for item in decoded[failing_slice + 1:]] == ["whole"] * (3 - failing_slice)
    assert_decoded_match(frames.decoder, result)

    # the next frame: default set with its lengths, the pending set discarded, the failed rows invalid
    assert frames.state.set_pending
    after = frames.encode(frames.still())
    assert (after.set_id, after.lengths_carried) == (0, True) and not frames.state.set_pending
    assert after.ref_valid[:4] == [row != failing_slice for row in range(4)]
    assert "skip" not in kinds(after, failing_slice)


def test_every_slice_on_the_set_fails_until_the_switch(rng):
    frames = built_set_frames(rng)
    frame_records = frames.records()
    probe = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, frame_records)
    entry = side_entry_of_mb(probe, 0)
    using = [index for index in range(4)
             if any(decision.mb_type == entry[1] for decision in probe.decisions[3 * index:3 * index + 3])]
    assert using[0] == 0

    stay = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, frame_records, parity_fail=entry)
    assert [outcome.kind == "parity" for outcome in stay.slices] == [index in using for index in range(4)]
    assert stay.events["PARITY"] == len(using)
    assert [outcome.set_id for outcome in stay.slices] == [1] * 4

    late = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, frame_records, parity_fail=entry,
                                                    default_from=3)
    assert [outcome.set_id for outcome in late.slices] == [1, 1, 1, 0]
    assert late.events["PARITY"] == len([index for index in using if index < 3])
    assert late.slices[3].kind == "whole"
    assert late.marked_rows == [index for index in using if index < 3]


def test_switch_at_the_failing_slice_is_refused(rng):
    frames = built_set_frames(rng)
    frame_records = frames.records()
    probe = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, frame_records)
    with pytest.raises(ValueError):
        frames.encode(frame_records, parity_fail=side_entry_of_mb(probe, 0), default_from=0)


def test_switch_without_a_parity_error_is_refused(rng):
    frames = built_set_frames(rng)
    with pytest.raises(ValueError):
        frames.encode(frames.records(), default_from=2)


def test_decoder_refuses_a_slice_back_on_the_frame_set(rng):
    frames = built_set_frames(rng)
    frame_records = frames.records()
    probe = copy.deepcopy(frames.state).encode_frame(frames.desc(), frames.banks, frame_records)
    result = frames.encode(frame_records, decode=False, parity_fail=side_entry_of_mb(probe, 0), default_from=1)
    assert [outcome.set_id for outcome in result.slices] == [1, 0, 0, 0]
    packets = [data for _, data in result.packets]
    copy.deepcopy(frames.decoder).decode_frame(packets, partial=True)
    broken = bytearray(packets[3])
    broken[7] = 1
    broken[-4:] = zlib.crc32(bytes(broken[:-4])).to_bytes(4, "big")
    with pytest.raises(LinkError):
        copy.deepcopy(frames.decoder).decode_frame(packets[:3] + [bytes(broken)] + packets[4:], partial=True)


# parity error in the frame header

def test_parity_error_while_the_header_reads_code_lengths(rng):
    frames = Frames(rng)
    frames.encode(frames.records(), adapt=True)
    assert frames.state.set_pending
    frame_records = frames.records()
    probe = copy.deepcopy(frames.state).encode_frame(frames.desc(adapt=True), frames.banks, frame_records)
    assert probe.set_id == 1 and probe.lengths_carried

    before = frames.state.ref_buf
    result = frames.encode(frame_records, adapt=True, parity_fail=(huffman.TABLE_AC_LUMA, huffman.EOB))
    assert result.aborted and result.packets == probe.packets[:1]
    assert result.events["PARITY"] == 1 and result.events["FRAME_DONE"] == 0
    assert result.event_range("EXTRA_REC") == (0, 12) and result.event_range("SHORT_REC") == (0, 0)
    assert result.ref_buf == 1 - before
    status = regs.status_fields(frames.state.status())
    assert status["intra_req"]

    after = frames.encode(frames.records())
    assert after.intra_frame and (after.set_id, after.lengths_carried) == (0, True)
    assert not frames.state.set_pending
