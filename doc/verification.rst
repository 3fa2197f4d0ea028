Verification
============

The block is verified against a transaction-level reference model and by
self-checking testbenches written from this specification. Expected values
come from the C reference model or from an independent model in the
testbench, never from the design. Every testbench runs in the simulator and
in Verilator on fixed seeds, once from a random initial state, with its bound
checkers and a cycle watchdog. The proofs run in SymbiYosys, and mutants of
the RTL check that the tests can fail.

Testbench components
--------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Component
     - Role
   * - ``gv_apb_bfm``
     - APB4 manager with ``write`` and ``read`` tasks and a bounded wait for
       PREADY
   * - ``gv_axi_mem``
     - AXI4 subordinate with sparse storage, random read latency and gaps,
       AW, W and AR backpressure, B latency, error injection on an address
       range (once or persistent) and reset
   * - ``gv_axi_rd_mem``, ``gv_axi_wr_mem``
     - ``gv_axi_mem`` behind one AXI4 read or write interface, with the other
       channels tied off, for the unit testbenches that use one direction
   * - ``gv_win_req_delay``
     - delay line of the reference window models of the search testbenches,
       which hands a request to its response stage one cycle less than
       ``WinReadLatency`` after the handshake and holds the random state of
       the model
   * - ``gv_tb_pkg``
     - the ``TB_RESULT`` line and the end of a run, random values of a
       packed type drawn 32 bits at a time, and the random range and chance
       helpers of the unit testbenches
   * - ``gv_cavlc_syn_pkg``
     - layout of the syntax, level and bit arrays of the C CAVLC writer, its
       DPI-C import and their conversion to the syntax structure
   * - Bound checkers
     - concurrent assertions on every handshake, FIFO and invariant of a
       unit, and the APB4 and AXI4 rules at the ports (``dv/checkers``)
   * - C reference model
     - CAVLC writer and parser, transform and quantization, emulation
       prevention, the integer search, the deblocking filter and sub-pel
       refinement (``dv/model``), called through DPI-C

Tests in CI
-----------

``make test`` runs every testbench under ``dv/tb`` on the seeds listed
beside it (1 and 2 by default), once from a random initial state when its
``dut`` file names a module, and once in Verilator. A seed marked
``sim-only`` in the seeds file runs in the simulator alone, with its reason
beside it, and its lines and branches are not counted by ``make coverage``.
The top level marks its two longest cases (``vga`` and ``strip``) so, because
a Verilator build without optimization does not finish their one to two
million cycles in the time a run is given. A run passes only when it exits
cleanly and prints ``TB_RESULT: PASS``. Runs listed in
``dv/known_issues.txt`` are reported but do not fail the target.

Each run gets a folder of its own below the test output folder, named after
the testbench, the kind of run and the seed (for example ``s4/sim.2``), and
the runner passes it to the testbench as ``+out_dir=FOLDER``. A testbench
writes every file only there, so the runs of one seed in the simulator, from
random state and in Verilator, which run at the same time, never share a
file. A testbench that writes a file fails when it is given no folder.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Testbench
     - What it checks
   * - ``regs``
     - reset values and access of every register, byte strobes and
       unmapped addresses, every submission check and its priority, job
       capture, queue order and full queue, completion FIFO order and full
       back-pressure, CPL_RING_START without the wrap bit, abort of queued and running jobs with the completion
       FIFO full, interrupt set, mask and clear, bus error capture, stream
       state readback with both history bits set and clear, stream state
       reset and its refusal, reset in mid-traffic and an access in the
       first cycle after reset
   * - ``rdma``
     - random 2D requests from all four clients, 4 KB crossings, read
       latency up to 150 cycles with gaps, AR backpressure, SLVERR and DECERR
       in mid-burst with the drain and the reported client checked, flush per client in mid-traffic,
       resets in mid-traffic with every valid and ready output checked low in
       every reset cycle, a request held through reset and accepted in the
       second cycle out of it, and the sustained number of outstanding reads
       (16 reached)
   * - ``wdma``
     - three clients with random bursts and strobes, 10% and 50% write
       backpressure, B latency, error routing per client, idle, reset in
       mid-traffic and a request in the first cycle after reset, against a
       scoreboard of the memory image. One client withholds the data of its
       accepted bursts until the other two have had 150 bursts each answered,
       under 10% backpressure
   * - ``top``
     - the whole block through its ports, one case per seed (see
       `Top-level testbench`_): registers and submission checks, encoded
       sequences decoded by ffmpeg and compared with the reconstruction and
       the C reference model, aborts, reset in mid-picture, bus latency and
       errors, the throughput measurement, the cases of
       :doc:`design_review` and the corner cases of the requirements
   * - ``cavlc``
     - about 3,000 MBs a seed of every type, every nC range, level escapes
       at plus or minus 2063, all coded_block_pattern codes, total_zeros and
       run_before in all ranges, I_PCM alignment, resets in mid-MB, compared
       bit for bit with the C writer and parsed back by the C parser
   * - ``tq``
     - Intra4x4, inter and Intra16x16 MBs over QP 0 to 51, plus and minus
       255 residuals and checkerboards that reach the level clamp, the luma
       and chroma DC paths and the Intra4x4 wait loop, against the C
       reference
   * - ``bsw``
     - emulation prevention on adversarial payloads, parameter sets and
       slice headers parsed back, pictures of 128 MB rows, the slice cap
       swept by one byte over coded MBs followed by 40 skipped MBs, replay
       and I_PCM replay requests, ring wrap, single and repeated ring write
       errors, no room at picture start and the ring filling in mid-picture. Early closes of P and IDR
       pictures by abort and ring exhaustion, in mid-slice, right after a cap
       or PCM replay and with the open slice within a few bytes of its cap,
       with I16x16 fillers over many capped slices, every slice checked
       against the cap, the skip slice of every P close parsed back, and
       ring exhaustion at the MB that the ring reserve gives
   * - ``bsw_stage``
     - the writer's staging buffer alone: rollbacks to a mark inside a word,
       a commit and a rollback on and right after the last byte of a word,
       the buffer full at exactly 1,024 bytes, the output emptying it on a
       word boundary, the output rate, random traffic with a reset in
       mid-traffic, against a model of committed and pending bytes
   * - ``s4``
     - the CAVLC coder, the writer, the write DMA and the AXI memory model
       together on random legal MBs with cap and I_PCM replays, ring wrap and
       a lagging host read pointer, a 64x1080 P picture aborted after a few
       MBs, whose rest is skipped in a slice of its own, and a 640x384 IDR
       picture aborted after a few MBs, whose rest is I16x16 fillers in
       capped slices. The published
       stream is decoded by ffmpeg, every slice is parsed back and its MB
       bits compared with the C writer, and no NAL unit may exceed the cap
   * - ``rc``
     - every row QP, readiness cycle and returned state against the C
       reference of the rate rules through DPI, both sides of every picture
       QP table entry, values aimed at the row offsets (inside and beyond 7/8
       to 9/8 of the row budget), the row table, high mark and scene
       threshold, mostly still pictures and still references, rounded mean
       row offsets beyond 1, two steady sequences whose sizes at two
       neighbouring QPs lie on both sides of a band edge and whose picture QP
       must settle inside the dead band, early, immediate and missing picture
       ends, rate control on and off, a reset in mid-picture, and before the
       first picture the targets, bucket and picture loop of both C models
       against a check of the rules written apart from them
   * - ``pre``
     - still and moving decisions at the threshold boundaries, by the MB and
       by the quadrant SAD at both scales, the histogram
       and noise floor with its clamp over two illumination steps, floors
       after pictures of still MBs only and of IDR pictures without a
       reference, ROI rows with bad reads, motion maps compared byte for byte
       at widths 4 to 160 MBs, the wake event, replays not counted twice
   * - ``refwin``
     - reads over the whole search range past every edge and corner at 4 and
       160 MBs wide, 150-cycle reads with bad beats, replay from mid-row,
       reset in mid-fill and with reads in flight, every valid and ready
       output checked low in every reset cycle, and a start in the first
       cycle out of reset, against an edge-replicated reference picture
   * - ``fme``
     - random, smooth and flat pictures and a source shifted by a known
       quarter-pel vector, neighbours with random availability, vectors at
       the search range edges and past the picture corners, still MBs, QP 0,
       26 and 51, flushes and resets in mid-MB, every candidate cost and all
       prediction words against the C model
   * - ``dbf``
     - random pictures up to the full 2560-pixel width and 128 MB rows, every
       MB kind, vector differences of 3, 4 and 5 quarter samples, QP 0 to 51
       with mixed QPs across edges, an intra row above inter and skip MBs,
       write errors and resets in mid-picture, every byte written exactly
       once and equal to the C model
   * - ``ime``
     - about 2,900 MBs a seed of noise, gradients, flat pictures and shifted
       copies at the range limits and past the picture corners, the iteration
       bound, ties, flushes and resets in mid-search, against the C model of
       the search, window read by window read, with the zero vector SAD, its
       largest quadrant SAD and the best SAD carried in the record
   * - ``seq``
     - jobs of both streams through stub units, queued and running aborts,
       cap and I_PCM replays, ring-full closes, write errors, reference read
       errors in P and IDR pictures, motion map read errors, every map base
       rule of the motion-map history at its boundary, reset in mid-picture
       and an access in the first cycle after reset, picture types,
       frame_num, idr_pic_id, reference buffers, the history flag,
       completions and the state write-back against the testbench's model of
       the picture rules
   * - ``issue``
     - MB issue order, records, search modes and the availability and data of
       B, C and D against a model of the picture and macroblock rules, the
       commit interlock, window advances and the S2 context queue under random
       stage times, replays, aborts, flushes with advances pending, repeatable
       read errors and their filler rows, a reset in mid-traffic, the
       neighbour store's S3 port, and the issue overhead per MB
   * - ``srcbuf``
     - random picture sizes including sizes that are not a multiple of 16
       and a 2560-wide row, 150-cycle reads, random take and release timing,
       flushes and restarts, every row read compared with a model of the
       padded picture
   * - ``recq``
     - random commit, replay and flush sequences with early closes and
       filler records, closes with window reads in flight, a stub deblocking
       reader, row buffer writes and the order of the records handed on
   * - ``intra``
     - IDR, P, skip-only and bypassed pictures of random, smooth, striped,
       flat, extreme, diagonal-edge, turning-stripe and level content,
       refinement costs at and next to the intra cost with ``moving`` set or
       clear, equal Intra4x4 and Intra16x16 costs, two takes before the
       first result, backpressure on every port, flushes with cap and PCM
       replays, IDR fillers, resets in mid-picture with a take in the first
       cycle after reset (once resuming with a slice in MB row 2), every mode
       SATD, Intra4x4 block minimum, cost entry, decision and MB on the S3
       port against the C reference of the decision and the Intra4x4
       reference function
   * - ``s3``
     - IDR and P pictures with every MB kind, every Intra16x16, Intra4x4
       and chroma mode and neighbour availability (C unavailable at the
       right edge and by slice, A and B of every kind), fillers, P_L0_16x16
       coded as P_Skip, QP 0 and 51 and the mb_qp_delta wrap, commit
       reports with the model's QP, flushes with cap and I_PCM replays
       (inside the Intra4x4 loop too), records of an
       old epoch and resets in mid-picture, under random port timing,
       against the transform model, the intra predictor reference and the
       Intra4x4 reference function
   * - ``i4ref``
     - the Intra4x4 reference functions of the C model (one-block
       predictor, S3 block loop and S2 estimate) against an independent
       implementation written from H.264 clauses 8.3.1.1 and 8.3.1.2, on
       every block, mode and neighbour availability, neighbour modes of
       Intra4x4 and other MBs, flat, extreme, random and gradient samples
       at QP 0, 1, 25, 26, 50, 51 and random QPs, and the availability
       table of the pipeline rules against the clause. It has no RTL and
       no run from a random initial state

