from collections import Counter

import numpy as np
import pytest

from jv_model import decoder, dct, encoder, huffman, libjpeg, records
from helpers import (QT_ONES, assert_same_coefficients, desc, encode, expected_histogram, random_banks,
                     reencode_result, stuffed)

# T.81 tables K.3 and K.4 and the EOB codes of K.5 and K.6
LUMA_DC = ["00", "010", "011", "100", "101", "110", "1110", "11110", "111110", "1111110", "11111110",
           "111111110"]
CHROMA_DC = ["00", "01", "10", "110", "1110", "11110", "111110", "1111110", "11111110", "111111110",
             "1111111110", "11111111110"]
EOB = {False: "1010", True: "00"}


def hex_bytes(text):
    return bytes.fromhex(text.replace(" ", ""))


def dht_body(gray):
    body = b""
    classes = [(0x00, 0), (0x10, 1)] + ([] if gray else [(0x01, 2), (0x11, 3)])
    for class_id, table_id in classes:
        body += bytes([class_id]) + bytes(huffman.ANNEX_K_BITS[table_id]) + bytes(huffman.ANNEX_K_HUFFVAL[table_id])
    return body


def test_header_gray_literal():
    natural = list(range(1, 65))
    banks = [[natural, [1] * 64], QT_ONES[0]]
    planes = {"Y": np.full((8, 8), 128, dtype=np.uint8)}
    result = encoder.Encoder().encode_frame(desc(5, 3, 0), banks, records.frame_records(planes, 0, 5, 3))
    body = dht_body(True)
    expected = (hex_bytes("FFD8 FFDB 0043 00") + bytes(k + 1 for k in dct.ZIGZAG)
                + hex_bytes("FFC4") + (len(body) + 2).to_bytes(2, "big") + body
                + hex_bytes("FFC0 000B 08 0003 0005 01 01 11 00")
                + hex_bytes("FFDD 0004 0001")
                + hex_bytes("FFDA 0008 01 01 00 00 3F 00"))
    assert result.packets[0] == (0, expected)
    # one MCU: DC category 0, EOB, padding, EOI
    assert result.packets[1] == (1, hex_bytes("2B FFD9"))


def test_header_420_literal():
    luma = [2] * 64
    chroma = [3] * 64
    banks = [QT_ONES[0], [luma, chroma]]
    rng = np.random.default_rng(3)
    planes = records.make_frame_planes(40, 24, 1, rng, "random")
    result = encoder.Encoder().encode_frame(desc(40, 24, 1, qbank=1), banks, records.frame_records(planes, 1, 40, 24))
    body = dht_body(False)
    expected = (hex_bytes("FFD8 FFDB 0084 00") + bytes(luma) + hex_bytes("01") + bytes(chroma)
                + hex_bytes("FFC4") + (len(body) + 2).to_bytes(2, "big") + body
                + hex_bytes("FFC0 0011 08 0018 0028 03 01 22 00 02 11 01 03 11 01")
                + hex_bytes("FFDD 0004 0003")
                + hex_bytes("FFDA 000C 03 01 00 02 11 03 11 00 3F 00"))
    assert result.packets[0][1] == expected


