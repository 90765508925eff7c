"""Recovery of the link mode: report placement and widening, the refresh band, the lost-header rule and the
receiver that conceals lost packets."""

import copy
import math

import numpy as np
import pytest

from jv_model import encoder, link, records, regs
from jv_model.link_receiver import LinkReceiver, drop_packets, same_picture
from jv_model.recovery import (AGE_MAX, LossReport, Recovery, ReportSchedule, no_older, reports_for_drops,
                               widen_step)


def link_desc(columns, rows, rows_per_slice=1, refresh=0, range_x=32, range_y=32, weight=200, adapt=False,
              budget=0xFFFFFFFF):
    return {
        "mode": 1, "chroma": 1, "adapt": adapt, "qbank": 0,
        "width": 16 * columns, "height": 16 * rows, "rows_per_slice": rows_per_slice,
        "budget": budget, "lambda": weight, "vrange_horizontal": range_x, "vrange_vertical": range_y,
        "refresh": refresh,
    }


def jpeg_desc(width=32, height=32):
    return {"mode": 0, "chroma": 1, "adapt": False, "qbank": 0, "width": width, "height": height,
            "rows_per_slice": 1, "budget": 0xFFFFFFFF}


BANKS = [[[4] * 64, [6] * 64], [[6] * 64, [8] * 64]]