Top-level testbench
-------------------

``tb_top`` drives ``gv_venc_top`` through its ports only, and its expected
values come from this specification and from the C reference model. A host
model (``tb_top_host``) holds the APB bus-functional model, the AXI memory and
a register-level driver. The driver programs a stream context, writes the
source picture into memory at the job's source addresses, submits the job,
checks SUBMIT_STATUS and services the interrupt by popping every completion
entry. Sources are placed in 256 KB slots with the chroma plane 128 KB after
the luma plane. A source whose luma plane is larger than 128 KB (the 640x480
preview stream of ``porch_rc``) is placed in a 1 MB slot instead, with the
chroma plane 512 KB after the luma plane, because its chroma plane would
otherwise overwrite the bottom of its own luma plane in memory. A case is
chosen with ``+case=NAME``, or else by the seed modulo 1000, and the ``seeds``
file lists one seed per case, three for ``backpressure`` and two for
``close_latency``.
Pictures come from the testbench's own seeded generator (gradients, a
value-noise texture, noise, squares and smooth ramps), or from the NumPy
content generator in ``dv/tests/cases`` (uniform noise, flare, oriented
texture and a partly revealed scene), and each
source is also written to the run folder as raw NV12. With ``+content=NAME``
the cases that show a moving square take their pictures from that sequence of
the content generator instead. The cases of the design review live in
``tb_top_review``, the corner cases of the requirements in
``tb_top_corner``, the Intra4x4 cases in ``tb_top_i4``, the content and
parameter limit cases in ``tb_top_limits`` and the cases of early closes, the
ring start and 128 MB rows in ``tb_top_close``.

Every completion entry is checked as follows.

- JOB_ID, STREAM and the order of entries, the status, PIC_TYPE and REF_BUF
  against the testbench's model of the stream state (the picture setup rules
  of :doc:`units/pipeline`), CPL_MBS and CPL_FILLERS.
- CPL_RING_START against the end of the previous picture of the stream, with
  bit 31 clear in every entry.
- The picture's bytes, read out of the ring with the wrap: 4-byte start codes,
  no forbidden three-byte pattern, SPS and PPS ahead of the slices of an IDR
  picture, the NAL type and ``slice_type`` of each slice, increasing
  ``first_mb_in_slice``, no slice NAL unit over the cap, the SPS profile, size
  and cropping, and the number of slices against CPL_SLICES. The SPS
  ``level_idc`` must be the lowest level of H.264 Table A-1 whose MaxFS and
  MaxMBPS / 30 hold the frame and whose square root of 8 x MaxFS holds both
  sides in MBs (clause A.3.1), from a table of the testbench's own.
- Every MB of the picture, parsed from the picture's bytes by the
  testbench's slice parser (``tb_top_parse.c``, which reads the slice
  headers itself and each ``macroblock_layer()`` with the C model's CAVLC
  parser). Every MB must lie in exactly one slice, and no
  ``macroblock_layer()`` may exceed 3,200 bits. The parser also counts the
  I_PCM MBs and the levels coded with ``level_prefix`` 14 and 15.
- STATE, NOISE_FLOOR and RING_WRPTR, when no later job of the stream is
  queued. The driver then writes RING_RDPTR to the end of the picture, unless
  the case holds the stream's ring to make it run out of room.
- The job, with the same registers, source and ring pointers, in the C
  reference model (``gv_enc_model.h``). The completion fields, WAKE, STATE,
  NOISE_FLOOR, the stream bytes, the reconstruction at coded size and every
  motion map byte that the model writes must be equal, and so must the kind
  and bit count of every committed MB, fillers of read errors included.
  After an abort the model gets CPL_MBS as the committed MB count. The
  testbench also sets the model's flag of an abort at a cap replay whenever
  a slice starts at the first MB not committed, which every close
  opens, so the flag changes only the model's list of writer decisions (a
  cap replay of that MB where the writer made one), never its bytes,
  reconstruction, map or completion. Ring exhaustion follows in the model
  from the ring pointers.
- Bus faults, which the model takes as inputs: the rows whose reads the case
  made fail, with the data of a failed beat, CPL_MBS after a ring burst that
  failed twice, and the write bursts answered with an error, which a monitor
  of the write channels keeps with the running job. The bytes of a failed
  reconstruction or motion map burst are not compared, and the model's
  reference takes them from memory, because the next picture reads them.
- The motion map, which stays in memory from one picture to the next,
  because the next picture of the stream reads it as history. The testbench
  keeps a copy of every map byte it has written or read back, from which it
  gives the model the map at MMAP_PREV as the job found it, together with
  PRE_HIST, PRE_COLD and the map rows whose reads the case made fail. A byte
  that the model does not write must keep the value it had before the job.
  The map of a picture is read back when its completion entry is popped, so
  a case must not let the next picture of the same stream write that map
  before then.

The bytes of each stream are appended to a file of their own, and ffmpeg
decodes it at the end of the case. Every decoded frame of a picture with
status OK, ABORTED or RING_FULL must equal, inside the crop window, the
reconstruction buffer that REF_BUF named when the picture completed, and so
must that of a READ_ERROR picture, unless it is a P picture whose reference
reads failed, because its fillers predict from the data the bus returned. ffmpeg scales every frame after a
size change to the first size, so a case that changes the size closes the
file at the change and ffmpeg decodes the parts on their own for the frame
comparison, and the whole stream once more, which must decode without an
error. The motion map is overwritten with 0xEE after it is read, so a byte
that the next picture does not write is seen as such. The byte of an MB
that the model does not write, such as a filler's, must still hold 0xEE
when the map was poisoned before the picture. A case that lets
completions wait in the FIFO marks their jobs, because later pictures have
reused the reconstruction buffers when they are popped. Their bytes are
compared, their reconstruction is not.

A monitor fails every AXI burst outside the buffers of the queued jobs, every
burst while no job is queued, and every attribute other than the fixed values
of :doc:`interface`. The ports must be quiet in reset, RREADY high from the
third cycle after it, and an APB access starts in the first cycle after
every reset.

A drain monitor (``tb_top_drain``) checks that the bus traffic of a job has
ended when its completion entry is pushed, as :doc:`interface` requires of
an abort, of ring exhaustion and of the status of every job (sections Errors
and aborts and Bus errors). It follows every burst from its address
handshake to its last R beat or its B response. The push is seen at the
rising edge of ``irq`` when only DONE and ERROR are enabled and the FIFO was
last read empty with ``irq`` low, and otherwise at the CPL_INFO read that
shows the entry, which comes later. When no other job is queued, no burst may
be outstanding at that point, and no AR or AW may be issued from then until
the next JOB_SUBMIT write. A job queued behind may start at once, so then
only the completed job's own buffers are checked until the next completion
or JOB_SUBMIT write: its source planes and, when at most one later job of
its stream is queued and no queued job shares its reconstruction buffers,
reads of its reference buffer and writes of the buffer that it wrote. A
failure names the job, its status, the cycle, the channel and the address.

A watchdog fails the run when the oldest job gets no completion
within 20,000 cycles plus 5,000 per MB, or within the bound that a case
sets for its job, and reports STATUS and the bus
traffic it saw. It waits while a case leaves the completion FIFO unread on
purpose. A covergroup samples the picture type, status, size, QP and stream
of every completion.

