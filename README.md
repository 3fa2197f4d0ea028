# Geranium-VENC

Geranium-VENC is an H.264 Constrained Baseline encoder subsystem in SystemVerilog. It encodes NV12 pictures in memory into Annex B byte streams for two streams, a 2560x1920 main stream at 30 frames per second and a 640x480 preview stream, and writes a motion map per macroblock. The host programs it over APB4, every memory access goes through one 128-bit AXI4 manager, and one level interrupt reports events. It runs in one clock domain (`clk`, synchronous active-low reset `rst_n`) at 600 MHz on ASAP7.

The specification is in `doc/`, starting with `doc/interface.rst` for the ports and registers.

## Block diagram

Units marked `[top]` are built and instantiated in `gv_venc_top`, units marked `[unit]` are built and tested as units of their own but are not yet in the top, and units marked `[ ]` are not built.

```
                 +----------------------------- gv_venc_top [top] ------------------------------+
                 |                                                                              |
  APB4 --------->| gv_regs [top]        jobs     gv_seq [ ]         gv_rc [unit]                |
  irq  <---------|  registers, job   ---------->  picture and MB    rate control                |
                 |  queue, status    <----------  sequencer                                     |
                 |                    completion        |                                       |
                 |                                      | MB records                            |
                 |                                      v                                       |
                 |   S1  gv_pre [unit]  gv_ime [unit]   pre-analysis, integer motion search     |
                 |   S2  gv_fme [unit]  gv_intra [ ]    sub-pel refinement, MC, mode decision   |
                 |   S3  gv_tq [unit]                   transform, quantization, reconstruction |
                 |   S4  gv_cavlc [unit]  gv_bsw [unit] MB coding, bitstream writer             |
                 |       gv_dbf [unit]                  deblocking filter                       |
                 |       gv_refwin [unit]  gv_nbr [ ]  reference window, neighbor context       |
                 |          ^ source, reference, ROI         | stream, recon, motion map        |
                 |          |                                v                                  |
                 |   gv_rdma [top] read DMA          gv_wdma [top] write arbiter                |
                 |          |                                |                                  |
                 +----------+---------------+----------------+----------------------------------+
                                            |
                                  AXI4 manager, 128 bits
```

## Features

The block does not encode a picture yet: the picture sequencer, intra prediction with the mode decision, and the neighbor context are not built, so a submitted job stays queued. What is built and tested:

- APB4 register file with two stream contexts, every submission check, the 4-entry job queue, the 8-entry completion FIFO and the interrupt (`gv_regs`, in the top)
- Read DMA with 16 outstanding reads, 4 KB splitting, per-client flush and error capture that drains every beat (`gv_rdma`, in the top)
- Write DMA arbitrating reconstruction, ring and motion-map bursts with 16 outstanding and per-client responses (`gv_wdma`, in the top)
- Pre-analysis: still and moving decision, ROI mask, motion map, wake event, histogram and clamped noise floor (`gv_pre`)
- Reference window cache with edge replication at read time (`gv_refwin`)
- Integer diamond search with the median predictor and a proved bound (`gv_ime`)
- Half and quarter-pel refinement on SATD, P_Skip vector, luma and chroma motion compensation (`gv_fme`)
- Transform, quantization, Hadamard DC paths and reconstruction (`gv_tq`)
- CAVLC MB coder with the level escapes and I_PCM (`gv_cavlc`)
- Bitstream writer: SPS, PPS and slice headers with cropping, emulation prevention, slice byte cap with replay, I_PCM fallback request and the output ring (`gv_bsw`)
- Rate control in its first form: picture QP from the job and per-row accounting (`gv_rc`)
- Deblocking filter with its own edge row and full-width line buffers (`gv_dbf`)

The CAVLC coder, writer and write DMA together produce streams that ffmpeg decodes (`make test-s4`).

## Running

Every target runs from the repository root and writes only below `build/`.

| Target | What it does |
|---|---|
| `make ci` | `lint`, `test`, `elab`, `mutants` and `formal` in that order, stopping at the first failure. This is the test command, and `.ci/run` calls it. |
| `make lint` | Verilator (`-Wall`) and slang on the whole design (`rtl/gv_venc.f`) and on every unit not yet in it. Waivers are in `lint/`, each with its reason. |
| `make test` | Every testbench under `dv/tb/` in the simulator on the seeds in its `seeds` file (1 and 2 when there is none), once from random initial state when its `dut` file names the module, and once in Verilator. Logs are in `build/test/`. |
| `make test-NAME` | The runs of one testbench. |
| `make elab` | Synthesis reads every shipped build and refuses latches, combinational loops and undriven or multiply driven nets. |
| `make mutants` | The mutants of `dv/mutants/mutants.tsv` that are enabled in CI, each applied to a copy of the repository and run against its catching test. |
| `make formal` | Every SymbiYosys task under `dv/formal/`, in parallel. |
| `make mutants-equiv` | The eqy proofs that surviving mutants are equivalent to the design (outside CI, minutes each). |
| `make synth` | The whole design synthesized for ASAP7 at the slow corner and timed at 1667 ps. Reports are in `build/synth/`. |
| `make pnr` | `make synth`, then the stock OpenROAD flow with the router on the whole design, from `syn/config.mk` and `syn/gv_venc.sdc`, timed at the slow (WC) and fast (BC) corners. Results are in `build/pnr/`. |
| `make format`, `make format-check` | Verible formatting of the SystemVerilog in `rtl/` and `dv/`. |

A run passes only when it exits with status 0 and prints exactly one line `TB_RESULT: PASS`. Runs that are known to fail are listed with their reasons in `dv/known_issues.txt`, and they are reported without failing `make test`. The summary ends with a line of the form `N passed, M failed`, where M counts only failures that are not listed.

Mutants are drawn per unit with `scripts/mutant_draw.py --unit UNIT`, which appends rows in state `pending` to the table. A row joins CI when its state is set to `ci`.

## Results

The figures below are for the top as built now (`gv_regs`, `gv_rdma`, `gv_wdma`), for ASAP7 with RVT cells and a 1667 ps clock. Synthesis times with ideal clocks and wires estimated by fan-out.

| Result | Value | Measured by |
|---|---|---|
| Cells after synthesis | 10,338 | `make synth` |
| Cell area after synthesis | 1,508 um² | `make synth` |
| Worst setup slack after synthesis, slow corner | 21.8 ps | `make synth` |
| Standard cells after layout | 10,692 | `make pnr` |
| Cell area after layout | 1,432 um² | `make pnr` |
| Worst setup slack after routing, slow corner | 160.7 ps | `make pnr` |
| Worst hold slack after routing, fast corner | 17.9 ps | `make pnr` |
| Router DRC violations | 0 | `make pnr` |

The units not yet in the top were synthesized alone during their design and meet 1667 ps at the slow corner by the same method, except where `doc/known_issues.rst` says otherwise. Those runs are not a make target yet, so their figures are not listed here.

## Known issues

Known issues and features not yet built are listed in `doc/known_issues.rst`.

## Tools

The tools of each step, their versions and the command lines of the simulator and synthesis are described in `tools/README.rst`.
