"""State that link frames carry across frames: intra requests, reference buffers, table sets and errors."""

from collections import Counter

from jv_model import dct, encoder, huffman, link, records, regs
from jv_model.link_decoder import LinkDecoder
from helpers import desc as jpeg_desc
from test_link_sequences import Sequence, check_frame, link_banks, link_desc


def new_seen():
    return {"types": set(), "modes": set()}


class Link:
    """An encoder and a decoder driven with link frames of moving content."""

    def __init__(self, rng, columns=4, rows=3):
        self.rng = rng
        self.state = encoder.Encoder()
        self.decoder = LinkDecoder()
        self.banks = link_banks(rng)
        self.resize(columns, rows)

    def resize(self, columns, rows):
        self.columns, self.rows = columns, rows
        self.content = Sequence(self.rng, columns, rows)

    def frame(self, step=(2, 0), check=True, **fields):
        source, vectors = self.content.next_source(step)
        reference = self.decoder.reference
        if reference is not None and reference["Y"].shape != source["Y"].shape:
            reference = None
        frame = link_desc(16 * self.columns, 16 * self.rows, 1, **fields)
        frame_records = link.frame_records(source, reference, vectors)
        result = self.state.encode_frame(frame, self.banks, frame_records)
        if check and not result.rejected:
            check_frame(result, frame, self.decoder, source, reference, new_seen())
        return result

    def jpeg(self, adapt=False):
        planes = records.make_frame_planes(32, 16, 1, self.rng, "random")
        return self.state.encode_frame(jpeg_desc(32, 16, 1, adapt=adapt), [[[1] * 64] * 2] * 2,
                                       records.frame_records(planes, 1, 32, 16))


def assert_intra(result):
    assert result.intra_frame
    assert all(set(decision.costs) == {2, 3} for decision in result.decisions)
    assert set(result.mcu_kinds) <= {"intra", "fallback"}


def test_status_reset_value():
    state = encoder.Encoder()
    assert state.status() == regs.RESET_VALUE[regs.STATUS] == 0x81
    fields = regs.status_fields(state.status())
    assert fields["intra_req"] and not fields["ref_buf"] and fields["init_done"]
    assert (regs.REF_BASE0, regs.REF_BASE1, regs.REF_STRIDE, regs.REF_CHROMA) == (0x30, 0x34, 0x38, 0x3C)
    assert regs.is_valid_address(regs.REF_CHROMA) and regs.RESET_VALUE[regs.REF_BASE1] == 0
    assert regs.WRITE_MASK[regs.REF_STRIDE] == 0xFFFFFF00 and regs.WRITE_MASK[regs.REF_CHROMA] == 0xFFFFFF80
    frame = regs.desc_from_registers(regs.ctrl(regs.MODE_LINK, 1, True, 1), regs.size(64, 48), 2, 5000, 0x12345,
                                     regs.vrange(7, 300), (0xABCDEF12, 3, 0x12345, 0x1FF))
    parsed = link.LinkDesc.from_dict(frame)
    assert (frame["mode"], parsed.chroma, parsed.adapt, parsed.qbank) == (1, 1, True, 1)
    assert (parsed.lambda_weight, parsed.range_x, parsed.range_y) == (0x2345, 7, 300 & 0xFF)
    assert (parsed.ref_base, parsed.ref_stride, parsed.ref_chroma) == ((0xABCDEF12, 3), 0x12300, 0x180)


def test_first_frame_after_reset_and_after_a_size_change_is_intra(rng):
    link_state = Link(rng)
    state = link_state.state
    assert_intra(link_state.frame())
    assert not state.intra_req
    second = link_state.frame()
    assert not second.intra_frame and {0, 1} <= set(second.decisions[-1].costs)

    link_state.resize(3, 3)
    assert_intra(link_state.frame())
    assert not link_state.frame().intra_frame

    state.reset()
    link_state.decoder = LinkDecoder()
    assert state.intra_req
    assert_intra(link_state.frame())


def test_rejected_frames_leave_the_link_state(rng):
    link_state = Link(rng)
    state = link_state.state
    link_state.frame()
    assert (state.ref_buf, state.intra_req) == (0, False)

    # rejected with another size, then the old size again: no intra frame
    link_state.resize(5, 3)
    result = link_state.frame(budget=10)
    assert result.rejected and result.events["REJECT"] == 1
    assert (state.ref_buf, state.intra_req, state.link_size) == (0, False, (64, 48))
    link_state.resize(4, 3)
    result = link_state.frame()
    assert not result.intra_frame and result.ref_buf == 1

    # rejected after reset: the request stays
    state.reset()
    link_state.decoder = LinkDecoder()
    assert link_state.frame(budget=10).rejected
    assert state.intra_req and state.status() == 0x81
    assert_intra(link_state.frame())


def test_reference_buffer_alternates_over_accepted_link_frames(rng):
    link_state = Link(rng)
    state = link_state.state
    written = []
    for action in ("link", "link", "jpeg", "rejected", "link", "jpeg", "link", "link"):
        if action == "link":
            written.append(link_state.frame().ref_buf)
        elif action == "jpeg":
            assert link_state.jpeg().ref_buf is None
        else:
            assert link_state.frame(budget=0).ref_buf is None
        assert regs.status_fields(state.status())["ref_buf"] == written[-1]
    assert written == [0, 1, 0, 1, 0]