.. list-table::
   :header-rows: 1
   :widths: 6 12 48 34

   * - Seed
     - Case
     - Stimulus
     - Checks beyond the above
   * - 1
     - ``regs``
     - Reset values of every register, RW fields written with ones, a
       pattern and zero, byte strobes, unmapped addresses, writes to
       read-only registers, every rejection code and five pairs of faults,
       four accepted jobs at the limits of the checks (a ring past the top of
       the address space, the smallest ring for a cap of 800), a full queue,
       aborts, RESET_STATE, the interrupt, and a reset with the queue full
     - 7 wait states on JOB_SUBMIT and none elsewhere, and one more on the
       first access after each reset, no AXI traffic with
       ENABLE clear, JOB_ID 0 after the reset
   * - 2
     - ``idr_p``
     - 64x64, an IDR and three P pictures of a moving textured square at
       QP 26, slice cap 1000, motion map on
     -
   * - 3
     - ``static``
     - 64x64 at QP 30, four pictures of a still texture with noise, then
       three with a 24x24 figure moving 8 pixels a picture
     - P_Skip on at least 97% and the moving flag on at most 1% of the MBs
       of pictures 2 and 3, the moving flag on at least 95% of the MBs that
       the figure overlaps in pictures 4 to 6
   * - 4
     - ``crop``
     - 100x70, three pictures
     - cropping in the SPS and in the decoded frames
   * - 5
     - ``qp``
     - 64x32 gradients at QP 0 and 51, then noise at QP 0 (an IDR picture)
       and QP 51, slice cap 1200, a 4 KB ring that wraps
     -
   * - 6
     - ``interleave``
     - main 64x64 and preview 64x32 jobs in turn, four queued with ENABLE
       clear, the second preview job aborted in the queue
     - ABORTED_QUEUED with no bytes and no read of its source, the preview
       state unchanged by it
   * - 7
     - ``abort``
     - a P and then a forced IDR picture of noise at QP 0, each aborted 1,500
       to 4,000 cycles after it starts, each followed by another picture
     - ABORT_STATUS 2, status ABORTED, CPL_MBS plus CPL_FILLERS equal to the
       MB count, REF_DAMAGED, an IDR picture next
   * - 8
     - ``reset``
     - a reset of 2 to 10 cycles after the first writes of the second
       picture, then a new job
     - no completion for the picture cut off, registers cleared, JOB_ID 0
   * - 9
     - ``latency``
     - three 64x32 pictures with 1-cycle reads, then RESET_STATE and the same
       pictures with reads of 1 to 150 cycles, 10% read gaps, write
       backpressure of 10% and of 0 to 40% changed every 500 cycles, and
       write responses after up to 40 cycles
     - bytes and motion maps equal between the two passes
   * - 10
     - ``throughput``
     - 176x144, an IDR and three P pictures queued together, the motion map
       on and updated in place, so that the P pictures after the first fetch
       it as history, 150-cycle reads and 10% write backpressure
     - prints ``TB_METRIC: cycles_per_mb=N`` over the P pictures, at most 900
   * - 11
     - ``read_error``
     - SLVERR on every read of the source luma rows of MB row 1 of a P
       picture
     - READ_ERROR, 1 to ``mb_cols`` filler MBs, BUS_ERROR with its address
       and client, a picture after it
   * - 12, 1012, 2012
     - ``backpressure``
     - 64x64, an IDR and four P pictures of a moving square over a pan at
       QP 22, reads of 1 to 150 cycles with 10% gaps and 20% AR
       backpressure, write backpressure of 0 to 70% changed every 300
       cycles, write responses after up to 60 cycles
     - bytes equal to the model under the three timings of the seeds
   * - 13
     - ``pcm``
     - 64x64 uniform noise at QP 0 as IDR and P picture, flare at QP 0 with a
       cap of 800, noise and flare at QP 51
     - I_PCM MBs and PCM replays in the noise pictures, ``level_prefix`` 14
       and 15 in the QP 0 pictures
   * - 14
     - ``cap_sweep``
     - a flat scene with a noise figure over MB row 0 and MB 12, an IDR
       picture at QP 30 and a P picture at QP 10, first without a cap, then
       under six caps one byte apart from one byte below the size of the
       NAL unit up to MB 3, with RESET_STATE before each pair and
       PRE_STILL_OFFSET 1024, so that the flat MBs are skipped
     - the slice closed before MB 3 at some caps and after MB 3, with a
       skip run of 8, at others
   * - 15
     - ``cap_latency``
     - 64x64 noisy texture with a figure from picture 2 on, QP 20, cap 800,
       motion map, WAKE_THRESHOLD 2, five pictures at 1-cycle reads and again
       after RESET_STATE at reads of 100 to 150 cycles with backpressure
     - bytes, motion maps, NOISE_FLOOR and WAKE equal between the passes,
       IRQ_STATUS.WAKE_MAIN after a wake event, a cap replay in a P picture
   * - 16
     - ``geometry``
     - preview 64x32 with the motion map on, then 64x64, then both
       reconstruction buffers moved, then RECON_STRIDE 96, two pictures each
     - an IDR picture first after each change, which is not analysed: no
       map byte written, NOISE_FLOOR at FLOOR_MAX and STATE.MMAP_HIST clear
       after it
   * - 17
     - ``intra_above``
     - 64x64 IDR picture of a texture, then two P pictures whose top half is
       replaced by a gradient or by noise
     - an intra MB in MB row 1 above a P_Skip or inter MB
   * - 18
     - ``streams``
     - main 64x64 at QP 24 and noisy preview 64x32 at QP 36, three pictures
       each, first every stream alone, then after RESET_STATE interleaved,
       four queued with ENABLE clear and a main job aborted in the queue
     - each stream's bytes, motion maps, PIC_TYPE, STATE and NOISE_FLOOR
       equal to its solo run
   * - 19
     - ``ring_error``
     - SLVERR once on a ring beat of a P picture, then on every write of a
       ring beat of the next picture
     - OK and equal to the model, BUS_ERR_INFO of a ring write, then
       RING_ERROR with RING_WRPTR unchanged and an IDR picture next
   * - 20
     - ``cpl_full``
     - preview 64x32, eight jobs completed and left in the FIFO, four more
       submitted, the last two still queued aborted
     - ABORT_STATUS 1 without a wait state, CPL_COUNT 8 until the FIFO is
       read, every job retired once and in order, STATUS 0 at the end
   * - 21
     - ``ring_full``
     - a 4 KB ring with a cap of 800 that the host stops reading, a noise IDR
       picture at QP 0, and later a noise P picture at QP 0 with a job queued
       behind it
     - RING_FULL with every MB present, RING_NO_ROOM without bytes and with
       the state unchanged for the queued job, an IDR picture next
   * - 22
     - ``abort_idr``
     - 128x64 noise IDR picture at QP 0 with a cap of 800, aborted 200 to
       1,500 cycles after it starts
     - ABORTED with 16 fillers or more, an IDR picture next
   * - 23
     - ``tall``
     - 64x1080, an IDR and a P picture
     - 8 lines cropped
   * - 24
     - ``corners``
     - four IDR and P pairs of smooth content 8 pixels apart diagonally, with
       RESET_STATE between the pairs and still detection off
     - the model's vector of each corner MB points past its corner
   * - 25
     - ``wide``
     - 2560x32, an IDR and a P picture
     -
   * - 26
     - ``throughput_cap``
     - as ``throughput`` at QP 12 with a cap of 800, with the motion map off
     - prints ``TB_METRIC: cycles_per_mb_capped=N``, at most 900, and a P
       picture with more than one slice
   * - 27
     - ``light_steps``
     - 64x64 noisy texture, the light raised by 40 in picture 3 and lowered
       by 20 in picture 4, FLOOR_MAX 512
     - NOISE_FLOOR at most 512, 14 or more of the 16 MBs of picture 4 coded
   * - 28
     - ``cap_i4``
     - flare at QP 6 with a cap of 800, an IDR and a P picture
     - a slice that starts at an Intra4x4 MB after a cap
   * - 29
     - ``streams_rc``
     - as ``streams`` with rate control on in both streams, targets of 500
       and 100 bytes and different QP limits and row steps
     - as ``streams``, the picture QPs in STATE included
   * - 30
     - ``i4_idr``
     - 96x64 IDR pictures of oriented texture (hard-edged stripes of random
       angle and period in 8x8 cells, with long diagonal edges) at QP 20 and
       at QP 32
     - prints ``TB_METRIC: i4_mbs_qpN=N`` for each, at least one Intra4x4 MB
       in each picture
   * - 31
     - ``i4_p``
     - 96x64, an IDR and three P pictures of a still left third, a pan on
       the right third and, from the second picture on, new oriented texture
       in the middle with the left neighbour's last column carried across
       the MB row below it, at QP 26, motion map on
     - prints ``TB_METRIC: i4_mbs_p=N``, at least one Intra4x4 MB in a P
       picture, beside a P_Skip or P_L0_16x16 MB
   * - 32
     - ``i4_slices``
     - 64x96 oriented texture at QP 22 with a cap of 800, an IDR and a P
       picture
     - a slice that starts in mid-row at an Intra4x4 MB, an Intra4x4 MB at
       the right edge below an available B, and one whose C lies before the
       start of its slice
   * - 33
     - ``i4_pcm``
     - 96x64 oriented texture with noise rising from none at the left edge
       to a standard deviation of 40 at the right, an IDR and a P picture at
       QP 0, then a flare IDR picture at QP 0
     - prints ``TB_METRIC: i4_pcm_i4_mbs=N`` and ``i4_pcm_replays=N``, PCM
       replays in the model, I_PCM and Intra4x4 MBs in the streams
   * - 34
     - ``i4_throughput``
     - 176x144, three IDR pictures of oriented texture queued together at
       QP 28, 150-cycle reads and 10% write backpressure
     - prints ``TB_METRIC: i4_idr_cycles_per_mb=N`` over the last two
       pictures and ``i4_idr_i4_percent=N``, with no limit, and at least one
       Intra4x4 MB
   * - 35
     - ``pcm_skip``
     - 128x176 with rate control on (target 6,000 bytes, row step 7, QP
       limits 0 and 51), a bright still IDR picture at QP 22, then a P
       picture with binary noise in MB rows 0 and 10 and one changed MB at
       the end of MB row 2
     - an I_PCM MB from a PCM replay below a P_Skip MB whose QP is 16 or
       more and differs from the QP that the model reports for the I_PCM MB
       (its predicted QP), so that deblocking the I_PCM MB with the
       predicted QP instead of 0 would filter their edge (R-4). The case
       fails and is listed in :doc:`known_issues`

Porch cases
~~~~~~~~~~~

The cases of ``tb_top_porch`` (seeds 48 to 59) measure the static porch of
the requirements in the RTL, and ``make porch`` runs them and prints their
figures. Their content comes from ``porch_cases.sh`` in ``dv/tests/cases``,
SMPTE HD bars with ffmpeg's Gaussian noise filter, renewed in every picture.
Every picture is compared with the model as in every other case. The cases
run as the product does: the motion map is on and updated in place, so every
P picture after the first takes the previous map as history, and the
pre-analysis and history settings keep their reset values, which each case
reads back from PRE_HIST and PRE_COLD. The figures count every P picture,
the first P picture of a stream (decided without history) included. Seeds
48 to 58 take 0.4 to 0.8 million cycles and seed 59 about 3 million, so CI
runs them in the simulator alone.

.. list-table::
   :header-rows: 1
   :widths: 8 22 40 30

   * - Seeds
     - Case
     - Pictures
     - Checks
   * - 48 to 56
     - ``porch_noiseN_qpQ``
     - 176x144 at noise strength N (6, 12 or 18) and QP Q (0, 28 or 51),
       motion map on: 12 pictures of the still scene on the main stream,
       then 12 on the preview stream with a 64x96 figure of a sine texture
       that appears in picture 2 at (10, 24) and moves 6 pixels to the right
       in every later picture
     - over the P pictures, from the motion map: P_Skip on at least 97% and
       moving on at most 1% of the MBs that the figure covers in neither the
       picture nor the one before, and moving on at least 95% of the MBs
       that it covers in part or in whole
   * - 57
     - ``porch_roi_wake``
     - 176x144 at noise strength 12 and QP 28, ROI on MB columns 4 to 6 of
       MB rows 2 to 5, WAKE_THRESHOLD 4: 16 pictures of a 32x48 figure that
       appears at the left edge in picture 2 and moves 12 pixels to the right
       in every later picture, through the region and out of it
     - the ROI bit of every map byte against the mask, the completion's
       WAKE and IRQ_STATUS.WAKE_MAIN set in exactly the pictures whose
       moving MBs inside the region reach the threshold in the model, at
       least one such picture, and at least one picture with motion outside
       the region only and no wake
   * - 58
     - ``porch_pcm``
     - 176x144 at noise strength 18 and QP 0 with IDR_PERIOD 2, motion map
       on: 6 pictures of the figure sequence
     - I_PCM replays in P pictures and in IDR pictures with a reference,
       whose map bytes and floor the model checks
   * - 59
     - ``porch_rc``
     - 640x480 on the preview stream at noise strength 12 with rate control
       on at a doorbell target of 2,000 bytes a picture (bucket of 16
       targets, BUCKET_HIGH 80, SCENE_THRESHOLD 2000, QP 10 to 45, row step
       1, first QP 36): 8 pictures of a 160x256 figure that appears in
       picture 2 at (40, 160) and moves 6 pixels to the right in every
       later picture
     - the three porch figures as in seeds 48 to 56, and the size and QP of
       every picture printed

Each porch case prints the three figures for the RTL and for the model, and
the two counts of every P picture. With the motion-map history and the
reset settings of :doc:`interface`, every picture of seeds 48 to 58 matches
the model, and ``make porch`` gives the figures below (the P_Skip and false
motion shares over 1,814 still MBs, the flagged share over 336 figure MBs).

.. list-table::
   :header-rows: 1
   :widths: 16 12 24 24 24

   * - Noise strength
     - QP
     - P_Skip
     - False motion
     - Figure flagged
   * - 6
     - 0
     - 100.0%
     - 0.0%
     - 100.0%
   * - 6
     - 28
     - 100.0%
     - 0.0%
     - 100.0%
   * - 6
     - 51
     - 99.5%
     - 0.3%
     - 97.9%
   * - 12
     - 0
     - 100.0%
     - 0.0%
     - 99.7%
   * - 12
     - 28
     - 100.0%
     - 0.0%
     - 100.0%
   * - 12
     - 51
     - 98.7%
     - 0.0%
     - 97.0%
   * - 18
     - 0
     - 100.0%
     - 0.0%
     - 99.7%
   * - 18
     - 28
     - 100.0%
     - 0.0%
     - 100.0%
   * - 18
     - 51
     - 98.5%
     - 0.1%
     - 95.8%

All three targets are met in every case, the first P picture of each stream
included. Before the history, with the picture threshold alone, the figure
was flagged in only 92.2% and 94.0% of its MBs at QP 51 and strengths 6 and
12, because a quadrant that an edge of the figure covers in part changes no
more than the coding error of the poor reference at the bar edges of the
scene. Each MB's background level now holds those edges off, so the picture
threshold can be lower. In the ROI case the figure wakes the block in seven
pictures, as the model does.

