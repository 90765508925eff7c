# Joist-VENC

Joist-VENC is the back end of a low-delay video encoder for the transmitter of a wireless VR link. It takes MCU and macroblock records from a motion-estimation stage, transforms and quantizes them, codes them with adaptive Huffman tables and sends a sliced bitstream, with a hard bit budget per slice, on one 480 MHz clock. A register selects per frame ITU-T T.81 baseline JPEG or the block's own predictive link mode, which chooses among skip, inter, intra and fallback macroblocks and writes its reconstruction to memory as the next frame's reference. Recovery from lost slices is not built yet.

```
            APB4                                                             irq_o
              |                                                                ^
              v                                                                |
          +---------+  shadow descriptor, quantization entries, events   +-----+
          | jv_regs |----------------------------------------------------|
          +---------+
records   +---------+  jobs  +-------+  slots  +--------+  symbols  +---------+  64-bit
--------->| jv_mbuf |------->| jv_md |-------->| jv_sym |---------->| jv_pack |--------> bitstream
128-bit   +---------+        +-------+         +--------+           +---------+  TLAST per slice
                            |  ^   |  |  lengths     | histogram        |  ^ codes, lengths
                            v  |   |  v              v                  v  |
                      +--------+   | +----------+  +-------------------------+
                      | jv_xfm |<--+ | jv_intra |  | jv_huff: default set,   |
                      +--------+     +----------+  | builder, code tables    |
                                   |               +-------------------------+
                                   v reconstruction
                              +---------+  AXI4 128-bit
                              | jv_recw |--------------> reference frame
                              +---------+
```

## Features

- Baseline JPEG in grayscale, 4:2:0, 4:2:2 and 4:4:4, any size up to 4096x2176, chosen per frame by register, for stills and Motion-JPEG.
- One frame-header packet (SOI, DQT, DHT, SOF0, DRI, SOS) and one packet per slice of MCU rows, with a restart marker after every MCU row and EOI after the last. TUSER names the packet kind, frame and slice.
- Forward DCT at one 8-sample row per cycle and a reciprocal-multiply quantizer, bit-exact with the integer arithmetic of the specification. Two quantization banks, written over APB, with reciprocals computed by a sequential divider.
- Adaptive Huffman tables: each frame with CTRL.ADAPT set is counted, and optimal codes limited to 16 bits with the all-ones codeword reserved are built for the next frame with CTRL.ADAPT set in 17,055 cycles. Code tables are double buffered with a parity bit per entry.
- A hard bit budget per slice. The rate guard codes an MCU only when the rest of the slice still fits at the fallback cost, and a frame whose budget cannot hold its largest slice is rejected at frame start.
- Error handling that keeps the stream well formed and never hangs: short, overlong and out-of-order records, frames cut short by the next frame, records beyond a frame, and table parity errors, each with a sticky status bit, a counter and a maskable interrupt.
- The link mode for 4:2:0 P frames: per macroblock the skip, inter, intra and fallback candidates are transformed, quantized, reconstructed with a bit-exact integer inverse transform and costed as 16 SSD plus LAMBDA times their exact bits, under the same hard slice budget. Intra prediction uses four luma 8x8 predictors chosen by SAD and chroma DC, from line buffers of the current reconstruction. Link frames leave as a frame-header packet and one packet per slice with a CRC-32, and an AXI4 write master stores each reconstruction as 16-beat luma and 8-beat chroma bursts in one of two alternating reference buffers.
- The first link frame after reset and after a change of size is coded intra, and a link frame whose quantization entries are below 2 or whose budget cannot hold the fallback cost is rejected at frame start.
- The loss-report input is at the top level with its final signals. In this release loss reports are accepted and counted.

The interface is specified in [Joist-VENC interface](doc/interface.rst), the design in [Joist-VENC specification](doc/spec.rst), the unit ports in [Joist-VENC unit interfaces](doc/units.rst), the review findings in [Design review](doc/design_review.rst), and the tests in [Test plan](doc/testplan.rst). Software sees the registers through the C header [jv_venc_regs.h](sw/jv_venc_regs.h).

## Building and testing

