import copy

import pytest

from jv_model import encoder, libjpeg, records
from helpers import QT_ONES, assert_same_coefficients, desc, random_banks, reencode_result


def admission_limit(width, height, chroma, rows_per_slice, fb_bound):
    columns, rows = records.mcu_grid(width, height, chroma)
    rows_max = min(rows_per_slice, rows)
    return 31 * rows_max + rows_max * columns * fb_bound


def check_slices(result, frame):
    columns, rows = records.mcu_grid(frame["width"], frame["height"], frame["chroma"])
    for index, (_, data) in enumerate(result.packets[1:]):
        assert 8 * len(data) <= frame["budget"], f"slice {index}: {8 * len(data)} bits over {frame['budget']}"
        first = index * frame["rows_per_slice"] * columns
        last = min(first + frame["rows_per_slice"] * columns, columns * rows)
        assert result.slice_bits[index] == sum(result.mcu_bits[first:last])


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
@pytest.mark.parametrize("kind", ["random", "stuffing", "smooth", "checker", "max"])
def test_no_slice_exceeds_its_budget(build_dir, rng, chroma, kind):
    """Random content and budgets from the admission limit up to about the unguarded size."""
    state = encoder.Encoder()
    coded = fallback = stuffed = 0
    for trial in range(6):
        width, height = int(rng.integers(8, 80)), int(rng.integers(8, 56))
        rows_per_slice = int(rng.integers(1, 4))
        banks = random_banks(rng) if trial % 2 else [[[1] * 64, [1] * 64]] * 2
        qbank = int(rng.integers(0, 2))
        adapt = bool(trial >= 3)
        planes = records.make_frame_planes(width, height, chroma, rng, kind, qtables=banks[qbank])
        frame_records = records.frame_records(planes, chroma, width, height)

        probe_state = copy.deepcopy(state)
        free = desc(width, height, chroma, rows_per_slice, adapt=adapt, qbank=qbank)
        unguarded = probe_state.encode_frame(free, banks, frame_records)
        limit = admission_limit(width, height, chroma, rows_per_slice, unguarded.fb_bound)
        largest = max(8 * len(data) for _, data in unguarded.packets[1:])
        budget = int(rng.integers(limit, max(limit + 1, int(largest * 1.1))))

        frame = dict(free, budget=budget)
        result = state.encode_frame(frame, banks, frame_records)
        assert not result.rejected
        check_slices(result, frame)
        fallback += result.events["FALLBACK"]
        coded += result.mcu_kinds.count("coded")
        stuffed += sum(data.count(b"\xff\x00") for _, data in result.packets[1:])
        assert_same_coefficients(libjpeg.read_coefficients(result.jpeg, build_dir), result.coefficients())
        assert [data for _, data in result.packets[1:]] == reencode_result(result, rows_per_slice)
    assert fallback and coded, f"the guard was not exercised: {fallback} fallbacks, {coded} coded"
    if kind == "stuffing":
        assert stuffed > 20


@pytest.mark.parametrize("chroma", [0, 1, 2, 3])
def test_budget_at_the_limit_forces_fallback_from_the_first_mcu(build_dir, rng, chroma):
    width, height, rows_per_slice = 48, 40, 2
    planes = records.make_frame_planes(width, height, chroma, rng, "random")
    frame_records = records.frame_records(planes, chroma, width, height)
    fb_bound = {0: 48, 1: 288, 2: 192, 3: 144}[chroma]
    frame = desc(width, height, chroma, rows_per_slice, budget=admission_limit(width, height, chroma,
                                                                            rows_per_slice, fb_bound))
    result = encoder.Encoder().encode_frame(frame, QT_ONES, frame_records)
    assert not result.rejected and result.fb_bound == fb_bound
    assert result.events["FALLBACK"] == len(frame_records)
    assert result.fallback_mcus[0] == (0, 0)
    assert set(result.mcu_kinds) == {"fallback"}
    check_slices(result, frame)
    assert_same_coefficients(libjpeg.read_coefficients(result.jpeg, build_dir), result.coefficients())


def test_stuffing_heavy_slices_at_tight_budgets(rng):
    """Dense 0xFF content with the default set, budgets stepped up from the limit."""
    width, height, chroma, rows_per_slice = 64, 32, 1, 1
    banks = [[[16] * 64, [16] * 64]] * 2
    free = desc(width, height, chroma, rows_per_slice)

    def density(kind):
        planes = records.make_frame_planes(width, height, chroma, rng, kind, qtables=banks[0])
        frame_records = records.frame_records(planes, chroma, width, height)
        result = encoder.Encoder().encode_frame(free, banks, frame_records)
        data = b"".join(packet for _, packet in result.packets[1:])
        return data.count(b"\xff\x00") / len(data), frame_records, result

    random_density, _, _ = density("random")
    stuffing_density, frame_records, unguarded = density("stuffing")
    assert stuffing_density > 0.2 and stuffing_density > 5 * random_density, "the content is not stuffing-heavy"

    limit = admission_limit(width, height, chroma, rows_per_slice, unguarded.fb_bound)
    largest = max(8 * len(packet) for _, packet in unguarded.packets[1:])
    fallbacks = 0
    for budget in range(limit, largest + 64, 7):
        frame = dict(free, budget=budget)
        result = encoder.Encoder().encode_frame(frame, banks, frame_records)
        check_slices(result, frame)
        fallbacks += result.events["FALLBACK"]
    assert fallbacks
