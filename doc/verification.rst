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
beside it (1 and 2 by default), once from a random initial state and once in
Verilator. A run passes only when it exits cleanly and prints
``TB_RESULT: PASS``. Runs listed in ``dv/known_issues.txt`` are reported but
do not fail the target.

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
       back-pressure, abort of queued and running jobs with the completion
       FIFO full, interrupt set, mask and clear, bus error capture, stream
       state reset and its refusal, reset in mid-traffic and an access in the
       first cycle after reset
   * - ``rdma``
     - random 2D requests from three clients, 4 KB crossings, read latency up
       to 150 cycles with gaps, AR backpressure, SLVERR and DECERR in
       mid-burst with the drain checked, flush per client in mid-traffic,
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
       errors, and the throughput measurement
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
       slice headers parsed back, the slice cap swept by one byte over coded
       MBs followed by 40 skipped MBs, replay and I_PCM replay requests, ring
       wrap, single and repeated ring write errors, no room at picture start
       and the ring filling in mid-picture. Early closes of P and IDR
       pictures by abort and ring exhaustion, in mid-slice, right after a cap
       or PCM replay and with the open slice within a few bytes of its cap,
       with I16x16 fillers over many capped slices, every slice checked
       against the cap
   * - ``s4``
     - the CAVLC coder, the writer, the write DMA and the AXI memory model
       together on random legal MBs with cap and I_PCM replays, ring wrap and
       a lagging host read pointer, and a 640x384 IDR picture aborted after a
       few MBs, whose rest is I16x16 fillers in capped slices. The published
       stream is decoded by ffmpeg, every slice is parsed back and its MB
       bits compared with the C writer, and no NAL unit may exceed the cap
   * - ``rc``
     - row and picture bit totals, the two-row lag of the row QP, QP limits
       and interleaved streams, against the testbench's own model
   * - ``pre``
     - still and moving decisions at the threshold boundaries, the histogram
       and noise floor with its clamp over two illumination steps, ROI rows
       with bad reads, motion maps compared byte for byte at widths 4 to 160
       MBs, the wake event, replays not counted twice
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
       the search, window read by window read

Top-level testbench
-------------------

``tb_top`` drives ``gv_venc_top`` through its ports only, and its expected
values come from this specification and from the C reference model. A host
model (``tb_top_host``) holds the APB bus-functional model, the AXI memory and
a register-level driver. The driver programs a stream context, writes the
source picture into memory at the job's source addresses, submits the job,
checks SUBMIT_STATUS and services the interrupt by popping every completion
entry. A case is chosen with ``+case=NAME``, or else by the seed modulo 100,
and the ``seeds`` file lists one seed per case. Pictures come from the
testbench's own seeded generator (gradients, a value-noise texture, noise and
squares), and each source is also written to the run folder as raw NV12.
With ``+content=NAME`` the cases that show a moving square take their
pictures from that sequence of the content generator in ``dv/tests/cases``
instead.

Every completion entry is checked as follows.

- JOB_ID, STREAM and the order of entries, the status, PIC_TYPE and REF_BUF
  against the testbench's model of the stream state (the picture setup rules
  of :doc:`units/pipeline`), CPL_MBS and CPL_FILLERS.
- CPL_RING_START against the end of the previous picture of the stream.
- The picture's bytes, read out of the ring with the wrap: 4-byte start codes,
  no forbidden three-byte pattern, SPS and PPS ahead of the slices of an IDR
  picture, the NAL type and ``slice_type`` of each slice, increasing
  ``first_mb_in_slice``, no slice NAL unit over the cap, the SPS profile, size
  and cropping, and the number of slices against CPL_SLICES.
- STATE and RING_WRPTR, when no later job of the stream is queued. The driver
  then writes RING_RDPTR to the end of the picture.
- The job, with the same registers and source, in the C reference model
  (``gv_enc_model.h``). The completion fields, STATE, the stream bytes, the
  reconstruction at coded size and every motion map byte that the model
  writes must be equal.

The bytes of each stream are appended to a file of their own, and ffmpeg
decodes it at the end of the case. Every decoded frame of a picture with
status OK must equal, inside the crop window, the reconstruction buffer that
REF_BUF named when the picture completed. The motion map is overwritten with
0xEE after it is read, so a byte that the next picture does not write is
seen as such.

A monitor fails every AXI burst outside the buffers of the queued jobs, every
burst while no job is queued, and every attribute other than the fixed values
of :doc:`interface`. The ports must be quiet in reset, RREADY high from the
second cycle after it, and an APB access starts in the first cycle after
every reset. A watchdog fails the run when the oldest job gets no completion
within 20,000 cycles plus 5,000 per MB, and reports STATUS and the bus
traffic it saw. A covergroup samples the picture type, status, size, QP and
stream of every completion.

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
     - 7 wait states on JOB_SUBMIT and none elsewhere, no AXI traffic with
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
     - 176x144, an IDR and three P pictures queued together, 150-cycle
       reads and 10% write backpressure
     - prints ``TB_METRIC: cycles_per_mb=N`` over the P pictures, at most 900
   * - 11
     - ``read_error``
     - SLVERR on one source read in the second MB row of a P picture
     - READ_ERROR, 1 to ``mb_cols`` filler MBs, BUS_ERROR with its address
       and client, a picture after it

The model has no input for a bus error, so pictures of a stream from a read
error on are not compared with the model, and the log says how many. The
testbench is built for the top as the pipeline joins it. Until then every
case except ``regs`` ends at the watchdog, and :doc:`known_issues` lists those
runs.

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

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn by
``scripts/mutant_draw.py`` with ``shuf``, two in each unit whose tests pass,
half of them in control logic. These are deliberate test bugs. ``make
mutants`` applies each enabled row to a copy of the repository and runs its
catching test, which must fail. A surviving row either gets a new check,
carries a waiver with its reason (at most two in the table), or is proved
equivalent to the design by eqy under ``make mutants-equiv``, which runs
outside CI because each proof takes minutes.

Planned top-level tests
-----------------------

These tests are not written yet. They are listed in :doc:`known_issues`.

- Sequences at 64x1080 (cropping), 2560x32 (full-width line buffers) and
  640x480, and a pan.
- Flare, all-zero and saturated pictures at QP 0 and 51, with every MB's
  bit count checked.
- Faults: AXI write errors on the reconstruction, the motion map and the
  ring, a reference read error, and ring exhaustion, each leaving a
  decodable stream and an IDR picture after reference damage.
- Rate: no slice over the cap, recovery within five pictures after an
  illumination step, and total size within 5% over 60 pictures.
- Two illumination steps in consecutive pictures (noise floor clamp), two
  queued jobs with the ring not read, I_PCM after skipped rows at high QP, an
  abort next to the slice cap, and the ROI mask with the wake event.
- Throughput with a slice cap.
