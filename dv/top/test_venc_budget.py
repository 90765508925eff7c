"""Rate guard: slice budgets, forced fallbacks and frame rejection."""

import pyuvm

from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, VencTest, regs, scaled_table
from jv_model import libjpeg

ROW_END_RESERVE = 31


def admission_limit(spec, fb_bound):
    """Smallest BUDGET that the frame-start check admits (specification, section "Rate guard")."""
    columns, rows = spec.mcu_grid()
    rows_max = min(spec.rows_per_slice, rows)
    return ROW_END_RESERVE * rows_max + rows_max * columns * fb_bound


class BudgetTest(VencTest):
    async def budget_frame(self, spec, label):
        """Run a frame and check every slice packet against BUDGET and the model."""
        self.logger.info(label)
        result, first = await self.run_frame(spec, label=label)
        packets = self.packets_of(first, len(result.packets))
        if not result.rejected:
            for tuser, data in packets[1:]:
                assert 8 * len(data) <= spec.budget, \
                    f"{label}: slice {(tuser >> 20) & 0x1FF} has {8 * len(data)} bits, budget {spec.budget}"
            assert await self.read_reg(regs.FB_BOUND) == result.fb_bound, f"{label}: FB_BOUND"
            jpeg = b"".join(data for _, data in packets)
            libjpeg.read_coefficients(jpeg, self.build_dir)
        await self.check_events()
        return result, packets

    def limit_of(self, spec):
        probe = FrameSpec(spec.width, spec.height, spec.chroma, spec.rows_per_slice, budget=0xFFFFFFFF,
                          adapt=spec.adapt, qbank=spec.qbank, records=spec.records)
        return admission_limit(spec, self.dry_run(probe).fb_bound)


@pyuvm.test()
class RandomBudgets(BudgetTest):
    """Random budgets between the admission limit and a little above the unconstrained size."""

    watchdog_cycles = 900_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[scaled_table(ANNEX_K_LUMA, 90), scaled_table(ANNEX_K_CHROMA, 90)],
                 [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")
        fallbacks = 0
        for number in range(10):
            chroma = number % 4
            qbank = self.rng.getrandbits(1)
            spec = FrameSpec(self.rng.choice([24, 40, 64]), self.rng.choice([16, 32]), chroma,
                             rows_per_slice=self.rng.choice([1, 2]), adapt=number >= 5, qbank=qbank,
                             content=self.rng.choice(["random", "smooth", "max"]), rng=self.np_rng,
                             qtables=banks[qbank])
            limit = self.limit_of(spec)
            free = max(8 * len(data) for _, data in self.dry_run(spec).packets[1:])
            spec.budget = self.rng.randint(limit, max(limit, free + 64))
            result, _ = await self.budget_frame(spec, f"budget frame {number} {spec.label()} budget {spec.budget}")
            fallbacks += result.events["FALLBACK"]
        assert fallbacks, "no budget forced a fallback"


@pyuvm.test()
class BudgetLimits(BudgetTest):
    """Fallback from the first MCU, rejection one bit below the limit, DR-9 format switch, stuffing at the limit."""

    watchdog_cycles = 900_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [scaled_table(ANNEX_K_LUMA, 98), scaled_table(ANNEX_K_CHROMA, 98)]]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")

        # at the limit every MCU of rich content is a fallback
        spec = FrameSpec(48, 32, 1, rows_per_slice=1, content="max", rng=self.np_rng, qtables=banks[0])
        spec.budget = self.limit_of(spec)
        result, _ = await self.budget_frame(spec, "fallback from the first MCU")
        columns, rows = spec.mcu_grid()
        assert result.events["FALLBACK"] == columns * rows, "not every MCU fell back at the limit"
        assert result.fallback_mcus[0] == (0, 0)

        # one bit below the limit the frame is rejected and nothing leaves
        spec = FrameSpec(48, 32, 1, rows_per_slice=2, content="random", rng=self.np_rng, qtables=banks[0])
        spec.budget = self.limit_of(spec) - 1
        before = len(self.bs.packets)
        result, _ = await self.budget_frame(spec, "one below the limit")
        assert result.rejected and result.events["REJECT"] == 1
        assert len(self.bs.packets) == before, "a rejected frame emitted packets"
        assert await self.read_reg(regs.FRAME_NUM) == result.frame_num

        # DR-9: grayscale at its limit, then 4:2:0 with the same budget, then 4:2:0 at its own limit
        gray = FrameSpec(64, 32, 0, rows_per_slice=2, content="random", rng=self.np_rng, qtables=banks[0])
        gray.budget = self.limit_of(gray)
        await self.budget_frame(gray, "grayscale at its limit")
        color = FrameSpec(64, 32, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        color.budget = gray.budget
        result, _ = await self.budget_frame(color, "4:2:0 at the grayscale budget")
        assert result.rejected == (gray.budget < self.limit_of(color))
        color.budget = self.limit_of(color)
        result, _ = await self.budget_frame(color, "4:2:0 at its limit")
        assert not result.rejected

        # DR-9 with an adapted set: the check takes the larger of the current and default bound
        for number in range(3):
            spec = FrameSpec(32, 16, 1, rows_per_slice=1, adapt=1, content="flat", rng=self.np_rng,
                             qtables=banks[0])
            spec.budget = self.limit_of(spec)
            result, _ = await self.budget_frame(spec, f"adapted set {number} at its limit")
            assert result.fb_bound == max(result.fb_current, result.fb_default)

        # stuffing-heavy content just above the limit
        for qbank in (0, 1):
            spec = FrameSpec(40, 16, 3, rows_per_slice=2, qbank=qbank, content="stuffing", rng=self.np_rng,
                             qtables=banks[qbank])
            spec.budget = self.limit_of(spec) + self.rng.randint(0, 400)
            await self.budget_frame(spec, f"stuffing at the limit bank {qbank}")
