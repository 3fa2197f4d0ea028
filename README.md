# Geranium-VENC

Geranium-VENC is an H.264 Constrained Baseline encoder subsystem in SystemVerilog. It encodes NV12 pictures in memory into Annex B byte streams for two streams, a 2560x1920 main stream at 30 frames per second and a 640x480 preview stream, and writes a motion map per macroblock. The host programs it over APB4, every memory access goes through one 128-bit AXI4 manager, and one level interrupt reports events. It runs in one clock domain (`clk`, synchronous active-low reset `rst_n`) at 600 MHz on ASAP7.

The specification is in `doc/`, starting with the interface document for the ports and registers. The register header for software is `sw/include/gv_regs.h`.

## Block diagram

Every unit below is instantiated in `gv_venc_top`.

```
                 +------------------------------------ gv_venc_top -------------------------------------+
                 |                                                                                      |
  APB4 --------->| gv_regs              jobs      gv_seq               gv_rc                            |
  irq  <---------|  registers, job   ---------->   picture sequencer    rate control                    |
                 |  queue, status    <----------        | runs, flush        ^ row QP                   |
                 |                    completion        v                    |                          |
                 |                                gv_issue + gv_nbr  --------+                          |
                 |                                 MB issue, interlock, neighbours                      |
                 |                                      | MB records                                    |
                 |                                      v                                               |
                 |   S1  gv_ime + gv_pre           integer search, pre-analysis, motion map             |
                 |   S2  gv_fme + gv_intra         sub-pel refinement and MC, intra costs, MB decision  |
                 |   S3  gv_s3 (gv_tq)             intra prediction, transform, quantization, recon     |
                 |   S4  gv_cavlc + gv_bsw         MB coding, bitstream writer, commit and replay       |
                 |       gv_recq + gv_rowbuf       reconstruction until commit, intra row buffer        |
                 |       gv_dbf                    deblocking filter                                    |
                 |       gv_srcbuf, gv_refwin      source buffer, reference window                      |
                 |          ^ source, reference, ROI              | stream, recon, motion map           |
                 |   gv_rdma read DMA                      gv_wdma write DMA                            |
                 +----------+---------------------------------------+-------------------------------+
                            |                                       |
                            +---------- AXI4 manager, 128 bits -----+
```

## Features

The block encodes IDR and P pictures end to end. The top-level testbench submits jobs over APB, and for every case in CI the bytes in the output ring equal the C reference model's, ffmpeg decodes the stream, and the decoded frames equal the reconstruction that the block wrote to memory (`make test-top`).

- APB4 register file with two stream contexts, every submission check, the 4-entry job queue, the 8-entry completion FIFO and the interrupt (`gv_regs`)
- Picture sequencer: IDR rules (first picture, period, forced, damaged reference, changed size, reconstruction stride or reconstruction buffers), reconstruction buffer alternation, slice-cap and I_PCM replays with flush epochs, aborts of queued and running jobs, completion status, and the stream state written only after rate control's report is taken (`gv_seq`)
- MB issue with the commit interlock and the neighbour store (`gv_issue`, `gv_nbr`)
- Read DMA for the source, the reference window, the ROI mask and the previous motion map, with 16 outstanding reads, 4 KB splitting, per-client flush and error capture that drains every beat (`gv_rdma`)
- Reconstruction queue that holds each MB until commit and, after an early close, hands the deblocking filter the MBs that the stream codes, copying each P_Skip MB from the reference through the reference window's read client (`gv_recq`)
- Write DMA that holds each burst's data in one register file RAM before it issues the address, with 16 outstanding bursts and per-client responses (`gv_wdma`)
- Source buffer with edge repetition for sizes that are not a multiple of 16 (`gv_srcbuf`)
- Reference window cache with edge replication at read time (`gv_refwin`)
- Pre-analysis: still and moving decision from the MB's zero-vector SAD and its largest 8x8 quadrant, against the picture's noise floor and the MB's own background level read from the stream's previous motion map (in place or in another buffer), or a cold threshold without history; ROI mask, motion map with the new levels (fillers and early closes included), wake event, histogram and clamped noise floor, with the porch settings as reset values (`gv_pre`)
- Integer diamond search with the median predictor and a proved bound (`gv_ime`)
- Half and quarter-pel refinement on SATD, P_Skip vector, luma and chroma motion compensation (`gv_fme`)
- Intra16x16, Intra4x4 and chroma cost estimation and the P_Skip, P_L0_16x16, Intra16x16 and Intra4x4 decision (`gv_intra`)
- Exact Intra16x16 and chroma prediction, the Intra4x4 predict-transform-reconstruct loop over the nine modes, transform, quantization, Hadamard DC paths, reconstruction, level buffer and MB syntax (`gv_s3`, `gv_tq`)
- CAVLC MB coder with the level escapes and I_PCM (`gv_cavlc`)
- Bitstream writer: SPS, PPS and slice headers with cropping, emulation prevention, slice byte cap with replay, I_PCM fallback, early close that ends the open slice and codes the rest in slices of its own (one skip run or I16x16 fillers), and the output ring (`gv_bsw`)
- Deblocking filter with its own edge row and full-width line buffers (`gv_dbf`)
- Rate control: a fractional picture QP in sixths, moved from the mean coded QP of each P picture and never lowered by a mostly still one, rows decided seven MBs ahead from the committed bits and a two-bank row table of the stream, an IDR target of its own, the fractional QP and table held over a scene change, the leaky bucket and skip-only requests (`gv_rc`), compared with the model at the top level in the rate cases
- Registered internal reset, one flop per unit, with the ports gated while any unit is in reset
- A bit-exact C model of the whole encoder (`dv/model`), which takes the bus faults of a job as inputs, used by the top-level testbench to compare every picture through and after a fault