class Scene:
    """A textured world panned under the frame, with vectors near the true motion."""

    def __init__(self, rng, columns, rows, noise=6):
        self.rng = rng
        self.columns, self.rows = columns, rows
        height, width = 16 * rows + 160, 16 * columns + 160
        y, x = np.mgrid[0:height, 0:width]
        luma = 128 + 60 * np.sin(x / 7.0) * np.cos(y / 9.0) + rng.normal(0, noise, (height, width))
        chroma_y, chroma_x = np.mgrid[0:height // 2, 0:width // 2]
        cb = 128 + 40 * np.sin(chroma_x / 5.0 + chroma_y / 11.0)
        cr = 128 + 40 * np.cos(chroma_y / 6.0)
        self.world = [np.clip(np.rint(plane), 0, 255).astype(np.uint8) for plane in (luma, cb, cr)]
        self.offset = [80, 80]

    def next_frame(self, reference, max_step=6):
        step = (int(self.rng.integers(-max_step, max_step + 1)), int(self.rng.integers(-3, 4)))
        self.offset[0] = min(max(self.offset[0] + step[0], 0), 150)
        self.offset[1] = min(max(self.offset[1] + step[1], 0), 150)
        left, top = self.offset
        source = {
            "Y": self.world[0][top:top + 16 * self.rows, left:left + 16 * self.columns].copy(),
            "Cb": self.world[1][top // 2:top // 2 + 8 * self.rows, left // 2:left // 2 + 8 * self.columns].copy(),
            "Cr": self.world[2][top // 2:top // 2 + 8 * self.rows, left // 2:left // 2 + 8 * self.columns].copy(),
        }
        jitter = {(mb_x, mb_y): (step[0] + int(self.rng.choice([0, 0, 0, -8, 8, -3, 3])), step[1])
                  for mb_y in range(self.rows) for mb_x in range(self.columns)}
        return link.frame_records(source, reference, jitter)


def receive(receiver, result, drops=()):
    """Pass a frame's packets less drops to the receiver, and check the left map that it decoded."""
    got = receiver.receive(result.frame_num, drop_packets(result.packets, drops))
    if not got.header_lost:
        assert receiver.decoder.header.left_open == result.left_open, \
            f"frame {result.frame_num}: left map {receiver.decoder.header.left_open}, encoder {result.left_open}"
    return got


def with_map(packets, left_open):
    """The packets with the left map of the frame header replaced, and its CRC formed again."""
    user, header = packets[0]
    size = len(link.left_map(left_open))
    body = header[:-4 - size] + link.left_map(left_open)
    return [(user, link.with_crc(body))] + list(packets[1:])


def map_bytes(result):
    header = result.link_packets[0]
    size = -(-result.columns // 8)
    return list(header[-4 - size:-4])


def history_state(frames):
    """A Recovery after accepted link frames given as (rows, slice rows, vertical range, intra)."""
    state = Recovery()
    for number, (rows, slice_rows, vertical, intra) in enumerate(frames):
        state.frame_start()
        state.accept(number, rows, 8, slice_rows, vertical, intra, 0)
    return state


# placement and widening, worked by hand

def test_rr1_last_slice_reported_one_frame_late():
    # 120 x 68 MBs, 4-row slices, vertical range 32: frame 100 and frame 101, report taken during 101
    state = history_state([(68, 4, 32, False)] * 2)
    outcome = state.place(LossReport(0, 16), 1)
    assert outcome.kind == "slice" and outcome.entry == 1
    assert outcome.cleared == (64, 67)
    assert outcome.pending == (62, 67)
    assert dict(outcome.events) == {"LOSS": 1}


def test_dr10_intra_chains_below_the_lost_rows():
    # 4-row slices, vertical range 16, slice of rows 8-11 lost
    state = history_state([(20, 4, 16, False)] * 3)
    late_one = state.place(LossReport(1, 2), 2)
    assert (late_one.cleared, late_one.pending) == ((8, 11), (7, 15))
    late_two = state.place(LossReport(0, 2), 2)
    assert late_two.widened == [(8, 11), (7, 15), (6, 19)]
    assert (late_two.cleared, late_two.pending) == ((7, 15), (6, 19))


def test_widening_steps_clip_and_extend():
    entry = history_state([(10, 3, 40, False)]).history[0]
    assert entry.vrows == 3
    assert widen_step((0, 0), entry) == (0, 5)
    assert widen_step((9, 9), entry) == (6, 9)
    assert widen_step((4, 4), entry) == (1, 8)
    assert entry.slice_span(3) == (9, 9) and entry.slice_span(4) is None
    intra = history_state([(10, 3, 40, True)]).history[0]
    assert widen_step((4, 4), intra) is None


def test_intra_frame_ends_the_widening():
    # frames 0 and 1 predicted, 2 intra, 3 predicted; FRAME_NUM is 3
    state = history_state([(12, 2, 16, False), (12, 2, 16, False), (12, 2, 16, True), (12, 2, 16, False)])
    before = state.place(LossReport(1, 1), 3)
    assert before.kind == "slice_before_intra"
    assert before.cleared is None and before.pending is None and not before.intra_request
    header_before = state.place(LossReport(0, 0, True), 3)
    assert header_before.kind == "header_before_intra"
    assert header_before.lost_header and not header_before.intra_request and not header_before.map_cleared
    assert state.lost_header
    on_intra = state.place(LossReport(2, 1), 3)
    assert on_intra.kind == "slice" and on_intra.entry == 1
    assert (on_intra.cleared, on_intra.pending) == ((2, 3), (1, 5))
    assert dict(before.events) == {"LOSS": 1}


def test_report_older_than_the_history():
    state = history_state([(6, 2, 16, False)] * 6)
    # the first frame (number 0) has left the history, and no intra frame is known
    state.last_intra_age = None
    outcome = state.place(LossReport(0, 0), 5)
    assert outcome.kind == "older" and outcome.intra_request and outcome.map_cleared
    assert dict(outcome.events) == {"LOSS": 1, "LOSS_INTRA": 1}
    # with the first frame intra, the same report names a frame before the last intra frame
    state = history_state([(6, 2, 16, True)] + [(6, 2, 16, False)] * 6)
    assert state.place(LossReport(0, 0), 6).kind == "older"
    assert state.place(LossReport(0xFFFF, 0), 6).kind == "older_before_intra"
    named = state.place(LossReport(0xFFFF, 0, True), 6)
    assert named.kind == "older_before_intra" and named.lost_header and not named.intra_request


def test_reports_that_raise_loss_err():
    empty = Recovery()
    assert empty.place(LossReport(0, 0), 0).kind == "empty"
    assert empty.counts == {"LOSS": 1}
    state = history_state([(4, 2, 16, False)] * 2)
    assert state.place(LossReport(2, 0), 1).kind == "future"
    assert state.place(LossReport(1, 2), 1).kind == "past_frame"
    assert state.place(LossReport(1, 2, True), 1).kind == "header"
    assert state.counts == {"LOSS": 3, "LOSS_ERR": 2, "LOSS_INTRA": 1}
    # a JPEG frame started between the two link frames
    state = Recovery()
    state.frame_start()
    state.accept(0, 4, 4, 2, 16, False, 0)
    state.frame_start()
    state.frame_start()
    state.accept(2, 4, 4, 2, 16, False, 0)
    jpeg = state.place(LossReport(1, 0), 2)
    assert jpeg.kind == "not_link" and dict(jpeg.events) == {"LOSS": 1, "LOSS_ERR": 1}


def test_header_reports():
    state = history_state([(4, 2, 16, False)] * 2)
    current = state.place(LossReport(1, 7, True), 1)
    assert current.kind == "header" and current.intra_request and not current.map_cleared
    previous = state.place(LossReport(0, 0, True), 1)
    assert previous.kind == "header" and previous.intra_request and previous.map_cleared
    assert dict(previous.events) == {"LOSS": 1, "LOSS_INTRA": 1}


def test_report_naming_the_current_frame_end_to_end(rng):
    scene = Scene(rng, 3, 4)
    state = encoder.Encoder()
    frame = link_desc(3, 4, rows_per_slice=2)
    state.encode_frame(frame, BANKS, scene.next_frame(None))
    valid_before = list(state.ref_valid)
    result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference), reports=[(5, (1, 1, False))])
    point, outcome = result.loss_outcomes[0]
    assert point == 5 and outcome.kind == "slice" and outcome.entry == 0 and outcome.pending == (2, 3)
    assert state.ref_valid[:4] == [True] * 4 and valid_before[:4] == [True] * 4
    assert result.events["LOSS"] == 1 and not result.events["LOSS_ERR"]
    later = state.encode_frame(dict(frame, adapt=True), BANKS, scene.next_frame(state.reference))
    assert later.ref_valid[:4] == [True, True, False, False]
    assert not any(decision.skip_ok for decision in later.decisions[6:])

    # frame 3 installs a built set and takes a report on its own header before MB 0
    header = state.encode_frame(dict(frame, adapt=True), BANKS, scene.next_frame(state.reference),
                                reports=[(0, (3, 0, True))])
    assert header.loss_outcomes[0][1].kind == "header" and header.set_id == 1
    assert header.events["LOSS_INTRA"] == 1
    assert all(decision.table_set == "default" for decision in header.decisions)
    assert [outcome.set_id for outcome in header.slices] == [0, 0]
    assert state.status() & regs.STATUS_LOST_HDR and state.intra_req
    assert header.ref_valid[:4] == state.ref_valid[:4]
    following = state.encode_frame(frame, BANKS, scene.next_frame(state.reference))
    assert following.intra_frame and following.lengths_carried and following.lost_header_in
    assert following.set_id == 1 and [outcome.set_id for outcome in following.slices] == [1, 1]
    assert not state.status() & regs.STATUS_LOST_HDR


def test_report_at_frame_start_before_and_after_the_verdict(rng):
    scene = Scene(rng, 3, 6)
    frame = link_desc(3, 6, rows_per_slice=2, range_y=16)
    base = encoder.Encoder()
    base.encode_frame(frame, BANKS, scene.next_frame(None))
    base.encode_frame(frame, BANKS, scene.next_frame(base.reference))
    records = scene.next_frame(base.reference)

    early = copy.deepcopy(base)
    result = early.encode_frame(frame, BANKS, records, reports=[("start", (1, 1, False))])
    outcome = result.loss_outcomes[0][1]
    assert outcome.entry == 0 and outcome.pending == (2, 3)
    assert result.ref_valid[:6] == [True, True, False, False, True, True]

    late = copy.deepcopy(base)
    result = late.encode_frame(frame, BANKS, records, reports=[("verdict", (1, 1, False))])
    outcome = result.loss_outcomes[0][1]
    assert outcome.entry == 1 and outcome.cleared == (2, 3) and outcome.pending == (1, 5)
    assert result.ref_valid[:6] == [True] * 6
    assert all(not decision.skip_ok for decision in result.decisions if decision.y in (2, 3))
    assert late.pending_rows == {1, 2, 3, 4, 5}

    between = copy.deepcopy(base)
    assert between.loss_report(1, 1).pending == (2, 3)
    assert between.pending_rows == {2, 3}


def test_report_between_two_mb_decisions(rng):
    scene = Scene(rng, 4, 4)
    frame = link_desc(4, 4, rows_per_slice=2, range_y=16, weight=20)
    base = encoder.Encoder()
    base.encode_frame(frame, BANKS, scene.next_frame(None))
    base.encode_frame(frame, BANKS, scene.next_frame(base.reference))
    records = scene.next_frame(base.reference)
    plain = copy.deepcopy(base).encode_frame(frame, BANKS, records)
    # slice 0 (rows 0 and 1) of the previous frame, taken before MB 6 is decided
    result = copy.deepcopy(base).encode_frame(frame, BANKS, records, reports=[(6, (1, 0, False))])
    assert result.decisions[:6] == plain.decisions[:6]
    for decision in result.decisions[6:]:
        if decision.y <= 1:
            assert not decision.skip_ok
        if decision.mb_type in (link.MB_SKIP, link.MB_INTER):
            rows = link.region_rows(decision.y, decision.mv[1] if decision.mb_type else 0, 4)
            assert not set(rows) & {0, 1}


def test_schedule_points():
    schedule = ReportSchedule([("end", (1, 0, False)), (3, LossReport(2)), ("start", (3, 0, True)), ("verdict", (4,))])
    assert [item[3] for item in schedule.items] == [LossReport(3, 0, True), LossReport(4), LossReport(2),
                                                    LossReport(1)]
    with pytest.raises(ValueError):
        ReportSchedule([("middle", (1,))])


def test_frame_number_wrap(rng):
    scene = Scene(rng, 2, 4)
    frame = link_desc(2, 4, rows_per_slice=2, range_y=16)
    state = encoder.Encoder()
    # the state after 65,533 JPEG frames
    state.advance_frames(65533)
    numbers = []
    for _ in range(4):
        numbers.append(state.encode_frame(frame, BANKS, scene.next_frame(state.reference)).frame_num)
    assert numbers == [65533, 65534, 65535, 0] and state.frame_num == 0
    outcome = state.loss_report(65535, 1)
    assert outcome.kind == "slice" and outcome.distance == 1 and outcome.entry == 1
    assert outcome.cleared == (2, 3) and outcome.pending == (1, 3)
    assert state.loss_report(1, 0).kind == "future"
    assert state.loss_report(65533, 0).entry == 3
    assert state.loss_report(65532, 0).kind == "older_before_intra"


def test_age_saturates_and_old_entries_are_absent():
    state = encoder.Encoder()
    frame = link_desc(2, 2)
    scene = Scene(np.random.default_rng(3), 2, 2)
    state.encode_frame(frame, BANKS, scene.next_frame(None))
    state.advance_frames(AGE_MAX + 5)
    assert state.recovery.history[0].age == AGE_MAX and state.recovery.last_intra_age == AGE_MAX
    assert state.loss_report(0, 0).kind == "future"
    outcome = state.loss_report((state.frame_num - 10) & 0xFFFF, 0)
    assert outcome.kind == "older" and outcome.intra_request and outcome.map_cleared
    assert state.loss_report(state.frame_num, 0).kind == "older"


def test_jpeg_and_rejected_frames_age_the_history(rng):
    scene = Scene(rng, 2, 2)
    frame = link_desc(2, 2)
    state = encoder.Encoder()
    state.encode_frame(frame, BANKS, scene.next_frame(None))
    jpeg_records = encoder_jpeg_records(rng)
    result = state.encode_frame(jpeg_desc(), BANKS, jpeg_records, reports=[("verdict", (1, 0, False))])
    assert result.loss_outcomes[0][1].kind == "not_link"
    rejected = dict(frame, budget=10)
    result = state.encode_frame(rejected, BANKS, scene.next_frame(state.reference),
                                reports=[("verdict", (2, 0, False)), ("verdict", (0, 1, False))])
    assert result.rejected
    assert [outcome.kind for _, outcome in result.loss_outcomes] == ["not_link", "slice"]
    assert result.loss_outcomes[1][1].entry == 0 and result.loss_outcomes[1][1].distance == 2
    assert state.recovery.history[0].age == 2 and len(state.recovery.history) == 1
    assert state.refresh_pos == 0


def encoder_jpeg_records(rng):
    planes = records.make_frame_planes(32, 32, records.CHROMA_420, rng)
    return records.frame_records(planes, records.CHROMA_420, 32, 32)


# refresh band

def test_refresh_positions_and_records():
    state = Recovery()
    widths = [3, 2, 2, 2, 2, 0, 2, 2]
    bands = []
    for number, width in enumerate(widths):
        state.frame_start()
        bands.append(state.accept(number, 2, 5, 1, 0, number == 0, width))
    assert [(band.first, band.band) for band in bands] == [
        (0, False), (0, True), (2, True), (4, True), (0, True), (2, False), (0, True), (2, True)]
    assert [band.refresh_pos for band in bands][:3] == [0, 0x100, 0x102]
    assert [band.seq for band in bands] == list(range(1, 9))
    assert state.cur_records[:5] == [7, 7, 8, 8, 6]
    assert state.ref_records[:5] == [7, 7, 6, 6, 6]


def test_column_rule_with_clamping():
    state = Recovery()
    for number, width in enumerate((0, 2, 2)):
        state.frame_start()
        state.accept(number, 2, 6, 1, 0, number == 0, width)
    # records now: ref [2, 2, 1, 1, 1, 1], cur [2, 2, 3, 3, 1, 1]
    assert state.cur_records[:6] == [2, 2, 3, 3, 1, 1]
    assert not state.column_allowed(2, 0, 6) and not state.column_allowed(3, 0, 6)
    assert state.column_allowed(4, 0, 6) and state.column_allowed(1, 0, 6)
    # column 1 with +4 reads column 2, whose reference is older than column 1's refresh
    assert not state.column_allowed(1, 4, 6) and state.column_allowed(1, -16, 6)
    assert state.column_allowed(0, -40, 6) and state.column_allowed(4, -16, 6)
    assert not state.column_allowed(0, 17, 6) and state.column_allowed(4, 100, 6)
    assert state.column_allowed(5, 200, 6)
    # left rule
    assert [state.left_open(x) for x in range(6)] == [False, True, False, True, True, True]


def test_records_compare_across_the_wrap():
    assert no_older(0, 1023) and not no_older(1023, 0)
    assert no_older(5, 5) and no_older(511 + 3, 3) and not no_older(512 + 3, 3)
    state = Recovery()
    for number in range(1024):
        state.frame_start()
        state.accept(number, 1, 4, 1, 0, number == 0, 1)
    assert state.seq == 0
    assert state.cur_records[:4] == [1022, 1023, 0, 1021]
    assert state.ref_records[:4] == [1022, 1023, 1020, 1021]
    # 1023 is older than 0
    assert [state.left_open(x) for x in range(4)] == [False, False, False, True]
    assert not state.column_allowed(2, 0, 4) and state.column_allowed(1, 0, 4)
    assert not state.column_allowed(1, 16, 4) and not state.column_allowed(3, -16, 4)
    assert state.column_allowed(3, -32, 4)


def test_w0_turns_both_rules_off_and_back(rng):
    scene = Scene(rng, 6, 2)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    lost_left = []
    for number, width in enumerate([2, 2, 2, 0, 0, 2, 2]):
        result = state.encode_frame(link_desc(6, 2, refresh=width, weight=40), BANKS,
                                    scene.next_frame(state.reference))
        got = receive(receiver, result)
        assert same_picture(got.reconstruction, result.reconstruction), f"frame {number}"
        lost_left.append([x for x in range(1, 6) if not result.left_open[x]])
        if width == 0:
            assert result.band.refresh_pos == result.band.first and not result.band.rules
            for decision in result.decisions:
                assert decision.skip_ok and decision.inter_ok
    assert lost_left == [[], [], [2], [], [], [], [2]]
    bands = [(state.recovery.band.first, state.recovery.band.band)]
    assert bands == [(2, True)]
    assert state.refresh_pos == 0x102


def test_band_columns_code_intra_or_fallback(rng):
    scene = Scene(rng, 6, 2)
    state = encoder.Encoder()
    for width in (2, 2, 2, 2):
        result = state.encode_frame(link_desc(6, 2, refresh=width, weight=5), BANKS,
                                    scene.next_frame(state.reference))
        if result.intra_frame:
            continue
        band = list(result.band.columns_refreshed())
        for decision in result.decisions:
            if decision.x in band:
                assert decision.mb_type in (link.MB_INTRA, link.MB_FALLBACK)
                assert not decision.skip_ok and not decision.inter_ok
        assert any(decision.mb_type in (link.MB_SKIP, link.MB_INTER) for decision in result.decisions)


def test_size_change_and_intra_frame_set_every_record(rng):
    state = encoder.Encoder()
    scene = Scene(rng, 4, 2)
    for _ in range(3):
        state.encode_frame(link_desc(4, 2, refresh=1), BANKS, scene.next_frame(state.reference))
    assert state.recovery.band.first == 1
    small = Scene(rng, 3, 2)
    result = state.encode_frame(link_desc(3, 2, refresh=1), BANKS, small.next_frame(None))
    assert result.intra_frame and not result.band.band and result.left_open == [False, True, True]
    assert len(set(state.recovery.cur_records)) == 1
    result = state.encode_frame(link_desc(3, 2, refresh=1), BANKS, small.next_frame(state.reference))
    assert result.band.first == 0 and result.band.band


# left map

def left_from_records(records, columns):
    return [column > 0 and no_older(records[column - 1], records[column]) for column in range(columns)]


def test_left_map_of_a_moving_band(rng):
    scene = Scene(rng, 6, 2)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    firsts, maps = [], []
    for _ in range(6):
        result = state.encode_frame(link_desc(6, 2, refresh=2, weight=40), BANKS, scene.next_frame(state.reference))
        firsts.append(result.band.first if result.band.band else None)
        maps.append(map_bytes(result))
        assert result.left_open == left_from_records(state.recovery.cur_records, 6)
        got = receive(receiver, result)
        assert same_picture(got.reconstruction, result.reconstruction)
    # the intra frame, then bands at 0, 2, 4, 0, 2: the band's start is closed, and so is the start of an
    # earlier band while its left neighbour has not been refreshed since
    assert firsts == [None, 0, 2, 4, 0, 2]
    assert maps == [[0b0111_1100], [0b0111_1100], [0b0101_1100], [0b0101_0100], [0b0111_0100], [0b0101_1100]]


def test_left_map_of_ten_columns(rng):
    scene = Scene(rng, 10, 1)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    widths = [3, 3, 3, 3, 3, 3, 0, 3]
    firsts, maps, intra = [], [], []
    for width in widths:
        result = state.encode_frame(link_desc(10, 1, refresh=width, weight=40), BANKS,
                                    scene.next_frame(state.reference))
        firsts.append(result.band.first if result.band.band else None)
        maps.append(map_bytes(result))
        intra.append(result.intra_frame)
        assert len(result.link_packets[0]) == 141 + 412 * result.lengths_carried + 2 + 4
        got = receive(receiver, result)
        assert same_picture(got.reconstruction, result.reconstruction)
    assert intra == [True] + [False] * 7
    # the last band holds column 9 alone, and the two bits past column 9 stay clear
    assert firsts == [None, 0, 3, 6, 9, 0, None, 0]
    assert maps == [[0x7F, 0xC0], [0x7F, 0xC0], [0x6F, 0xC0], [0x6D, 0xC0], [0x6D, 0x80], [0x7D, 0x80],
                    [0x7F, 0xC0], [0x7F, 0xC0]]


def test_intra_and_w0_maps_open_every_column_but_0(rng):
    for columns in (1, 7, 8, 9, 16, 17):
        scene = Scene(rng, columns, 1)
        state = encoder.Encoder()
        for width in (0, 2, 2, 0):
            result = state.encode_frame(link_desc(columns, 1, refresh=width), BANKS,
                                        scene.next_frame(state.reference))
            if result.intra_frame or width == 0:
                expected = [0] * -(-columns // 8)
                for column in range(1, columns):
                    expected[column // 8] |= 0x80 >> (column % 8)
                assert map_bytes(result) == expected, f"{columns} columns, W {width}"
        assert state.recovery.band is not None and not result.intra_frame


def test_receiver_takes_the_map_after_a_lost_header(rng):
    # frame 3's header is lost and nothing is reported; the receiver has no records of it, yet frame 4's own
    # map lets it decode frame 4's band exactly, and the band cleans the rest within ceil(C / W) + 1 frames
    columns, width = 6, 2
    scene = Scene(rng, columns, 2, noise=2)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    matches = []
    for number in range(10):
        result = state.encode_frame(link_desc(columns, 2, refresh=width, weight=1000), BANKS,
                                    scene.next_frame(state.reference))
        got = receive(receiver, result, {"header"} if number == 3 else ())
        matches.append(same_picture(got.reconstruction, result.reconstruction))
        if number == 4:
            assert result.band.first == 0 and result.left_open == [False, True, True, True, False, True]
            assert receiver.decoder.header.left_open == result.left_open
            for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
                band = slice(0, size * width)
                assert np.array_equal(got.reconstruction[name][:, band], result.reconstruction[name][:, band])
    assert matches[:3] == [True] * 3 and not matches[3]
    target = math.ceil(columns / width) + 1
    assert all(matches[3 + target:]), matches


# lost-header rule

def test_lost_header_rule_and_resend(rng):
    scene = Scene(rng, 3, 4)
    frame = link_desc(3, 4, rows_per_slice=1, adapt=True)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    results = []
    for _ in range(3):
        results.append(state.encode_frame(frame, BANKS, scene.next_frame(state.reference)))
        receive(receiver, results[-1])
    # frame 3 installs a new set, and its header is lost
    lost = state.encode_frame(frame, BANKS, scene.next_frame(state.reference))
    assert lost.lengths_carried and lost.set_id != results[-1].set_id
    got = receive(receiver, lost, {"header"})
    assert got.header_lost and got.reports() == [LossReport(lost.frame_num, 0, True)]

    # frame 4 keeps coding with that set, until the report is taken before MB 5 (slice 1 starts at MB 3)
    after = state.encode_frame(dict(frame, adapt=False), BANKS, scene.next_frame(state.reference),
                               reports=[(5, got.reports()[0])])
    assert after.set_id == lost.set_id and not after.lengths_carried
    assert [outcome.set_id for outcome in after.slices] == [lost.set_id, lost.set_id, 0, 0]
    assert after.loss_outcomes[0][1].kind == "header" and after.loss_outcomes[0][1].map_cleared
    received = receive(receiver, after)
    assert received.unknown == [0, 1]
    assert state.status() & regs.STATUS_LOST_HDR

    # a JPEG frame in between codes with its own set and leaves the rule in force
    probe = copy.deepcopy(state)
    probe.recovery.lost_header = False
    jpeg_records = encoder_jpeg_records(rng)
    with_rule = state.encode_frame(jpeg_desc(), BANKS, jpeg_records)
    without_rule = probe.encode_frame(jpeg_desc(), BANKS, jpeg_records)
    assert with_rule.jpeg == without_rule.jpeg
    assert state.status() & regs.STATUS_LOST_HDR

    # the next link frame resends the unchanged set and is intra
    resend = state.encode_frame(dict(frame, adapt=False), BANKS, scene.next_frame(state.reference))
    assert resend.lengths_carried and resend.set_id == lost.set_id and resend.intra_frame
    assert resend.link_packets[0][140] == 1
    assert all(outcome.set_id == lost.set_id for outcome in resend.slices)
    got = receive(receiver, resend)
    assert same_picture(got.reconstruction, resend.reconstruction)
    following = state.encode_frame(dict(frame, adapt=False), BANKS, scene.next_frame(state.reference))
    assert not following.lengths_carried
    got = receive(receiver, following)
    assert same_picture(got.reconstruction, following.reconstruction)


def test_lost_header_before_an_intra_frame_keeps_the_set_rule(rng):
    scene = Scene(rng, 2, 2)
    state = encoder.Encoder()
    for _ in range(2):
        state.encode_frame(link_desc(2, 2), BANKS, scene.next_frame(state.reference))
    # a size change makes frame 2 intra
    wider = Scene(rng, 3, 2)
    assert state.encode_frame(link_desc(3, 2), BANKS, wider.next_frame(None)).intra_frame
    outcome = state.loss_report(1, 0, True)
    assert outcome.kind == "header_before_intra" and not state.intra_req
    assert state.recovery.lost_header and not outcome.events["LOSS_INTRA"]
    assert state.loss_report(1, 0).kind == "slice_before_intra" and not state.pending_rows
    result = state.encode_frame(link_desc(3, 2), BANKS, wider.next_frame(state.reference))
    assert result.lengths_carried and result.set_id == 0 and not result.intra_frame
    assert result.link_packets[0][140] == 1


def test_receiver_holds_the_default_set_alone_after_a_lost_header(rng):
    scene = Scene(rng, 3, 2, noise=2)
    frame = link_desc(3, 2, rows_per_slice=1)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    receive(receiver, state.encode_frame(dict(frame, adapt=True), BANKS, scene.next_frame(state.reference)))
    held = state.encode_frame(dict(frame, adapt=True), BANKS, scene.next_frame(state.reference))
    got = receive(receiver, held)
    assert held.set_id == 1 and held.lengths_carried and same_picture(got.reconstruction, held.reconstruction)

    # 254 JPEG frames install sets 2 to 255, so the next set takes identifier 1 again with other lengths
    planes = records.make_frame_planes(8, 8, records.CHROMA_GRAY, rng)
    jpeg_records = records.frame_records(planes, records.CHROMA_GRAY, 8, 8)
    for _ in range(254):
        state.encode_frame(dict(jpeg_desc(8, 8), chroma=records.CHROMA_GRAY, adapt=True), BANKS, jpeg_records)
    assert state.set_id == 255
    lossy = state.encode_frame(dict(frame, adapt=True), BANKS, scene.next_frame(state.reference))
    assert lossy.set_id == 1 and lossy.lengths_carried
    assert lossy.link_packets[0][141:553] != held.link_packets[0][141:553]
    lost = receive(receiver, lossy, {"header"})

    # the next header names set 1 without lengths; slice 1 starts after the header report, on the default set
    after = state.encode_frame(frame, BANKS, scene.next_frame(state.reference), reports=[(3, lost.reports()[0])])
    assert not after.lengths_carried and [outcome.set_id for outcome in after.slices] == [1, 0]
    got = receive(receiver, after)
    assert got.unknown == [0] and not got.lost
    assert got.reports(unknown=True) == [LossReport(after.frame_num, 0, False)]
    for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
        assert np.array_equal(got.reconstruction[name][size:], after.reconstruction[name][size:]), \
            f"{name}: slice 1 on the default set differs"

    resend = state.encode_frame(frame, BANKS, scene.next_frame(state.reference),
                                reports=[("start", report) for report in got.reports(unknown=True)])
    assert resend.lengths_carried and resend.set_id == 1 and resend.intra_frame
    got = receive(receiver, resend)
    assert not got.unknown and same_picture(got.reconstruction, resend.reconstruction)


# receiver and reports

def test_reports_for_drops():
    reports = reports_for_drops([(7, 2), (7, "header"), (0x10005, 0)])
    assert reports == [LossReport(7, 2), LossReport(7, 0, True), LossReport(5, 0)]


def test_receiver_matches_with_every_packet(rng):
    scene = Scene(rng, 4, 3)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    for width in (0, 1, 1, 3, 3, 3):
        result = state.encode_frame(link_desc(4, 3, rows_per_slice=2, refresh=width), BANKS,
                                    scene.next_frame(state.reference))
        got = receive(receiver, result)
        assert not got.lost and same_picture(got.reconstruction, result.reconstruction)


@pytest.mark.parametrize("point", ["start", "verdict", "mid", "end"])
def test_reported_slice_loss_recovers(rng, point):
    columns, rows = 4, 6
    scene = Scene(rng, columns, rows)
    frame = link_desc(columns, rows, rows_per_slice=2, range_y=16, weight=20)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    matches = []
    pending = []
    for number in range(6):
        where = {"mid": int(rng.integers(1, columns * rows)), "start": "start", "verdict": "verdict",
                 "end": "end"}[point]
        result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference),
                                    reports=[(where, report) for report in pending])
        pending = []
        drops = {2} if number == 2 else set()
        got = receive(receiver, result, drops)
        if point == "end" and drops:
            for report in got.reports():
                state.loss_report(report)
        else:
            pending = got.reports()
        matches.append(same_picture(got.reconstruction, result.reconstruction))
    assert matches[:2] == [True, True] and not matches[2]
    # taken before the next frame's first MB decision, that frame already matches; later, the one after it
    first = 4 if point == "mid" else 3
    assert all(matches[first:]), matches


def test_reported_header_loss_recovers(rng):
    scene = Scene(rng, 3, 4)
    frame = link_desc(3, 4, rows_per_slice=2)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    matches = []
    pending = []
    for number in range(5):
        result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference),
                                    reports=[(4, report) for report in pending])
        drops = {"header"} if number == 1 else set()
        got = receive(receiver, result, drops)
        pending = got.reports()
        matches.append(same_picture(got.reconstruction, result.reconstruction))
    assert matches[:2] == [True, False] and matches[3:] == [True, True], matches


