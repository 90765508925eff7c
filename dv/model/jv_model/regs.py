"""Register map, fields and reset values of the interface manual, section "Registers"."""

ID = 0x000
CTRL = 0x004
SIZE = 0x008
SLICE = 0x00C
BUDGET = 0x010
LAMBDA = 0x014
REFRESH = 0x018
VRANGE = 0x01C
STATUS = 0x020
EVENT = 0x024
IRQ_EN = 0x028
FRAME_NUM = 0x02C
REF_BASE0 = 0x030
REF_BASE1 = 0x034
REF_STRIDE = 0x038
REF_CHROMA = 0x03C
CNT_BASE = 0x040
SLICE_BITS = 0x080
SLICE_BYTES = 0x084
SLICE_BYTES_MAX = 0x088
BUILD_CYCLES = 0x08C
FB_BOUND = 0x090
REFRESH_POS = 0x094
QT_BASE = 0x400
QT_END = 0x7FC

ID_VALUE = 0x4A560100

# EVENT bits, also the order of CNT_* and IRQ_EN
EVENT_NAMES = (
    "SHORT_REC",
    "LONG_REC",
    "ORDER",
    "CUT_SHORT",
    "EXTRA_REC",
    "PARITY",
    "REJECT",
    "FALLBACK",
    "LOSS",
    "FRAME_DONE",
    "BUILD_DONE",
    "AXI_ERR",
    "LOSS_ERR",
    "LOSS_INTRA",
)
EVENT_BIT = {name: bit for bit, name in enumerate(EVENT_NAMES)}
NUM_EVENTS = len(EVENT_NAMES)
EVENT_MASK = (1 << NUM_EVENTS) - 1
COUNTER_MAX = 0xFFFFFFFF

# STATUS fields
STATUS_INIT_DONE = 1 << 0
STATUS_FRAME_OPEN = 1 << 1
STATUS_BUILD_BUSY = 1 << 2
STATUS_SET_PENDING = 1 << 3
STATUS_CUR_SET_LSB = 4
STATUS_CUR_SET_MASK = 0x3 << STATUS_CUR_SET_LSB
STATUS_REF_BUF = 1 << 6
STATUS_INTRA_REQ = 1 << 7
STATUS_LOST_HDR = 1 << 8
STATUS_LOSS_BUSY = 1 << 9
REFRESH_POS_FIRST_MASK = 0xFF
REFRESH_POS_BAND = 1 << 8
CUR_SET_DEFAULT = 0
CUR_SET_HALF0 = 1
CUR_SET_HALF1 = 2
CUR_SET_CODE = {"default": CUR_SET_DEFAULT, "half0": CUR_SET_HALF0, "half1": CUR_SET_HALF1}

MODE_JPEG = 0
MODE_LINK = 1

READ_ONLY = (ID, STATUS, FRAME_NUM, SLICE_BITS, SLICE_BYTES, BUILD_CYCLES, FB_BOUND, REFRESH_POS)

# any write clears these
CLEAR_ON_WRITE = (SLICE_BYTES_MAX,) + tuple(CNT_BASE + 4 * bit for bit in range(NUM_EVENTS))

# writable bits of each read-write register
WRITE_MASK = {
    CTRL: 0x1F,
    SIZE: 0x1FFF1FFF,
    SLICE: 0x3FF,
    BUDGET: 0xFFFFFFFF,
    LAMBDA: 0xFFFF,
    REFRESH: 0xFF,
    VRANGE: 0x00FF00FF,
    IRQ_EN: EVENT_MASK,
    REF_BASE0: 0xFFFFFFFF,
    REF_BASE1: 0xFFFFFFFF,
    REF_STRIDE: 0xFFFFFF00,
    REF_CHROMA: 0xFFFFFF80,
}

RESET_VALUE = {
    ID: ID_VALUE,
    CTRL: 0,
    SIZE: 0,
    SLICE: 0,
    BUDGET: 0xFFFFFFFF,
    LAMBDA: 0,
    REFRESH: 0,
    VRANGE: 0,
    STATUS: STATUS_INIT_DONE | STATUS_INTRA_REQ,
    EVENT: 0,
    IRQ_EN: 0,
    FRAME_NUM: 0,
    REF_BASE0: 0,
    REF_BASE1: 0,
    REF_STRIDE: 0,
    REF_CHROMA: 0,
    SLICE_BITS: 0,
    SLICE_BYTES: 0,
    SLICE_BYTES_MAX: 0,
    BUILD_CYCLES: 0,
    FB_BOUND: 0,
    REFRESH_POS: 0,
}
for _bit in range(NUM_EVENTS):
    RESET_VALUE[CNT_BASE + 4 * _bit] = 0

