Architecture
============

Geranium-VENC encodes NV12 pictures from memory into H.264 Constrained
Baseline Annex B byte streams, one stream for the 2560x1920 main picture and
one for the 640x480 preview. The whole block runs on one clock (``clk``) with
one synchronous active-low reset (``rst_n``). The host programs it through
APB4, every memory access goes through one AXI4 manager with 128-bit data,
and one level interrupt reports events. The target is 600 MHz on ASAP7 at the
slow corner. The two streams need 612,000 macroblocks (MBs) a second, which
leaves 980 cycles per MB. The design goal is 700 cycles per MB on P pictures,
against a requirement of 900.

Units
-----

Each unit is a directory under ``rtl/`` with one module per file, and units
connect through the SystemVerilog interfaces of ``rtl/common``. The top level
``gv_venc_top`` has flat ports only and instantiates every unit below.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 48

   * - Unit
     - Module
     - Place
     - Job
   * - Register file and job queue
     - ``gv_regs``
     - control
     - APB4 registers, two stream contexts, submission checks, 4-entry job
       queue, 8-entry completion FIFO, interrupt
   * - Picture sequencer
     - ``gv_seq``
     - control
     - Runs one job at a time, sets up pictures, starts runs and replays,
       flushes, closes and completes pictures, writes the stream state
   * - MB issue and neighbour store
     - ``gv_issue``, ``gv_nbr``
     - control
     - Issues MB records in raster order with the commit interlock, the
       neighbours B, C and D, the window advances and the S2 context queue
   * - Rate control
     - ``gv_rc``
     - control
     - Picture and row QP, leaky bucket, scene change, skip-only pictures
   * - Read DMA
     - ``gv_rdma``
     - memory
     - All AXI reads: source, reference window, ROI mask
   * - Write DMA
     - ``gv_wdma``
     - memory
     - All AXI writes: reconstruction, byte stream, motion map
   * - Source buffer
     - ``gv_srcbuf``
     - S1 to S3
     - Source MBs fetched ahead of S1 with edge repetition, held until S3
       releases them
   * - Reference window cache
     - ``gv_refwin``
     - S1, S2
     - Sliding luma and chroma window with edge replication
   * - Pre-analysis
     - ``gv_pre``
     - S1
     - Still and moving decision, noise floor, ROI, motion map, wake event
   * - Integer motion estimation
     - ``gv_ime``
     - S1
     - Diamond search
   * - Sub-pel refinement and MC
     - ``gv_fme``
     - S2
     - Half and quarter-pel search on SATD, luma and chroma prediction
   * - Intra cost and MB type decision
     - ``gv_intra``
     - S2
     - Intra16x16 and chroma costs on estimated neighbours, the MB type
       decision
   * - Residual and reconstruction stage
     - ``gv_s3``, ``gv_tq``
     - S3
     - Exact intra prediction, residual through transform and quantization,
       level buffer, MB syntax, reconstruction hand-off
   * - CAVLC MB coder
     - ``gv_cavlc``
     - S4
     - MB layer syntax
   * - Bitstream writer
     - ``gv_bsw``
     - S4
     - Parameter sets, slice headers, emulation prevention, NAL framing,
       output ring, commit decision, bit accounting
   * - Intra row buffer and reconstruction queue
     - ``gv_rowbuf``, ``gv_recq``
     - after commit
     - Committed bottom rows for intra prediction, reconstructed MBs held
       until commit and handed to the deblocking filter
   * - Deblocking filter
     - ``gv_dbf``
     - after commit
     - Boundary strength, edge filters, line buffers, reconstruction
       write-back

Shared definitions
------------------

``gv_pkg`` holds the widths, the status codes, the stream parameters
(``gv_stream_cfg_t``) captured into every job, the per-stream state that
outlives a picture (``gv_stream_state_t``), the job and completion records,
the DMA request formats, the picture setup (``gv_pic_t``) and the MB record
(``gv_mb_rec_t``). The MB record travels with every MB from issue to commit.
It holds the MB address and position, the first MB of its slice, the QP, the
picture type and stream, the flags (first in slice, filler, left out of
the statistics, forced I_PCM, still, moving, inside the ROI), the
zero-vector SAD, the SAD of the best
integer vector (which pre-analysis uses to update the MB's background level
at commit) and a flush epoch.