# drop and refresh

def drop_and_refresh(rng, columns, rows, width, drop_frames=4, after_frames=None, drop_width=None):
    """Frames until the receiver matches the encoder again after the last of random unreported slice drops.

    Frames 1 to drop_frames lose random slices, and nothing is reported.
    drop_width, when given, is the band width of the frames up to the last
    drop, width that of the later ones. Returns (frames from the last drop to the first frame from which every
    frame matches, the target ceil(columns / W) + 1, the match of every
    frame, and the number of skip and inter MBs coded).
    """
    scene = Scene(rng, columns, rows, noise=2)
    frame = link_desc(columns, rows, rows_per_slice=1, refresh=width, weight=1000)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    target = math.ceil(columns / width) + 1 if width else None
    if after_frames is None:
        after_frames = target + 2
    matches = []
    predicted = 0
    for number in range(1 + drop_frames + after_frames):
        if drop_width is not None:
            frame["refresh"] = drop_width if number <= drop_frames else width
        result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference))
        predicted += sum(kind in ("skip", "inter") for kind in result.mcu_kinds)
        drops = set()
        if 1 <= number <= drop_frames:
            drops = {int(index) for index in rng.choice(rows, size=int(rng.integers(1, rows)), replace=False)}
        got = receive(receiver, result, drops)
        matches.append(same_picture(got.reconstruction, result.reconstruction))
    # after[i] is frame drop_frames + 1 + i, the frames after the last drop
    after = matches[drop_frames + 1:]
    unmatched = [index for index, same in enumerate(after) if not same]
    frames = unmatched[-1] + 2 if unmatched else 1
    return frames, target, matches, predicted