Features not built and tests that fail are listed in the known issues document in `doc/`.

## Running

Every target runs from the repository root and writes only below `build/`.

| Target | What it does |
|---|---|
| `make ci` | `lint`, `test`, `coverage`, `elab`, `mutants` and `formal` in that order, stopping at the first failure. This is the test command, and `.ci/run` calls it. |
| `make lint` | Verilator (`-Wall`) and slang on the whole design (`rtl/gv_venc.f`). Waivers are in `lint/`, each with its reason. |
| `make test` | Every testbench under `dv/tb/` in the simulator on the seeds in its `seeds` file (1 and 2 when there is none), once from random initial state when its `dut` file names the module, and in Verilator with line, branch and cover point coverage on every seed not marked `sim-only` (the longest top-level cases, with the reason in the seeds file). Each simulation is given ten minutes (`TEST_TIMEOUT`). Logs are in `build/test/`. |
| `make test-NAME` | The runs of one testbench. |
| `make coverage` | Line and branch coverage of the RTL in the last `make test`, per unit and overall, and the cover points, against 90%. Exclusions are in `dv/coverage_waivers.txt`, each with its reason. Results are in `build/coverage/`. |
| `make elab` | Synthesis reads every shipped build and refuses latches, combinational loops and undriven or multiply driven nets. |
| `make mutants` | The mutants of `dv/mutants/mutants.tsv` that are enabled in CI, each applied to a copy of the repository and run against its catching test. |
| `make formal` | Every SymbiYosys task under `dv/formal/`, in parallel. |
| `make mutants-equiv` | The eqy proofs that surviving mutants are equivalent to the design (outside CI, minutes each). |
| `make synth` | The whole design synthesized for ASAP7 at the slow corner and timed at 1667 ps, with the RAM macros as library cells. `SYNTH_TOP=gv_regs` takes one unit. Reports are in `build/synth/TOP/`. It fails on a missing report section or a negative slack. |
| `make pnr UNIT=gv_regs` | Synthesis of one unit, then the stock OpenROAD flow with the router, from `syn/config.mk` and `syn/gv_venc.sdc`, timed at the slow (WC) and fast (BC) corners by `syn/corners.tcl`. Without `UNIT` it lays out each unit of `PNR_UNITS` in turn (`gv_regs`, `gv_rdma`, `gv_wdma`, `gv_issue`, `gv_rc`, `gv_ime`, `gv_tq`, `gv_dbf`, `gv_pre`, `gv_recq`, `gv_seq`, `gv_srcbuf`, `gv_rowbuf`, `gv_fme`, `gv_intra`, `gv_cavlc`, `gv_nbr`, `gv_s3`, `gv_bsw`, `gv_refwin`). The design (about 435,000 cells) is laid out unit by unit, never whole, with one configuration and constraint file for every unit. Every unit is laid out at full size, `gv_fme` (about 63,000 cells after synthesis) and `gv_s3` (about 105,000, `gv_tq` included) too. The constraints set the port delays against a virtual clock whose latency stands for the insertion delay of the clock tree, so that hold repair does not pad the inputs by the whole tree delay. The configuration's hooks lower the utilization of a unit whose pins need a longer die edge (`syn/floorplan.tcl`), place the RAM macros so that the router's vias stay off their supply straps (`syn/macro_place.tcl`), block metal 5 over a strip inside the pin edge of each macro before routing (`syn/macro_pins.tcl`) and repair hold after the clock tree without a cap on hold buffers, with a wider margin for `gv_bsw` and 20 ps more on paths to the outputs until global routing ends (`syn/cts.tcl`, `syn/global_route.tcl`). Results are in `build/pnr/UNIT/`, and the run fails on a missing report, an unrouted net, a router DRC violation or a negative setup or hold slack at either corner. |
| `make equiv UNIT=gv_regs` | The routed netlist of `make pnr` proved equal to the unit's RTL by the equivalence checker, with the RAM macros compared at their pins. Results are in `build/equiv/UNIT/`. |
| `make gate` | The top-level testbench on the netlist of `make synth` (case `idr_p`, `GATE_SEED=2`, or the case of another seed of `dv/tb/top/seeds`), with the kit's cell models and the macro models, started from unknown state. It passes when the case passes and every control output is known from the second reset edge on. Results are in `build/gate/`. |
| `make porch` | The pre-analysis cases of the top-level testbench (seeds 48 to 59) in the simulator, with their P_Skip, false motion and moving figure shares. Logs are in `build/porch/`. |
| `make porch-model` | The same figures on the encoder model at 640x480 (`PORCH_SIZE=176x144` for the size of the porch cases), three noise strengths and every QP, with the motion-map history, failing on a missed target. At 176x144 it also runs a 28x60 ellipse that moves 20 pixels a picture and gives its flagged share over every MB it touches and over those with at least 16 of its luma samples. Results are in `build/porch-model-SIZE/`. |
| `make hist-model` | The porch and figure on the encoder model at 640x480 under rate control at 2,000 bytes a picture, and a figure that walks in and stands at the door at every QP, failing on a missed target. Results are in `build/hist-model/`. |
| `make rate` | The rate cases of the top-level testbench (seeds 36 to 43, 45 to 47 and 110 to 115) in the simulator in parallel, with every picture's size against its target, fractional QP and mean row offset, the worst picture error from the fifth picture after the step, the error of the total over 60 pictures, the longest run of pictures with a mean row offset beyond 1 QP, and the step, skip-only and IDR pictures of the cases that hold them to a figure, failing on a missed target. Logs are in `build/rate/`. |
| `make rate-model` | The same figures on the encoder model at 176x144 and 640x480, with scene detection on and off, also from job QPs 20 and 24 for two 176x144 sequences, also for a pan with an IDR period of 30 and a pan whose detail sits in the right half of each row, for a 64x32 figure that crosses a still scene (held to the 60-picture total alone), and for a detailed pan at 64x32 and 96x48 from QP 30 and 37, and from QP 30 in two more textures, with the fractional QP of every picture after the step, the longest run of pictures with a mean row offset beyond 1 QP and the fractional QP around each IDR picture. Results are in `build/rate-model/`. |
| `make format`, `make format-check` | Verible formatting of the SystemVerilog in `rtl/` and `dv/`. |