def test_jpeg_frames_between_link_frames(rng):
    """JPEG frames leave the request and the reference, and their builds become link table sets."""
    link_state = Link(rng)
    state = link_state.state
    assert link_state.jpeg(adapt=True).set_id == 0
    assert state.intra_req
    first = link_state.frame(adapt=True)
    assert_intra(first)
    assert (first.set_id, first.lengths_carried) == (1, True)

    link_state.jpeg(adapt=False)
    second = link_state.frame(adapt=False)
    assert not second.intra_frame
    assert (second.set_id, second.lengths_carried) == (1, False)

    # a JPEG frame installs set 2, so the next link header carries it
    assert link_state.jpeg(adapt=True).set_id == 2
    third = link_state.frame(adapt=False)
    assert (third.set_id, third.lengths_carried) == (2, True)
    assert not third.intra_frame


def test_rejected_frame_installs_a_pending_set(rng):
    link_state = Link(rng)
    first = link_state.frame(adapt=True)
    assert (first.set_id, first.lengths_carried) == (0, True)
    rejected = link_state.frame(adapt=True, budget=0)
    assert rejected.rejected and rejected.set_id == 1 and rejected.events["BUILD_DONE"] == 0
    after = link_state.frame(adapt=False)
    assert (after.set_id, after.lengths_carried) == (1, True)
    assert not after.intra_frame


def test_table_set_identifier_wraps_from_255_to_1(rng):
    state = encoder.Encoder()
    decoder = LinkDecoder()
    planes = records.make_frame_planes(16, 16, 1, rng, "smooth")
    frame = link_desc(16, 16, adapt=True)
    banks = link_banks(rng)
    identifiers = []
    for index in range(258):
        reference = decoder.reference
        result = state.encode_frame(frame, banks, link.frame_records(planes, reference))
        assert result.lengths_carried == (index < 257)
        decoder.decode_frame(result.packets)
        identifiers.append(result.set_id)
        if index == 256:
            frame = dict(frame, adapt=False)
    assert identifiers[:256] == list(range(256))
    assert identifiers[256:] == [1, 1]


def test_reference_writes(rng):
    link_state = Link(rng, 3, 2)
    fields = {"ref_base0": 0x1234, "ref_base1": 0xFFFFFF, "ref_stride": 0x1000, "ref_chroma": 0x8080}
    for expected_buffer in (0, 1):
        result = link_state.frame(**fields)
        bursts = link.reference_writes(result, link_desc(48, 32, **fields))
        assert result.ref_buf == expected_buffer
        base = (0x1234, 0xFFFFFF)[expected_buffer] * 256
        assert len(bursts) == 12
        for position in range(6):
            mb_y, mb_x = divmod(position, 3)
            luma_address, luma_beats = bursts[2 * position]
            chroma_address, chroma_beats = bursts[2 * position + 1]
            assert luma_address == base + mb_y * 0x1000 + 256 * mb_x
            assert chroma_address == base + 0x8080 + mb_y * 0x800 + 128 * mb_x
            assert len(luma_beats) == 16 and len(chroma_beats) == 8
            tile = b"".join(beat.to_bytes(16, "little") for beat in luma_beats)
            expected = result.reconstruction["Y"][16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16]
            assert tile == expected.tobytes()
            tile = b"".join(beat.to_bytes(16, "little") for beat in chroma_beats)
            cb = result.reconstruction["Cb"][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8]
            cr = result.reconstruction["Cr"][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8]
            assert tile == cb.tobytes() + cr.tobytes()


def test_histograms_count_link_symbols(rng):
    """The build after a link frame uses the counts of every packed symbol, side symbols included."""
    link_state = Link(rng, 4, 2)
    link_state.frame()
    source, vectors = link_state.content.next_source((2, 2))
    reference = link_state.decoder.reference
    frame = link_desc(64, 32, 2, adapt=True, weight=50)
    result = link_state.state.encode_frame(frame, link_state.banks, link.frame_records(source, reference, vectors))
    check_frame(result, frame, link_state.decoder, source, reference, new_seen())

    counts = [Counter() for _ in range(5)]
    for mb in link_state.decoder.mbs:
        counts[4][mb.mb_type] += 1
        if mb.mb_type == 0:
            continue
        for component in mb.mvd if mb.mb_type == 1 else ():
            counts[4][8 + abs(component).bit_length()] += 1
        for mode in mb.modes:
            counts[4][4 + mode] += 1
        for index, block in enumerate(mb.blocks):
            dc_table, ac_table = (0, 1) if index < 4 else (2, 3)
            scan = [block[k] for k in dct.ZIGZAG]
            counts[dc_table][abs(scan[0]).bit_length()] += 1
            previous = 0
            for position in range(1, 64):
                if scan[position]:
                    run = position - previous - 1
                    counts[ac_table][0xF0] += run // 16
                    counts[ac_table][((run % 16) << 4) | abs(scan[position]).bit_length()] += 1
                    previous = position
            if previous != 63:
                counts[ac_table][0x00] += 1
    assert counts[4][1] and counts[4][0]
    rebuilt = huffman.build_set(counts, "half0")
    for table in range(5):
        assert rebuilt[table].bits == result.built_set[table].bits
        assert rebuilt[table].huffval == result.built_set[table].huffval