The tests run on Verilator 5.052, slang, Yosys with read_slang and Verible, with cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb, NumPy and SciPy in a Python virtual environment, and libjpeg-turbo and ffmpeg from Debian. `.ci/run` installs the Python and Debian packages and then runs the test command:

```
make lint elab test mutants
```

| target | what it does |
| --- | --- |
| lint | Verible format check, Verilator -Wall and slang on the flop build and on the ASAP7 macro build |
| elab | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or multiply driven net, or a writable array over 4,096 bits outside the RAM macros |
| test | the model's self-tests, the unit testbenches of jv_xfm, jv_huff, jv_pack, jv_sym, jv_intra, jv_recw and the link decision of jv_md, the common blocks, and the top-level tests of both modes |
| mutants | each mutant of dv/mutants/table.tsv on a copy of rtl/ against its catching test |
| test-long | full 4096x2176 JPEG frames and a 1920x1080 link frame pair, outside CI |
| formal | SymbiYosys proofs of the packer, the canonical code assignment and the rate guard's budget, outside CI |
| coverage | line and branch coverage of the RTL under the top-level suites, with reasoned exclusions, outside CI |
| synth | synthesis and timing before placement at the slow and fast ASAP7 corners, outside CI |
| pnr | unit-by-unit layout to routing and final report at the slow and fast corners, outside CI |
| gatesim | the synthesized netlist in Icarus from unknown state: control outputs known from reset on, and one frame against the model, outside CI |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| table build, five tables | under 40,000 cycles | 17,055 cycles | test (huff, top_frames) |
| table build, five 163-leaf tables (five times the AC table) | under 40,000 cycles | 32,795 cycles | test (huff) |
| last record of a slice to its TLAST, worst case | at most 1,200 cycles | 764 cycles | test (top_regs: SliceLatency) |
| 4:2:0 cycles per MCU, smooth, random and all-nonzero content | none in JPEG mode | 77, 328, 394 | test (top_regs: Throughput) |
| full 4096x2176 4:2:0 frame, cycles per MCU | none in JPEG mode | 66 | test-long |
| link cycles per MB over a 256x96 frame, no backpressure: intra frame, predicted frame, predicted frame with the table build | at most 450 | 263.2, 263.8, 441.9 | test (top_link: CyclesPerMb) |
| link cycles per MB over a 1920x1080 frame, no backpressure: intra frame, predicted frame | at most 450 | 259.7, 259.1 | test-long (top_link_full_frame) |
| last record of a link slice to its TLAST, worst case | at most 1,200 cycles | 751 cycles | test (top_link: LinkSliceLatency) |
| link decision, commit to commit per MB, with the real transform and intra chain | none | 270.2 cycles | test (md_link) |
| intra chain, first residual row to last reconstructed row of a luma block, with a 35-cycle transform stand-in | at most 64 cycles | 51 cycles | test (intra) |
| inverse transform, last quantized column to first inverse row | none | 9 cycles | test (xfm) |
| transform rate and latency | one row per cycle | one row per cycle, 12 cycles | test (xfm) |
| packer rate, stuffing-heavy stream | one symbol per cycle | 0.9992 symbols and 55.9 output bits per cycle | test (pack) |
| quantized coefficients against a double-precision DCT | equal except within 1/64 of a rounding boundary | no mismatch outside the exclusion in 12,451 blocks, 5,736 of them from the inverse-transform tests | test (xfm) |
| mutants | all killed or proved equivalent, at most two waived | 29 of 30 killed, one of them by an eqy equivalence proof, and one waived as equivalent from reset by a SymbiYosys proof | mutants |
| line and branch coverage, top_regs, top_frames, top_review and top_cover | 90% each | 100.0% of lines and 99.9% of branches after exclusions, 94.7% and 99.0% before | coverage |
| gate-level netlist from unknown state | every control output known after reset, one frame equal to the model | met, both tests pass | gatesim |

| synthesis, full size, before placement | cells | macros | worst setup slack | worst hold slack |
| --- | --- | --- | --- | --- |
| slow corner (WC) | 313,161 | 44 | +286.7 ps | -60.0 ps |
| fast corner (BC) | 313,161 | 44 | +941.8 ps | -60.0 ps |

