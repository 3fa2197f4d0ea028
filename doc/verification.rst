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
       reset in mid-traffic, a request in the first cycle after reset, and
       the sustained number of outstanding reads (16 reached)
   * - ``wdma``
     - three clients with random bursts and strobes, 10% and 50% write
       backpressure, B latency, error routing per client, idle, reset in
       mid-traffic and a request in the first cycle after reset, against a
       scoreboard of the memory image
   * - ``top``
     - register access through the top's flat ports, job submission,
       interrupt, ports quiet during reset, an APB access in the first cycle
       after reset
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
       wrap, single and repeated ring write errors, aborts, no room at
       picture start and the ring filling in mid-picture
   * - ``s4``
     - the CAVLC coder, the writer, the write DMA and the AXI memory model
       together on random legal MBs with cap and I_PCM replays, ring wrap and
       a lagging host read pointer. The published stream is decoded by
       ffmpeg, every slice is parsed back and its MB bits compared with the
       C writer, and no NAL unit may exceed the cap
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
       160 MBs wide, 150-cycle reads with bad beats, replay from mid-row and
       reset in mid-fill, against an edge-replicated reference picture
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

These tests need the sequencer and the rest of the pipeline. They are listed
in :doc:`known_issues` until they run.

- IDR then P sequences of a moving figure, a pan and a static scene with
  sensor noise at 176x144, 64x1080 (cropping), 2560x32 (full-width line
  buffers) and 640x480, with main and preview jobs interleaved. Bytes and
  reconstruction equal to the model, and the decoder's frames equal to the
  reconstruction inside the crop window.
- QP 0 and QP 51 on noise and flare, with every MB's bit count checked.
- A static porch with noise (at least 97% P_Skip, at most 1% motion-map false
  positives) and a moving figure over the same noise (at least 95% of its MBs
  flagged).
- Faults: an AXI error in mid-picture, an abort in mid-slice, ring
  exhaustion, an all-zero and a saturated frame, and illegal parameters, each
  leaving a decodable stream and an IDR after reference damage.
- Rate: no slice over the cap, recovery within five pictures after an
  illumination step, and total size within 5% over 60 pictures.
- Two illumination steps in consecutive pictures (noise floor clamp), two
  queued jobs with the ring not read, I_PCM after skipped rows at high QP, and
  an abort next to the slice cap.
- Throughput at 176x144 with 150-cycle reads and 10% write backpressure.
