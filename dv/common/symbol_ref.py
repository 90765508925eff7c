"""Symbol records and run/size coding of one block, shared by the jv_sym and jv_pack references."""

from dataclasses import dataclass

# symbol kinds as in the unit interface manual
SK_CODE = 0
SK_ROW_END = 1
SK_ABORT = 2
SK_RAW = 3

CF_GRAY = 0
CF_420 = 1
CF_422 = 2
CF_444 = 3

ZIGZAG = (
    0, 1, 8, 16, 9, 2, 3, 10, 17, 24, 32, 25, 18, 11, 4, 5,
    12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6, 7, 14, 21, 28,
    35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
    58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63,
)


@dataclass
class Sym:
    kind: int
    table: int = 0
    symbol: int = 0
    extra: int = 0
    extra_len: int = 0
    mcu_last: bool = False
    slice_last: bool = False
    frame_last: bool = False
    # MB row and table set of the slice beside the symbol, and a look-up that fails parity
    row: int = 0
    dflt: bool = False
    perr: bool = False

    def terminates(self):
        return self.kind == SK_ABORT or (self.kind == SK_ROW_END and self.frame_last)


def category(value):
    return abs(value).bit_length()


def extra_bits(value, size):
    return value if value >= 0 else value + (1 << size) - 1


def coded(table, value, base=0):
    size = category(value)
    return Sym(SK_CODE, table, base + size, extra_bits(value, size), size)


def block_symbols(block, dc_value, dc_table, ac_table, dc_only=False):
    """DC category and extra bits of dc_value, then run/size symbols of the AC coefficients in zigzag order.

    The block is in natural order. A DC-only block ends with EOB after its DC symbol.
    """
    syms = [coded(dc_table, dc_value)]
    last = 0 if dc_only else max((i for i in range(1, 64) if block[ZIGZAG[i]] != 0), default=0)
    run = 0
    for i in range(1, last + 1):
        value = block[ZIGZAG[i]]
        if value == 0:
            run += 1
            continue
        while run >= 16:
            syms.append(Sym(SK_CODE, ac_table, 0xF0))
            run -= 16
        size = category(value)
        syms.append(Sym(SK_CODE, ac_table, (run << 4) | size, extra_bits(value, size), size))
        run = 0
    if last != 63:
        syms.append(Sym(SK_CODE, ac_table, 0x00))
    return syms
