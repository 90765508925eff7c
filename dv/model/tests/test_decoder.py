import numpy as np
import pytest

from jv_model import decoder, encoder, huffman, libjpeg, records
from jv_model.decoder import JpegError
from helpers import QT_ONES, assert_same_coefficients, desc


def flat_gray_stream(rows=2):
    """8 x 8r gray frame of level 128: each row is 2B, then its marker."""
    planes = {"Y": np.full((8 * rows, 8), 128, dtype=np.uint8)}
    result = encoder.Encoder().encode_frame(desc(8, 8 * rows, 0), QT_ONES,
                                            records.frame_records(planes, 0, 8, 8 * rows))
    return result.jpeg, len(result.packets[0][1])


def segment(code, body):
    return bytes([0xFF, code]) + (len(body) + 2).to_bytes(2, "big") + bytes(body)


def handmade(dht=None, dqt=None, sof=None, sos=None, data=bytes([0x2B]), extra_segments=b""):
    """A one-block gray stream built segment by segment."""
    if dqt is None:
        dqt = bytes([0]) + bytes([1] * 64)
    if dht is None:
        dht = (bytes([0x00]) + bytes(huffman.ANNEX_K_BITS[0]) + bytes(huffman.ANNEX_K_HUFFVAL[0])
               + bytes([0x10]) + bytes(huffman.ANNEX_K_BITS[1]) + bytes(huffman.ANNEX_K_HUFFVAL[1]))
    if sof is None:
        sof = bytes([8, 0, 8, 0, 8, 1, 1, 0x11, 0])
    if sos is None:
        sos = bytes([1, 1, 0x00, 0, 63, 0])
    return (bytes([0xFF, 0xD8]) + extra_segments + segment(0xDB, dqt) + segment(0xC4, dht)
            + segment(0xC0, sof) + segment(0xDA, sos) + data + bytes([0xFF, 0xD9]))


def test_handmade_stream_is_valid():
    coefficients = decoder.decode_coefficients(handmade())
    assert coefficients["Y"].shape == (1, 1, 64) and not coefficients["Y"].any()
    stream, _ = flat_gray_stream()
    assert decoder.decode_jpeg(stream).headers.restart_markers == [0]


def bad_tables():
    dc_bits = list(huffman.ANNEX_K_BITS[0])
    ac = bytes([0x10]) + bytes(huffman.ANNEX_K_BITS[1]) + bytes(huffman.ANNEX_K_HUFFVAL[1])

    def dc(bits, values):
        return bytes([0x00]) + bytes(bits) + bytes(values)

    all_ones = [2] + [0] * 15
    overflow = [3] + [0] * 15
    return {
        "all-ones code": dc(all_ones, [0, 1]) + ac,
        "overflow": dc(overflow, [0, 1, 2]) + ac,
        "DC category 12": dc(dc_bits, list(range(11)) + [12]) + ac,
        "repeated symbol": dc(dc_bits, list(range(11)) + [3]) + ac,
        "AC size 11": dc(dc_bits, range(12)) + bytes([0x10]) + bytes([0, 1] + [0] * 14) + bytes([0x0B]),
        "table id 2": bytes([0x02]) + bytes(dc_bits) + bytes(range(12)) + ac,
        "cut short": dc(dc_bits, range(11)),
    }


TABLE_REASONS = {
    "all-ones code": "all-ones", "overflow": "overflows", "DC category 12": "category 12",
    "repeated symbol": "repeats", "AC size 11": "not a baseline run/size", "table id 2": "not baseline",
    "cut short": "cut short",
}


@pytest.mark.parametrize("case", list(TABLE_REASONS))
def test_bad_huffman_tables(case):
    with pytest.raises(JpegError, match=TABLE_REASONS[case]):
        decoder.decode_coefficients(handmade(dht=bad_tables()[case]))


@pytest.mark.parametrize("case", ["precision", "entry 0", "table 4"])
def test_bad_quantization_tables(case):
    dqt = {"precision": bytes([0x10]) + bytes([1] * 128), "entry 0": bytes([0]) + bytes([0] + [1] * 63),
           "table 4": bytes([4]) + bytes([1] * 64)}[case]
    with pytest.raises(JpegError):
        decoder.decode_coefficients(handmade(dqt=dqt))


@pytest.mark.parametrize("case", ["precision 12", "two components", "height 0", "undefined table",
                                  "scan table missing", "progressive scan", "scan order"])
