"""Gate-level runs of the jv_venc netlist in Icarus: reset from unknown state, a JPEG frame and a link pair."""

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from pyuvm import uvm_test

from venc_agents import CLOCK_NS, cycles_now
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, VencTest, compare_coefficients, regs
from venc_link import LinkScene, LinkSpec, LinkTest, layout_for, link_table, moved_source, texture
from jv_model import decoder, libjpeg

# handshake and framing outputs from the port tables of the interface manual
CONTROL_OUTPUTS = [
    "irq",
    "apb_pready",
    "apb_pslverr",
    "rec_tready",
    "bs_tvalid",
    "bs_tlast",
    "axi_awvalid",
    "axi_wvalid",
    "axi_wlast",
    "axi_bready",
    "loss_ready",
]

# held low in reset by the interface manual, section "Reset"
RESET_LOW = ["irq", "apb_pready", "apb_pslverr", "rec_tready", "bs_tvalid", "axi_awvalid", "axi_wvalid",
             "axi_bready", "loss_ready"]

# payload outputs, each checked only while its qualifier is high
PAYLOADS = {
    "bs_tvalid": ["bs_tdata", "bs_tkeep", "bs_tuser"],
    "axi_awvalid": ["axi_awid", "axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst", "axi_awcache",
                    "axi_awprot"],
    "axi_wvalid": ["axi_wdata", "axi_wstrb"],
}

IDLE_INPUTS = [
    "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
    "rec_tvalid", "rec_tdata", "rec_tlast", "bs_tready", "axi_awready", "axi_wready", "axi_bvalid",
    "axi_bid", "axi_bresp", "loss_valid", "loss_frame", "loss_slice", "loss_header",
]

RESET_CYCLES = 5
KNOWN_CYCLES = 2_000


def unknown(dut, names):
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


def unknown_outputs(dut):
    """Control outputs that are X or Z, then payloads that are X or Z while qualified."""
    found = unknown(dut, CONTROL_OUTPUTS)
    for qualifier, payloads in PAYLOADS.items():
        if getattr(dut, qualifier).value == 1:
            found += unknown(dut, payloads)
    if dut.apb_pready.value == 1 and dut.apb_psel.value == 1 and dut.apb_pwrite.value == 0:
        found += unknown(dut, ["apb_prdata"])
    return found


class KnownOutputs:
    """Samples the outputs at every falling edge and keeps, per output, the cycles in which it was unknown."""

    def __init__(self, dut):
        self.dut = dut
        self.seen = {}
        self.cycles = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycles += 1
            now = cycles_now()
            for name in unknown_outputs(self.dut):
                first, _, count = self.seen.get(name, (now, now, 0))
                self.seen[name] = (first, now, count + 1)

    def stop(self):
        """One text per output that was ever unknown."""
        self.task.cancel()
        return [f"{name} unknown in {count} of {self.cycles} cycles, from cycle {first} to {last}"
                for name, (first, last, count) in self.seen.items()]


@pyuvm.test()
class GateResetFromX(uvm_test):
    """Every flop and memory starts at X, rst_ni is held low, and then every control output stays known.

    The port agents are left out, because their monitors cannot sample the unknown outputs before reset.
    """

    def build_phase(self):
        self.dut = cocotb.top

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        failures = []

        # no reset yet, so the state is still unknown
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        before = unknown(dut, CONTROL_OUTPUTS)
        self.logger.info(f"before reset, unknown: {' '.join(before) or 'none'}")
        if not before:
            failures.append("every control output is known before the first reset, so some model sets a value")

        dut.rst_n.value = 0
        await Timer(1, unit="ps")
        found = unknown(dut, CONTROL_OUTPUTS)
        if found:
            failures.append(f"1 ps after rst_ni fell: {' '.join(found)}")
        for cycle in range(RESET_CYCLES):
            await FallingEdge(dut.clk)
            found = unknown(dut, CONTROL_OUTPUTS)
            high = [name for name in RESET_LOW if name not in found and getattr(dut, name).value != 0]
            if found or high:
                failures.append(f"reset cycle {cycle}: unknown {' '.join(found) or 'none'}, "
                                f"high {' '.join(high) or 'none'}")

        dut.rst_n.value = 1
        release = cycles_now()
        monitor = KnownOutputs(dut)
        await ClockCycles(dut.clk, KNOWN_CYCLES)
        failures += monitor.stop()
        if monitor.cycles < KNOWN_CYCLES - 1:
            failures.append(f"only {monitor.cycles} cycles sampled after release")
        assert not failures, f"rst_ni released at cycle {release}, wrong outputs: " + "; ".join(failures)
        self.logger.info(f"{len(CONTROL_OUTPUTS)} control outputs known from rst_ni falling, "
                         f"through {RESET_CYCLES} reset cycles and {monitor.cycles} cycles after release")
        self.drop_objection()