@pytest.mark.parametrize("width", [1, 2, 3, 4, 5])
def test_drop_and_refresh_target(rng, build_dir, width):
    lines = []
    runs = [drop_and_refresh(rng, 6, 4, width) for _ in range(3)]
    for frames, target, matches, predicted in runs:
        assert not all(matches[1:5]), "the drops made no difference"
        assert predicted > 0
        lines.append(f"columns 6 W {width} frames {frames} target {target} "
                     f"matches {''.join('1' if same else '0' for same in matches)}\n")
    with open(build_dir / f"drop_refresh_w{width}.txt", "w") as out:
        out.writelines(lines)
    for frames, target, matches, _ in runs:
        assert frames <= target, f"W = {width}: matched again after {frames} frames, target {target}: {matches}"


def test_drop_without_refresh_does_not_recover(rng):
    frames, _, matches, _ = drop_and_refresh(rng, 6, 4, 0, after_frames=8)
    assert not any(matches[5:]), "the drops were flushed without refresh, so the target test proves little"


def test_set_of_a_lost_header_used_by_an_intra_frame(rng):
    # frame 2 installs set 2 and its header is lost; frame 3 is intra, codes slice 0 with set 2 and takes
    # the header report before slice 1, a frame before the last intra frame, so only the set rule applies
    # and nothing marks the slice that the receiver cannot decode
    scene = Scene(rng, 3, 2)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    frame = link_desc(3, 2, rows_per_slice=1)
    for number in range(3):
        result = state.encode_frame(dict(frame, adapt=True), BANKS, scene.next_frame(state.reference))
        got = receive(receiver, result, {"header"} if number == 2 else ())
    # a size change makes frame 3 intra
    scene = Scene(rng, 4, 2)
    frame = link_desc(4, 2, rows_per_slice=1)
    result = state.encode_frame(frame, BANKS, scene.next_frame(None), reports=[(4, got.reports()[0])])
    assert result.intra_frame and result.loss_outcomes[0][1].kind == "header_before_intra"
    assert [outcome.set_id for outcome in result.slices] == [2, 0] and not result.lengths_carried
    got = receive(receiver, result)
    assert got.unknown == [0] and not got.lost
    # reporting the slice it could not decode brings the receiver back one frame later
    pending = got.reports(unknown=True)
    assert pending == [LossReport(result.frame_num, 0)]
    matches = []
    for _ in range(3):
        result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference),
                                    reports=[(2, report) for report in pending])
        pending = []
        got = receive(receiver, result)
        matches.append(same_picture(got.reconstruction, result.reconstruction))
    assert matches[1:] == [True, True]