def test_bad_frame_and_scan_headers(case):
    arguments = {
        "precision 12": {"sof": bytes([12, 0, 8, 0, 8, 1, 1, 0x11, 0])},
        "two components": {"sof": bytes([8, 0, 8, 0, 8, 2, 1, 0x11, 0, 2, 0x11, 0]),
                           "sos": bytes([2, 1, 0, 2, 0, 0, 63, 0])},
        "height 0": {"sof": bytes([8, 0, 0, 0, 8, 1, 1, 0x11, 0])},
        "undefined table": {"sof": bytes([8, 0, 8, 0, 8, 1, 1, 0x11, 1])},
        "scan table missing": {"sos": bytes([1, 1, 0x11, 0, 63, 0])},
        "progressive scan": {"sos": bytes([1, 1, 0x00, 0, 5, 0])},
        "scan order": {"sos": bytes([1, 2, 0x00, 0, 63, 0])},
    }[case]
    with pytest.raises(JpegError):
        decoder.decode_coefficients(handmade(**arguments))


def test_other_markers_are_refused():
    with pytest.raises(JpegError):
        decoder.decode_coefficients(handmade(extra_segments=segment(0xE0, b"JFIF\x00\x01\x01\x00\x00\x01\x00\x01\x00\x00")))
    with pytest.raises(JpegError):
        decoder.decode_coefficients(handmade(extra_segments=segment(0xFE, b"comment")))
    with pytest.raises(JpegError):
        decoder.decode_coefficients(handmade(extra_segments=bytes([0xFF])))


STREAM_REASONS = {
    "no SOI": "SOI", "truncated": "ends", "truncated header": "segment length", "after EOI": "after EOI",
    "wrong RST": "RST1 where RST0", "missing RST": "1 restart intervals", "extra RST": "3 restart intervals",
    "zero padding": "padding bits", "marker in data": "inside entropy-coded data", "long padding": "bits left",
    "no code": "no code", "empty interval": "ends inside an MCU",
}


@pytest.mark.parametrize("case", list(STREAM_REASONS))
def test_damaged_streams(case):
    stream, header = flat_gray_stream()
    data = bytearray(stream)
    assert data[header:] == bytes.fromhex("2BFFD02BFFD9")
    if case == "no SOI":
        data = data[2:]
    elif case == "truncated":
        data = data[:-1]
    elif case == "truncated header":
        data = data[:header - 3]
    elif case == "after EOI":
        data += b"\x00"
    elif case == "wrong RST":
        data[header + 2] = 0xD1
    elif case == "missing RST":
        del data[header + 1:header + 3]
    elif case == "extra RST":
        data[-2:-2] = bytes([0xFF, 0xD1])
    elif case == "zero padding":
        data[header] = 0x2A
    elif case == "marker in data":
        data[header + 3:header + 3] = bytes([0xFF, 0x01])
    elif case == "long padding":
        data[header + 1:header + 1] = bytes([0xFF, 0x00])
    elif case == "no code":
        data[header:header + 1] = bytes([0xFF, 0x00, 0xFF, 0x00])
    elif case == "empty interval":
        del data[header]
    with pytest.raises(JpegError, match=STREAM_REASONS[case]):
        decoder.decode_coefficients(bytes(data))


@pytest.mark.parametrize("gray", [True, False])
@pytest.mark.parametrize("restart_rows", [0, 1, 3])
def test_agrees_with_libjpeg_on_its_own_streams(build_dir, rng, gray, restart_rows):
    for trial in range(3):
        width, height = int(rng.integers(1, 70)), int(rng.integers(1, 70))
        sample = libjpeg.write_sample(build_dir, width, height, gray=gray, restart_rows=restart_rows,
                                      name=f"sample_{int(gray)}_{restart_rows}_{trial}")
        decoded = decoder.decode_jpeg(sample)
        mcu = 8 if gray else 16
        columns, rows = -(-width // mcu), -(-height // mcu)
        if restart_rows:
            assert decoded.headers.restart_interval == restart_rows * columns
            assert len(decoded.headers.restart_markers) == -(-rows // restart_rows) - 1
        else:
            assert decoded.headers.restart_interval == 0 and not decoded.headers.restart_markers
        assert_same_coefficients(decoded.coefficients, libjpeg.read_coefficients(sample, build_dir))