In ``porch_rc`` the model meets the three targets (99.4% P_Skip, 0.4% false motion, 97.5% of the figure
over the P pictures). In the top-level case (seed 59, eight pictures) the
RTL matches the model in every picture, and both code 100.0% of the still
MBs as P_Skip with no false motion and flag 100.0% of the figure.

Rate cases
~~~~~~~~~~

Seeds 36 to 43, 45 to 47 and 110 to 115 of ``tb_top_rate`` measure the rate
use case of the requirements and the rate rows of the design review in the
RTL, and ``make rate`` runs them in parallel in the simulator, each in its
own folder below ``build/rate``, prints their figures and fails when one
misses its target. Each case encodes 60 pictures on the main stream with
rate control on, except ``rate_vga_pan`` (24) and ``rate_low_start_step``
(18). Only picture 0 is IDR, except in ``rate_idr_period``. Every picture is
compared with the model as in every other case, its slices are checked
against the cap, and ffmpeg decodes the stream. The settings are those of
the rate figures in the encoder model's document: a first QP of 30, a bucket
of eight targets, BUCKET_HIGH 80, SCENE_THRESHOLD 2000, QP 10 to 45 with a
row step of 1 and RC_IDR at its reset value, except in seeds 110 to 115
(below). The cases that measure the band set PRE_GAIN.STILL_GAIN and
PRE_STILL_OFFSET to 0, so that no MB is forced to P_Skip as still, because a
still MB costs the same at every QP. Seeds 42, 43 and 110 to 115 keep the
default pre-analysis settings of the product.

.. list-table::
   :header-rows: 1
   :widths: 6 22 38 12 10 12

   * - Seed
     - Case
     - Content (``dv/tests/cases``)
     - Size
     - Target
     - Slice cap
   * - 36
     - ``rate_pan_noise4``
     - ``gen_cases.py``, ``pan_step`` with noise 4
     - 176x144
     - 700
     - none
   * - 37
     - ``rate_pan_noise8``
     - ``gen_cases.py``, ``pan_step`` with noise 8
     - 176x144
     - 1,500
     - none
   * - 38
     - ``rate_lavfi_pan``
     - ``lavfi_cases.sh``, ``lavfi_pan_step``
     - 176x144
     - 800
     - none
   * - 39
     - ``rate_porch_light``
     - ``gen_cases.py``, ``illumination_step`` (the still porch with noise 4,
       1.5 times brighter from the step on)
     - 176x144
     - 700
     - none
   * - 40
     - ``rate_light_off``
     - ``gen_cases.py``, ``illumination_off`` (the same porch, 1.5 times
       brighter before the step)
     - 176x144
     - 700
     - 1,200
   * - 41
     - ``rate_vga_pan``
     - ``gen_cases.py``, ``pan_step`` with noise 4, 24 pictures
     - 640x480
     - 6,000
     - none
   * - 42
     - ``rate_texture``
     - ``lavfi_cases.sh``, ``lavfi_texture_step`` (a texture that moves in
       every MB under noise 12, brighter from the step on)
     - 176x144
     - 2,000
     - 1,200
   * - 43
     - ``rate_porch_light_on``
     - ``lavfi_cases.sh``, ``lavfi_porch_light_on`` (the still bars under
       noise 12, brighter from picture 20 on)
     - 176x144
     - 700
     - 1,200
   * - 45
     - ``rate_scene_skip``
     - ``gen_cases.py``, ``pan_step`` with noise 4, a bucket of three
       targets and BUCKET_HIGH 50
     - 176x144
     - 700
     - none
   * - 46
     - ``rate_idr_period``
     - ``gen_cases.py``, ``pan_step`` with noise 4 and the step at picture
       40, IDR_PERIOD 30
     - 176x144
     - 700
     - none
   * - 47
     - ``rate_right_detail``
     - ``gen_cases.py``, ``right_detail`` (the pan of ``pan_step`` in the
       right half of each row, smooth shading in the left half)
     - 176x144
     - 500
     - none
   * - 110
     - ``rate_detail_pan``
     - ``gen_cases.py``, ``detail_pan`` with noise 4, first QP 30,
       SCENE_THRESHOLD 1024
     - 64x32
     - 160
     - none
   * - 111
     - ``rate_detail_pan_qp37``
     - ``detail_pan``, first QP 37, SCENE_THRESHOLD 0
     - 64x32
     - 160
     - none
   * - 112
     - ``rate_detail_pan_large``
     - ``detail_pan``, first QP 30, SCENE_THRESHOLD 1024
     - 96x48
     - 360
     - none
   * - 113
     - ``rate_detail_pan_large_qp37``
     - ``detail_pan``, first QP 37, SCENE_THRESHOLD 0
     - 96x48
     - 360
     - none
   * - 114
     - ``rate_detail_pan_cap``
     - ``detail_pan``, first QP 30, SCENE_THRESHOLD 1024
     - 96x48
     - 360
     - 800
   * - 115
     - ``rate_low_start_step``
     - ``detail_pan`` with generator seed 6, 18 pictures, first QP 20,
       SCENE_THRESHOLD 0
     - 176x144
     - 792
     - none

The step comes at picture 30, at picture 20 in ``rate_porch_light_on`` and
seeds 110 to 114, at picture 8 of 18 in ``rate_low_start_step``, at
picture 40 in ``rate_idr_period`` and at picture 12 of 24 in
``rate_vga_pan``, because a 640x480 picture takes about 450,000 cycles. The
requirement's total is taken over 60 pictures, so ``rate_vga_pan`` and
``rate_low_start_step`` print their totals over 24 and 18 pictures without a
verdict.

For every picture a case prints its type, its size against its own target
(the effective target of a P picture or the IDR target, as the model forms
them), the fractional QP that planned it (``qp6``, with its whole part and
its sixths) and the one it leaves, the mean offset of its rows from their
planned QPs to one decimal and the bucket level. It then prints the
fractional QP that each picture from the step on leaves (an ``s`` marks a
skip-only picture), the worst error of a picture from the fifth picture
after the step on and the error of the total over the 60 pictures, both
against RC_TARGET as the requirements take them, the longest run of pictures
after the step whose mean row offset lies beyond 1 QP, the step picture and
the picture after it, and the first skip-only picture from the step on. A
case fails when:

* the worst picture lies more than 15% from RC_TARGET or the total more
  than 5% from 60 targets, where the case is held to them,
* more than two pictures in a row after the step have a mean row offset
  beyond 1 QP,
* from the fifth picture after the step on, a picture moves the fractional
  QP by more than 6 sixths in the direction opposite to a move of more than
  6 sixths by the picture before it.

Skip-only pictures count like any other. A static porch codes far below its
target by design, so ``rate_porch_light_on`` is not held to the band or the
total. It fails instead when the step picture or the picture after it lies
more than 15% over RC_TARGET, when the step picture leaves the bucket above
its high mark, or when a skip-only picture follows the step.
``rate_scene_skip`` has a bucket small enough that the excess of the step
picture passes the high mark and that of the IDR picture does not. It fails
when no skip-only picture follows the step, when that picture moves the
fractional QP, or when the picture after it lies more than 15% from
RC_TARGET. ``rate_idr_period`` prints the fractional QP before and after each
IDR picture, and it fails when an IDR picture after the first moves it.
``rate_low_start_step`` prints BUCKET_LEVEL before the step picture and
fails when it is not above half the bucket, because the case would then not
test its condition. It also fails on every picture from the fifth after the
step on (pictures 13 to 17) that lies more than 15% from RC_TARGET, each
reported on its own.

Seeds 110 to 114 measure the 60-picture total on a pan whose pictures all
need their target. Their content (``detail_pan``) is a near-white random
texture over broad shading with noise 4, moved 7 pixels right in every
picture and 1 pixel down in every fourth, with luma 50 higher from picture
20 on. New content enters at the picture edges in every picture, so motion
search never predicts a whole picture. Every setting is at its reset value
except MODE (MMAP_EN and RC_EN set), RC_TARGET, a bucket of eight targets,
BUCKET_HIGH 80, QP 0 to 51 with a row step of 1, and the first QP,
SCENE_THRESHOLD and slice cap of the table above. Under the default
pre-analysis settings no picture of the pan is mostly still. The light step
is a full-frame illumination step and every picture needs its target, as in
the other pans, so these cases are held to the band as well as to the total.
Only content that codes below its target by design is exempt, the still
porch of ``rate_porch_light_on`` from both and the figure that crosses a
still scene in ``make rate-model`` from the band. ``rate_detail_pan_cap``
also fails when no picture is coded in more than one slice, because its cap
would then not be tested. A 64x32 case takes about 330,000 cycles and a
96x48 case about 700,000.

Seed 115 (``rate_low_start_step``) runs the same pan at 176x144, made with
generator seed 6, from a first QP of 20 at a target of 792 bytes (8 bytes a
MB), with a bucket of 6,336 bytes, BUCKET_HIGH 80, QP 0 to 51 with a row
step of 1, scene detection off and the default pre-analysis settings. It
codes 18 pictures and the light steps up at picture 8. A first QP this far
below the QP of the target fills the bucket with the IDR picture, and the
level is still above half the bucket when the light steps up, so the case
checks that the pull of the bucket keeps the pictures after a step in the
band while the bucket is more than half full. With this texture the model
keeps pictures 13 to 17 in the band, so a miss there comes from the bucket
and not from the content. The case takes about 920,000 cycles.

A 176x144 case takes about 3.6 million cycles, about a minute in the
simulator, which a Verilator build without optimization does not finish in
the time a run is given, so CI runs them in the simulator alone.
``rate_vga_pan`` takes about 16.7 million cycles and about four minutes in
the simulator. It is kept out of the seeds file to hold the time of CI, and
only ``make rate`` runs it, beside the other sixteen.

``make rate`` on the current RTL and model gave the figures below, and every
picture of every case matched the model, so the figures equal the model's.
The worst picture and the total are taken against the configured target, and
the run column gives the longest run of pictures after the step with a mean
row offset beyond 1 QP. Only ``rate_detail_pan_cap`` (at picture 57) moved
its fractional QP up and down by more than 1 QP in consecutive pictures.