The interfaces between units are listed below. Each has modports for its two
ends and a monitor modport for checkers.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Interface
     - Between
     - Carries
   * - ``gv_apb_if``
     - top and register file
     - APB4
   * - ``gv_axi_rd_if``, ``gv_axi_wr_if``
     - DMAs and top
     - the AXI4 read and write channels
   * - ``gv_rd_if``
     - read DMA and each read client
     - 2D requests, returned beats with a bad flag, flush
   * - ``gv_wr_if``
     - write DMA and each write client
     - bursts, W beats, per-burst response, idle
   * - ``gv_err_if``
     - DMAs and register file
     - captured AXI error responses
   * - ``gv_job_if``, ``gv_cpl_if``
     - register file and sequencer
     - queued jobs out, completions in
   * - ``gv_ctl_if``
     - register file and sequencer
     - enable, abort of the running job, busy, wake events
   * - ``gv_state_if``
     - register file and sequencer
     - per-stream state, read and written whole
   * - ``gv_ring_if``
     - register file and writer
     - host read pointers and published write pointers
   * - ``gv_pic_if``
     - sequencer and units
     - picture setup
   * - ``gv_mb_if``
     - pipeline stages
     - MB records with valid and ready
   * - ``gv_mbsyn_if``
     - S3 and CAVLC coder
     - MB decisions and the level buffer read port
   * - ``gv_bits_if``
     - CAVLC coder and writer
     - bit chunks of the MB layer
   * - ``gv_commit_if``
     - writer and listeners
     - commit, replay and close decisions per MB
   * - ``gv_flush_if``
     - sequencer and stages
     - flush with a new epoch
   * - ``gv_win_rd_if``, ``gv_src_rd_if``
     - window or source buffer and S1, S2
     - 16x4 luma blocks of the reference window, rows of the source MB
   * - ``gv_acct_if``, ``gv_rowqp_if``
     - writer, rate control and stages
     - committed bits per MB and row, row QP requests
   * - ``gv_picdone_if``
     - writer and sequencer
     - the end-of-picture report
   * - ``gv_srcbuf_rd_if``
     - source buffer and S2, S3
     - rows of a held source MB by address
   * - ``gv_rowbuf_rd_if``
     - intra row buffer and S2, S3
     - committed bottom rows of the MB above
   * - ``gv_nbr_rd_if``
     - neighbour store and issue path, S3
     - the committed entry of one MB column
   * - ``gv_s2dec_if``
     - S2 and S3
     - MB records with the S2 decision
   * - ``gv_fme_pred_if``
     - sub-pel unit and S3
     - prediction buffer reads and release
   * - ``gv_dbf_in_if``
     - reconstruction queue and deblocking filter
     - committed MB records and their samples

Macroblock pipeline
-------------------

Four stages each hold one MB and hand it on through a two-entry buffer with
valid and ready, so stages stall independently. Pixel data travels in
double-buffered RAMs that the producer fills and the consumer releases.

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Stage
     - Work
     - Budget (cycles per MB)
   * - Fetch
     - The read DMA fills the window and source buffer four MB columns ahead
     - overlapped
   * - S1
     - Zero-vector SAD, still decision, diamond search from the median and
       zero predictors
     - 600 worst
   * - S2
     - P_Skip vector and prediction, half and quarter-pel refinement on
       SATD, final motion compensation, intra cost estimates, MB type
       decision
     - 700 worst
   * - S3
     - Exact intra prediction, residual, transform, quantization, inverse
       path, reconstruction, with the Intra4x4 loop block by block
     - 600 worst for Intra4x4
   * - S4
     - CAVLC, then the writer's commit or replay decision
     - about one coefficient per cycle
   * - Deblock
     - Filters committed MBs and writes final pixels
     - 400, overlapped with S4

A stage starts MB j only when every MB whose committed state it reads has
committed: MB j-W+1 for the neighbor context (W is the width in MBs), and
for the QP of row r+1 the MB six places before the end of row r, at whose
commit rate control decides that row. Everything later MBs or pictures read
from committed state is written at commit or after it, so statistics never
count an MB twice when a slice cap forces a replay.

