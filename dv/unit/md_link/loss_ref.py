"""Placement and widening of loss reports, from "Joist-VENC specification", section "Recovery"."""

from dataclasses import dataclass, field

AGE_MAX = 1 << 15
HISTORY = 5


@dataclass
class Entry:
    number: int
    rows: int
    slice_rows: int
    vrows: int
    intra: bool
    age: int = 0


@dataclass
class Outcome:
    clear: tuple = None
    mark: tuple = None
    clear_all: bool = False
    intra: bool = False
    lost_header: bool = False
    error: bool = False
    steps: int = 0
    kind: str = "none"


@dataclass
class LossRef:
    """History of accepted link frames, the last intra frame and the frame number."""
    entries: list = field(default_factory=list)
    intra_age: int = AGE_MAX
    frame_num: int = 0

    def frame(self, number, accepted_link, rows=0, rows_per_slice=0, vrange=0, intra=False):
        """A frame's verdict, with number its FRAME_NUM."""
        self.frame_num = number & 0xFFFF
        for entry in self.entries:
            entry.age = min(entry.age + 1, AGE_MAX)
        self.intra_age = min(self.intra_age + 1, AGE_MAX)
        if accepted_link:
            self.entries.insert(0, Entry(number & 0xFFFF, rows, min(rows_per_slice, rows), -(-vrange // 16), intra))
            del self.entries[HISTORY:]
            if intra:
                self.intra_age = 0

    @staticmethod
    def slice_rows(entry, index):
        first = index * entry.slice_rows
        return first, min(first + entry.slice_rows - 1, entry.rows - 1)

    def place(self, frame, index, header):
        if not self.entries:
            return Outcome()
        distance = (self.frame_num - frame) & 0xFFFF
        if distance >= AGE_MAX:
            return Outcome(error=True, kind="ahead")
        usable = [entry for entry in self.entries if entry.age < AGE_MAX]
        before_intra = distance > self.intra_age
        match = [k for k, entry in enumerate(usable) if entry.age == distance]
        if match:
            k = match[0]
            entry = usable[k]
            if not header and index * entry.slice_rows >= entry.rows:
                return Outcome(error=True, kind="past")
            if k == 0:
                if header:
                    return Outcome(intra=True, lost_header=True, kind="header current")
                return Outcome(mark=self.slice_rows(entry, index), kind="slice current")
            if before_intra:
                return Outcome(lost_header=header, kind="before intra")
            if header:
                return Outcome(intra=True, clear_all=True, lost_header=True, kind="header")
            rows = self.slice_rows(entry, index)
            clear = rows
            for g in range(k - 1, -1, -1):
                if usable[g].intra:
                    # an intra frame references nothing, so no rows remain
                    rows = None
                    break
                rows = self.widen(rows, usable[g])
                if g == 1:
                    clear = rows
            if rows is None:
                clear = clear if k > 1 and not any(entry.intra for entry in usable[1:k]) else None
            return Outcome(clear=clear, mark=rows, steps=k, kind=f"slice k={k}")
        if not usable or distance > usable[-1].age:
            if before_intra:
                return Outcome(lost_header=header, kind="older, before intra")
            return Outcome(intra=True, clear_all=True, lost_header=header, kind="older")
        return Outcome(error=True, kind="no link frame")

    @staticmethod
    def widen(rows, entry):
        first, last = rows
        first = max(first - entry.vrows, 0)
        last = min(last + entry.vrows, entry.rows - 1)
        last = min(entry.slice_rows * (last // entry.slice_rows + 1) - 1, entry.rows - 1)
        return first, last


def row_mask(rows):
    first, last = rows
    return ((1 << (last + 1)) - 1) ^ ((1 << first) - 1)