.. list-table::
   :header-rows: 1
   :widths: 24 22 14 8 32

   * - Case
     - Worst picture from the fifth after the step
     - Total
     - Run
     - Fractional QP after the pictures from the step on
   * - ``rate_pan_noise4``
     - +18.71% (picture 35)
     - +1.13%
     - 1
     - 168 174 167 162 161 162 160 160 160 159 159 161 159 159 159 159 159
       161 160 159 160 159 159 161 160 160 160 161 160 160
   * - ``rate_pan_noise8``
     - +8.86% (picture 35)
     - +0.07%
     - 1
     - 187 177 175 173 175 175 175 175 175 175 175 176 176 175 176 176 176
       177 177 177 177 177 177 179 177 178 177 178 178 178
   * - ``rate_lavfi_pan``
     - -11.12% (picture 42)
     - +3.81%
     - 2
     - 173 185 191 190 186 185 183 182 182 180 180 178 177 173 171 171 169
       171 173 168 165 163 164 164 165 160 159 160 159 157
   * - ``rate_porch_light``
     - -9.85% (picture 51)
     - +2.17%
     - 0
     - 163 170 166 163 163 162 161 161 161 161 161 161 161 161 161 161 161
       161 162 161 160 161 161 160 160 161 160 161 161 161
   * - ``rate_light_off``
     - -9.71% (picture 52)
     - +2.50%
     - 1
     - 161 174 169 166 166 165 165 163 164 164 165 164 163 165 164 163 163
       165 163 163 164 165 164 163 163 163 163 164 164 164
   * - ``rate_vga_pan`` (640x480, 24 pictures, step at picture 12)
     - -6.23% (picture 18)
     - +6.88% (not held over 24 pictures)
     - 2
     - 167 185 178 173 171 169 168 166 166 165 165 165
   * - ``rate_texture``
     - -4.70% (picture 40)
     - -0.06%
     - 0
     - 193 197 201 201 201 199 199 199 199 200 200 201 199 199 197 197 199
       198 199 198 198 199 198 198 198 198 198 197 199 198
   * - ``rate_porch_light_on``
     - (not held)
     - (not held)
     - 0
     - 180 in all 40 pictures
   * - ``rate_scene_skip``
     - +26.28% (picture 47)
     - +0.17%
     - 1
     - 168 168s 174 167 164 164 161 160 159 159 159 161 159 158 159 159 159
       160 160 159 159 159 161 161 160 160 160 159 159 159
   * - ``rate_idr_period`` (step at picture 40)
     - -12.28% (picture 50)
     - +3.24%
     - 1
     - 164 173 167 163 162 160 161 161 160 159 160 159 159 162 160 159 161
       160 161 159
   * - ``rate_right_detail``
     - +16.40% (picture 47)
     - +1.29%
     - 0
     - 170 171 167 164 164 165 163 162 163 162 163 165 163 163 162 163 162
       164 164 163 164 162 163 166 165 163 163 163 163 163
   * - ``rate_detail_pan`` (step at picture 20)
     - -93.75% (picture 27)
     - +10.07%
     - 0
     - 223 218 217 212 215 216 224 224s 232 232s 234 232 233 231 230 232 223
       220 222 216 220 223 226 223 221 221 226 229 232 222 218 217 214 220
       228 229 232 232 232 233
   * - ``rate_detail_pan_qp37``
     - +88.12% (picture 59)
     - +4.14%
     - 0
     - 222 214 212 211 214 214 217 221 224 219 226 230 233 229 227 229 229
       229 229 226 221 220 217 223 220 225 224 223 227 230 230 227 224 224
       229 222 219 215 212 221
   * - ``rate_detail_pan_large``
     - +191.94% (picture 56)
     - +9.43%
     - 0
     - 225 225s 228 214 211 206 203 203 203 197 194 189 192 188 190 187 197
       192 199 198 203 193 191 197 193 190 186 183 192 194 194 187 185 188
       193 197 213 213s 227 227s
   * - ``rate_detail_pan_large_qp37``
     - +50.00% (picture 48)
     - +1.39%
     - 0
     - 228 219 224 212 208 203 200 194 195 200 192 189 191 195 192 197 200
       193 195 196 198 201 194 192 193 194 199 201 211 207 207 200 195 195
       199 206 200 197 192 197
   * - ``rate_detail_pan_cap``
     - +103.61% (picture 38)
     - +10.31%
     - 0
     - 230s 230 219 214 209 206 203 201 200 194 191 188 188 188 188 187 193
       189 203 207 215 211 222 222s 222 218 211 206 208 208 209 212 203 200
       203 203 213 200 198 206
   * - ``rate_low_start_step`` (176x144, 18 pictures, step at picture 8)
     - +8.71% (picture 13)
     - +100.36% (not held over 18 pictures)
     - 2
     - 248 248s 244 244s 235 230 226 224 222 220

In ``rate_porch_light_on`` the porch codes 11 bytes a picture at a
fractional QP of 180, and its rows stay at their plan because the MBs
counted at each decision are mostly still. The step picture is 1,354 bytes
against a target of 700 (+93.4%) with a mean row offset of +3.9, leaves the
bucket at 654 of 5,600 bytes, and is followed by a picture of 11 bytes and
no skip-only picture, so the case fails on the step picture alone. In
``rate_scene_skip`` the step picture (1,500 bytes) takes the bucket past its
high mark, picture 31 is skip-only and leaves the fractional QP at 168, and
picture 32 is 710 bytes (+1.4%), as the design review asks. The case fails
on the band at picture 47, as ``rate_pan_noise4`` does on the same content.
In ``rate_idr_period`` the IDR picture 30 is 1,515 bytes against an IDR
target of 1,050 and leaves the fractional QP at 168, as it found it, and the
total lies within 5%. ``rate_pan_noise8``, ``rate_lavfi_pan``,
``rate_porch_light``, ``rate_light_off``, ``rate_vga_pan``,
``rate_texture``, ``rate_idr_period`` and ``rate_low_start_step`` pass.
``rate_pan_noise4``, ``rate_scene_skip`` and ``rate_right_detail`` miss the
picture band as the model does (see the rate figures in the encoder model's
document). The runs used RC_IDR at 6.

In ``rate_low_start_step`` the IDR picture is 13,252 bytes at QP 20 against
an IDR target of 1,188 and fills the bucket (6,336 bytes), picture 1 is
4,446 bytes at QP 20, and skip-only pictures 2, 4 and 6 follow.
BUCKET_LEVEL is 4,698 bytes before the step, above half the bucket (3,168).
The step picture is 2,470 bytes and fills the bucket again, and pictures 9
and 11 are skip-only. Pictures 13 to 17 are 861, 751, 766, 764 and 754 bytes
(worst +8.71% at picture 13), all within the band, while the fractional QP
falls from 235 to 220 and the bucket holds about 4,500 bytes. The longest
run of mean row offsets beyond 1 QP is two pictures (12 and 13).