def test_refresh_resumes_after_w0(rng):
    for _ in range(2):
        frames, target, matches, _ = drop_and_refresh(rng, 6, 4, 4, drop_width=0)
        assert not all(matches[1:5])
        assert frames <= target, f"matched again after {frames} frames, target {target}: {matches}"


def test_left_rule_in_intra_mbs(rng):
    scene = Scene(rng, 6, 3)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    assuming_open = LinkReceiver()
    closed_intra = 0
    differs = False
    for _ in range(8):
        result = state.encode_frame(link_desc(6, 3, rows_per_slice=3, refresh=2, weight=20), BANKS,
                                    scene.next_frame(state.reference))
        for decision in result.decisions:
            if decision.mb_type == link.MB_INTRA and decision.x and not result.left_open[decision.x]:
                closed_intra += 1
                # Y0 and Y2 take no mode that needs the left samples
                assert decision.modes[0] in (0, 2) and decision.modes[2] in (0, 2)
        got = receive(receiver, result)
        assert same_picture(got.reconstruction, result.reconstruction)
        every_column = [column > 0 for column in range(6)]
        open_view = assuming_open.receive(result.frame_num, with_map(result.packets, every_column))
        differs = differs or not same_picture(open_view.reconstruction, result.reconstruction)
    assert closed_intra
    # a header whose map opens every column makes the receiver decode those MBs differently
    assert differs