The synthesis figures are from make synth at 480 MHz (2,083 ps) on the RTL before the link-mode units were added, and have not been measured again. Hold slack is taken with an ideal clock before clock-tree synthesis, and reset paths are not timed because resets are not yet buffered.

make pnr lays the block out unit by unit, because the synthesized design has about 313,000 cells. Each unit runs through the stock OpenROAD flow alone, from the same config (syn/config.mk, with DESIGN_NAME naming the unit) and the same SDC as make synth, which gives every port of a unit the block's budgets. A unit's rst_ni is the synchronized reset and is timed like any other input. Timing repair may add as many buffers as the unit has instances, because every input bit of a wide port needs hold buffers against the propagated clock. An unrouted net, a router DRC violation, negative setup or hold slack, or a missing report fails the target. The figures below are slack on extracted parasitics for the RTL before the bit counter and quantizer were pipelined further.

| unit | cells | macros | router DRC | setup WC | hold WC | setup BC | hold BC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| jv_mbuf | 6,693 | 2 | 0 | +239.6 ps | +69.9 ps | +638.9 ps | +6.1 ps |
| jv_sym | 16,184 | 8 | 0 | +429.5 ps | +71.8 ps | +963.8 ps | +7.5 ps |
| jv_pack | 16,251 | 0 | 0 | +412.8 ps | +54.6 ps | +613.5 ps | +5.2 ps |
| jv_md | 24,564 | 0 | 0 | +24.7 ps | +67.9 ps | +519.0 ps | +6.8 ps |

## Known issues

- Recovery is not built: loss reports are only counted, and there is no reference map, row invalidation, region check, intra-refresh band or return to the default set after a lost header.
- Link-mode errors are handled as the specification gives them in section "Errors in the link mode", which is simpler than the design review's fix: a broken or missing record becomes a fill MB instead of ending the slice, a write error response is flagged and counted but marks no rows invalid, and a parity error ends the whole frame instead of the slice.
- The link-mode cycle and latency figures are measured on small frames under make test and on a 1920x1080 pair under make test-long, with no error or backpressure in the measured frames.
- make formal (outside CI) proves by bounded model checking that the packer loses no bit (depth 16), that the canonical assignment gives prefix-free codes (depth 20, one whole build) and that the rate guard keeps every slice within its budget, for frames of up to three MCU columns and two rows and the first three MCUs of a slice (depth 40 with free timing, 48 with the earliest timing). Larger frames are left to simulation. The link mode's per-MB guard is checked by simulation against the model only, and the proof of the region checks is not written because the region checks are not built.
- make coverage misses one branch, the saturation of a histogram count at 2^24 - 1, which needs a full 4:4:4 frame of one repeated symbol and is not run. The suites top_corner and the long suite are not part of the coverage figure.
- make pnr does not pass as a whole. jv_regs (about 51,000 cells, mostly the quantization and reciprocal tables in flops), jv_xfm (about 82,000) and jv_huff (about 134,000) have not been laid out, because they are past 40,000 cells and beyond this machine's memory, and their top modules have no size parameter. The four units in the table were laid out before the latest pipelining of jv_md_count and jv_xfm_quant and have not been laid out again.
- Hold slack of the whole block is negative before clock-tree synthesis. The laid-out units close hold, and the others are not known until layout.
- jv_xfm takes about 145,500 cells on its own after synthesis with the inverse transform (forward and inverse constant multipliers and 8 quantizer multipliers), the largest unit, with +282 ps of setup slack at the slow corner before placement.
- make synth, make gatesim and make coverage have not been run on the RTL with the link-mode units; their figures above are from the JPEG-only RTL. make coverage's suite list does not include the link suites yet.
- Mutant M026 (the reset value of a line-buffer flag in jv_intra) cannot be caught, because the flag is cleared before it is first read. It is waived with a SymbiYosys proof from reset, since eqy starts from any state. Two rows, M015 and M018, sit in assertion code, and their kills are the mutated assertion firing.
- Two backdoor tests of the RAM wrappers are skipped in the ASAP7 macro build, because the macro models hold no `mem_q` array.
- ffmpeg accepts some truncated frames, so it is a weak check. libjpeg-turbo and the model's decoder are the strict ones.
- After a parity error, SLICE_BITS and the counts of later record events of the aborted frame depend on pipeline timing, as the specification allows.
