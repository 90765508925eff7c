"""Link packet layout, CRC, and the decoder's refusal of malformed packets."""

import zlib

import numpy as np
import pytest

from jv_model import dct, encoder, huffman, link
from jv_model.link_decoder import LinkDecoder, LinkError
from test_link_sequences import Sequence, link_banks, link_desc


def two_frames(rng, rows_per_slice=1, adapt=False):
    """An intra frame and a P frame of moving content, 4x3 MBs."""
    state = encoder.Encoder()
    decoder = LinkDecoder()
    banks = link_banks(rng)
    content = Sequence(rng, 4, 3)
    results = []
    for step in ((0, 0), (2, 2)):
        source, vectors = content.next_source(step)
        frame = link_desc(64, 40, rows_per_slice, adapt=adapt, weight=40)
        result = state.encode_frame(frame, banks, link.frame_records(source, decoder.reference, vectors))
        decoder.decode_frame(result.packets)
        results.append(result)
    return results, banks


def recrc(data):
    return data[:-4] + zlib.crc32(data[:-4]).to_bytes(4, "big")


def decode_sequence(frames):
    decoder = LinkDecoder()
    for packets in frames:
        decoder.decode_frame(packets)
    return decoder


def test_crc_matches_zlib(rng):
    for length in (0, 1, 7, 64, 1000):
        data = bytes(rng.integers(0, 256, length, dtype=np.uint8))
        assert link.crc32(data) == zlib.crc32(data)
    assert link.crc32(b"123456789") == 0xCBF43926


def test_header_layout(rng):
    (first, second), banks = two_frames(rng, rows_per_slice=2)
    header = first.link_packets[0]
    assert len(header) == 141 + 412 + 1 + 4
    assert header[:3] == b"\x4a\x56\x00"
    assert int.from_bytes(header[3:5], "big") == first.frame_num == 0
    assert int.from_bytes(header[5:7], "big") == 64 and int.from_bytes(header[7:9], "big") == 40
    assert int.from_bytes(header[9:11], "big") == 2
    for table in range(2):
        natural = banks[0][table]
        assert list(header[11 + 64 * table:75 + 64 * table]) == [natural[k] for k in dct.ZIGZAG]
    assert header[139] == 0 and header[140] == 1
    lengths = header[141:553]
    assert list(lengths[:12]) == [huffman.DEFAULT_SET[0].length[c] for c in range(12)]
    assert lengths[12] == 4 and lengths[13] == 2 and lengths[12 + 161] == 16
    assert list(lengths[-64:]) == [7] * 64
    # four columns of an intra frame, every one but column 0 with its left samples
    assert header[553] == 0b0111_0000
    assert int.from_bytes(header[-4:], "big") == zlib.crc32(header[:-4])
    assert first.packets[0][0] == 2

    later = second.link_packets[0]
    assert len(later) == 146 and later[140] == 0 and later[139] == 0
    assert later[141] == 0b0111_0000 and second.left_open == [False, True, True, True]
    assert int.from_bytes(later[3:5], "big") == 1
    assert list(later[11:75]) == [banks[0][0][k] for k in dct.ZIGZAG]