@pytest.mark.parametrize("chroma", [0, 3])
def test_dc_only_frames_bit_exact(rng, chroma):
    """Flat blocks code DC only; the expected bytes are built here from the T.81 code strings."""
    stuffed_bytes = 0
    for trial in range(12):
        columns, rows = int(rng.integers(1, 6)), int(rng.integers(1, 11))
        rows_per_slice = int(rng.integers(1, 4))
        q_luma, q_chroma = (int(value) for value in rng.choice([1, 2, 4, 8, 16], 2))
        banks = [[[q_luma] * 64, [q_chroma] * 64]] * 2
        names = ["Y"] if chroma == 0 else ["Y", "Cb", "Cr"]
        levels = {name: rng.choice([0, 1, 127, 128, 129, 200, 255], (rows, columns)) for name in names}
        planes = {name: np.kron(levels[name], np.ones((8, 8))).astype(np.uint8) for name in names}
        result = encoder.Encoder().encode_frame(
            desc(8 * columns, 8 * rows, chroma, rows_per_slice=rows_per_slice), banks,
            records.frame_records(planes, chroma, 8 * columns, 8 * rows))

        packets = []
        for first_row in range(0, rows, rows_per_slice):
            data = b""
            for row in range(first_row, min(first_row + rows_per_slice, rows)):
                bits = ""
                predictor = {name: 0 for name in names}
                for column in range(columns):
                    for name in names:
                        step = q_luma if name == "Y" else q_chroma
                        value = 8 * (int(levels[name][row, column]) - 128)
                        q = (abs(value) + step // 2) // step * (1 if value >= 0 else -1)
                        difference = q - predictor[name]
                        predictor[name] = q
                        category = abs(difference).bit_length()
                        extra = difference if difference >= 0 else difference + (1 << category) - 1
                        codes = LUMA_DC if name == "Y" else CHROMA_DC
                        bits += codes[category] + (format(extra, f"0{category}b") if category else "")
                        bits += EOB[name != "Y"]
                bits += "1" * (-len(bits) % 8)
                data += stuffed(bits) + bytes([0xFF, 0xD9 if row == rows - 1 else 0xD0 + row % 8])
            packets.append(data)
        assert [data for _, data in result.packets[1:]] == packets, f"trial {trial}"
        stuffed_bytes += sum(data.count(b"\xff\x00") for data in packets)
    assert stuffed_bytes, "no stuffed byte was exercised"


def check_structure(result, frame):
    columns, rows = records.mcu_grid(frame["width"], frame["height"], frame["chroma"])
    rows_per_slice = frame["rows_per_slice"]
    slices = -(-rows // rows_per_slice)
    assert len(result.packets) == 1 + slices
    assert result.packets[0][0] == (result.frame_num << 4)
    for index, (tuser, data) in enumerate(result.packets[1:]):
        assert tuser == 1 | (result.frame_num << 4) | (index << 20)
        last_row = min((index + 1) * rows_per_slice, rows) - 1
        end = 0xD9 if last_row == rows - 1 else 0xD0 + last_row % 8
        assert data[-2:] == bytes([0xFF, end])
    decoded = decoder.decode_jpeg(result.jpeg)
    headers = decoded.headers
    assert headers.segments == ["SOI", "DQT", "DHT", "SOF0", "DRI", "SOS", "EOI"]
    assert headers.restart_interval == columns
    assert headers.restart_markers == [row % 8 for row in range(rows - 1)]
    assert (headers.width, headers.height) == (frame["width"], frame["height"])
    return decoded


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
@pytest.mark.parametrize("kind", records.CONTENT_KINDS)
def test_round_trip(build_dir, rng, chroma, kind):
    """libjpeg-turbo and the model decoder read back exactly the model's coefficients."""
    width, height = int(rng.integers(1, 90)), int(rng.integers(1, 70))
    rows_per_slice = int(rng.integers(1, 5))
    qbank = int(rng.integers(0, 2))
    result, _ = encode(width, height, chroma, rng, kind, rows_per_slice=rows_per_slice, qbank=qbank)
    assert not result.rejected and result.events["FRAME_DONE"] == 1
    assert result.events["FALLBACK"] == 0
    expected = result.coefficients()
    decoded = check_structure(result, desc(width, height, chroma, rows_per_slice))
    assert_same_coefficients(decoded.coefficients, expected, "model decoder")
    assert_same_coefficients(libjpeg.read_coefficients(result.jpeg, build_dir), expected, "libjpeg-turbo")
    assert decoded.headers.qtables[0] == list(result.qtables[0])


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
def test_full_width(build_dir, rng, chroma):
    mcu_h = records.mcu_geometry(chroma)[1]
    result, _ = encode(4096, 2 * mcu_h + 3, chroma, rng, "smooth", rows_per_slice=2)
    assert result.columns == 4096 // records.mcu_geometry(chroma)[0]
    expected = result.coefficients()
    check_structure(result, desc(4096, 2 * mcu_h + 3, chroma, 2))
    assert_same_coefficients(libjpeg.read_coefficients(result.jpeg, build_dir), expected, "libjpeg-turbo")


def test_restart_numbers_wrap(rng):
    result, _ = encode(8, 8 * 19, 0, rng, "flat", rows_per_slice=7)
    markers = [data[-1] for _, data in result.packets[1:]]
    assert markers == [0xD6, 0xD5, 0xD9]
    assert decoder.decode_jpeg(result.jpeg).headers.restart_markers == [row % 8 for row in range(18)]


def test_frame_numbers_wrap():
    state = encoder.Encoder()
    state.next_frame_num = 0xFFFE
    planes = {"Y": np.zeros((8, 8), dtype=np.uint8)}
    numbers = []
    for _ in range(3):
        result = state.encode_frame(desc(8, 8, 0), QT_ONES, records.frame_records(planes, 0, 8, 8))
        numbers.append(result.frame_num)
        assert result.packets[1][0] == 1 | (result.frame_num << 4)
    assert numbers == [0xFFFE, 0xFFFF, 0]


def test_adaptive_sets(build_dir, rng):
    """A set built at the end of an ADAPT frame is current from the next frame with ADAPT set."""
    state = encoder.Encoder()
    banks = random_banks(rng)
    sequence = [True, True, False, False, True, True, True]
    names = []
    for adapt in sequence:
        pending_before = state.pending
        result, _ = encode(48, 32, 1, rng, "smooth", banks=banks, encoder_state=state, adapt=adapt,
                           rows_per_slice=1)
        names.append(result.table_set.name)
        if adapt and pending_before is not None:
            assert result.table_set is pending_before
        assert result.events["BUILD_DONE"] == int(adapt)
        assert state.set_pending == (adapt or pending_before is not None)
        assert state.cur_set == {"default": 0, "half0": 1, "half1": 2}[result.table_set.name]
        headers = decoder.decode_jpeg(result.jpeg).headers
        for key, table_id in {(0, 0): 0, (1, 0): 1, (0, 1): 2, (1, 1): 3}.items():
            table = result.table_set[table_id]
            assert headers.huffman[key] == (table.bits, table.huffval)
        assert_same_coefficients(libjpeg.read_coefficients(result.jpeg, build_dir), result.coefficients())
    assert names == ["default", "half0", "half0", "half0", "half1", "half0", "half1"]


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
def test_histogram_counts_every_symbol(rng, chroma):
    """Every coded symbol of an ADAPT frame is counted, and a frame without ADAPT is not counted."""
    state = encoder.Encoder()
    for adapt in (False, False, True):
        result, _ = encode(40, 24, chroma, rng, "random", encoder_state=state, adapt=adapt)
        if not adapt:
            assert all(not table for table in state.histogram)
    counted = expected_histogram(decoder.decode_coefficients(result.jpeg), chroma)
    rebuilt = huffman.build_set(counted, "half0")
    assert [table.bits for table in result.built_set.tables] == [table.bits for table in rebuilt.tables]
    assert all(not table for table in state.histogram)


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
@pytest.mark.parametrize("kind", ["random", "stuffing", "max", "checker"])
def test_reencode_bit_exact(rng, chroma, kind):
    """The model's slices equal a string-based re-encoding of their own coefficients."""
    state = encoder.Encoder()
    for adapt in (True, True, False):
        width, height = int(rng.integers(8, 60)), int(rng.integers(8, 50))
        rows_per_slice = int(rng.integers(1, 4))
        result, _ = encode(width, height, chroma, rng, kind, encoder_state=state, adapt=adapt,
                           rows_per_slice=rows_per_slice, banks=[[[1] * 64, [2] * 64], [[3] * 64, [5] * 64]],
                           qbank=int(rng.integers(0, 2)))
        expected = reencode_result(result, rows_per_slice)
        assert [data for _, data in result.packets[1:]] == expected


@pytest.mark.parametrize("chroma", [0, 3])
def test_stuffed_byte_before_a_marker(rng, chroma):
    """A byte that padding completes to 0xFF is stuffed before the marker."""
    found = 0
    for columns in range(1, 60):
        result, _ = encode(8 * columns, 16, chroma, rng, "stuffing", rows_per_slice=1, banks=QT_ONES)
        packets = [data for _, data in result.packets[1:]]
        assert packets == reencode_result(result, 1)
        found += sum(data[-4:-2] == b"\xff\x00" for data in packets)
        if found >= 3:
            break
    assert found >= 3, "no row ended in a byte that padding completed to 0xFF"