Coding choices
--------------

Pictures are IDR (I slices) or P (P slices with one reference, the previous
reconstructed picture of the same stream). Inter MBs are P_L0_16x16 or
P_Skip, intra MBs are I16x16, I4x4 or I_PCM. The streams use POC type 2, one
reference frame, CAVLC and deblocking with zero offsets across slice edges.
Every picture is a reference picture, and an IDR picture is preceded by its
SPS and PPS. Quantized levels are clamped to plus or minus 2063, which CAVLC
codes without ``level_prefix`` above 15. An MB whose MB layer exceeds 3,200
bits (H.264 Annex A.3.1) is replayed as I_PCM.

Memory traffic
--------------

The read DMA serves four clients: the source, the reference window, the ROI
mask and the previous motion map. After an early close the reconstruction
queue uses the reference window's client. It splits 2D requests into single-row
bursts of at most four beats
that never cross a 4 KB boundary, keeps up to 16 bursts outstanding on one
ARID and routes the in-order data through a tag FIFO. A client reserves room
for its data before it requests, so RREADY stays high. The write DMA
arbitrates the reconstruction, ring and motion-map clients per burst, keeps
up to 16 bursts outstanding on one AWID and returns each response to its
client. The writer publishes a picture in the ring only after all of its ring
writes are acknowledged, and a picture reads its reference only after the
previous picture of the stream has every write acknowledged.

The motion map is both an output and the per-MB history of the stream.
Pre-analysis reads the map that the stream's last picture wrote, one request
per MB row and at least one row ahead of S1, and decides each MB against its
own background level as well as the picture's noise floor. It writes the new
map after commit, so every byte is read before it is written when a stream
updates its map in place. The map costs one byte per MB each way.

Early close
-----------

An abort of the running job or ring exhaustion closes the picture after its
last committed MB. The writer closes the
open slice and codes the rest of the picture in new slices at the job's QP,
as one skip run in a P picture and as I16x16 fillers in an IDR picture, so
no MB of the close reads a committed neighbour. Every MB of the close in a
P picture therefore has a zero P_Skip vector and reconstructs as the
co-located MB of the reference, and every filler that the close codes in
an IDR picture predicts 128. The reconstruction queue hands these MBs to the deblocking filter in
raster order after the committed ones. For a P picture it reads each
co-located reference MB through the reference window's read client, so the
filter writes the picture that a decoder shows. The queue takes the client
once no window request waits at the read DMA and every window read that the
DMA has taken has returned its last beat. Newer window requests are held
back while it waits. The client is never flushed for the copy, and it goes
back to the window when the copy's last read has returned. The window
therefore receives every beat that it asked for, answers a search advance
that was pending at the close, and finds the client empty at its next run
start. A ring burst that fails twice ends the picture without coding more
MBs, and the queue fills the reconstruction in the same way. The writer's ring reserve holds the bytes of the new
slice, so a close never overruns the ring.

Jobs
----

Jobs run one at a time, in submission order, whichever stream they belong
to. The sequencer takes the next job only after the previous one has
completed and its stream state has been written back, because the next
job's setup reads that state and its reference is the picture that the
deblocking filter has just finished. The gap between two pictures (drain,
setup and the first fetches) is about 3,000 cycles. It is part of every
throughput figure measured at the top level, and it is 0.03% of the cycles
at the two streams' picture rates.

Memories
--------

Every array of the design sits behind one of two wrappers in
``rtl/common``. ``gv_ram_1r1w`` has one write port and one read port, and a
read of the word written in the same cycle returns the old word.
``gv_ram_sp`` has one port that reads or writes. Both give the read data in
the cycle after the read. An array of up to 4,096 bits stays in flip-flops
inside its wrapper. A larger one is built from the ASAP7 platform's RAM
macros, tiled in columns for the width and in rows for the depth. Every row
of a register file wrapper reads on each read, so that the read enable of
the macros waits for no address decode, and the row of the last read selects
the output. Synthesis of the whole design maps 131 macros (``make synth``).

