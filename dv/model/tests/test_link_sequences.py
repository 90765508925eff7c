"""Multi-frame link sequences decoded by the model's own link decoder."""

import copy

import numpy as np
import pytest

from jv_model import encoder, link
from jv_model.link_decoder import LinkDecoder

TYPES = {"skip": 0, "inter": 1, "intra": 2, "fallback": 3}


def link_desc(width, height, rows_per_slice=1, budget=0xFFFFFFFF, adapt=False, qbank=0, weight=0,
              range_x=16, range_y=16, **registers):
    """A link-frame descriptor; registers adds ref_base0, ref_stride and the like."""
    return dict(registers, **{
        "mode": 1,
        "chroma": 1,
        "adapt": adapt,
        "qbank": qbank,
        "width": width,
        "height": height,
        "rows_per_slice": rows_per_slice,
        "budget": budget,
        "lambda": weight,
        "vrange_horizontal": range_x,
        "vrange_vertical": range_y,
    })


def link_banks(rng):
    """Bank 0 of small entries, bank 1 of mixed entries, all at least 2."""
    return [
        [list(rng.integers(2, 6, 64)), list(rng.integers(2, 8, 64))],
        [list(rng.integers(2, 40, 64)), list(rng.integers(2, 60, 64))],
    ]


def tile_content(rng, kind):
    y, x = np.mgrid[0:16, 0:16]
    if kind == "vertical":
        return np.repeat(rng.integers(30, 226, (1, 16)), 16, axis=0)
    if kind == "horizontal":
        return np.repeat(rng.integers(30, 226, (16, 1)), 16, axis=1)
    if kind == "ramp":
        slope_x, slope_y = rng.integers(1, 5, 2) * rng.choice([-1, 1], 2)
        return 128 + slope_x * (x - 8) + slope_y * (y - 8)
    if kind == "noise":
        return rng.integers(0, 256, (16, 16))
    if kind == "flat":
        return np.full((16, 16), rng.integers(0, 256))
    return 128 + 40 * np.sin(x / 3.0 + rng.uniform(0, 6)) * np.cos(y / 4.0)


