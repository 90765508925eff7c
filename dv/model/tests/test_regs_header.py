"""The software register header agrees with the register map of the interface manual."""

import subprocess
from pathlib import Path

from jv_model import regs

HEADER = Path(__file__).resolve().parents[3] / "sw" / "jv_venc_regs.h"

PROGRAM = r"""
#include <stdio.h>
#include "jv_venc_regs.h"

int main(void) {
  printf("%u %u %u %u %u %u %u %u\n", JV_REG_ID, JV_REG_CTRL, JV_REG_SIZE, JV_REG_SLICE, JV_REG_BUDGET,
         JV_REG_LAMBDA, JV_REG_REFRESH, JV_REG_VRANGE);
  printf("%u %u %u %u\n", JV_REG_STATUS, JV_REG_EVENT, JV_REG_IRQ_EN, JV_REG_FRAME_NUM);
  printf("%u %u %u %u %u\n", JV_REG_SLICE_BITS, JV_REG_SLICE_BYTES, JV_REG_SLICE_BYTES_MAX, JV_REG_BUILD_CYCLES,
         JV_REG_FB_BOUND);
  printf("%u %u %u\n", JV_REG_QT(0, 0, 0), JV_REG_QT(1, 1, 63), JV_REG_QT(0, 1, 5));
  printf("%u %u %u\n", JV_REG_CNT(JV_EV_SHORT_REC), JV_REG_CNT(JV_EV_LOSS), JV_REG_CNT(JV_EV_AXI_ERR));
  printf("%u %u %u %u %u\n", JV_ID_VALUE, JV_CTRL_ADAPT | JV_CTRL_QBANK | (JV_CHROMA_422 << JV_CTRL_CHROMA_SHIFT),
         JV_SIZE(4096, 2176), JV_STATUS_BUILD_BUSY, JV_STATUS_CUR_SET_MASK);
  printf("%u %u %u %u\n", JV_EV_PARITY, JV_EV_REJECT, JV_EV_FRAME_DONE, JV_EV_BUILD_DONE);
  printf("%u %u %u %u %u\n", JV_REG_REFRESH_POS, JV_REG_CNT(JV_EV_LOSS_ERR), JV_REG_CNT(JV_EV_LOSS_INTRA),
         JV_EV_COUNT, JV_EVENT_MASK);
  printf("%u %u %u %u\n", JV_STATUS_LOST_HDR, JV_STATUS_LOSS_BUSY, JV_REFRESH_POS_FIRST_MASK, JV_REFRESH_POS_BAND);
  return 0;
}
"""


def test_header_matches_register_map(build_dir):
    source = build_dir / "regs_header.c"
    binary = build_dir / "regs_header"
    source.write_text(PROGRAM)
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o", str(binary), str(source)],
                   check=True)
    lines = [[int(value) for value in line.split()] for line in
             subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout.splitlines()]
    assert lines[0] == [regs.ID, regs.CTRL, regs.SIZE, regs.SLICE, regs.BUDGET, regs.LAMBDA, regs.REFRESH,
                        regs.VRANGE]
    assert lines[1] == [regs.STATUS, regs.EVENT, regs.IRQ_EN, regs.FRAME_NUM]
    assert lines[2] == [regs.SLICE_BITS, regs.SLICE_BYTES, regs.SLICE_BYTES_MAX, regs.BUILD_CYCLES, regs.FB_BOUND]
    assert lines[3] == [regs.qt_addr(0, 0, 0), regs.qt_addr(1, 1, 63), regs.qt_addr(0, 1, 5)]
    assert lines[4] == [regs.cnt_addr("SHORT_REC"), regs.cnt_addr("LOSS"), regs.cnt_addr("AXI_ERR")]
    assert lines[5] == [regs.ID_VALUE, regs.ctrl(chroma=2, adapt=True, qbank=1), regs.size(4096, 2176),
                        regs.STATUS_BUILD_BUSY, regs.STATUS_CUR_SET_MASK]
    assert lines[6] == [regs.EVENT_BIT[name] for name in ("PARITY", "REJECT", "FRAME_DONE", "BUILD_DONE")]
    assert lines[7] == [regs.REFRESH_POS, regs.cnt_addr("LOSS_ERR"), regs.cnt_addr("LOSS_INTRA"), regs.NUM_EVENTS,
                        regs.EVENT_MASK]
    assert lines[8] == [regs.STATUS_LOST_HDR, regs.STATUS_LOSS_BUSY, regs.REFRESH_POS_FIRST_MASK,
                        regs.REFRESH_POS_BAND]
