"""Receiver of a lossy link stream: co-located concealment of lost slices and the reports it would send."""

from dataclasses import dataclass, field

import numpy as np

from .link_decoder import LinkDecoder, LinkError
from .recovery import LossReport


@dataclass
class Reception:
    """What the receiver made of one link frame.

    header_lost is set when the frame-header packet did not arrive, and then
    every slice counts as lost. lost lists the slices concealed because their
    packet did not arrive, unknown those concealed because they named a table
    set that the receiver does not hold. reconstruction is the receiver's
    picture after the frame (its new reference).
    """

    frame_num: int
    header_lost: bool = False
    lost: list = field(default_factory=list)
    unknown: list = field(default_factory=list)
    reconstruction: dict | None = None

    def reports(self, unknown=False):
        """Reports for this frame's losses: the header, or each lost slice packet.

        With unknown, the slices concealed for a table set that the receiver
        does not hold are reported as lost too.
        """
        if self.header_lost:
            return [LossReport(self.frame_num, 0, True)]
        indices = sorted(self.lost + self.unknown) if unknown else self.lost
        return [LossReport(self.frame_num, index, False) for index in indices]


class LinkReceiver:
    """A receiver of link frames that keeps its own reference and conceals what it lost.

    receive(frame_num, packets) takes the packets of one frame
    that arrived, in any subset: the frame-header packet may be missing and
    so may any slice packet. A lost slice is concealed by copying the
    co-located MBs of the receiver's own reference. A slice whose table set
    the receiver does not hold is treated as lost, and so is every slice of
    a frame whose header was lost; the reference then stays as it was.
    After a lost header the receiver holds the default set alone until a
    header carries code lengths. Left availability of intra MBs comes from
    the left map of the frame's own header alone.
    """

    def __init__(self):
        self.decoder = LinkDecoder()
        self.receptions = []

    @property
    def reference(self):
        return self.decoder.reference

    def receive(self, frame_num, packets):
        datas = unpack_packets_any(packets)
        reception = Reception(frame_num & 0xFFFF)
        header_data = next((data for kind, _, data in datas if kind == "header"), None)
        if header_data is None:
            reception.header_lost = True
            self.decoder.tables = self.decoder.set_id = None
            reception.reconstruction = self.copy_reference()
            self.receptions.append(reception)
            return reception

        header = self.decoder.parse_header(header_data, strict=False)
        if header.frame_num != reception.frame_num:
            raise LinkError(f"frame header of frame {header.frame_num} given as frame {frame_num}")
        slice_datas = {}
        for kind, user, data in datas:
            if kind != "slice":
                continue
            index = int.from_bytes(data[5:7], "big")
            if index in slice_datas:
                raise LinkError(f"slice {index} of frame {frame_num} given twice")
            slice_datas[index] = (user, data)
        self.decoder.decode_body(header, slice_datas, partial=True, conceal_unknown=True)
        for decoded in self.decoder.slices:
            if decoded.end == "lost":
                reception.lost.append(decoded.index)
            elif decoded.end == "unknown set":
                reception.unknown.append(decoded.index)
        reception.reconstruction = self.copy_reference()
        self.receptions.append(reception)
        return reception

    def copy_reference(self):
        if self.decoder.reference is None:
            return None
        return {name: plane.copy() for name, plane in self.decoder.reference.items()}


def unpack_packets_any(packets):
    """(kind, TUSER or None, bytes) of packets in any order, by their sync bytes."""
    result = []
    for packet in packets:
        user, data = packet if isinstance(packet, tuple) else (None, packet)
        data = bytes(data)
        if data[:3] == b"\x4a\x56\x00":
            result.append(("header", user, data))
        elif data[:3] == b"\x4a\x56\x01":
            result.append(("slice", user, data))
        else:
            raise LinkError(f"packet with sync {data[:3].hex()}")
    return result


def drop_packets(packets, drops):
    """The packets of one frame that arrive: drops names "header" and slice indices that are lost."""
    kept = []
    for kind, user, data in unpack_packets_any(packets):
        name = "header" if kind == "header" else int.from_bytes(data[5:7], "big")
        if name not in drops:
            kept.append((user, data) if user is not None else data)
    return kept


def same_picture(first, second):
    """True when both pictures exist, have the same planes and hold the same samples."""
    if first is None or second is None:
        return False
    return all(np.array_equal(np.asarray(first[name]), np.asarray(second[name])) for name in ("Y", "Cb", "Cr"))

