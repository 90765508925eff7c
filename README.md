# Joist-VENC

Joist-VENC is the back end of a low-delay video encoder for the transmitter of a wireless VR link. It takes MCU and macroblock records from a motion-estimation stage, transforms and quantizes them, codes them with adaptive Huffman tables and sends a sliced bitstream, with a hard bit budget per slice, on one 480 MHz clock. A register selects per frame ITU-T T.81 baseline JPEG or the block's own predictive link mode, which chooses among skip, inter, intra and fallback macroblocks and writes its reconstruction to memory as the next frame's reference. Loss reports from the receiver invalidate the reference rows that differ at the receiver, and a moving band of intra columns brings a receiver that lost slices unreported back to the encoder's picture within a bounded number of frames.

```
            APB4                                                             irq_o
              |                                                                ^
              v                                                                |
          +---------+  shadow descriptor, quantization entries, events   +-----+
          | jv_regs |----------------------------------------------------|
          +---------+                loss reports
                                       |
                                       v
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
- A reference map of one validity bit per MB row. A write error response, a link slice ended early by a record error or a cut-short frame, and a slice ended by a table parity error mark their rows invalid for the next link frame, and skip and inter are chosen only when the rows that their prediction reads, clamped to the frame, are valid. In the link mode a record error ends its slice with a well-formed packet and the slices after it go on, and a parity error on MB data ends only its slice, after which newly started slices use the default set.
- Recovery in the link mode. A loss report names a slice or a frame header. A queue of four takes reports with backpressure, and each is placed against a history of the current and four previous accepted link frames across the 16-bit frame-number wrap. A lost slice's rows are widened through every later frame by that frame's vertical vector range and down to the end of the slice holding the lower edge, then cleared at once in the live map and carried into the next frame's map, within 16 cycles of the report. A report older than the history or a lost header requests an intra frame, and a lost header puts link slices on the default table set until the next link frame header resends the current set. Reports about frames before the last intra frame, JPEG and rejected frames, and frames not yet started are handled as the specification gives.
- A refresh band of REFRESH.COLUMNS intra columns moves across the link frames. Two refresh records per MB column keep skip and inter from reading columns refreshed earlier than their own, intra MBs take no left samples from such columns, and every link frame header carries the resulting left map for the receiver.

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
| test | the model's self-tests, the unit testbenches of jv_xfm, jv_huff, jv_pack, jv_sym, jv_intra, jv_recw, the link decision of jv_md and the refresh band, the common blocks, and the top-level tests of both modes and of recovery |
| mutants | each mutant of dv/mutants/table.tsv on a copy of rtl/ against its catching test |
| test-long | full 4096x2176 JPEG frames, a 1920x1080 link frame pair and drop and refresh on 1920x1080 frames, outside CI |
| model | the two Murphi protocol models of recovery in rumur, outside CI |
| formal | SymbiYosys proofs of the packer, the canonical code assignment, the rate guard's budget in both modes, the reference map with its region checks, the refresh band and the widening of loss reports, outside CI |
| coverage | line and branch coverage of the RTL under the top-level suites, with reasoned exclusions, outside CI |
| synth | synthesis and timing before placement at the slow and fast ASAP7 corners, outside CI |
| pnr | unit-by-unit layout to routing and final report at the slow and fast corners, outside CI |
| gatesim | the synthesized netlist in Icarus from unknown state: control outputs known from reset on, and one frame against the model, outside CI |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| table build, five tables | under 40,000 cycles | 17,055 cycles | test (huff, top_frames) |
| table build, five 163-leaf tables (five times the AC table) | under 40,000 cycles | 32,795 cycles | test (huff) |
| edge that accepts the TLAST beat of a slice's last record to the slice's TLAST, with bs_tready_i high, worst case | at most 1,200 cycles | 764 cycles | test (top_regs: SliceLatency) |
| 4:2:0 cycles per MCU, smooth, random and all-nonzero content | none in JPEG mode | 77, 328, 394 | test (top_regs: Throughput) |
| full 4096x2176 4:2:0 frame, cycles per MCU | none in JPEG mode | 66 | test-long |
| link cycles per MB of a 1920x1080 frame with the table build, no backpressure: the slowest 256x96 frame's rate plus BUILD_CYCLES over 8,160 MBs, asserted | at most 450 | 267.3 (265.2 + 17,055 / 8,160) | test (top_link: CyclesPerMb) |
| link cycles per MB over a 256x96 frame, no backpressure: intra frame, predicted frame, predicted frame with the table build over its 96 MBs | none | 264.2, 264.8, 442.9 | test (top_link: CyclesPerMb) |
| link cycles per MB over a 1920x1080 frame with its table build, no backpressure: intra frame, predicted frame | at most 450 | 259.7, 259.1 (at 79fd29a, before the candidate stores moved into macros, which added one cycle per MB on the small frames) | test-long (top_link_full_frame) |
| edge that accepts the TLAST beat of a link slice's last record to the slice's TLAST, with bs_tready_i high, worst case | at most 1,200 cycles | 752 cycles | test (top_link: LinkSliceLatency) |
| link decision, commit to commit per MB, with the real transform and intra chain | none | 270.2 cycles | test (md_link) |
| intra chain, first residual row to last reconstructed row of a luma block, with a 35-cycle transform stand-in | at most 64 cycles | 51 cycles | test (intra) |
| inverse transform, last quantized column to first inverse row | none | 9 cycles | test (xfm) |
| transform rate and latency | one row per cycle | one row per cycle, 12 cycles | test (xfm) |
| packer rate, stuffing-heavy stream | one symbol per cycle | 0.9992 symbols and 55.9 output bits per cycle | test (pack) |
| quantized coefficients against a double-precision DCT | equal except within 1/64 of a rounding boundary | no mismatch outside the exclusion in 12,451 blocks, 5,736 of them from the inverse-transform tests | test (xfm) |
| drop and refresh: frames from the last unreported slice drop until the receiver with co-located concealment equals the encoder's reconstruction, 80x32 frames (five MB columns), W = 3, 2 and 1 | ceil(columns / W) + 1 = 3, 4 and 6 | 2, 3 and 4 | test (top_recovery: DropAndRefreshSmall) |
| drop and refresh on 1920x1080, W = 16 and 24 | ceil(columns / W) + 1 = 9 and 6 | not run | test-long (top_recovery_full_frame) |
| loss report applied, from its transfer with the queue empty, for a report on the current frame and on history entries 1 to 4 | within 16 cycles of the start of its widening, a frame start delayed by at most one widening | 4, 6, 9, 12 and 15 cycles | test (md_link: test_link_loss) |
| protocol models of recovery, states and run time on two threads | under five minutes each | message model 3,632,135 states in 23 s (taint) and 1,133,485 in 12 s (convergence), cycle model 2,207,324 in 12 s, no error or deadlock | model |
| refresh band: column rule with edge clamping, left rule and left map exact | proved | k-induction at depth 8, 4 and 6 MB columns, 7 s and 15 s | formal |
| rows A and B of a slice report equal the widening rule for any history | proved | bounded, depth 16 at 6 MB rows, 158 s | formal |
| reference map and region checks exact, with the pending and rebuild rules | proved | k-induction at depth 4, up to 136 MB rows, under 20 s | formal |
| every link MB within U + b + (n - 1) F <= BUDGET - 135 | proved | k-induction at depth 4, frames up to 3 x 3 MBs, 3 minutes | formal |
| fallback bounds F of both sets, frame-start verdict, JPEG slice budget | bounded proof | depth 40 (11 minutes) and 48 (27 minutes), frames up to 3 x 2 MCUs | formal |
| mutants | all killed or proved equivalent, at most two waived | 35 of 36 killed, one of them by an eqy equivalence proof, and one waived as equivalent from reset by a SymbiYosys proof (.ci/run at 518008f) | mutants |
| line and branch coverage, top_regs, top_frames, top_review, top_rules, top_corner, top_cover, top_link, top_link_err, top_recovery and top_recovery_rules | 90% each | 100.00% of lines and 99.88% of branches after exclusions, 98.66% and 99.40% before (2bcc8cd) | coverage |
| gate-level netlist from unknown state | every control output known after reset, one frame equal to the model | met on the make synth netlist of 2be31db: outputs known from reset, a grayscale frame and a link pair (an intra and a predicted frame of 2 x 2 MBs with skip, inter and intra MBs) equal to the model, with the link pair's reference writes | gatesim |

| synthesis, full size, before placement | cells | macros | worst setup slack | worst hold slack |
| --- | --- | --- | --- | --- |
| slow corner (WC) | 466,454 | 95 | +181.4 ps | -60.0 ps |
| fast corner (BC) | 466,454 | 95 | +825.0 ps | -60.0 ps |

The synthesis figures are from make synth at 480 MHz (2,083 ps) at commit 2be31db. The RTL has changed since only by moving the transform weights into jv_xfm_pkg, which gave the same netlists for the two parts compared, jv_xfm_row and jv_xfm_idct at the widths of the inverse column pass. The worst setup path at WC runs from apb_psel_i, with its input budget of 30 percent of the cycle, into an event counter of jv_regs, and the next ones in the products of jv_xfm's inverse row pass. Before recovery, the stores of jv_md_cand and jv_intra in macros and the later changes, the block had 556,818 cells and 61 macros with +183.7 ps at WC (2af8987). Hold slack is taken with an ideal clock before clock-tree synthesis, and reset paths are not timed because resets are not yet buffered.

make pnr lays the block out in three levels, because the synthesized design has about 466,000 cells. jv_mbuf, jv_recw, jv_sym, jv_pack and jv_intra are laid out whole. jv_regs, jv_xfm, jv_huff and jv_md are past 40,000 cells, so each of their parts is laid out alone, below 40,000 cells, and the unit is then laid out with its parts as macros. The block is laid out last with its nine units as macros. Every cell is in exactly one layout: a part's cells in the part's own, the logic in a unit's top (jv_regs_qt, jv_xfm_inverse, jv_md_link and jv_md_feed included) in the unit's, and the glue of jv_venc in the block's. A part is named by its layout (syn/blocks.mk, JV_BLOCKS_<unit>). Where a module is instantiated with other parameters than its defaults, the layout names the module and the parameters of that instance (the inverse column pass of jv_xfm is jv_xfm_idct at its widths), and jv_regs_qt's copies of jv_ram_1r1w are laid out once for each shape.

Every layout runs through the stock OpenROAD flow from the same config (syn/config.mk, JV_LAYOUT naming the layout) and the same SDC as make synth, which gives every port of a layout the block's budgets of 30 percent of the cycle on each side. jv_huff_rom has no clock port and is timed against a virtual clock of the same period. A layout's rst_ni is the synchronized reset and is timed like any other input. Timing repair may add as many buffers as the layout has instances, because every input bit of a wide port needs hold buffers against the propagated clock. A layout is placed at 40 percent core utilization with macro halos of 2 um, repairs hold with a margin of 10 ps and routes up to M7, except where the table below says otherwise, each with its reason in syn/config.mk:

| setting | layouts | value |
| --- | --- | --- |
| core utilization | jv_huff_tbl, whose 14 small macros leave the power grid no channel at 40 percent | 20 percent |
| core utilization | jv_md_decide, jv_md_cand, the four unit layouts and jv_venc, whose macros and halos leave too few sites at 40 percent | 25 percent |
| macro halo | jv_md_decide, jv_md_cand, the unit layouts and jv_venc, where halos of 2 um let the macro placer line the core edges and the hold buffers of the pins there found no site | 10 um, of which the inner 2 um is closed to cells |
| hold margin | jv_recw, whose first layout missed hold at BC by 1.0 ps | 25 ps |
| top routing layer | every part and every unit laid out whole, which become macros of a larger layout | M6 |
| power grid | the unit layouts and jv_venc | the platform's grid with straps that reach the blocks (below) |

Once a layout has finished, make -C syn abstract-<layout> runs the flow's generate_abstract, which writes its macro view and a timing model at the slow and fast corners from the routed netlist and its extracted parasitics. The abstract of a part that is a module at given parameters is renamed after the part's layout, and the unit's synthesis types each instance as the layout whose parameters it has (syn/pnr_blocks.tcl). That synthesis fails on an instance of a part at other parameters than its layout, on a port width that differs from the abstract, and on a part without an instance. A part whose layout misses its timing still gives its abstract, so that its unit's layout times the paths through it, and the summary fails on the part.

make pnr times the paths across part boundaries after layout, in the layout of their unit, through the parts' timing models and over the unit's own extracted wires. Paths across unit boundaries are timed the same way in the layout of jv_venc. Only the block's own ports keep the budgets of 30 percent of the cycle, and the budgets of a part's ports serve its own layout alone.

A part or a unit laid out whole routes no higher than M6. The grid of a layout with blocks (syn/pnr_grid.tcl) adds straps on M7 over the whole core, which cross the blocks' power stripes on M6 and connect to them, and straps on M8 where a block is itself a unit with its parts as macros. After routing, every layout with blocks is checked for grid vias on the power pins of every block and by check_power_grid on VDD and VSS (syn/pnr_power.tcl).

An unrouted net, a router DRC violation, negative setup or hold slack, a block off the power grid, or a missing or unparsed report fails the target. make pnr runs every layout that it can (make -k), so a failed part stops only the layouts that contain it, and the summary lists every layout and fails on a missing or failing one. make pnr-report prints the summary of the layouts already run.

make pnr-<layout> first runs the flow's synthesis step for the layout alone. A finished layout in the layout's folder is kept when its stamp matches, and otherwise the folder is removed and the layout runs again from that synthesis. The stamp (pnr.stamp in the layout folder) holds the commit that the layout was made from and a SHA-256 of every input that the flow reads after synthesis: the synthesized netlist without its source attributes, the SDC, syn/pnr_repair.tcl, syn/pnr_check.tcl, the OpenROAD version, the value that the flow gives each variable that syn/config.mk sets for the layout, and the contents of every file those values name. A change to syn/config.mk that does not reach a module keeps its layout, and a layout without a stamp is never kept. make -C syn pnr-stamp-<layout> LAYOUT_SOURCE=<tree> stamps a finished layout from the source tree it was made from, and refuses a tree whose synthesis gives another netlist or SDC than the layout's own. The summary shows for each layout whether it was run or kept, and the commit in its stamp. The stamp of a layout with blocks also covers the abstracts of its blocks and syn/pnr_power.tcl. The stamp does not cover the flow's own scripts or the platform files other than the LEF and LIB lists.

The figures below are slack on extracted parasitics, measured by make pnr-<layout> at the commit in its stamp and summarized by make pnr-report. The table lists every layout of make pnr, and a layout that has not been run with the final settings of syn/config.mk (the M6 routing limit, the wide halos and the utilizations above) says so. The known issues give the best figures of those layouts from earlier settings.

| layout | unit | cells | macros | router DRC | unrouted nets | setup WC | hold WC | setup BC | hold BC | commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| jv_mbuf | jv_mbuf | 5,599 | 4 | 0 | 0 | +263.5 ps | +70.6 ps | +617.3 ps | +6.0 ps | 9b85ef3 |
| jv_recw | jv_recw | 10,291 | 2 | 0 | 0 | +369.5 ps | +99.1 ps | +593.9 ps | +19.8 ps | 21e0519 |
| jv_sym | jv_sym | not laid out with the final settings | | | | | | | | |
| jv_pack | jv_pack | 24,383 | 0 | 0 | 0 | +45.4 ps | +58.0 ps | +438.8 ps | +6.8 ps | 9b85ef3 |
| jv_intra | jv_intra | not laid out with the final settings | | | | | | | | |
| jv_regs_div | jv_regs | 347 | 0 | 0 | 0 | +987.9 ps | +45.5 ps | +1,223.0 ps | +8.3 ps | 21e0519 |
| jv_regs_qt_rcp | jv_regs | 4,490 | 0 | 0 | 0 | +839.2 ps | +52.8 ps | +1,114.5 ps | +9.8 ps | 21e0519 |
| jv_regs_qt_qcol | jv_regs | 1,781 | 0 | 0 | 0 | +1,005.6 ps | +48.0 ps | +1,211.2 ps | +9.9 ps | 21e0519 |
| jv_regs_qt_q | jv_regs | 12,887 | 0 | 0 | 0 | +502.8 ps | +70.5 ps | +974.3 ps | +8.7 ps | 21e0519 |
| jv_regs | jv_regs | not laid out with the final settings | | | | | | | | |
| jv_xfm_row | jv_xfm | 16,210 | 0 | 0 | 0 | +48.6 ps | +71.8 ps | +754.6 ps | +6.2 ps | 21e0519 |
| jv_xfm_col | jv_xfm | not laid out with the final settings | | | | | | | | |
| jv_xfm_quant | jv_xfm | not laid out with the final settings | | | | | | | | |
| jv_xfm_dequant | jv_xfm | 4,543 | 0 | 0 | 0 | +616.7 ps | +52.7 ps | +1,045.2 ps | +10.2 ps | 21e0519 |
| jv_xfm_idct_col | jv_xfm | not laid out with the final settings | | | | | | | | |
| jv_xfm_idct_row | jv_xfm | not laid out with the final settings | | | | | | | | |
| jv_xfm | jv_xfm | not laid out with the final settings | | | | | | | | |
| jv_md_slice | jv_md | not laid out with the final settings | | | | | | | | |
| jv_md_bits | jv_md | 9,359 | 0 | 0 | 0 | +46.0 ps | +69.4 ps | +748.9 ps | +7.6 ps | 21e0519 |
| jv_md_guard | jv_md | 11,382 | 0 | 0 | 0 | +202.9 ps | +68.9 ps | +855.4 ps | +7.5 ps | 21e0519 |
| jv_md_count | jv_md | 12,640 | 0 | 0 | 0 | +55.8 ps | +68.0 ps | +451.0 ps | +8.0 ps | 21e0519 |
| jv_md_decide | jv_md | 32,113 | 4 | 0 | 0 | -3.7 ps (fails) | +69.7 ps | +428.0 ps | +7.1 ps | 21e0519 |
| jv_md_cand | jv_md | not laid out with the final settings | | | | | | | | |
| jv_md | jv_md | not laid out with the final settings | | | | | | | | |
| jv_huff_tbl | jv_huff | 2,138 | 14 | 0 | 0 | +404.9 ps | +68.0 ps | +946.5 ps | +6.0 ps | 21e0519 |
| jv_huff_rom | jv_huff | 2,266 | 0 | 0 | 0 | +176.3 ps | +62.6 ps | +506.8 ps | +14.0 ps | 21e0519 |
| jv_huff_len | jv_huff | 4,140 | 8 | 0 | 0 | +421.8 ps | +74.2 ps | +949.9 ps | +9.5 ps | 21e0519 |
| jv_huff_build | jv_huff | not laid out with the final settings | | | | | | | | |
| jv_huff_hist | jv_huff | not laid out with the final settings | | | | | | | | |
| jv_huff_dht | jv_huff | not laid out with the final settings | | | | | | | | |
| jv_huff | jv_huff | not laid out with the final settings | | | | | | | | |
| jv_venc | jv_venc | not laid out with the final settings | | | | | | | | |

Parts of the units past 40,000 cells, with their cells after synthesis alone (make synth's flow step). The rows of jv_regs and jv_huff are from ee8f690, those of jv_xfm and jv_md from the RTL of 04f3087 with the link fill path removed, jv_md_cand's from bb06bd1, jv_xfm_col's from 66452c1, with its output register, and jv_md_slice's from 152a6b7, with the loss unit and the refresh band. jv_intra has 29,444 cells after synthesis alone at bb06bd1 and is laid out whole.

| unit | part | module and parameters | cells after synthesis | copies in the unit | laid out with the final settings |
| --- | --- | --- | --- | --- | --- |
| jv_regs | jv_regs_div | jv_regs_div | 259 | 1 | yes |
| jv_regs | jv_regs_qt_q | jv_ram_1r1w, 256 x 8 (quantization table, APB and packer copies) | 11,102 | 2 | yes |
| jv_regs | jv_regs_qt_rcp | jv_ram_1r1w, 32 x 21 (reciprocals, one per row v) | 3,662 | 8 | yes |
| jv_regs | jv_regs_qt_qcol | jv_ram_1r1w, 32 x 8 (quantization entries by column) | 1,411 | 8 | yes |
| jv_xfm | jv_xfm_row | jv_xfm_row, IN_W 9, OUT_W 20, SHIFT 9, META_W 11 (row pass) | 14,190 | 1 | yes |
| jv_xfm | jv_xfm_col | jv_xfm_col, META_W 11 (column pass, jv_xfm_row at IN_W 20, OUT_W 20, SHIFT 20 with an output register) | 31,602 | 1 | no, with the earlier settings only |
| jv_xfm | jv_xfm_quant | jv_xfm_quant, META_W 11 | 27,415 | 1 | no |
| jv_xfm | jv_xfm_dequant | jv_xfm_dequant, META_W 11 (dequantizer of the inverse transform) | 3,750 | 1 | yes |
| jv_xfm | jv_xfm_idct_col | jv_xfm_idct, IN_W 13, OUT_W 20, SHIFT 13, META_W 11 (inverse column pass) | 20,825 | 1 | no |
| jv_xfm | jv_xfm_idct_row | jv_xfm_idct, IN_W 20, OUT_W 17, SHIFT 24, META_W 11 (inverse row pass) | 29,920 | 1 | no |
| jv_huff | jv_huff_hist | jv_huff_hist (histograms, 8 macros) | 31,304 | 1 | no |
| jv_huff | jv_huff_build | jv_huff_build (builder, 12 macros) | 19,929 | 1 | no, with the earlier settings only |
| jv_huff | jv_huff_tbl | jv_huff_tbl (code tables, 14 macros) | 1,211 | 1 | yes, at 20 percent utilization |
| jv_huff | jv_huff_dht | jv_huff_dht (DHT store, in flops) | 30,380 | 1 | no |
| jv_huff | jv_huff_rom | jv_huff_rom (default tables, no clock) | 2,432 | 1 | yes |
| jv_huff | jv_huff_len | jv_huff_len (length copies, 8 macros) | 2,185 | 1 | yes |
| jv_md | jv_md_cand | jv_md_cand (candidate sample and reconstruction stores, 31 macros) | 22,832 | 1 | no |
| jv_md | jv_md_decide | jv_md_decide with jv_md_frame (4 macros) | 18,078 | 1 | yes, 3.7 ps short of setup at WC |
| jv_md | jv_md_count | jv_md_count with jv_md_lanes (JPEG bit counter) | 9,474 | 1 | yes |
| jv_md | jv_md_guard | jv_md_guard (rate guard) | 9,254 | 1 | yes |
| jv_md | jv_md_bits | jv_md_bits with jv_md_lanes (link candidates' bit count) | 8,386 | 1 | yes |
| jv_md | jv_md_slice | jv_md_slice with jv_md_refmap, jv_md_loss and jv_md_band (25,100 cells alone) | 36,144 | 1 | no, with the earlier settings only |

The logic in a unit's top, which the unit's layout holds besides its parts, with its cells after synthesis with the parts as black boxes. The layout of jv_regs synthesizes its top and jv_regs_qt to 8,164 cells besides its 19 blocks (e5b9a17).

| where | what | cells | commit |
| --- | --- | --- | --- |
| jv_regs | register file: control and frame registers, APB decode and read mux, reset sweep, event counters, interrupt, loss and write-response handling | 6,213 | bdd52e7 |
| jv_regs_qt | write row decode, read address concatenation and the link-mode minimum flags | 1,414 | bdd52e7 |
| jv_xfm | level shift, row counter, forward transpose banks, column read, reciprocal read-ahead, coefficient and reciprocal registers (the coefficient registers are now the output register of jv_xfm_col), quantization entry read | 7,076 | 04f3087 |
| jv_xfm_inverse | the two transpose banks of the inverse transform (2 x 8 x 8 x 20 bits), bank and row read control | 5,859 | 04f3087 |
| jv_huff | set control, build control, cycle counter and the write index (jv_huff_index) | 398 | ee8f690 |
| jv_md | mode steering, slot claim, the two job queues | 1,488 | 04f3087 |
| jv_md_link | MB phase control, intra start, record reads, transform input, block bits and candidate totals | 2,967 | 04f3087 |
| jv_md_feed | JPEG job feed | 508 | 04f3087 |

The cell counts of the layouts are the logic cells of the routed layout, buffers included, without fill, tap and antenna cells.

## Known issues

- make formal covers recovery in part. The refresh band's column rule, left rule and left map are proved by k-induction at 4 and 6 MB columns, and the rows A and B of a slice report are proved only to depth 16 at 6 MB rows, which reaches a widening through one earlier frame, with one report at a time. The reference-map proof takes the live clears and pending marks of loss reports as free inputs. The placement of reports against the queue and the frame start is checked by assertions and by the unit and top-level suites in simulation only, and the band and loss checkers are not bound into the top-level suites. These proofs were run alone at c27096d, not as part of a whole make formal run.
- jv_md_loss holds the vertical range of a history entry in a field as wide as a row index, so a build with ROWS below 16 would cut a range of 16 MB rows. The block's ROWS of 136 leaves the field wide enough, and the loss proof at 6 rows keeps the range below 2^ROW_W rows.
- The drop-and-refresh target is measured on 80x32 frames under make test. The 1920x1080 run (top_recovery_full_frame, make test-long) is written and was not run, and the link-mode cycle figure with refresh on and reports arriving on 1920x1080 was not measured.
- The specification bounds the cycle after which a report is seen only loosely, 20 (q + 1) cycles with q reports ahead, counted to the acceptance of an MB's header beat. top_recovery_rules: ReportBound accepts the header of the first MB after the reports exactly at the bound, but that MB's region check waits for its 72 sample beats, so a block that applied a report up to about 70 cycles late would still pass. Between the bound and the idle points at which top_recovery compares streams byte for byte, the recovery rules are checked on every MB.
- The refresh records are compared modulo 2^10 and the left rule is kept as one bit per column, both exact only because no record falls 2^9 frames behind another, which holds because every size change is coded as an intra frame.
- The Murphi models leave out JPEG and rejected frames in the taint run, reports and header drops in the convergence run, and changes of size, VRANGE, SLICE.ROWS and W, parity and write errors, reset and the set identifier wrap in both (test plan, section "Protocol models").
- After a parity error on MB data, the first slice that uses the default set depends on the timing of the pipeline, as the specification allows. The test top_link_err: ParityMbData requires the switch by the first slice that starts at least 8 MBs after the failing look-up, a bound taken from the depth of the pipeline rather than from the specification.
- The link-mode cycle and latency figures are measured on small frames under make test and on a 1920x1080 pair under make test-long, with no error or backpressure in the measured frames.
- make formal (outside CI) proves by bounded model checking that the packer loses no bit (depth 16), that the canonical assignment gives prefix-free codes (depth 20, one whole build) and that the rate guard keeps every JPEG slice within its budget, for frames of up to three MCU columns and two rows and the first three MCUs of a slice (depth 40 with free timing, 48 with the earliest timing). The same bounded runs check the fallback bounds F of the current and the default set and the frame-start verdict in the link mode. It proves by k-induction at depth 4 that the reference map and the region checks are exact, for frames of up to 136 MB rows, any vertical vector and any marks, and that every link MB keeps U + b + (n - 1) F within BUDGET - 135 bits, so that no link slice exceeds its budget, for frames of up to three MB columns and three rows, with F of the slice's table set and every candidate bit count free up to its bound. The link budget proof takes F and the verdict from the guard, which the bounded guard runs check. The link proofs read jv_md_refmap and jv_md_decide without their own assertions, because Yosys reads no multi-cycle assertion, and prove the bound checkers instead, whose helper invariants name internal signals of jv_md_decide and jv_md_frame. An 8 x 8 MB run of the budget proof did not finish in 50 minutes. Larger frames are left to simulation, where both checkers are bound into md_link and every top-level suite. make formal passed as a whole at 56a7961 in about 73 minutes (the guard's prove task 36 minutes, its check task 15), every task with a timeout. jv_md_decide changed after that commit, and its proof and cover tasks were run again alone at bb06bd1.
- Two branch arms are not covered by the coverage suites: the wrap of the table-set identifier from 255 to 1 and the saturation of a histogram count, both reached in huff_sets, which is not among the coverage suites. The long suites are not part of the figure.
- make pnr does not pass as a whole. These layouts have not been run with the final settings: jv_sym, jv_intra, jv_xfm_col, jv_xfm_quant, jv_xfm_idct_col, jv_xfm_idct_row, jv_md_slice, jv_md_cand, jv_huff_build, jv_huff_hist and jv_huff_dht, and every layout with blocks (jv_regs, jv_xfm, jv_md, jv_huff and jv_venc). jv_md_decide misses setup at WC by 3.7 ps. So no path across a part or unit boundary has yet been timed after layout, the logic in the unit tops and the glue of jv_venc have not been placed, and the power grid of the layouts with blocks has been checked only at the PDN step of jv_regs, where it reached all 19 blocks. The summary fails on each of them.
- The best figures of the layouts that have not run with the final settings come from the settings before them (routing up to M7, halos of 2 um, every part at 40 percent), measured by make pnr-<layout> at the commit given: jv_xfm_col 33,847 cells, -10.8 ps setup at WC (fails), +58.9 ps hold at WC, +776.2 and +6.2 ps at BC (2be31db); jv_md_slice 45,201 cells, -17.6 ps (fails), +70.2, +518.6 and +4.0 ps (4d79008); jv_huff_build 26,239 cells, +113.6, +67.7, +827.9 and +4.2 ps (4d79008). jv_huff_hist and jv_huff_dht were stopped in detailed routing to free memory for other layouts, and jv_md_cand failed detailed placement in the clock-tree step (DPL-0036) both at 40 percent with 2 um halos and at 25 percent with 10 um halos. jv_sym was last laid out at the JPEG-only commit ee8f690, and jv_intra, jv_xfm_quant, jv_xfm_idct_col and jv_xfm_idct_row have never been laid out.
- The setup misses of jv_xfm_col, jv_md_slice and jv_md_decide, and that of the jv_regs unit layout below, run from an input port through a chain of 10 to 25 hold buffers of about 30 ps each before any logic. The SDC lets an input change 40 ps after the ideal clock edge, while the layout's flops see a propagated clock of 200 to 300 ps, so hold repair delays every input bit by about that much, and the delay comes out of the setup budget of the same path. A minimum input delay that includes the clock insertion of the driving layout would remove those chains. It changes the SDC and so every layout's stamp, and is left for review as a timing exception.
- The unit layout of jv_regs was run three times with its parts as macros. At 40 percent utilization with 2 um halos, detailed placement found no site for 23 output buffers next to macros at the core edge (DPL-0036), and at 25 percent for 30 hold buffers in the clock-tree step. With 10 um halos it placed, built its clock tree and routed globally with -35.5 ps of setup slack at WC on estimated parasitics (worst path from rcp_rd_col_i through hold buffers into a reciprocal part), and detailed routing was stopped by the kernel at 19.5 GB, out of the machine's 23 GB, while another layout ran. These runs were made with the earlier power grid, which left the blocks' power pins unconnected.
- jv_huff_len keeps each lane's copy of each half of the length table in a fakeregfile_64x64, eight lengths to a 40-bit word, and a builder write merges its length into the word one cycle later. This relies on the builder writing only the back half, which an assertion checks.
- jv_intra had 41,149 cells after synthesis alone, past the 40,000-cell limit, and its first layout, at 40 percent utilization, was stopped in detailed routing after 2 hours 16 minutes with 9,134 violations and 13.9 GB of memory. Its source beats now sit in a macro, which leaves 29,444 cells, and it is laid out whole. jv_md_cand held its sample and reconstruction stores in flops with several read ports each (140,708 cells) and now holds them in 31 macros (22,832 cells). Neither is laid out yet at this RTL.
- jv_regs_qt (45,341 cells after synthesis at ee8f690, more at bdd52e7) is laid out as its jv_ram_1r1w shapes, not whole. The reciprocal table is eight 32 x 21 arrays, 672 bits each, below the 4,096-bit flop limit. It is kept as flops only because a column read needs all eight rows (168 bits) in one cycle. At bdd52e7 the column copies of the quantization entries (eight 32 x 8 arrays) follow the same pattern. Both are candidates for the RAM wrappers, for example a fakeregfile_32x46 for each row.
- Hold slack of the whole block is negative before clock-tree synthesis. The laid-out units close hold, and the others are not known until layout.
- jv_xfm takes about 145,500 cells on its own after synthesis with the inverse transform (forward and inverse constant multipliers and 8 quantizer multipliers), the largest unit, with +282 ps of setup slack at the slow corner before placement.
- make gatesim ran on the make synth netlist of 2be31db, with the testbench of 48f4684, whose RTL differs from 2be31db only by the move of the transform weights. The gate-level link pair runs without table build, fallback MB, backpressure or error responses, at about 18 cycles per second in Icarus.
- Mutant M026 (the reset value of a line-buffer flag in jv_intra) cannot be caught, because the flag is cleared before it is first read. It is waived with a SymbiYosys proof from reset, since eqy starts from any state. Two rows, M015 and M018, sit in assertion code, and their kills are the mutated assertion firing. M027's line in jv_intra is gone with the source store's move into a macro, so the row left the table and M031 was drawn from jv_intra in its place, as the control row of a draw of two.
- Three backdoor tests of the RAM wrappers are skipped in the ASAP7 macro builds, because the macro models hold no `mem_q` array.
- ffmpeg accepts some truncated frames, so it is a weak check. libjpeg-turbo and the model's decoder are the strict ones.
- After a parity error, SLICE_BITS and the counts of later record events of the aborted frame depend on pipeline timing, as the specification allows.
- jv_md_frame still computes the fill cost of the default set, which no link job uses since the link mode has no fill MBs, and jv_md_decide leaves that output unconnected under a lint waiver.