A run passes only when it exits with status 0 and prints exactly one line `TB_RESULT: PASS`. Runs that are known to fail are listed with their reasons in `dv/known_issues.txt`, and they are reported without failing `make test`. The summary ends with a line of the form `N passed, M failed`, where M counts only failures that are not listed.

Mutants are drawn with `scripts/mutant_draw.py --unit UNIT [UNIT ...]`, one row per unit and then (`--count`) rows from the lines of all the units given, each in the class the table has fewer of, and appended in state `pending`. `dv/mutants/tests.txt` names the catching testbench where a unit has several. A row joins CI when its state is set to `ci`.

## Results

The synthesis figures are for the whole design in `gv_venc_top`, for ASAP7 with RVT cells and a 1667 ps clock at the slow corner. Synthesis times with ideal clocks, which reach the registers and the port delays' virtual clock with the same latency, and wires estimated by fan-out, aims at 90% of the period and maps every RAM wrapper over 4,096 bits to the platform's register file and one-port macros (131 macros), whose area it counts. The whole design is laid out unit by unit, never whole (see the known issues document, section Layout).

| Result | Value | Measured by |
|---|---|---|
| Cells after synthesis | 434,930 (100,516 registers) | `make synth` |
| Area after synthesis, macros included | 103,955 um² | `make synth` |
| Worst setup slack after synthesis, against the 90% aim | +37.5 ps (in `gv_rc`, the IDR target sum of its picture plan), and +199 ps in the synthesis estimate of the layout | `make synth` |
| Total negative slack after synthesis | 0 ps | `make synth` |
| Cycles per MB over P pictures, 176x144, 150-cycle reads, 10% write backpressure, motion map with history on, with the row QP interlock (which adds none in the three throughput cases) | 466 | `make test-top` (case `throughput`) |
| The same with a slice cap and the motion map off | 550 | `make test-top` (case `throughput_cap`) |
| Cycles per MB over an IDR picture with 49% Intra4x4 MBs, same settings | 492 | `make test-top` (case `i4_throughput`) |
| Static noisy porch at 640x480 on the model with the motion-map history, noise strengths 6, 12 and 18, every QP: lowest P_Skip share, highest false motion, lowest share of a moving figure flagged | 99.7%, 0.03%, 99.1% | `make porch-model` |
| The same at 176x144 | 97.5%, 0.83%, 95.8% | `make porch-model PORCH_SIZE=176x144` |
| Share flagged of a 28x60 ellipse moving 20 pixels a picture over the same porch at 176x144, over every MB it overlaps and over those with at least 16 of its luma samples | 91.9% (82.6% to 96.7% a run, missed in 114 of 156 runs) and 96.2% | `make porch-model PORCH_SIZE=176x144` |
| Static noisy porch at 176x144 in the RTL with the motion-map history, noise 6, 12 and 18 at QP 0, 28 and 51, the first P picture included: lowest P_Skip share, highest false motion, lowest share of the figure flagged | 98.5%, 0.3%, 95.8% | `make test` (seeds 48 to 59, the cases of `make porch`) |
| Worst picture after an illumination step and total over 60 pictures, against the target, 176x144 in the RTL, nine sequences held to them | +26.3% (missed on three sequences, met on six) and within +3.8% | `make rate` |
| The same in the RTL at 640x480 (`rate_vga_pan`, 24 pictures, step at picture 12) | -6.23%, equal to the model in every picture (24 pictures, so no 60-picture total) | `make rate` (seed 41) |
| The same on the model, 18 runs at 640x480 and 18 at 176x144 | -7.5% at 640x480; +19.3% at 176x144 (missed in four runs); totals within +3.7% | `make rate-model` |
| The same in the RTL for a detailed pan at 64x32 and 96x48 (a fine texture panned 7 pixels a picture, light step at picture 20), five sequences | worst picture +50.0% to +191.9% (band missed in all five, with skip-only pictures after the step in three); totals +10.1%, +9.4% and +10.3% from QP 30 (missed) and +4.1% and +1.4% from QP 37 | `make rate` (seeds 110 to 114) |
| The same on the model, 18 runs in three textures | totals +7.9% to +10.3% from QP 30 (14 runs, missed) and +1.4% to +7.9% from QP 37 (two of four above 5%), band missed in all 18 | `make rate-model` |
| The same on the model for the porch with the light switching on and the noise 4 pan at 176x144 from job QP 20 and 24, six runs | band missed in four (worst +20.6% and -16.7%); totals +6.2% to +11.6% (missed) | `make rate-model` |
| The detailed pan in the RTL at 176x144 from job QP 20, 18 pictures, with the bucket over half full at the step (picture 8): worst picture from the fifth after the step | +8.7% (met) | `make rate` (seed 115) |
| Total over 60 pictures on the model for a 64x32 figure that crosses a still scene, scene detection on and off | -27.9% and -29.7% with the default pre-analysis settings (missed), -0.1% and -0.7% with still detection off | `make rate-model` |
| Line coverage of the RTL | 99.0% | `make coverage` |
| Branch coverage of the RTL | 98.8% | `make coverage` |