def test_slice_layout(rng):
    (first, _), _ = two_frames(rng, rows_per_slice=2)
    slices = first.link_packets[1:]
    assert len(slices) == 2
    for index, data in enumerate(slices):
        assert data[:3] == b"\x4a\x56\x01"
        assert int.from_bytes(data[3:5], "big") == 0
        assert int.from_bytes(data[5:7], "big") == index
        assert data[7] == 0
        assert int.from_bytes(data[-8:-4], "big") == len(data) - 16 == -(-first.slice_bits[index] // 8)
        assert int.from_bytes(data[-4:], "big") == zlib.crc32(data[:-4])
        padding = 8 * (len(data) - 16) - first.slice_bits[index]
        assert data[-9] & ((1 << padding) - 1) == (1 << padding) - 1
        assert first.packets[1 + index][0] == 3 | (index << 20)


def mutations(frames, padded):
    """(label, frames) pairs, each a copy of the sequence with one fault in its last frame.

    padded is a slice of that frame whose data does not end on a byte boundary.
    """
    last = [bytes(data) for data in frames[-1]]
    header, slices = last[0], last[1:]

    def with_header(new):
        return frames[:-1] + [[new] + slices]

    def with_slice(index, new):
        changed = list(slices)
        changed[index] = new
        return frames[:-1] + [[header] + changed]

    def slice_field(index, offset, value):
        data = bytearray(slices[index])
        data[offset] = value
        return with_slice(index, recrc(bytes(data)))

    def data_change(index, new_data):
        data = slices[index][:8] + new_data
        return with_slice(index, recrc(data + len(new_data).to_bytes(4, "big") + b"\0\0\0\0"))

    body = slices[0][8:-8]
    yield "header CRC", with_header(header[:-1] + bytes([header[-1] ^ 1]))
    yield "header bit", with_header(bytes([header[0]]) + bytes([header[1] ^ 0x10]) + header[2:])
    yield "header sync", with_header(recrc(b"\x4a\x57" + header[2:]))
    yield "header kind", with_header(recrc(b"\x4a\x56\x01" + header[3:]))
    yield "header cut", with_header(recrc(header[:-5] + header[-4:]))
    yield "header width 0", with_header(recrc(header[:5] + b"\0\0" + header[7:]))
    yield "header rows 0", with_header(recrc(header[:9] + b"\0\0" + header[11:]))
    yield "quantization entry 1", with_header(recrc(header[:20] + b"\x01" + header[21:]))
    yield "length flag 2", with_header(recrc(header[:140] + b"\x02" + header[141:]))
    yield "unknown set", with_header(recrc(header[:139] + bytes([header[139] + 1]) + header[140:]))
    yield "left map column 0", with_header(recrc(header[:-5] + bytes([header[-5] | 0x80]) + header[-4:]))
    yield "left map past the frame", with_header(recrc(header[:-5] + bytes([header[-5] | 0x01]) + header[-4:]))
    yield "left map byte added", with_header(recrc(header[:-4] + b"\0" + header[-4:]))
    yield "slice CRC", with_slice(0, slices[0][:-1] + bytes([slices[0][-1] ^ 0x80]))
    yield "slice data bit", with_slice(0, slices[0][:9] + bytes([slices[0][9] ^ 4]) + slices[0][10:])
    yield "slice sync", slice_field(0, 1, 0x57)
    yield "slice kind", slice_field(0, 2, 0x00)
    yield "slice frame", slice_field(0, 4, slices[0][4] ^ 1)
    yield "slice index", slice_field(1, 6, 0)
    yield "slice set", slice_field(0, 7, slices[0][7] + 1)
    length = bytearray(slices[0])
    length[-5] ^= 1
    yield "length field", with_slice(0, recrc(bytes(length)))
    yield "data cut", data_change(0, body[:len(body) // 2])
    yield "data byte added", data_change(0, body + b"\xff")
    tail = slices[padded][8:-8]
    yield "padding zero", data_change(padded, tail[:-1] + bytes([tail[-1] & 0xFE]))
    yield "slice missing", frames[:-1] + [[header] + slices[:-1]]
    yield "slice added", frames[:-1] + [[header] + slices + slices[-1:]]
    yield "slices swapped", frames[:-1] + [[header] + slices[::-1]]
    yield "header only", frames[:-1] + [[header]]


@pytest.mark.parametrize("adapt", [False, True])
def test_decoder_refuses_malformed_packets(rng, adapt):
    (first, second), _ = two_frames(rng, adapt=adapt)
    frames = [first.link_packets, second.link_packets]
    padded = [index for index, bits in enumerate(second.slice_bits) if bits % 8]
    assert padded, "the padding case needs a slice that does not end on a byte boundary"
    decode_sequence(frames)
    refused = []
    for label, broken in mutations(frames, padded[0]):
        with pytest.raises(LinkError):
            decode_sequence(broken)
        refused.append(label)
    assert len(refused) == 28


def test_decoder_checks_tuser(rng):
    (first, second), _ = two_frames(rng)
    decoder = LinkDecoder()
    decoder.decode_frame(first.packets)
    packets = list(second.packets)
    user, data = packets[1]
    packets[1] = (user ^ (1 << 4), data)
    with pytest.raises(LinkError):
        decoder.decode_frame(packets)
    packets[1] = (user ^ 1, data)
    with pytest.raises(LinkError):
        decoder.decode_frame(packets)
    decoder.decode_frame(second.packets)


def test_decoder_needs_the_reference_of_the_frame_size(rng):
    (first, second), _ = two_frames(rng)
    assert any(decision.mb_type in (0, 1) for decision in second.decisions)
    decoder = LinkDecoder()
    decoder.decode_frame(first.packets)
    decoder.reference = {name: plane[:16] for name, plane in decoder.reference.items()}
    with pytest.raises(LinkError):
        decoder.decode_frame(second.packets)
    with pytest.raises(LinkError):
        LinkDecoder().decode_frame(second.packets)


def test_set_zero_must_carry_the_default_lengths(rng):
    (first, _), _ = two_frames(rng)
    header = bytearray(first.link_packets[0])
    # swap two luma DC lengths of the default set
    header[141 + 0], header[141 + 1] = header[141 + 1], header[141 + 0]
    with pytest.raises(LinkError):
        LinkDecoder().decode_frame([recrc(bytes(header))] + first.link_packets[1:])


def test_decoder_refuses_an_invalid_code(rng):
    (first, second), _ = two_frames(rng, adapt=True)
    assert second.set_id == 1 and second.lengths_carried
    header = bytearray(second.link_packets[0])
    # every side symbol of length 1 overflows the code space
    header[141 + 412 - 64:141 + 412] = bytes([1] * 64)
    decoder = LinkDecoder()
    decoder.decode_frame(first.link_packets)
    with pytest.raises(LinkError):
        decoder.decode_frame([recrc(bytes(header))] + second.link_packets[1:])