QT_RESET_VALUE = 1
QT_WRITE_CYCLES = 24

# first edge, counting the first rising edge with rst_ni high as edge 1, at which a transfer completes
FIRST_TRANSFER_EDGE = 259


def cnt_addr(event):
    """Address of the counter of an event, given by name or bit."""
    bit = EVENT_BIT[event] if isinstance(event, str) else int(event)
    return CNT_BASE + 4 * bit


def event_mask(*names):
    mask = 0
    for name in names:
        mask |= 1 << EVENT_BIT[name]
    return mask


def event_names(value):
    return [name for bit, name in enumerate(EVENT_NAMES) if (value >> bit) & 1]


def qt_addr(bank, table, k):
    """Address of the quantization entry of a bank, table (0 luma, 1 chroma) and natural index k."""
    if bank not in (0, 1) or table not in (0, 1) or not 0 <= k < 64:
        raise ValueError("bank and table are 0 or 1, k is 0 to 63")
    return QT_BASE + 4 * (128 * bank + 64 * table + k)


def ctrl(mode=MODE_JPEG, chroma=0, adapt=False, qbank=0):
    return (mode & 1) | ((chroma & 3) << 1) | (int(bool(adapt)) << 3) | ((qbank & 1) << 4)


def size(width, height):
    return (width & 0x1FFF) | ((height & 0x1FFF) << 16)


def slice_rows(rows):
    return rows & 0x3FF


def status_fields(value):
    return {
        "init_done": bool(value & STATUS_INIT_DONE),
        "frame_open": bool(value & STATUS_FRAME_OPEN),
        "build_busy": bool(value & STATUS_BUILD_BUSY),
        "set_pending": bool(value & STATUS_SET_PENDING),
        "cur_set": (value & STATUS_CUR_SET_MASK) >> STATUS_CUR_SET_LSB,
        "ref_buf": bool(value & STATUS_REF_BUF),
        "intra_req": bool(value & STATUS_INTRA_REQ),
        "lost_hdr": bool(value & STATUS_LOST_HDR),
        "loss_busy": bool(value & STATUS_LOSS_BUSY),
    }


def vrange(horizontal, vertical):
    return (horizontal & 0xFF) | ((vertical & 0xFF) << 16)


def desc_from_registers(ctrl_value, size_value, slice_value, budget_value, lambda_value=0, vrange_value=0,
                        ref_values=(0, 0, 0, 0), refresh_value=0):
    """The shadowed descriptor of a frame, as Encoder.encode_frame takes it.

    ref_values are REF_BASE0, REF_BASE1, REF_STRIDE and REF_CHROMA.
    """
    return {
        "mode": ctrl_value & 1,
        "chroma": (ctrl_value >> 1) & 3,
        "adapt": bool((ctrl_value >> 3) & 1),
        "qbank": (ctrl_value >> 4) & 1,
        "width": size_value & 0x1FFF,
        "height": (size_value >> 16) & 0x1FFF,
        "rows_per_slice": slice_value & 0x3FF,
        "budget": budget_value & 0xFFFFFFFF,
        "lambda": lambda_value & 0xFFFF,
        "vrange_horizontal": vrange_value & 0xFF,
        "vrange_vertical": (vrange_value >> 16) & 0xFF,
        "refresh": refresh_value & 0xFF,
        "ref_base0": ref_values[0] & WRITE_MASK[REF_BASE0],
        "ref_base1": ref_values[1] & WRITE_MASK[REF_BASE1],
        "ref_stride": ref_values[2] & WRITE_MASK[REF_STRIDE],
        "ref_chroma": ref_values[3] & WRITE_MASK[REF_CHROMA],
    }


def is_valid_address(address):
    """True for a word address that the register map lists."""
    if address & 3:
        return False
    if address in RESET_VALUE:
        return True
    return QT_BASE <= address <= QT_END
