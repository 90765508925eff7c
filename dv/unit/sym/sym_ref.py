"""Reference symbol stream for the jv_sym testbench, written from the specification.

It follows sections "Symbols" (JPEG MCUs with DC differences, fill and fallback MCUs, row ends) and
"Link mode" (sections "Residual coding", "Macroblock syntax" and "Errors in the link mode"), with the
symbol flags of the unit interface manual, where a dropped MB is one item of no bits.
"""

from dataclasses import dataclass, field

from symbol_ref import (CF_420, CF_422, CF_444, CF_GRAY, SK_ABORT, SK_CODE, SK_RAW, SK_ROW_END, ZIGZAG, Sym,
                        block_symbols, coded)

MCU_CODED = 0
MCU_FALLBACK = 1
MCU_FILL = 2
MCU_ABORT = 3
MCU_DROP = 4

MB_SKIP = 0
MB_INTER = 1
MB_INTRA = 2
MB_FALLBACK = 3

TABLE_SIDE = 4
SIDE_MODE_BASE = 4
SIDE_MVD_BASE = 8

# components of the blocks of an MCU, in coding order
LAYOUT = {
    CF_GRAY: ("Y",),
    CF_420: ("Y", "Y", "Y", "Y", "Cb", "Cr"),
    CF_422: ("Y", "Y", "Cb", "Cr"),
    CF_444: ("Y", "Cb", "Cr"),
}


@dataclass
class Mcu:
    kind: int
    blocks: list = field(default_factory=list)
    first_in_row: bool = False
    last_in_row: bool = False
    last_in_slice: bool = False
    last_in_frame: bool = False
    mb_type: int = MB_SKIP
    mvd_x: int = 0
    mvd_y: int = 0
    modes: tuple = (0, 0, 0, 0)
    mcu_y: int = 0
    dflt_set: bool = False
    first_in_slice: bool = False


def jpeg_symbols(mcus, chroma):
    out = []
    predictors = {}
    for mcu in mcus:
        if mcu.kind == MCU_ABORT:
            out.append(Sym(SK_ABORT, slice_last=True, frame_last=True))
            break
        if mcu.first_in_row:
            predictors = {"Y": 0, "Cb": 0, "Cr": 0}
        syms = []
        for index, component in enumerate(LAYOUT[chroma]):
            dc_table, ac_table = (0, 1) if component == "Y" else (2, 3)
            if mcu.kind == MCU_FILL:
                syms += [Sym(SK_CODE, dc_table, 0), Sym(SK_CODE, ac_table, 0x00)]
                continue
            block = mcu.blocks[index]
            syms += block_symbols(block, block[0] - predictors[component], dc_table, ac_table,
                                  mcu.kind == MCU_FALLBACK)
            predictors[component] = block[0]
        syms[-1].mcu_last = True
        out += syms
        if mcu.last_in_row:
            out.append(Sym(SK_ROW_END, slice_last=mcu.last_in_slice, frame_last=mcu.last_in_frame))
    return out


def link_symbols(mcus):
    out = []
    for mcu in mcus:
        if mcu.kind == MCU_ABORT:
            out.append(Sym(SK_ABORT, slice_last=True, frame_last=True, row=mcu.mcu_y, dflt=mcu.dflt_set))
            break
        if mcu.kind == MCU_DROP:
            out.append(Sym(SK_RAW, mcu_last=True, row=mcu.mcu_y, dflt=mcu.dflt_set))
            if mcu.last_in_slice:
                out.append(Sym(SK_ROW_END, slice_last=True, frame_last=mcu.last_in_frame, row=mcu.mcu_y,
                               dflt=mcu.dflt_set))
            continue
        mb_type = mcu.mb_type if mcu.kind == MCU_CODED else MB_FALLBACK
        syms = [Sym(SK_CODE, TABLE_SIDE, mb_type)]
        if mb_type == MB_INTER:
            syms += [coded(TABLE_SIDE, mcu.mvd_x, SIDE_MVD_BASE), coded(TABLE_SIDE, mcu.mvd_y, SIDE_MVD_BASE)]
        elif mb_type == MB_INTRA:
            syms += [Sym(SK_CODE, TABLE_SIDE, SIDE_MODE_BASE + mode) for mode in mcu.modes]
        if mb_type != MB_SKIP:
            for index, component in enumerate(LAYOUT[CF_420]):
                dc_table, ac_table = (0, 1) if component == "Y" else (2, 3)
                block = [0] * 64 if mcu.kind == MCU_FILL else mcu.blocks[index]
                syms += block_symbols(block, block[0], dc_table, ac_table, mb_type == MB_FALLBACK)
        syms[-1].mcu_last = True
        for sym in syms:
            sym.row = mcu.mcu_y
            sym.dflt = mcu.dflt_set
        out += syms
        if mcu.last_in_slice:
            out.append(Sym(SK_ROW_END, slice_last=True, frame_last=mcu.last_in_frame, row=mcu.mcu_y,
                           dflt=mcu.dflt_set))
    return out
