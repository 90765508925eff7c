from collections import Counter

import numpy as np

from jv_model import dct, decoder, encoder, records

QT_ONES = [[[1] * 64, [1] * 64], [[1] * 64, [1] * 64]]


def desc(width, height, chroma, rows_per_slice=1, budget=0xFFFFFFFF, adapt=False, qbank=0, mode=0):
    return {
        "mode": mode,
        "chroma": chroma,
        "adapt": adapt,
        "qbank": qbank,
        "width": width,
        "height": height,
        "rows_per_slice": rows_per_slice,
        "budget": budget,
    }


def random_banks(rng):
    """Two banks: one of small entries and one of mixed entries."""
    small = [list(rng.integers(1, 12, 64)), list(rng.integers(1, 16, 64))]
    mixed = [list(rng.integers(1, 256, 64)), list(rng.integers(1, 100, 64))]
    return [small, mixed]


def encode(width, height, chroma, rng, kind="random", banks=None, encoder_state=None, **fields):
    banks = banks if banks is not None else random_banks(rng)
    frame = desc(width, height, chroma, **fields)
    planes = records.make_frame_planes(width, height, chroma, rng, kind, qtables=banks[frame["qbank"]])
    state = encoder_state if encoder_state is not None else encoder.Encoder()
    result = state.encode_frame(frame, banks, records.frame_records(planes, chroma, width, height))
    return result, planes


def assert_same_coefficients(got, want, label=""):
    assert sorted(got) == sorted(want), f"{label}: components {sorted(got)} against {sorted(want)}"
    for component in want:
        assert got[component].shape == want[component].shape, f"{label}: {component} shape"
        difference = np.argwhere(got[component] != want[component])
        assert not len(difference), f"{label}: {component} differs first at {difference[0]}"


def expected_histogram(coefficients, chroma):
    """Symbol counts recounted from decoded coefficients, walking MCUs in coding order."""
    counts = [Counter() for _ in range(5)]
    mcu_w, mcu_h, _, _ = records.mcu_geometry(chroma)
    layout = records.block_layout(chroma)
    rows = coefficients["Y"].shape[0] * 8 // mcu_h
    columns = coefficients["Y"].shape[1] * 8 // mcu_w
    for mcu_y in range(rows):
        predictor = {"Y": 0, "Cb": 0, "Cr": 0}
        for mcu_x in range(columns):
            for plane, top, left in layout:
                scale_y, scale_x = (mcu_h // 8, mcu_w // 8) if plane == "Y" else (1, 1)
                block = coefficients[plane][mcu_y * scale_y + top // 8, mcu_x * scale_x + left // 8]
                dc_table, ac_table = (0, 1) if plane == "Y" else (2, 3)
                scan = block[list(dct.ZIGZAG)]
                counts[dc_table][abs(int(scan[0]) - predictor[plane]).bit_length()] += 1
                predictor[plane] = int(scan[0])
                previous = 0
                for index in np.flatnonzero(scan[1:]) + 1:
                    run = int(index) - previous - 1
                    counts[ac_table][0xF0] += run // 16
                    counts[ac_table][((run % 16) << 4) | abs(int(scan[index])).bit_length()] += 1
                    previous = int(index)
                if previous != 63:
                    counts[ac_table][0x00] += 1
    return [Counter({symbol: count for symbol, count in table.items() if count}) for table in counts]


def stuffed(bits):
    data = bytearray()
    for index in range(0, len(bits), 8):
        value = int(bits[index:index + 8], 2)
        data.append(value)
        if value == 0xFF:
            data.append(0)
    return bytes(data)


def annex_c_codes(bits, huffval):
    """Codes by the T.81 Annex C procedure (size table, then code table), as bit strings."""
    sizes = [length + 1 for length in range(16) for _ in range(bits[length])]
    codes = []
    code = 0
    size = sizes[0] if sizes else 0
    for entry in sizes:
        while entry > size:
            code <<= 1
            size += 1
        codes.append(format(code, f"0{entry}b"))
        code += 1
    return dict(zip(huffval, codes))


def reencode(coefficients, columns, rows, chroma, tables, rows_per_slice):
    """Slice packets rebuilt as bit strings from decoded coefficients, every MCU coded in full."""
    mcu_w, mcu_h, _, _ = records.mcu_geometry(chroma)
    layout = records.block_layout(chroma)
    packets = []
    for first_row in range(0, rows, rows_per_slice):
        data = b""
        for row in range(first_row, min(first_row + rows_per_slice, rows)):
            bits = ""
            predictor = {"Y": 0, "Cb": 0, "Cr": 0}
            for column in range(columns):
                for plane, top, left in layout:
                    scale_y, scale_x = (mcu_h // 8, mcu_w // 8) if plane == "Y" else (1, 1)
                    block = coefficients[plane][row * scale_y + top // 8, column * scale_x + left // 8]
                    dc_codes, ac_codes = tables[plane]
                    scan = [int(block[k]) for k in dct.ZIGZAG]
                    difference = scan[0] - predictor[plane]
                    predictor[plane] = scan[0]
                    bits += dc_codes[abs(difference).bit_length()] + amplitude(difference)
                    run = 0
                    for value in scan[1:]:
                        if value == 0:
                            run += 1
                            continue
                        while run >= 16:
                            bits += ac_codes[0xF0]
                            run -= 16
                        bits += ac_codes[(run << 4) | abs(value).bit_length()] + amplitude(value)
                        run = 0
                    if run:
                        bits += ac_codes[0x00]
            bits += "1" * (-len(bits) % 8)
            data += stuffed(bits) + bytes([0xFF, 0xD9 if row == rows - 1 else 0xD0 + row % 8])
        packets.append(data)
    return packets


def amplitude(value):
    size = abs(value).bit_length()
    if size == 0:
        return ""
    return format(value if value > 0 else value + (1 << size) - 1, f"0{size}b")


def reencode_result(result, rows_per_slice):
    """reencode() applied to a frame's own stream, with the tables of its header."""
    decoded = decoder.decode_jpeg(result.jpeg)
    codes = {key: annex_c_codes(*table) for key, table in decoded.headers.huffman.items()}
    tables = {"Y": (codes[(0, 0)], codes[(1, 0)])}
    if result.chroma:
        tables["Cb"] = tables["Cr"] = (codes[(0, 1)], codes[(1, 1)])
    return reencode(decoded.coefficients, result.columns, result.rows, result.chroma, tables, rows_per_slice)
