"""Reference of the refresh band and its column rules.

Follows the specification, section "Recovery", subsection "Refresh band", and
section "Reference map and region checks" for the clamped luma columns.
"""

SEQ_BITS = 10
SEQ_MOD = 1 << SEQ_BITS
MB_SIZE = 16


def no_older(a, b):
    """Record a is no older than record b."""
    return (a - b) % SEQ_MOD < SEQ_MOD // 2


def clamp(value, low, high):
    return max(low, min(value, high))


class BandModel:
    """Refresh records, sequence number and band position of accepted link frames."""

    def __init__(self, columns):
        self.columns = columns
        self.reset()

    def reset(self):
        self.seq = 0
        self.ref = [0] * self.columns
        self.cur = [0] * self.columns
        # the previous accepted link frame, none after reset
        self.last = None
        self.mb_cols = 0
        self.width = 0
        self.first = 0
        self.has_band = False

    def accept(self, intra, width, mb_cols):
        """Verdict of an accepted link frame with shadowed REFRESH.COLUMNS width."""
        self.seq = (self.seq + 1) % SEQ_MOD
        if self.last is None or self.last["intra"] or self.last["width"] == 0:
            first = 0
        else:
            first = self.last["first"] + self.last["width"]
            if first >= mb_cols:
                first = 0
        self.ref = list(self.cur)
        if intra or width == 0:
            band = range(self.columns)
        else:
            band = range(first, min(first + width, mb_cols))
        for column in band:
            self.cur[column] = self.seq
        self.last = {"intra": intra, "width": width, "first": first}
        self.mb_cols = mb_cols
        self.width = width
        self.first = first
        self.has_band = not intra and width > 0
        return list(band)

    def luma_columns(self, x, mv_x):
        """MB columns that the luma prediction of column x with vector mv_x reads."""
        right_edge = MB_SIZE * self.mb_cols - 1
        low = clamp(MB_SIZE * x + mv_x, 0, right_edge) // MB_SIZE
        high = clamp(MB_SIZE * x + MB_SIZE - 1 + mv_x, 0, right_edge) // MB_SIZE
        return list(range(low, high + 1))

    def skip_ok(self, x):
        if self.width == 0:
            return True
        return no_older(self.ref[x], self.cur[x])

    def inter_ok(self, x, mv_x):
        if self.width == 0:
            return True
        return all(no_older(self.ref[c], self.cur[x]) for c in self.luma_columns(x, mv_x))

    def left_ok(self, x):
        """Left availability of column x; column 0 has no MB to its left."""
        if x == 0:
            return False
        if self.width == 0:
            return True
        return no_older(self.cur[x - 1], self.cur[x])

    def left_map(self):
        """The left map of the frame header as an integer, bit x for MB column x.

        A bit is set when column x has its left samples, so column 0 and the
        columns past the frame are clear.
        """
        value = 0
        for x in range(1, self.mb_cols):
            if self.left_ok(x):
                value |= 1 << x
        return value

    def band_fields(self):
        """REFRESH_POS of the last accepted link frame and its sequence number."""
        return int(self.has_band), self.first, self.seq