def run_with_receiver(scene, state, receiver, frames, drops, report_at, widths=None, adapt=None, late=1):
    """Code frames with the given drops; each frame's reports are taken late frames later before MB report_at.

    frames is a list of descriptors, drops maps a frame index to the set of
    lost packets, and the result is the list of receiver matches.
    """
    matches = []
    waiting = {}
    for number, frame in enumerate(frames):
        reports = [(report_at, report) for report in waiting.pop(number, [])]
        result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference), reports=reports)
        got = receive(receiver, result, drops.get(number, ()))
        if got.reports():
            waiting.setdefault(number + late, []).extend(got.reports())
        matches.append(same_picture(got.reconstruction, result.reconstruction))
    return matches


@pytest.mark.parametrize("late", [1, 2])
def test_reports_one_and_two_frames_late_next_to_the_band(rng, late):
    scene = Scene(rng, 6, 8)
    frames = [link_desc(6, 8, rows_per_slice=2, refresh=2, range_y=16, weight=1000)] * 7
    matches = run_with_receiver(scene, encoder.Encoder(), LinkReceiver(), frames, {2: {1, 3}}, 5, late=late)
    assert matches[:2] == [True, True] and not matches[2]
    assert all(matches[3 + late:]), matches


@pytest.mark.parametrize("every", [1, 4])
def test_lost_headers_with_adaptation(rng, every):
    scene = Scene(rng, 3, 4)
    frames = [link_desc(3, 4, rows_per_slice=1, adapt=number % every == 0) for number in range(9)]
    state = encoder.Encoder()
    matches = run_with_receiver(scene, state, LinkReceiver(), frames, {3: {"header"}, 6: {"header"}}, 4)
    assert not matches[3] and not matches[6]
    assert matches[:3] == [True] * 3 and matches[5] and all(matches[8:]), matches