@pyuvm.test()
class GateGrayFrame(VencTest):
    """The smallest frame the interface allows, one grayscale MCU, against the model and libjpeg-turbo."""

    watchdog_cycles = 20_000

    async def body(self):
        monitor = KnownOutputs(self.dut)
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        spec = FrameSpec(8, 8, 0, content="random", rng=self.np_rng)
        start = cycles_now()
        result, first = await self.run_frame(spec)
        self.logger.info(f"frame of one MCU took {cycles_now() - start} cycles")
        jpeg = b"".join(data for _, data in self.packets_of(first, len(result.packets)))
        expected = result.coefficients()
        compare_coefficients("libjpeg-turbo", libjpeg.read_coefficients(jpeg, self.build_dir), expected)
        compare_coefficients("model decoder", decoder.decode_coefficients(jpeg), expected)
        ok, errors = libjpeg.ffmpeg_decode_ok([jpeg], self.build_dir)
        assert ok, f"ffmpeg rejects the frame: {errors}"
        await self.check_events()
        assert self.scoreboard.matched == len(result.packets) == 2, \
            f"{self.scoreboard.matched} packets matched, model {len(result.packets)}"
        failures = monitor.stop()
        assert not failures, "unknown outputs during the frame: " + "; ".join(failures)


@pyuvm.test()
class GateLinkPair(LinkTest):
    """An intra link frame of 2 x 2 MBs and a predicted frame with skip and inter MBs, against the model.

    Both frames are compared byte for byte with the model, and every reference burst and the stored
    reconstruction with the model and its decoder. Bank 1 stays at its reset value to save APB writes.
    """

    watchdog_cycles = 60_000

    async def body(self):
        monitor = KnownOutputs(self.dut)
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        ones = [[1] * 64, [1] * 64]
        await self.program_qt([[link_table(ANNEX_K_LUMA, 75), link_table(ANNEX_K_CHROMA, 75)], ones])
        self.no_backpressure()
        width, height = 32, 32
        columns, rows = 2, 2
        layout = layout_for(columns, rows, self.rng)

        # intra frame, one slice per MB row
        scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0, roles=("pan",))
        spec = LinkSpec(width, height, scene.frame(0), rows_per_slice=1, lambda_=128, layout=layout)
        self.build_records(spec)
        start = cycles_now()
        outcome = await self.link_frame(spec, "intra frame")
        intra_cycles = cycles_now() - start
        kinds = [decision.kind for decision in self.decisions(outcome)]
        assert "skip" not in kinds and "inter" not in kinds, f"intra frame decisions {kinds}"
        await self.check_events()

        # predicted frame from the model's reconstruction: a still MB, two moved ones and fresh texture
        reference = outcome.result.reconstruction
        vectors = {(0, 0): (0, 0), (1, 0): (-3, 2), (0, 1): (5, -1), (1, 1): (0, 0)}
        source = moved_source(reference, vectors, self.np_rng, noise=0)
        for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
            source[name][size:, size:] = texture((size, size), self.np_rng)
        spec = LinkSpec(width, height, source, rows_per_slice=1, lambda_=128, layout=layout, vectors=vectors)
        self.build_records(spec, reference=reference)
        planned = [decision.type_name for decision in self.dry_link(spec, spec.budget).decisions]
        assert "skip" in planned and "inter" in planned, f"the model decides {planned} for the predicted frame"
        start = cycles_now()
        outcome = await self.link_frame(spec, "predicted frame")
        predicted_cycles = cycles_now() - start
        kinds = [decision.kind for decision in self.decisions(outcome)]
        assert "skip" in kinds and "inter" in kinds, f"predicted frame decisions {kinds}"
        await self.check_events()

        self.logger.info(f"intra frame {intra_cycles} cycles, predicted frame {predicted_cycles} cycles "
                         f"({', '.join(kinds)}), {len(self.store.bursts)} reference bursts")
        failures = monitor.stop()
        assert not failures, "unknown outputs during the link frames: " + "; ".join(failures)
