import pytest

from jv_model import encoder, libjpeg, records
from helpers import desc, encode, random_banks


def sequence(rng, chroma_formats):
    """Frames in the given formats with slices, adapted tables, fallbacks and fills."""
    state = encoder.Encoder()
    banks = random_banks(rng)
    frames = []
    for index, chroma in enumerate(chroma_formats):
        kind = records.CONTENT_KINDS[index % len(records.CONTENT_KINDS)]
        width, height = int(rng.integers(16, 120)), int(rng.integers(16, 90))
        result, _ = encode(width, height, chroma, rng, kind, banks=banks, encoder_state=state,
                           adapt=index % 3 != 2, rows_per_slice=int(rng.integers(1, 4)),
                           qbank=index % 2)
        assert not result.rejected
        frames.append(result.jpeg)

    # a cut-short frame and a budget-limited frame
    planes = records.make_frame_planes(64, 48, chroma_formats[0], rng, "random")
    frame_records = records.frame_records(planes, chroma_formats[0], 64, 48)
    cut = state.encode_frame(desc(64, 48, chroma_formats[0], 2), banks, frame_records[:3])
    assert cut.events["CUT_SHORT"] == 1
    frames.append(cut.jpeg)
    limited = state.encode_frame(desc(64, 48, chroma_formats[0], 1, budget=2500), banks, frame_records)
    assert limited.events["FALLBACK"] and not limited.rejected
    frames.append(limited.jpeg)
    return frames


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
def test_ffmpeg_decodes_a_sequence(build_dir, rng, chroma):
    frames = sequence(rng, [chroma] * 8)
    ok, errors = libjpeg.ffmpeg_decode_ok(frames, build_dir, name=f"sequence_{chroma}")
    assert ok, errors


def test_ffmpeg_decodes_mixed_formats(build_dir, rng):
    frames = sequence(rng, [1, 0, 3, 2, 1, 3, 0, 2])
    ok, errors = libjpeg.ffmpeg_decode_ok(frames, build_dir, name="sequence_mixed")
    assert ok, errors


@pytest.mark.parametrize("damage", ["truncated", "zero width"])
def test_ffmpeg_reports_a_broken_frame(build_dir, rng, damage):
    frames = sequence(rng, [1, 1])
    frame = frames[0]
    if damage == "truncated":
        broken = frame[:len(frame) // 2]
    else:
        start = frame.index(b"\xff\xc0")
        broken = frame[:start + 7] + b"\x00\x00" + frame[start + 9:]
    ok, _ = libjpeg.ffmpeg_decode_ok([frames[1], broken], build_dir, name="sequence_broken")
    assert not ok