def world(rng, height, width):
    """Luma and chroma planes of tiles with stripes, ramps, noise, flat and smooth content."""
    kinds = ("vertical", "horizontal", "ramp", "noise", "flat", "smooth")
    luma = np.zeros((height, width))
    for top in range(0, height, 16):
        for left in range(0, width, 16):
            luma[top:top + 16, left:left + 16] = tile_content(rng, kinds[int(rng.integers(0, len(kinds)))])
    chroma = []
    for _ in range(2):
        y, x = np.mgrid[0:height // 2, 0:width // 2]
        plane = 128 + 50 * np.sin(x / 5.0 + rng.uniform(0, 6)) + rng.normal(0, 6, (height // 2, width // 2))
        chroma.append(plane)
    return [np.clip(np.rint(plane), 0, 255).astype(np.uint8) for plane in [luma] + chroma]


def window(planes, left, top, rows, columns):
    luma, cb, cr = planes
    return {
        "Y": luma[top:top + 16 * rows, left:left + 16 * columns].copy(),
        "Cb": cb[top // 2:top // 2 + 8 * rows, left // 2:left // 2 + 8 * columns].copy(),
        "Cr": cr[top // 2:top // 2 + 8 * rows, left // 2:left // 2 + 8 * columns].copy(),
    }


class Sequence:
    """Moving content over still columns, a scene cut, vectors out of range and tight budgets."""

    def __init__(self, rng, columns, rows, still_columns=2):
        self.rng = rng
        self.columns, self.rows = columns, rows
        self.still_columns = still_columns
        self.world = world(rng, 16 * rows + 96, 16 * columns + 96)
        self.offset = (48, 48)
        self.still = window(self.world, *self.offset, rows, columns)

    def next_source(self, step, cut=None):
        """Source planes after moving the window by step, and the vector of every MB."""
        self.offset = (self.offset[0] + step[0], self.offset[1] + step[1])
        source = window(self.world, *self.offset, self.rows, self.columns)
        source["Y"][:, :16 * self.still_columns] = self.still["Y"][:, :16 * self.still_columns]
        for name in ("Cb", "Cr"):
            source[name][:, :8 * self.still_columns] = self.still[name][:, :8 * self.still_columns]
        vectors = {}
        for mb_y in range(self.rows):
            for mb_x in range(self.columns):
                vectors[(mb_x, mb_y)] = (0, 0) if mb_x < self.still_columns else step
        if cut is not None:
            mb_x, mb_y = cut
            source["Y"][16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16] = self.rng.integers(0, 256, (16, 16))
        return source, vectors


def probe_bound(state, frame, banks, frame_records):
    """FB_BOUND that a frame will use, from a copy of the encoder."""
    return copy.deepcopy(state).encode_frame(frame, banks, frame_records).fb_bound


def intra_predictions(planes, mb_x, mb_y, index, top_ok):
    """Every available luma prediction of block index of an MB from decoded planes."""
    luma = planes["Y"].astype(np.int64)
    top = 16 * mb_y + 8 * (index // 2)
    left = 16 * mb_x + 8 * (index % 2)
    has_above = index >= 2 or top_ok
    has_left = index % 2 == 1 or mb_x > 0
    above = luma[top - 1, left:left + 8] if has_above else None
    beside = luma[top:top + 8, left - 1] if has_left else None
    if has_above and has_left:
        average = (above.sum() + beside.sum() + 8) // 16
    elif has_above or has_left:
        average = ((above if has_above else beside).sum() + 4) // 8
    else:
        average = 128
    predictions = {0: np.full((8, 8), average)}
    if has_left:
        predictions[1] = np.tile(beside[:, None], (1, 8))
    if has_above:
        predictions[2] = np.tile(above[None, :], (8, 1))
    if has_above and has_left:
        predictions[3] = np.clip(beside[:, None] + above[None, :] - luma[top - 1, left - 1], 0, 255)
    return predictions


def check_frame(result, frame, decoder, source, colocated, seen):
    """Everything one accepted link frame must satisfy against the decoder's view of it."""
    assert not result.rejected and not result.aborted
    recon = decoder.decode_frame(result.packets)
    for name in ("Y", "Cb", "Cr"):
        difference = np.argwhere(recon[name] != result.reconstruction[name])
        assert not len(difference), f"frame {result.frame_num}: {name} differs first at {difference[0]}"

    columns = result.columns
    assert [8 * len(data) <= frame["budget"] for data in result.link_packets[1:]] == \
        [True] * len(result.link_packets[1:])
    assert result.slice_bits == decoder.slice_bits
    assert len(decoder.mbs) == len(result.decisions) == columns * result.rows

    spare = frame["budget"] - 135
    bound = result.fb_current
    for slice_index, first_row in enumerate(range(0, result.rows, frame["rows_per_slice"])):
        slice_mbs = min(frame["rows_per_slice"], result.rows - first_row) * columns
        used = 0
        for j in range(slice_mbs):
            position = first_row * columns + j
            decision = result.decisions[position]
            decoded = decoder.mbs[position]
            label = f"frame {result.frame_num} MB ({decision.x}, {decision.y})"
            assert decision.mb_type == decoded.mb_type, label
            assert decision.bits == decoded.bits, label
            seen["types"].add(decision.type_name)
            left = slice_mbs - j

            # guard and choice from the recorded candidates
            assert spare - used >= left * bound, f"{label}: the guard had to force a fallback"
            assert not decision.forced
            allowed = {kind for kind, bits in decision.candidate_bits.items()
                       if used + bits + (left - 1) * bound <= spare}
            assert set(decision.allowed) == allowed, label
            best = min(allowed, key=lambda kind: (decision.costs[kind], kind))
            assert decision.mb_type == best, label
            assert decision.fallback_event == (best == 3 and 2 not in allowed), label
            used += decision.bits

            # the chosen cost from the decoder's reconstruction
            parts = link.mb_parts(source, decision.x, decision.y)
            rebuilt = link.mb_parts(recon, decision.x, decision.y)
            distortion = sum(int(((a.astype(np.int64) - b.astype(np.int64)) ** 2).sum())
                             for a, b in zip(parts, rebuilt))
            assert decision.costs[decision.mb_type] == 16 * distortion + frame["lambda"] * decision.bits, label

            if result.intra_frame:
                assert set(decision.costs) == {2, 3}, label
            else:
                coloc = link.mb_parts(colocated, decision.x, decision.y) if colocated else None
                skip_distortion = sum(int(((a.astype(np.int64) - b.astype(np.int64)) ** 2).sum())
                                      for a, b in zip(parts, coloc))
                skip_bits = result.table_set[4].length[0]
                assert decision.costs[0] == 16 * skip_distortion + frame["lambda"] * skip_bits, label
                in_range = (abs(decision.mv[0]) <= frame["vrange_horizontal"]
                            and abs(decision.mv[1]) <= frame["vrange_vertical"])
                assert (1 in decision.costs) == in_range, label
            if decision.mb_type == 1:
                assert decoded.mv == tuple(decision.mv), label
            if decision.mb_type == 2:
                assert decoded.modes == decision.modes, label
                top_ok = decision.y > first_row
                for index, mode in enumerate(decoded.modes):
                    block = parts[0][8 * (index // 2):8 * (index // 2) + 8,
                                     8 * (index % 2):8 * (index % 2) + 8].astype(np.int64)
                    sads = {m: int(np.abs(block - p).sum()) for m, p in
                            intra_predictions(recon, decision.x, decision.y, index, top_ok).items()}
                    assert mode == min(sads, key=lambda m: (sads[m], m)), f"{label} block {index}: {sads}"
                    seen["modes"].add(mode)
        assert used == result.slice_bits[slice_index]
    return recon


def run_sequence(rng, columns, rows, rows_per_slice, adapt_pattern, weight, width=None, height=None):
    """Eight frames: intra, moving and still content, a scene cut, a tight budget and out-of-range vectors."""
    width = width or 16 * columns
    height = height or 16 * rows
    banks = link_banks(rng)
    state = encoder.Encoder()
    decoder = LinkDecoder()
    content = Sequence(rng, columns, rows)
    steps = [(0, 0), (2, 0), (-2, 2), (4, -2), (1, 1), (-2, -2), (2, 2), (0, 2)]
    seen = {"types": set(), "modes": set(), "set_ids": []}
    pending = False
    expected_id = last_id = 0
    for index, step in enumerate(steps):
        adapt = adapt_pattern[index % len(adapt_pattern)]
        source, vectors = content.next_source(step, cut=(columns - 1, rows - 1) if index == 5 else None)
        if index == 6:
            vectors = {key: (20, 0) if key[0] == columns - 1 else mv for key, mv in vectors.items()}
        reference = decoder.reference if index else None
        frame_records = link.frame_records(source, reference, vectors)
        frame = link_desc(width, height, rows_per_slice, adapt=adapt, qbank=index % 2, weight=weight)
        if index == 4:
            limit = 135 + min(rows_per_slice, rows) * columns * probe_bound(state, frame, banks, frame_records)
            frame["budget"] = limit + 300
        result = state.encode_frame(frame, banks, frame_records)
        assert result.intra_frame == (index == 0)

        # table-set identifier and carried lengths, followed here from the adapt pattern
        changed = adapt and pending
        if changed:
            last_id = last_id % 255 + 1
            expected_id = last_id
            pending = False
        if adapt:
            pending = True
        assert result.set_id == expected_id == result.link_packets[0][139]
        assert result.lengths_carried == (index == 0 or changed)
        seen["set_ids"].append(result.set_id)

        colocated = None if index == 0 else reference
        check_frame(result, frame, decoder, source, colocated, seen)
    return seen


@pytest.mark.parametrize("rows_per_slice, adapt_pattern, weight, size", [
    (1, (False,), 0, (80, 64)),
    (2, (True,), 64, (80, 64)),
    (3, (True, True, False, True, False, False), 400, (72, 56)),
    (5, (False, True), 16, (66, 50)),
])
def test_sequence_decodes_to_the_reconstruction(rng, rows_per_slice, adapt_pattern, weight, size):
    width, height = size
    columns, rows = -(-width // 16), -(-height // 16)
    seen = run_sequence(rng, columns, rows, rows_per_slice, adapt_pattern, weight, width, height)
    assert seen["types"] >= set(TYPES), f"MB types seen: {seen['types']}"
    assert seen["modes"] == {0, 1, 2, 3}, f"intra modes seen: {seen['modes']}"
    if any(adapt_pattern):
        assert len(set(seen["set_ids"])) > 2


def test_residual_coefficients_match_double_precision(rng):
    """Coded coefficients of inter and fallback blocks against SciPy's DCT of the residual."""
    from scipy.fft import dctn

    banks = link_banks(rng)
    state = encoder.Encoder()
    decoder = LinkDecoder()
    content = Sequence(rng, 5, 4)
    checked = excluded = 0
    for index, step in enumerate([(0, 0), (2, 0), (2, 2), (-4, 2)]):
        source, vectors = content.next_source(step)
        reference = decoder.reference
        frame = link_desc(80, 64, 2, qbank=index % 2, weight=32)
        result = state.encode_frame(frame, banks, link.frame_records(source, reference, vectors))
        decoder.decode_frame(result.packets)
        qtables = [np.array(banks[index % 2][table]).reshape(8, 8) for table in (0, 1)]
        for decision, decoded in zip(result.decisions, decoder.mbs):
            if decision.mb_type not in (1, 3):
                continue
            parts = link.mb_parts(source, decision.x, decision.y)
            if decision.mb_type == 1:
                prediction = link.predict(reference, decision.x, decision.y, decision.mv)
            else:
                prediction = [np.full(part.shape, 128) for part in parts]
            blocks = link.blocks_of(dict(zip(("Y", "Cb", "Cr"), parts)))
            predicted = link.blocks_of(dict(zip(("Y", "Cb", "Cr"), prediction)))
            for block_index, (block, guess) in enumerate(zip(blocks, predicted)):
                residual = block.astype(np.float64) - guess.astype(np.float64)
                quotient = dctn(residual, type=2, norm="ortho") / qtables[int(block_index >= 4)]
                rounded = np.sign(quotient) * np.floor(np.abs(quotient) + 0.5)
                clear = np.abs(np.abs(quotient) - np.floor(np.abs(quotient)) - 0.5) >= 1 / 64
                if decision.mb_type == 3:
                    clear[:] = False
                    clear[0, 0] = abs(abs(quotient[0, 0]) - np.floor(abs(quotient[0, 0])) - 0.5) >= 1 / 64
                    rounded[:] = np.where(np.arange(64).reshape(8, 8) == 0, rounded, 0)
                coded = np.array(decoded.blocks[block_index]).reshape(8, 8)
                mismatch = (coded != rounded) & clear
                assert not mismatch.any(), f"MB ({decision.x}, {decision.y}) block {block_index}"
                checked += int(clear.sum())
                excluded += int((~clear).sum()) if decision.mb_type == 1 else 0
    assert checked > 1000
    assert excluded < checked / 10