def test_reports_across_a_change_of_slice_rows_and_range(rng):
    state = history_state([(12, 2, 16, False), (12, 3, 40, False), (12, 4, 8, False)])
    outcome = state.place(LossReport(0, 2), 2)
    # rows 4-5 of frame 0, widened by 3 rows through frame 1 (slices of 3 rows), then by 1 through frame 2
    assert outcome.widened == [(4, 5), (1, 8), (0, 11)]
    scene = Scene(rng, 3, 6)
    frames = [link_desc(3, 6, rows_per_slice=2, range_y=16, weight=400),
              link_desc(3, 6, rows_per_slice=2, range_y=16, weight=400),
              link_desc(3, 6, rows_per_slice=3, range_y=40, weight=400),
              link_desc(3, 6, rows_per_slice=1, range_y=8, weight=400),
              link_desc(3, 6, rows_per_slice=1, range_y=8, weight=400),
              link_desc(3, 6, rows_per_slice=1, range_y=8, weight=400)]
    matches = run_with_receiver(scene, encoder.Encoder(), LinkReceiver(), frames, {1: {2}}, 7, late=2)
    assert not matches[1] and all(matches[4:]), matches


def test_rejected_link_frame_keeps_pending_rows_and_band(rng):
    scene = Scene(rng, 4, 3)
    state = encoder.Encoder()
    frame = link_desc(4, 3, rows_per_slice=1, refresh=1)
    for _ in range(3):
        state.encode_frame(frame, BANKS, scene.next_frame(state.reference))
    state.loss_report(state.frame_num, 1)
    before = (copy.deepcopy(state.recovery.cur_records), copy.deepcopy(state.recovery.ref_records),
              state.recovery.band, state.refresh_pos, set(state.pending_rows))
    rejected = state.encode_frame(dict(frame, budget=100), BANKS, scene.next_frame(state.reference))
    assert rejected.rejected
    after = (state.recovery.cur_records, state.recovery.ref_records, state.recovery.band, state.refresh_pos,
             state.pending_rows)
    assert after == before and before[4] == {1}
    result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference))
    assert result.ref_valid[:3] == [True, False, True]
    assert result.band.first == before[2].first + 1 and result.band.seq == before[2].seq + 1