The platform has one-port macros without a write mask (``fakeram``) and
register files with one read and one write port (``fakeregfile``), whose
write mask the wrapper holds at all ones. ``gv_ram_1r1w`` therefore takes the
register files, the shallowest shape that holds its depth, and ``gv_ram_sp``
takes the one-port macros. No wrapper needs a write mask, and none needs two
ports of one kind, so no array had to be split. The read data of ``gv_ram_1r1w``
holds while ``re`` is low. That of ``gv_ram_sp`` holds until the next access
and is undefined after a write, as the one-port macro's is, and its only user
(the deblocking filter's line buffers) takes the data in the cycle after the
read.

.. list-table::
   :header-rows: 1
   :widths: 18 30 10 14 28

   * - Unit
     - Array
     - Wrapper
     - Words x bits
     - Macros
   * - ``gv_nbr``
     - neighbour store, 2 instances
     - 1R1W
     - 160 x 90
     - 4 ``fakeregfile_128x64`` each
   * - ``gv_srcbuf``
     - search banks, 4 instances
     - 1R1W
     - 64 x 128
     - 2 ``fakeregfile_64x64`` each
   * - ``gv_srcbuf``
     - main banks, 4 instances
     - 1R1W
     - 96 x 128
     - 2 ``fakeregfile_128x64`` each
   * - ``gv_refwin``
     - luma banks, 8 instances
     - 1R1W
     - 192 x 128
     - 4 ``fakeregfile_128x64`` each
   * - ``gv_refwin``
     - chroma banks, 8 instances
     - 1R1W
     - 96 x 128
     - 2 ``fakeregfile_128x64`` each
   * - ``gv_fme``
     - prediction store
     - 1R1W
     - 128 x 128
     - 2 ``fakeregfile_128x64``
   * - ``gv_tq``
     - block store
     - 1R1W
     - 24 x 343
     - 8 ``fakeregfile_32x46``
   * - ``gv_s3``
     - level buffer
     - 1R1W
     - 64 x 208
     - 4 ``fakeregfile_64x64``
   * - ``gv_cavlc``
     - chunk buffer
     - 1R1W
     - 512 x 39
     - 4 ``fakeregfile_128x64``
   * - ``gv_bsw``
     - byte stage
     - 1R1W
     - 128 x 64
     - 1 ``fakeregfile_128x64``
   * - ``gv_bsw``
     - ring beats
     - 1R1W
     - 128 x 144
     - 3 ``fakeregfile_128x64``
   * - ``gv_rc``
     - row tables, two banks of both streams
     - 1R1W
     - 512 x 32
     - 4 ``fakeregfile_128x64``
   * - ``gv_rowbuf``
     - row buffer, 2 instances
     - 1R1W
     - 320 x 256
     - 12 ``fakeregfile_128x64`` each
   * - ``gv_recq``
     - reconstruction banks, 4 instances
     - 1R1W
     - 48 x 128
     - 2 ``fakeregfile_64x64`` each
   * - ``gv_dbf``
     - luma line buffer
     - one-port
     - 640 x 128
     - 3 ``fakeram_256x128``
   * - ``gv_dbf``
     - chroma line buffer
     - one-port
     - 320 x 128
     - 2 ``fakeram_256x128``
   * - ``gv_dbf``
     - edge row
     - one-port
     - 160 x 35
     - 1 ``fakeram_256x64``

The simulation models of the five macros are in ``rtl/common/macros`` and
carry the macro names, so that the netlist binds them to the platform's
views. Every testbench runs on them. Synthesis leaves them out and takes the
macros' Liberty views instead.

Reset
-----

``rst_n`` is registered at the top (``gv_reset_reg``) by one flip-flop for
each unit and one for the ports, and every unit takes its own registered
copy as its synchronous reset. This keeps the input delay of ``rst_n`` and
its fan-out off the paths through the reset-gated valid and ready signals
between units. Every unit therefore leaves reset one cycle after ``rst_n``
rises, and all in the same cycle. Because a unit gates its valid and ready
outputs with its own reset only, the top also gates every handshake at the
ports with both ``rst_n`` and the registered reset, so the ports are quiet
from the first cycle in which ``rst_n`` is low until the units are out of
reset. The interface document gives what the ports show in that time.

Unit documents
--------------

.. toctree::
   :glob:

   units/*
