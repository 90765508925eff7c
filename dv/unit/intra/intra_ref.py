"""Reference of the link-mode intra candidate: predictors, mode choice and reconstruction."""

DC, HORIZONTAL, VERTICAL, GRADIENT = range(4)
BLOCKS = 6
LUMA_BLOCKS = 4


def clip(value):
    return max(0, min(255, value))


class Picture:
    """Committed reconstruction of the open frame, one entry per MB position."""

    def __init__(self):
        self.mbs = {}

    def commit(self, x, y, planes):
        self.mbs[(x, y)] = planes

    def luma(self, x, y, row, col):
        return self.mbs[(x, y)]["y"][row][col]

    def chroma(self, plane, x, y, row, col):
        return self.mbs[(x, y)][plane][row][col]


def block_origin(block):
    """Luma row and column of a block's top-left sample inside its MB."""
    return 8 * (block >> 1), 8 * (block & 1)


def luma_sample(picture, current, mb_x, mb_y, row, col):
    """Reconstructed luma at MB-relative (row, col), where -1 reaches into the MBs around."""
    if row >= 0 and col >= 0:
        value = current[row][col]
        assert value is not None, "sample of this MB read before its reconstruction"
        return value
    x = mb_x - 1 if col < 0 else mb_x
    y = mb_y - 1 if row < 0 else mb_y
    return picture.luma(x, y, row % 16, col % 16)


def luma_neighbors(picture, current, mb_x, mb_y, top, left, block):
    by, bx = block_origin(block)
    has_above = by > 0 or top
    has_left = bx > 0 or left
    above = [luma_sample(picture, current, mb_x, mb_y, by - 1, bx + i) for i in range(8)] \
        if has_above else None
    side = [luma_sample(picture, current, mb_x, mb_y, by + j, bx - 1) for j in range(8)] \
        if has_left else None
    corner = luma_sample(picture, current, mb_x, mb_y, by - 1, bx - 1) \
        if has_above and has_left else None
    return above, side, corner


def chroma_neighbors(picture, mb_x, mb_y, top, left, plane):
    above = [picture.chroma(plane, mb_x, mb_y - 1, 7, i) for i in range(8)] if top else None
    side = [picture.chroma(plane, mb_x - 1, mb_y, j, 7) for j in range(8)] if left else None
    return above, side


def dc_value(above, side):
    if above is not None and side is not None:
        return (sum(above) + sum(side) + 8) >> 4
    if above is not None:
        return (sum(above) + 4) >> 3
    if side is not None:
        return (sum(side) + 4) >> 3
    return 128


def predictions(above, side, corner):
    """Every available predictor as an 8x8 list, keyed by mode value."""
    dc = dc_value(above, side)
    result = {DC: [[dc] * 8 for _ in range(8)]}
    if side is not None:
        result[HORIZONTAL] = [[side[y]] * 8 for y in range(8)]
    if above is not None:
        result[VERTICAL] = [list(above) for _ in range(8)]
    if side is not None and above is not None:
        result[GRADIENT] = [[clip(side[y] + above[x] - corner) for x in range(8)]
                            for y in range(8)]
    return result


def sad(source, prediction):
    return sum(abs(source[y][x] - prediction[y][x]) for y in range(8) for x in range(8))


def choose(source, candidates):
    """Smallest SAD, the lower mode value on equal sums; also every mode that reached it."""
    sums = {mode: sad(source, prediction) for mode, prediction in candidates.items()}
    best = min(sums.values())
    winners = sorted(mode for mode, value in sums.items() if value == best)
    return winners[0], winners


def source_block(planes, block):
    if block < LUMA_BLOCKS:
        by, bx = block_origin(block)
        return [[planes["y"][by + y][bx + x] for x in range(8)] for y in range(8)]
    plane = "cb" if block == 4 else "cr"
    return [list(planes[plane][y]) for y in range(8)]


def intra_mb(picture, mb_x, mb_y, top, left, source, inverse):
    """Run the intra candidate of one MB.

    inverse(block, residual) returns the block's inverse rows r as the transform
    stand-in produces them. The result holds the modes, residual rows and
    reconstructed rows of every block and the candidate's reconstruction.
    """
    current = [[None] * 16 for _ in range(16)]
    result = {"modes": [], "ties": 0, "ties_not_dc": 0, "residual": [], "recon": [],
              "planes": {"y": current, "cb": None, "cr": None}}
    for block in range(BLOCKS):
        if block < LUMA_BLOCKS:
            above, side, corner = luma_neighbors(picture, current, mb_x, mb_y, top, left, block)
            candidates = predictions(above, side, corner)
            src = source_block(source, block)
            mode, winners = choose(src, candidates)
            result["modes"].append(mode)
            result["ties"] += int(len(winners) > 1)
            result["ties_not_dc"] += int(len(winners) > 1 and mode != DC)
        else:
            plane = "cb" if block == 4 else "cr"
            above, side = chroma_neighbors(picture, mb_x, mb_y, top, left, plane)
            dc = dc_value(above, side)
            candidates = {DC: [[dc] * 8 for _ in range(8)]}
            src = source_block(source, block)
            mode = DC
        prediction = candidates[mode]
        residual = [[src[y][x] - prediction[y][x] for x in range(8)] for y in range(8)]
        r = inverse(block, residual)
        recon = [[clip(prediction[y][x] + r[y][x]) for x in range(8)] for y in range(8)]
        result["residual"].append(residual)
        result["recon"].append(recon)
        if block < LUMA_BLOCKS:
            by, bx = block_origin(block)
            for y in range(8):
                for x in range(8):
                    current[by + y][bx + x] = recon[y][x]
        else:
            result["planes"]["cb" if block == 4 else "cr"] = recon
    return result
