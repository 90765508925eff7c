"""Scoreboard: output packets against the reference model, in order."""

from collections import deque
from pathlib import Path

from pyuvm import uvm_subscriber

PACKET_KINDS = {0: "header", 1: "slice", 2: "link header", 3: "link slice"}


def describe_tuser(tuser):
    kind = tuser & 0xF
    return f"{PACKET_KINDS.get(kind, kind)} frame {(tuser >> 4) & 0xFFFF} slice {(tuser >> 20) & 0x1FF}"


def first_difference(expected, seen):
    for index, (left, right) in enumerate(zip(expected, seen)):
        if left != right:
            return index
    return min(len(expected), len(seen))


class Scoreboard(uvm_subscriber):
    """Compares every packet's bytes, length (from TKEEP), TLAST boundary and TUSER with the model."""

    def build_phase(self):
        self.expected = deque()
        self.errors = []
        self.matched = 0

    def expect(self, packets, label=""):
        for tuser, data in packets:
            self.expected.append((tuser, bytes(data), label))

    def error(self, text):
        if len(self.errors) < 20:
            self.logger.error(text)
        self.errors.append(text)

    def write(self, packet):
        if not self.expected:
            self.error(f"unexpected packet {describe_tuser(packet.tuser)}, {len(packet.data)} bytes")
            return
        tuser, data, label = self.expected.popleft()
        where = f"{label} {describe_tuser(tuser)}"
        if packet.tuser != tuser:
            self.error(f"{where}: TUSER 0x{packet.tuser:08x}, expected 0x{tuser:08x}")
        if packet.data != data:
            # both versions go into the run folder for a closer look
            stem = Path.cwd() / f"mismatch_{len(self.errors)}"
            stem.with_suffix(".seen").write_bytes(packet.data)
            stem.with_suffix(".expected").write_bytes(data)
            index = first_difference(data, packet.data)
            self.error(
                f"{where}: {len(packet.data)} bytes, expected {len(data)}, first difference at byte {index}: "
                f"seen {packet.data[index:index + 8].hex()} expected {data[index:index + 8].hex()}")
        else:
            self.matched += 1

    def pending(self):
        return len(self.expected)

    def flush(self):
        self.expected.clear()

    def check_phase(self):
        assert not self.errors, f"{len(self.errors)} packet mismatches, first: {self.errors[0]}"
        assert not self.expected, f"{len(self.expected)} expected packets never arrived, first: " \
            f"{self.expected[0][2]} {describe_tuser(self.expected[0][0])}"