Every unit passes the layout at both corners with every net routed and no router DRC violation counted (`make pnr UNIT=...`), and the routed netlist of each is proved equal to its RTL by the equivalence checker (`make equiv UNIT=...`). The table below gives the figures of those runs, all twenty on the current RTL, configuration and constraints (the cells and registers after synthesis from their synthesis step). The constraints hold a unit's outputs until 175 ps and let its inputs change from 150 ps against the virtual clock of 200 ps, so that the hold budgets of two units add up with 25 ps for the skew between their clock roots (see the known issues document, section Layout).

| Unit | Cells after synthesis | Registers | Standard cells after layout | RAM macros | Standard cell area (um²) | Worst setup slack, slow corner (ps) | Worst hold slack, fast corner (ps) |
|---|---|---|---|---|---|---|---|
| `gv_nbr` | 211 | 2 | 4,683 | 8 | 221 | +755.4 | +25.3 |
| `gv_issue` | 3,275 | 684 | 5,884 | 0 | 639 | +144.6 | +21.4 |
| `gv_rowbuf` | 2,203 | 534 | 11,087 | 16 | 781 | +594.5 | +20.1 |
| `gv_rdma` | 8,211 | 2,001 | 11,805 | 0 | 1,417 | +380.0 | +24.4 |
| `gv_ime` | 8,871 | 2,111 | 13,417 | 0 | 1,657 | +372.6 | +20.9 |
| `gv_wdma` | 9,306 | 2,535 | 14,377 | 3 | 1,677 | +419.8 | +16.5 |
| `gv_srcbuf` | 7,240 | 1,298 | 16,167 | 16 | 1,470 | +248.6 | +21.9 |
| `gv_bsw` | 11,014 | 2,428 | 19,155 | 4 | 2,104 | +239.4 | +31.8 |
| `gv_recq` | 16,544 | 4,190 | 24,139 | 8 | 2,847 | +291.5 | +16.1 |
| `gv_seq` | 8,207 | 1,399 | 24,326 | 0 | 2,169 | +229.4 | +23.5 |
| `gv_cavlc` | 19,170 | 4,784 | 25,187 | 4 | 3,209 | +450.4 | +12.3 |
| `gv_rc` | 25,724 | 5,872 | 33,083 | 4 | 4,202 | +156.2 | +19.3 |
| `gv_regs` | 24,854 | 6,674 | 34,172 | 0 | 4,428 | +408.8 | +20.1 |
| `gv_intra` | 29,748 | 7,496 | 36,246 | 0 | 4,939 | +348.1 | +20.8 |
| `gv_pre` | 33,652 | 7,981 | 42,259 | 0 | 5,526 | +384.8 | +15.5 |
| `gv_tq` | 45,085 | 10,654 | 54,709 | 8 | 7,516 | +298.4 | +15.4 |
| `gv_dbf` | 41,628 | 8,971 | 55,803 | 6 | 6,917 | +430.2 | +19.6 |
| `gv_refwin` | 29,413 | 2,383 | 56,940 | 48 | 5,400 | +71.7 | +16.0 |
| `gv_fme` | 63,599 | 17,428 | 86,764 | 2 | 11,566 | +284.0 | +19.5 |
| `gv_s3` | 104,468 | 24,217 | 123,950 | 12 | 16,929 | +320.5 | +17.1 |

The synthesized netlist of the whole design (`make synth` on the current RTL) passes the top-level cases `idr_p`, `regs` and `crop` from unknown state and leaves reset with every control output known (`make gate`, `make gate GATE_SEED=1` and `make gate GATE_SEED=4`).

## Known issues

Known issues and features not yet built are listed in the known issues document in `doc/`, and the state of this version against the requirements is summed up in its release notes there.

## Tools

The tools of each step, their versions and the command lines of the simulator and synthesis are described in `tools/README.rst`.