@pytest.mark.parametrize("run", range(3))
def test_random_losses_reported_in_the_next_frame(rng, run):
    # every loss is reported during the next frame at a random point, so a frame matches whenever neither
    # it nor the frame before it lost a packet
    columns, rows = 4, 4
    scene = Scene(rng, columns, rows)
    state = encoder.Encoder()
    receiver = LinkReceiver()
    rows_per_slice = int(rng.integers(1, 3))
    slices = -(-rows // rows_per_slice)
    waiting = []
    lost = []
    for number in range(12):
        frame = link_desc(columns, rows, rows_per_slice=rows_per_slice, refresh=int(rng.integers(0, 3)),
                          range_y=int(rng.choice([8, 16, 40])), weight=int(rng.choice([20, 400])),
                          adapt=bool(rng.integers(0, 2)))
        point = rng.choice(["start", "verdict", "end", int(rng.integers(0, columns * rows))])
        point = int(point) if str(point).isdigit() else str(point)
        result = state.encode_frame(frame, BANKS, scene.next_frame(state.reference),
                                    reports=[(point, report) for report in waiting])
        drops = set()
        if number and rng.random() < 0.4:
            drops = {"header"} if rng.random() < 0.3 else {int(rng.integers(0, slices))}
        got = receive(receiver, result, drops)
        waiting = got.reports()
        lost.append(bool(drops))
        same = same_picture(got.reconstruction, result.reconstruction)
        if not lost[-1] and not (number and lost[-2]):
            assert same, f"frame {number}: losses {lost}, point {point}"
