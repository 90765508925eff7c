import numpy as np
import pytest

from jv_model import dct, records


def test_geometry_matches_the_interface_manual():
    assert records.mcu_geometry(0) == (8, 8, 1, 4)
    assert records.mcu_geometry(1) == (16, 16, 6, 24)
    assert records.mcu_geometry(2) == (16, 8, 4, 16)
    assert records.mcu_geometry(3) == (8, 8, 3, 12)
    assert records.mcu_grid(4096, 2176, 1) == (256, 136)
    assert records.mcu_grid(4096, 2176, 0) == (512, 272)
    assert records.mcu_grid(17, 9, 2) == (2, 2)


def test_header_beat_fields():
    beat = records.header_beat(0x3FF, 0x155, True)
    assert beat & 1 == 1
    assert (beat >> 16) & 0x3FF == 0x3FF
    assert (beat >> 32) & 0x3FF == 0x155
    assert beat >> 42 == 0
    assert records.parse_header(beat | (0xFFFF << 64) | (0x7FFF << 1)) == (True, 0x3FF, 0x155)


def test_sample_order(rng):
    planes = records.make_frame_planes(32, 32, 1, rng, "random")
    record = records.make_record(planes, 1, 1, 1)
    assert len(record.beats) == 25 and record.tlast_index == 24
    luma = planes["Y"][16:32, 16:32]
    for row in range(16):
        beat = record.beats[1 + row]
        assert [(beat >> (8 * i)) & 0xFF for i in range(16)] == luma[row].tolist()
    cb = planes["Cb"][8:16, 8:16]
    first = record.beats[17]
    assert [(first >> (8 * i)) & 0xFF for i in range(8)] == cb[0].tolist()
    assert [(first >> (64 + 8 * i)) & 0xFF for i in range(8)] == cb[1].tolist()
    cr = planes["Cr"][8:16, 8:16]
    last = record.beats[24]
    assert [(last >> (64 + 8 * i)) & 0xFF for i in range(8)] == cr[7].tolist()


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
def test_blocks_in_coding_order(rng, chroma):
    planes = records.make_frame_planes(40, 24, chroma, rng, "random")
    mcu_w, mcu_h, blocks, beats = records.mcu_geometry(chroma)
    record = records.make_record(planes, chroma, 1, 1)
    assert len(record.beats) == 1 + beats
    decoded = records.beats_to_blocks(record.beats[1:], chroma)
    assert len(decoded) == blocks
    luma = planes["Y"][mcu_h:2 * mcu_h, mcu_w:2 * mcu_w]
    expected = [luma[top:top + 8, left:left + 8] for top in range(0, mcu_h, 8) for left in range(0, mcu_w, 8)]
    if chroma:
        expected += [planes["Cb"][8:16, 8:16], planes["Cr"][8:16, 8:16]]
    for got, want in zip(decoded, expected):
        assert np.array_equal(got, want)


def test_planes_are_padded_by_edge_replication(rng):
    planes = records.make_frame_planes(19, 11, 1, rng, "random")
    assert planes["Y"].shape == (16, 32) and planes["Cb"].shape == (8, 16)
    assert np.all(planes["Y"][:, 19:] == planes["Y"][:, 18:19])
    assert np.all(planes["Y"][11:, :] == planes["Y"][10:11, :])
    assert np.all(planes["Cb"][:, 10:] == planes["Cb"][:, 9:10])
    assert np.all(planes["Cb"][6:, :] == planes["Cb"][5:6, :])


def test_frame_records(rng):
    planes = records.make_frame_planes(48, 16, 3, rng, "smooth")
    frame = records.frame_records(planes, 3, 48, 16)
    assert len(frame) == 12
    assert [record.sof for record in frame] == [True] + [False] * 11
    assert [(record.mcu_x, record.mcu_y) for record in frame[:7]] == [(x, 0) for x in range(6)] + [(0, 1)]


def test_damage_helpers(rng):
    planes = records.make_frame_planes(16, 8, 0, rng, "random")
    record = records.make_record(planes, 0, 1, 0)
    assert len(records.short(record, 2).beats) == 3
    assert records.short(record, 2).tlast_index == 2
    assert len(records.overlong(record, 3).beats) == 8
    moved = records.record_at(record, 5, 6, sof=True)
    assert records.parse_header(moved.beats[0]) == (True, 5, 6)
    assert moved.beats[1:] == record.beats[1:]
    with pytest.raises(ValueError):
        records.short(record, 5)


def test_split_frames_follows_tlast(rng):
    planes = records.make_frame_planes(16, 8, 0, rng, "random")
    first = records.frame_records(planes, 0, 16, 8)
    second = records.frame_records(planes, 0, 16, 8)
    stray = records.make_record(planes, 0, 1, 0)
    leading, frames = records.split_frames([stray] + first + second)
    assert len(leading) == 1 and [len(frame) for frame in frames] == [2, 2]

    # a lost TLAST swallows the next record, here the next frame's start
    damaged = first[:-1] + [records.drop_tlast(first[-1])] + second
    leading, frames = records.split_frames(damaged)
    assert len(frames) == 1 and len(frames[0]) == 3
    assert len(frames[0][1].beats) == 10
    with pytest.raises(ValueError):
        records.parse_stream(records.beat_stream([records.drop_tlast(stray)]))


def test_max_content_codes_every_ac_term(rng):
    for table in ([1] * 64, [16] * 64, list(range(1, 65))):
        planes = records.make_frame_planes(16, 16, 0, rng, "max", qtables=(table, table))
        blocks = planes["Y"].reshape(2, 8, 2, 8).swapaxes(1, 2).reshape(-1, 8, 8)
        quantized = dct.quantize_blocks(dct.fdct_int_blocks(blocks), table).reshape(-1, 64)
        assert np.all(quantized[:, 1:] != 0)