The five detailed pans miss the band, and three of them the total, as the
model does on the same content. ``rate_detail_pan`` ends 10.07% above 60
targets, ``rate_detail_pan_large`` 9.43% and ``rate_detail_pan_cap`` 10.31%,
while ``rate_detail_pan_qp37`` (+4.14%) and ``rate_detail_pan_large_qp37``
(+1.39%) meet the total. The pans from QP 30 climb over the target in their
first pictures (the IDR picture of ``rate_detail_pan`` is 746 bytes against
an IDR target of 240, and pictures 1 and 2 are 186 and 237 bytes against
155). The bucket pays the excess back by at most a 32nd of the target a
picture (5 bytes at 64x32 and 11 at 96x48), so the level rises to the high
mark and stays near it, and every picture that takes it past the mark is
followed by a skip-only picture of 10 or 11 bytes. ``rate_detail_pan`` codes
skip-only pictures 8, 10, 12, 14, 16, 27 and 29 and ends with 967 of 1,280
bytes in the bucket, ``rate_detail_pan_large`` codes pictures 21, 57 and 59
and ends with 2,037 of 2,880, and ``rate_detail_pan_cap`` codes pictures 14,
16, 18, 20 and 43 and ends with 2,229 of 2,880. The worst picture of
``rate_detail_pan`` is skip-only picture 27 (-93.75%). The pans from QP 37
overshoot less. Their buckets empty by picture 3 (64x32) and by picture 8
(96x48), they code no skip-only picture, and they end with 448 and 424 bytes
in the bucket. In every detailed pan the pictures of 8 and 18 MBs also swing
beyond the band with their content, before the step as well as after it, up
to +191.94% (picture 56 of ``rate_detail_pan_large``, 1,051 bytes against
360). ``rate_detail_pan_cap`` also fails on its fractional QP, which moves
up by 10 sixths at picture 56 and down by 13 at picture 57. Its IDR picture
is coded in three slices and pictures 1 and 13 in two, and no slice exceeds
the cap of 800 bytes. ``make test`` reports the five cases as known
failures. ``make rate-model`` runs the same content at both sizes from QP 30
and 37, and in two more textures from QP 30, with scene detection on and
off, and its totals lie between +1.40% and +10.32% (section Rate figures of
the encoder model's document).

Seed 44 (``rate_cap_rows``) measures no target. It codes five pictures of the
porch with the light switched off from picture 2, at a target of 3,000 bytes
and a slice cap of 1,000 with the other settings of the rate cases, so that the
cap replays the first and the last MB of a row. The trailer of the closed slice and the header of the new one then
fall on either side of the decision of a row QP (Rate control document,
section Row QP), and the row table of the next picture is taken from a
picture of several slices. Reads take 20 to 150 cycles and the memory refuses
a write address or beat in 30% of cycles, so the replays, row ends and row QP
requests meet at other cycles than with an ideal memory. Every picture is
compared with the model, and the case fails when the model's cap replays no
longer include both kinds of MB. It takes about 350,000 cycles and runs in
the simulator alone, like the other rate cases, and ``make rate`` does not
run it. In ``make test-top`` the RTL matches
the model in all five pictures, with replays of MBs 44 and 33 (first of a row)
and 76 and 32 (last of a row).

Bus fault cases
~~~~~~~~~~~~~~~

The cases of bus faults and recovery are in ``tb_top_fault``. Each clears
its injected errors when the faulty job completes, checks the status, the
capture in BUS_ERR_ADDR and BUS_ERR_INFO and the type of the next two
pictures, and compares every picture with the model.

.. list-table::
   :header-rows: 1
   :widths: 6 12 48 34

   * - Seed
     - Case
     - Stimulus
     - Checks beyond the above
   * - 60
     - ``recon_write_error``
     - 64x64 with the motion map, SLVERR on every write of luma rows 28 to
       31 of the reconstruction of a P picture, later on chroma rows 12 to
       15 of another
     - WRITE_ERROR, a failed burst seen, an IDR and a P picture next
   * - 61
     - ``mmap_write_error``
     - SLVERR on the motion map beat of MB row 1 of a P picture
     - WRITE_ERROR, an IDR and a P picture next
   * - 62
     - ``ring_write_error``
     - 176x144 at QP 20, SLVERR once and then on every write of the ring
       beat 32 bytes into a P picture
     - OK after the retry, then RING_ERROR before the last MB, an IDR
       picture next
   * - 63
     - ``ref_read_error``
     - 64x128, reads of reference luma rows 120 and 121 fail in a P picture
       and rows 0 and 1 in the IDR picture after it, later reads of
       reference chroma row 60 in another P picture and row 28 in the IDR
       picture after it
     - READ_ERROR with MB rows 5 to 7 as P_Skip fillers (S1, then S2 marks),
       an IDR picture next. In the IDR picture READ_ERROR without fillers,
       MB rows 0 to 2 (luma) or 1 to 6 (chroma) left out of pre-analysis by
       the model, the decoded frame equal to the reconstruction, and P
       pictures next
   * - 64
     - ``src_read_error_idr``
     - 64x96, source luma rows 20 to 23 and chroma rows 40 and 41 fail in the
       first IDR picture, reference luma rows 90 and 91 in a forced IDR
       picture
     - READ_ERROR with 8 I16x16 fillers, then READ_ERROR without fillers and
       MB rows 3 to 5 left out of pre-analysis, P pictures next
   * - 65
     - ``abort_cap``
     - the content of ``cap_sweep``, a P picture aborted at a time found by
       bisection so that the abort lands between the commits of MBs 3 and
       12, then under caps 0 to 4 bytes above the closing slice
     - the closing slice 1 to 4 bytes below the cap with MB 3 in slice 0, no
       slice over the cap (R-5)
   * - 66
     - ``fault_rc``
     - 64x64, ten pictures with rate control on (target 400 bytes, QP 10 to
       44), failed reference rows in picture 3, a failed reconstruction
       write in picture 6 and a failed source row in picture 8
     - IDR pictures 4 and 7, a picture QP that moves, BUCKET_LEVEL equal to
       the model
   * - 67
     - ``ring_error_rc``
     - 176x144 with rate control on (target 900 bytes), a ring beat 32
       bytes into picture 2 fails on every write
     - RING_ERROR before the last MB, BUCKET_LEVEL and the job's QP in
       STATE kept as the model gives them, an IDR picture next
   * - 68
     - ``read_error_edges``
     - 100x70 with SRC_STRIDE 144, SLVERR on every source beat that starts
       right of the width and on the luma rows below the picture, then a
       DECERR on the last source chroma row of a P picture
     - OK with no error captured, then READ_ERROR with MB row 4 as fillers,
       DECERR captured, P pictures next
   * - 69
     - ``abort_read_error``
     - 64x128, failed source rows of MB row 1 and failed reference luma rows
       120 and 121 in a P picture aborted 3,000 to 6,000 cycles after it
       starts
     - ABORTED, CPL_FILLERS holding the committed fillers of the reads and
       those of the close, an IDR picture next
   * - 70
     - ``read_error_replay``
     - 64x64 noise IDR picture at QP 0 with a cap of 800 and the source rows
       of MB row 1 failed
     - READ_ERROR with 4 fillers across cap and I_PCM replays, P pictures
       next

The runs that fail are listed in :doc:`known_issues` with the unit that the
failure points to.

Motion-map history cases
~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``tb_top_hist`` (seeds 71 to 79) check the motion-map history of
:doc:`interface` (section Motion-map history) across pictures. Every picture
is compared with the model as in every other case, its bytes, its
reconstruction and its whole map included. Beside the model, the case keeps
its own account of the history rules and checks them without the model:

- After every job, STATE.MMAP_HIST and MMAP_PREV against the rules, and
  whether each picture has history against the picture that the case meant
  to show. The model's history flag of every committed MB must agree with
  the rules.
- Every map byte against the map that the stream's previous picture left at
  MMAP_PREV. With history no level rises by more than LEVEL_STEP. A
  committed MB's ROI bit equals the mask, and its skip bit equals its kind
  in the stream. An MB after the last committed MB of an early close holds
  its old level with history and 0 without, the moving bit clear, the ROI
  bit of the picture and the skip bit of a P picture.
- Probes. A probe picture renews one MB column (column 1 on the main stream,
  2 on the preview) with black and white noise, which no vector explains and
  whose SAD holds the level at its top of 31. A probe MB with history rises
  by exactly LEVEL_STEP from its old level, and without history it reaches
  31. A still picture before each probe brings the column's level down, so
  the two outcomes differ.

The scene is a value-noise texture at QP 28 with noise renewed in every
picture, unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 14 46 34

   * - Seed
     - Case
     - Stimulus
     - Checks beyond the above
   * - 71
     - ``hist_buffers``
     - 64x64, an IDR picture and six P pictures with the map updated in
       place, then seven with MMAP_BASE moved between two buffers before
       every picture and LEVEL_STEP 3
     - history in every P picture after the first, probes rising by 2 and
       then by 3
   * - 72
     - ``hist_rules``
     - 64x64, each rule that takes the history away followed by pictures
       that have it again: the first P picture, a size change to 64x48 (an
       IDR picture that is not analysed) and a P picture with MB column 3
       brightened by 16 levels, a P picture with MMAP_EN clear and the
       picture after it, a map base one row past the last map (overlapping
       it), then a base right below the last map (disjoint)
     - no history in the first P picture, the IDR picture after the size
       change and the P picture after it, the picture after MMAP_EN is set
       again and the first picture on the overlapping map, history in the
       rest. NOISE_FLOOR is FLOOR_MAX after the IDR picture. The brightened
       column of the P picture after it is not moving and has a SAD level
       above the cold threshold of a floor of 64, which shows that the cold
       threshold came from FLOOR_MAX
   * - 73
     - ``hist_write_error``
     - 64x64, SLVERR on the map beat of MB row 1 in a P probe picture
     - WRITE_ERROR with history in that picture, the client and address
       captured, MMAP_HIST clear after it, an IDR probe picture next that is
       analysed without history, history from the picture after it
   * - 74
     - ``hist_read_error``
     - 64x96, SLVERR on every read of map row 2 at MMAP_PREV in a P probe
       picture (``u_host.fail_map_rows``)
     - READ_ERROR, BUS_ERR_INFO with client 3 and the row's address, no
       filler, map row 2 decided without history and the other rows with
       it, MMAP_HIST set, a P picture next that has history everywhere
   * - 75
     - ``hist_cap_replay``
     - 64x64 at QP 12 with a cap of 800 and the map updated in place, a
       moving textured square and probes, seven pictures at 1-cycle reads
       and again after RESET_STATE at reads of 100 to 150 cycles with 10%
       read gaps, 20% write backpressure and write responses after up to
       40 cycles
     - cap replays in the P pictures with history, at least one slice that
       starts after the first MB of a row, so that the replay goes back
       behind the map row that the search had reached (4 MBs are in
       flight), bytes and maps equal between the two passes
   * - 76
     - ``hist_streams``
     - main 64x64 with its map updated in place and preview 64x32 with two
       map buffers in turn, one job of each queued together for seven
       rounds, the probes of the two streams in different columns and
       pictures
     - each stream's STATE.MMAP_HIST, MMAP_PREV and levels against its own
       previous map
   * - 77
     - ``hist_door``
     - 96x64, three still pictures, then a 28x40 figure of vertical stripes
       (values 80 and 160, period 8) that walks in from the left 10 pixels a
       picture for four pictures and stands at (34, 16) for ten, moving by
       one pixel in every picture (DR-12)
     - in every picture in which the figure moves, at least 95% of the MBs
       that it covers moving. A standing MB's SAD (about 17 to 19 levels)
       lies below the level threshold that a level rising by 2 a picture
       would reach within five pictures, so an MB whose level rose while
       the figure stands would drop out
   * - 78
     - ``hist_abort``
     - 64x128 with ROI on every other MB column, a textured square in MB
       rows 5 to 7, a P picture aborted a third of a picture's run time
       after it starts under a shifted ROI mask, then the IDR probe picture
       after it, also aborted, then an IDR and a P probe picture (DR-16)
     - ABORTED with MBs left for the early close in both, the early-close
       bytes of a P and of an IDR picture with history, history in the
       pictures after each abort
   * - 79
     - ``hist_ring_full``
     - 64x64 with ROI on every other MB column and a 2 KB ring that the host
       holds, a P picture at QP 0 with black and white noise over MB rows 0
       and 1 above the square that moved there (DR-16)
     - RING_FULL, the early-close bytes with history, the IDR probe picture
       after it with history

Content and parameter limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases take seeds 80 to 89 and run pictures whose content, size or job
parameters lie at the specification's limits. Each picture after such a
limit is checked like any other, so a case also shows that the stream goes
on. The large pictures take their sources from 1 MB slots of their own.
Rate control follows the rules of :doc:`units/rc` in both the RTL and the
model, and the rate cases compare the two, with BUCKET_LEVEL read after
every picture and compared with the model's level.

.. list-table::
   :header-rows: 1
   :widths: 6 12 48 34

   * - Seed
     - Case
     - Stimulus
     - Checks beyond the above
   * - 80
     - ``zero``
     - 96x64 pictures with every byte 0, an IDR and a P picture at QP 0,
       a forced IDR and a P picture at QP 51, then a textured P picture at
       QP 26
     - the picture types, and the levels coded with escapes in the log
   * - 81
     - ``flare``
     - 96x64 night-mode pictures (grey, dim texture, noise) with a lamp
       halo whose core saturates a fifth of the luma, an IDR picture, a
       grown flare and a picture of 255 everywhere as P pictures, all at
       QP 0 and again at QP 51 from a forced IDR picture, then a textured
       P picture
     - as ``zero``
   * - 82
     - ``extremes``
     - 96x64 with a slice cap of 1,000, an all-zero IDR picture at QP 0,
       then P pictures of 255, 0, 255 and 0 at QP 0, 0, 51 and 51, a flare
       at QP 0 and a textured picture
     - as ``zero``
   * - 83
     - ``reject``
     - main and preview 64x32 with motion map, a main IDR picture, then 67
       submissions of each stream that each break one check of
       :doc:`interface` (section
       Job life cycle): sizes on both sides of every limit, QP and QP
       limits, each misaligned address and stride, strides below the width
       and the coded width, each pair of written buffers and each written
       buffer against each source plane overlapping by one beat, rings one
       beat below their minimum and caps below 800, BUCKET_HIGH, and two
       faults at once. Near misses (adjacent buffers, buffers ignored while
       their enable is clear, overlapping source planes, a ring past the top
       of the address space, the largest size, the smallest rings) break only
       BUCKET_HIGH. Meanwhile two pictures of the other stream are kept in
       flight, with 0 to 600 cycles between submissions. With ENABLE clear
       the queue is filled
       with preview jobs, and main and preview jobs are submitted to it.
       Then two main P pictures, the second at QP 51 with both QP limits 51
       and BUCKET_HIGH 100
     - every code in SUBMIT_STATUS, equal to the model's submission check,
       JOB_ID kept, IRQ_STATUS.REJECT set and cleared, REJ_QUEUE_FULL on
       the full queue, STATE of the refused stream unchanged, the main
       pictures after as P pictures, every picture of the other stream OK
       and compared with the model
   * - 84
     - ``vga``
     - preview 640x480, an IDR and two P pictures of a panning texture with a
       moving square and noise at QP 28, FLOOR_MAX 512, motion map on
     - prints ``TB_METRIC: 640x480_cycles=N``
   * - 85
     - ``strip``
     - main 2560x64, as ``vga`` with a slice cap of 1,500
     - prints ``TB_METRIC: 2560x64_cycles=N``
   * - 86
     - ``rc_cap``
     - 176x144 with rate control on (target 3,000 bytes, bucket 12,000, QP
       limits 10 and 44, row step 2) and a slice cap of 800, an IDR and five
       P pictures of a noisy pan from QP 20
     - every slice NAL unit, found again in the bytes, at most 800 bytes
       with its start code, their count equal to CPL_SLICES, at least two
       pictures with more than one slice, prints
       ``TB_METRIC: rc_cap_largest_slice=N`` and ``rc_cap_slices=N``
   * - 87
     - ``rc_skip``
     - 64x64 noisy pan with rate control on (target 60 bytes, bucket 600,
       BUCKET_HIGH 50, QP limits 20 and 51, row step 2), ten pictures from
       QP 30
     - BUCKET_LEVEL at RC_BUCKET at least once, a skip-only picture
       (PIC_TYPE 2) only after a P picture whose STATE has SKIP_NEXT, at
       least one of them, every MB of it P_Skip and none asking for another,
       prints ``TB_METRIC: rc_skip_only_pictures=N``
   * - 88
     - ``rc_scene``
     - 96x64 ``illumination_step`` pictures of the content generator (eight,
       brighter from picture 4) with rate control on (target 250 bytes,
       bucket 5,000, QP limits 10 and 51, row step 1), with SCENE_THRESHOLD
       2,000, then after RESET_STATE with SCENE_THRESHOLD 0
     - with the threshold, the whole QP of STATE.QP6 after the step picture
       equal to that before it (the reference is held); without it, that QP
       raised by the picture after the step; and that QP after that picture
       lower with the threshold than without, prints ``TB_METRIC:
       rc_scene_qp_after_step=N`` and
       ``rc_scene_qp_after_step_without_threshold=N``
   * - 89
     - ``rc_pcm_skip``
     - 128x176 ``pcm_skip_coded`` pictures of the content generator with
       rate control on (target 7,000 bytes, bucket 1,000,000, row step 7,
       QP limits 0 and 51) and the motion map on, a bright still IDR picture
       at QP 22, then a P picture with binary noise in MB rows 0 and 10, one
       changed MB at the end of MB row 2 and one at the start of MB row 10
     - an I_PCM MB below a P_Skip MB whose QP is 16 or more and differs from
       both the row QP that the model gives the I_PCM MB's row and the
       predicted QP of the I_PCM MB in the stream (R-4), prints
       ``TB_METRIC: rc_pcm_skip_mbs=N``. Seed 89 gives seven such MBs at QP
       19 below P_Skip MBs at QP 27 (``make test-top``). A copy of the model
       that deblocked them with QP 19 instead of 0, run once outside the
       make targets and not kept, changed 50 luma samples of the
       reconstruction

All of these cases run in ``make test-top``. The longest, ``vga``, takes
2,025,093 cycles and 61 to 90 seconds in the simulator, and ``strip`` takes
1,102,307 cycles and 44 to 55 seconds (``make test-top``, cases ``vga`` and
``strip``).

Rate control faults and corners
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``tb_top_rcfault`` (seeds 90 to 95) put the row loop of
:doc:`units/rc` where its decision point meets a picture edge, a slice cap
replay or an early close. Every picture is compared with the model and
decoded by ffmpeg as in every other case. Rate control runs with the
settings of the rate cases (a first QP of 30, a bucket of eight targets,
BUCKET_HIGH 80, SCENE_THRESHOLD 2000, QP 10 to 45, a row step of 1 and still
detection off) and with the motion map on. Reads take 20 to 150 cycles and
the memory refuses a write address or beat in 30% of cycles, so that
decisions, row QP requests and commits meet at other cycles than with an
ideal memory. Each picture's line in the log
gives the model's picture QP and row QPs. The decision MB of a row lies
seven MBs before the first MB of the row that it decides, so a picture 4 to
6 MBs wide decides each row two rows up, and rows 0 and 1 take their
planned QP.

.. list-table::
   :header-rows: 1
   :widths: 6 16 46 32

   * - Seed
     - Case
     - Stimulus
     - Checks beyond the above
   * - 90
     - ``rate_narrow``
     - ``pan_step`` pictures of the content generator, target 500 bytes: ten
       at 64x160 (decision MB in column 1 two rows up), then six at 96x112
       (the last MB of the row two up) and six at 112x96 (the first MB of
       the row above), each size after a change of size
     - the first picture of each size is IDR
   * - 91
     - ``rate_cap_decision``
     - twelve ``pan_step`` pictures with noise 8 at 176x144 (target 6,000
       bytes) and twelve at 64x160 (target 3,000 bytes), SLICE_CAP swept over
       800, 850, 900 and 950 from picture to picture
     - at each size the model replays at least one decision MB (column 4,
       or column 1 at 64x160, of a row that decides another) for the cap,
       and the case prints the replays
   * - 92
     - ``rate_abort_row``
     - ``pan_step`` at 176x144 (target 2,000 bytes) and at 64x160 (target
       3,000 bytes), four P pictures at each size aborted at times aimed two
       columns before and after the decision MB of a random row, each
       followed by two pictures
     - at each size at least one abort lands inside a row, the picture after
       an abort is IDR and the next one P
   * - 93
     - ``rate_ring_row``
     - ``pan_step`` at 176x144 (target 2,000 bytes) and at 64x160 (target
       3,000 bytes), SLICE_CAP 800, then a P picture whose ring room is held
       by RING_RDPTR at 864 bytes and a third of the target, and again with
       an eighth of the target more (up to four times) until the ring runs
       out inside a row
     - at each size RING_FULL inside a row, the picture after it IDR and the
       next one P
   * - 94
     - ``rate_interleave``
     - eight ``pan_step`` pictures on the main stream at 176x144 (target
       1,500 bytes, IDR_PERIOD 5) and eight ``illumination_step`` pictures on
       the preview at 64x96 (target 400 bytes, row step 2), queued
       alternately, two of each stream in the queue
     - both streams equal the model with their own rate state
   * - 95
     - ``rate_idr_ratio``
     - seven ``random_noise`` pictures at 640x32 (two MB rows), target
       1,400 bytes, a row step of 6, IDR_PERIOD 3 and IDR_RATIO 63, so that
       the first IDR picture codes near its target on a flat table whose
       entries pass 65,535 bits, and the P pictures fill the bucket and are
       followed by skip-only pictures, then after RESET_STATE seven more at
       IDR_RATIO 4
     - every picture equal to the model

All six cases equal the model on the rate control of the new rules and
decode in ffmpeg, each run alone in the simulator (``make test-top``, seeds
90 to 95). Case 91 replays 9 decision MBs at 176x144 and 6 at 64x160, case
92 lands four aborts inside a row at 176x144 and two at 64x160, and case 93
runs the ring out after column 4 at 176x144 and column 0 at 64x160. They
take 490,000 to 1,500,000 cycles each and are marked ``sim-only``, so
Verilator does not run them and ``make coverage`` does not count them.

Early closes, the ring start and 128 MB rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``tb_top_close`` (seeds 96 to 102) close pictures early by
JOB_ABORT and by ring exhaustion, also under read latency and around the
hand-over between two jobs, run a ring of the least legal size through
several wraps, and code pictures of 128 MB rows. Each early close must start
a slice at the first MB not committed, which in a P picture is one slice
that holds the rest of the picture, and the stream's next picture must be
IDR and decode like any other. Every picture is compared with the model and
decoded by ffmpeg as in every other case, early-closed pictures included.

An abort is aimed at a number of committed MBs by bisection of its time. The
time is a share of the run time of the picture before it, counted from
STATUS.BUSY, and each try starts with RESET_STATE and the same IDR and P
pictures, so that every try codes from the same reference. A try that misses
is checked like any other picture, and the case fails when no try of six
lands. The abort at a cap replay instead follows the first burst address of
the picture's source luma plane that is read a second time, which happens
only when the pipeline refills after a replay. The model must then replay the
MB of the close for the cap.

Seeds 100 and 102 answer each read burst after a latency drawn from 4 cycles
up to a top that is drawn once per run from 40 to 150, and each write burst
after 2 cycles. Seed 101 answers every read after 4 cycles. An abort in these
cases may find its job queued, running or already complete, so the outcome
is taken from ABORT_STATUS. A result of 1 must end in ABORTED_QUEUED without
a read of the source, and a result of 2 in ABORTED or OK. A result of 0 is
accepted only when ``irq`` has risen for the job's completion since its
JOB_SUBMIT write.

The completion of a job aborted in these cases must be seen within 4,000
cycles plus 1,000 per MB of the picture after the JOB_ABORT write, which is
12,000 cycles at 64x32, or after the IDR picture's completion in
``close_handover`` when that comes later. This holds the drain of 16 reads of 150 cycles, the
reference reads of the close (24 beats per MB) and the deblocking filter's
400 cycles per MB. A ring close is not seen at the ports, so its bound counts
from the JOB_SUBMIT write and adds 3,000 cycles and 980 per MB for the
picture. A late completion fails with the job, the cycle of the event and
the bus traffic since it, and it ends the run, because every later job
would wait behind the hung one.

In ``close_handover`` the abort is aimed at an offset from the cycle in which
``irq`` rises for the IDR picture's completion. A first pair without abort
gives the time from the IDR picture's JOB_SUBMIT write to that cycle, and
every try takes the time that it saw as the aim of the next. The completion
FIFO is left unread until the abort, so that the interrupt service does not
hold the APB bus in the cycles aimed at. The case fails when an offset from
-16 to 16 is not reached in 41 tries, or when no try finds the P picture
running.

The host cannot ask for a skip-only picture, so ``close_ring_latency``
reaches one through rate control. With a bucket of 600 bytes, a target of 60
and BUCKET_HIGH 50, the bucket passes its high mark after every P picture.

.. list-table::
   :header-rows: 1
   :widths: 6 16 46 32

   * - Seed
     - Case
     - Stimulus
     - Checks beyond the above
   * - 96
     - ``rows_128``
     - flat grey with noise of amplitude 2 at QP 51, one 64x2048 picture on
       the main stream with the motion map on and one 64x2034 picture on the
       preview stream, both submitted at once
     - OK in about 143,000 cycles each, ``level_idc`` 31, and a watchdog
       bound of 20,000 cycles plus 1,000 per MB, so that a hang fails at
       532,000 cycles
   * - 97
     - ``ring_start_wrap``
     - twelve 64x32 pictures at QP 10 with a cap of 800 through a ring of
       1,856 bytes, the least legal size, after a submission with 16 bytes
       less is rejected with REJ_RING
     - CPL_RING_START equal to RING_WRPTR before the picture without its
       wrap bit, and to the model, and at least two wraps (the offset wraps
       three times)
   * - 98
     - ``close_abort``
     - 96x48 texture at QP 26: a P picture aborted with 1 to 5 MBs
       committed, one with 7 to 11 and a forced IDR picture with 7 to 11,
       each after an IDR and a P picture. Then with a cap of 800 and noise
       over MB row 0 at QP 20, a P picture aborted at its first cap replay
     - the decoded frame equal to the reconstruction for every close,
       the close after MB 3 and MB 7 of the P pictures and MB 8 of the IDR
       picture, one try with no MB committed, and the close at the cap
       replay of MB 2 with no slice open
   * - 99
     - ``close_ring``
     - 96x48 at QP 20 with a cap of 800, an IDR and a P picture, then a P
       picture with noise over MB row 0 and later a forced IDR picture of
       texture, each started with RING_RDPTR held so that the free space is
       exactly the room of the start check (864 and 968 bytes)
     - RING_FULL inside the picture (after MB 2 of the P picture and MB 12
       of the IDR picture), the decoded frame equal to the reconstruction
   * - 100, 2100
     - ``close_latency``
     - 64x32 with the motion map on and a 256 KB ring, ten rounds of an IDR
       picture of a textured square over a texture at QP 10 and a P picture
       of it moved 3 pixels right and 1 down with noise of amplitude 10 at
       QP 4 to 14, aborted 300 to 6,000 cycles after its JOB_SUBMIT write.
       Alternate rounds have a cap of 800 and no cap
     - the outcome that ABORT_STATUS gives, the completion within its bound,
       at least one P picture closed early
   * - 101
     - ``close_handover``
     - 64x32 at QP 30, RESET_STATE and then an IDR and a P picture of the
       same texture submitted together, the P picture aborted in each cycle
       from 16 before to 16 after the cycle in which ``irq`` rises for the
       IDR picture's completion
     - ABORT_STATUS 1 or 2 and the outcome it gives, the completion within
       its bound, every offset reached, at least one abort of the running P
       picture
   * - 102
     - ``close_ring_latency``
     - 160x32 with a cap of 800 and a 16 KB ring, twelve rounds of an IDR
       picture at QP 10 and a P picture moved as in ``close_latency`` with
       noise of amplitude 40 at QP 4 to 14, started with RING_RDPTR held so
       that the free space is 864 to 1,400 bytes. Then 64x32 with rate
       control, six rounds of an IDR picture, a P picture and a skip-only
       picture aborted 50 to 700 cycles (even rounds) or 700 to 2,000 cycles
       after its JOB_SUBMIT write
     - RING_FULL inside every P picture, SKIP_NEXT after every P picture
       that fills the bucket, a skip-only picture next, the completion
       within its bound, at least one skip-only picture closed early

Cases 96 to 102 pass on this version of the RTL in the simulator, and so do
the existing cases that close a picture early (seeds 7, 19 to 22, 60 to 70,
78, 79, 92 and 93). Cases 100 and 102 also pass on seeds 1100, 2100, 3100,
1102 and 2102, and ``make test`` runs ``close_latency`` on seeds 100 and 2100
as well, whose draws abort running P pictures in different rounds. The
closes of case 100 completed 1,278 to 2,846 cycles after the abort. The Verilator build without optimization
took 140 to 150 seconds for cases 96 and 98 and under 40 for cases 97 and 99
with three runs at once, and up to 430 seconds for cases 96 and 98 on a
machine loaded five times over, inside the ten minutes a run is given, so
none is marked ``sim-only``.

Coverage
--------

Every Verilator build of ``make test`` counts line and branch coverage of the
RTL and the hits of every cover point, and the built binary runs on every
seed of its testbench. Each run writes ``coverage.dat`` into its own run
folder. The testbench code carries no line or branch point
(``dv/coverage.vlt``). ``make coverage`` merges the files of the last ``make
test`` with ``verilator_coverage`` and keeps the points of the files in
``rtl``. The counts of every instance and parameter set of a source point are
added together, so a point is covered when any testbench reaches it. The
exclusions are removed, and the figures are given for each unit (a folder of
``rtl``) and for the whole RTL.

The points are those of Verilator. A line point is a block of statements that
runs as a whole, including each item of a ``case``, and a branch point is one
arm of an ``if`` or of a conditional operator. Continuous assignments carry no
point unless they contain a conditional operator. Toggle, expression and state
machine coverage are not collected.

Verilator counts a point after its last statement, so an arm that ends in
``return`` is never counted, even when it runs. Such points count as missed,
and the list of misses marks them. The counts of combinational blocks tell
only that the block was evaluated, because Verilator may split a block and
evaluate a constant part once at the start.

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - Figure
     - Target
     - Known-issue name
   * - Line coverage of the RTL
     - 90%
     - ``coverage.line``
   * - Branch coverage of the RTL
     - 90%
     - ``coverage.branch``
   * - Line coverage of unit ``UNIT``
     - 90%
     - ``coverage.line.UNIT``
   * - Branch coverage of unit ``UNIT``
     - 90%
     - ``coverage.branch.UNIT``
   * - Cover points: the bins of the covergroup of ``tb_top`` and the cover
       properties of the bound checkers
     - every one hit
     - ``coverage.cover``

The target fails when a figure misses its target and its name is not listed in
``dv/known_issues.txt``, read as the test runner reads it. A listed miss is
printed with its reason. The target also fails when coverage data is missing:
a testbench seed with no Verilator run in the last ``make test``, a run that
passed without writing its file, a file that is not Verilator coverage data,
or no covergroup in the data. Verilator writes the file only when the run
ends by ``$finish``, so a failed run has none. A failed run that is listed as
a known issue is reported as left out, and any other failed run fails the
target. A testbench without a ``dut`` file holds no RTL, and its runs are
left out.

Exclusions
~~~~~~~~~~

Only a point that cannot be reached by design is excluded, and each one is
listed in ``dv/coverage_waivers.txt`` with its reason. A line gives the file,
text found on the excluded line (quoted), the point kind (``line``,
``branch``, or a kind with Verilator's point name such as ``branch.else``) and
the reason. An exclusion that matches no point, or a point that a run reaches,
fails the target.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Reason
   * - ``default`` of the state ``case`` in ``gv_dbf``, ``gv_ime``,
       ``gv_intra_cost``, ``gv_pre`` and ``gv_refwin_fill``
     - the ``case`` lists every named state, and the reset state register is
       only ever loaded with named states
   * - ``cond_then`` of the zero run in ``gv_bsw_pack``
     - a zero byte after two zeros always takes the insertion arm above it

Results
~~~~~~~

``make coverage`` writes these files below ``$(BUILD)/coverage``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Contents
   * - ``merged.dat``
     - every point of every counted run, merged by ``verilator_coverage``
   * - ``rtl.dat``
     - the RTL points with instances added together and exclusions removed
   * - ``annotated/``
     - every RTL file annotated with its counts by ``verilator_coverage``
   * - ``uncovered.txt``
     - every point never reached, by file and line
   * - ``excluded.txt``
     - every excluded point with its reason

The figures below are those of ``make coverage`` in the ``.ci/run`` of the
final RTL, over every Verilator run of every testbench. The testbench
``i4ref`` has no RTL and is not counted, nor is the Verilator run of top case
35, a listed failing test. ``common`` holds the FIFO,
the RAM wrappers, the reset register and the Hadamard pipeline, and
``gv_venc_top`` has no point of its own. Every covergroup bin (30) and every
cover property of the checkers (27) is hit.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Line points covered
     - Branch points covered
   * - ``bsw``
     - 100.0% (165 of 165)
     - 96.4% (242 of 251)
   * - ``buf``
     - 97.0% (130 of 134)
     - 99.6% (227 of 228)
   * - ``cavlc``
     - 99.8% (599 of 600)
     - 99.1% (222 of 224)
   * - ``common``
     - 100.0% (38 of 38)
     - 100.0% (52 of 52)
   * - ``dbf``
     - 100.0% (118 of 118)
     - 100.0% (178 of 178)
   * - ``fme``
     - 96.5% (167 of 173)
     - 97.7% (209 of 214)
   * - ``ime``
     - 94.6% (88 of 93)
     - 97.6% (123 of 126)
   * - ``intra``
     - 100.0% (106 of 106)
     - 97.3% (177 of 182)
   * - ``issue``
     - 100.0% (43 of 43)
     - 100.0% (102 of 102)
   * - ``pre``
     - 100.0% (115 of 115)
     - 100.0% (172 of 172)
   * - ``rc``
     - 99.1% (335 of 338)
     - 99.2% (361 of 364)
   * - ``rdma``
     - 100.0% (32 of 32)
     - 100.0% (50 of 50)
   * - ``refwin``
     - 100.0% (70 of 70)
     - 96.6% (114 of 118)
   * - ``regs``
     - 100.0% (167 of 167)
     - 100.0% (98 of 98)
   * - ``s3``
     - 98.2% (214 of 218)
     - 99.4% (308 of 310)
   * - ``seq``
     - 100.0% (41 of 41)
     - 98.8% (79 of 80)
   * - ``tq``
     - 98.0% (148 of 151)
     - 100.0% (98 of 98)
   * - ``wdma``
     - 100.0% (34 of 34)
     - 100.0% (46 of 46)
   * - All RTL
     - 99.0% (2,610 of 2,636)
     - 98.8% (2,858 of 2,893)

Proofs
------

``make formal`` runs every SymbiYosys task under ``dv/formal``. Each proved
property is also written as concurrent SVA in a bound checker, so the
simulations check it too. :doc:`units/formal` gives the depth of each proof.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Proof
   * - The emulation prevention output never contains a forbidden three-byte
       pattern
     - ``dv/formal/bsw/ep_pattern.sby``, bounded at depth 32
   * - Accounted bits equal emitted bits
     - ``dv/formal/bsw/acct_bits.sby``, bounded at depth 32
   * - The job queue loses and duplicates no picture
     - ``dv/formal/regs/queue.sby``, unbounded by k-induction
   * - The diamond search ends within its bound, with every vector inside the
       window
     - ``dv/formal/ime/ime.sby``, unbounded by k-induction, with the SAD
       datapath left free
   * - The read DMA retires every outstanding transaction after an error
     - ``dv/formal/rdma/rdma.sby``, unbounded by k-induction
   * - The writer's drop after a replay never outlives a change of the flush
       epoch
     - ``dv/formal/bsw/drop_epoch.sby``, unbounded by k-induction

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, half of them in control
logic, drawn by ``scripts/mutant_draw.py`` with ``shuf`` from the operators of
``dv/mutants/operators.txt``. The first twelve units have two rows each. The
sequencer, the issue path, the buffers, intra prediction and S3 have one row
each, and one more row was drawn from the lines of all five. Each new row
takes the class that the table has fewer of. Its catching test is the
testbench of its unit, or for a unit with more than one testbench the one that
``dv/mutants/tests.txt`` names for the file. A row is in the table before it
is first run, and it leaves the table only when its line is gone or it no
longer builds. Later draws only add rows.

These are deliberate test bugs. ``make mutants`` applies each row in state
``ci`` to a copy of the repository and runs its catching test on seed 1 in the
simulator, which must fail. A surviving row either gets a new check, carries
a waiver with its reason (at most two in the table), or is proved equivalent
to the design by eqy under ``make mutants-equiv``, which runs outside CI
because each proof takes minutes.

A fault that changes only a reset value cannot be proved partition by
partition, because every partition may start from any state. The row's own
file in ``dv/mutants/equiv`` then starts both designs from their state after
one reset cycle and leaves the register, the state that guards its readers
and the nets between them unmatched. A PDR strategy, tried after the common
ones, proves the partitions that contain them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Rows
   * - Killed by the catching test
     - the 24 rows in state ``ci`` without a waiver
   * - Proved equivalent
     - M002, M013, M027, M029
   * - Waived
     - M006, M012

Release checks
--------------

These checks run outside CI, because each takes minutes to hours.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - What passes
   * - ``make synth``
     - The whole design meets 1667 ps at the slow corner in synthesis,
       with every report section present.
   * - ``make pnr UNIT=name``
     - The unit is placed and routed with every net routed, no router DRC
       violation, and no negative setup or hold slack at the slow (WC) and
       fast (BC) corners. The constraints give every port a minimum and a
       maximum delay.
   * - ``make equiv UNIT=name``
     - The routed netlist of the unit is proved equal to its RTL, with the
       RAM macros compared at their pins. Only a proof passes, and no
       answer fails.
   * - ``make gate``
     - The top-level case ``idr_p`` passes on the synthesized netlist of the
       whole design, which starts from unknown state.

The gate-level run uses ``dv/tb/top/gate.f``, which holds the top-level
testbench and the macro models without the RTL and its bound checkers,
because those name registers of the RTL. ``GV_NETLIST`` also drops the
testbench's force of the registered reset, so the netlist leaves the unknown
state by the reset alone. The checker ``gv_venc_known_chk`` is bound to the
netlist's top and fails if PREADY, PSLVERR, AWVALID, WVALID, BREADY, ARVALID,
RREADY or ``irq`` is unknown at any clock edge from the second edge with
``rst_n`` low on.

Planned top-level tests
-----------------------

The tests below were planned for the top level. Those written so far name
the case that runs them, and the others are listed in :doc:`known_issues`.

- Sequences at 640x480 and a pan: ``vga``, and ``strip`` at the full
  2560-pixel width.
- All-zero and saturated pictures at QP 0 and 51: ``zero``, ``flare`` and
  ``extremes``.
- Faults: AXI write errors on the reconstruction and the motion map and a
  reference read error, each leaving a decodable stream and an IDR picture
  after reference damage: ``recon_write_error``, ``mmap_write_error`` and
  ``ref_read_error``, with the ring in ``ring_write_error`` and rate control
  in ``fault_rc`` and ``ring_error_rc``.
- Rate: recovery within five pictures after an illumination step and total
  size within 5% over 60 pictures: seeds 36 to 43, 45 to 47 and 110 to 115
  (Rate cases).
- An abort next to the slice cap: ``abort_cap``.
- The ROI mask with the wake event: ``porch_roi_wake``.
