Design review
=============

The microarchitecture was reviewed before design by reviewers who had no part
in writing it. They worked concrete cases through the plan (operations that
meet on the same state, full queues, errors and resets in mid-operation) and
recomputed its budgets. A second review of the plan added cases R-1 to R-6.
Each fault below was fixed in the plan before its RTL was written. The last
column names the test or run that covers it. A case marked open has its rule
in the specification but no test yet, because the unit that carries it is not
built. The open cases are also listed in :doc:`known_issues`.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A 4-MB-wide P picture with S4 held on MB 6 lets S2 start MB 9 and S1
       start MB 10 before MB 6 commits, so the motion vector predictor read
       from the neighbor store differs from the decoder's. Row QP reads fail
       the same way.
     - High
     - The sequencer starts MB j in a stage only after MB j-W+1 (and, for row
       QP, the last MB of row r) has committed.
     - Open: 4-MB-wide P pictures under random write backpressure and read
       latency, bytes equal to the model for several seeds.
   * - DR-2
     - An I16x16 MB above a P_Skip MB. When the deblocking filter reaches the
       top edge of the lower MB, the neighbor store already describes the
       lower MB, so the edge gets strength 0 and the wrong QP instead of 4.
     - High
     - The deblocking filter keeps its own edge row per MB column, updated
       when it finishes an MB.
     - Partly covered: the deblocking unit test has an intra row above
       inter and skip MBs, checked against the C model of the filter
       (``make test-dbf``). Open: the same end to end with the decoder.
   * - DR-3
     - A slice cap closes the slice before MB m after S1 has already counted
       MBs m to m+k into the histogram, scene statistics and wake count. They
       are counted again after the replay, so the next noise floor depends on
       bus timing.
     - High
     - The MB record carries its zero-vector SAD and moving flag, and the
       statistics are updated at commit.
     - Partly covered: the pre-analysis unit test sends replayed MBs and
       checks that the histogram, wake count and motion map count them once
       (``make test-pre``). Open: the cap-hitting sequence end to end at two
       read latencies.
   * - DR-4
     - An IDR picture of noise or flare at QP 0 produces Intra4x4 MBs of
       4,500 to 6,500 bits, over the 3,200-bit limit of H.264 Annex A.3.1,
       and up to 1.4 KB, over the writer's staging.
     - High
     - An MB over 3,200 bits is replayed as I_PCM, staging is 640 bytes and
       levels are clamped to plus or minus 2063.
     - Partly covered: the CAVLC unit test codes levels of plus or minus
       2063 with the level_prefix 14 and 15 escapes (``make test-cavlc``),
       and the writer requests PCM replays in its unit test and in the
       chain test decoded by ffmpeg (``make test-bsw``, ``make test-s4``).
       Open: QP 0 and 51 noise and flare pictures end to end.
   * - DR-5
     - Jobs run main, preview, main. The second main picture steps its QP
       from the preview picture and compares its scene statistics with the
       preview's, so every picture looks like a scene change.
     - High
     - Previous QP, size and zero-vector statistics are kept per stream.
     - Partly covered: the per-stream state registers are exercised by the
       register test (``make test-regs``). Open: interleaved main and preview
       sequence against the model.
   * - DR-6
     - A 1,200-byte cap is reached exactly after MB k, and 40 skipped MBs
       follow. They stage no bytes, so they commit, and closing the slice
       must still write ``mb_skip_run`` 40, which overruns the cap.
     - High
     - The commit check includes the pending skip run, its possible
       emulation prevention byte and the trailer, for skipped MBs too.
     - Writer unit test sweeping the cap by one byte over coded MBs followed
       by 40 skipped MBs (``make test-bsw``), and the chain test checking
       every NAL unit against the cap (``make test-s4``). Open: the same end
       to end.
   * - DR-7
     - The preview size changes, or its reconstruction buffers move, between
       jobs, and the next picture is coded as P with the old SPS.
     - High
     - At job start the size, crop, strides and buffer addresses are
       compared with those of the reference, and any change forces an IDR
       with new parameter sets.
     - Open: size change and buffer move between jobs, decoded without
       error, the picture after the change is IDR.
   * - DR-8
     - One ring burst of slice 3 gets SLVERR, and the picture is published
       with 64 bytes of stale ring data inside a NAL unit.
     - Medium
     - The writer retries a failed ring burst once. If the retry fails,
       nothing more of the picture is published (see R-3).
     - Writer unit test with a single and a repeated ring write error
       (``make test-bsw``). Open: the same end to end with the decoder.
   * - DR-9
     - The host aborts a queued job while the 8-entry completion FIFO is
       full, so the ABORTED entry has nowhere to go.
     - Medium
     - Abort marks the queue entry, which retires in order through the
       completion FIFO.
     - Register test: abort of a queued job with the completion FIFO full,
       every job retires once and APB never stalls (``make test-regs``).
   * - DR-10
     - Ring exhaustion or an abort near the start of a 2560x1920 IDR picture
       needs about 19.4 KB of I16x16 fillers and slice headers to close it,
       far more than a constant reserve.
     - High
     - The closing reserve is recomputed every MB, and submission requires
       the ring to hold a whole picture's closing cost plus one cap.
     - Submission check covered by the register test (``make test-regs``).
       Open: exhaustion and abort near the start of an IDR picture.
   * - DR-11
     - With about 3,000 cycles between pictures and 2,000 to 7,000 cycles
       per replay, a 64x32 picture averages about 1,040 cycles per MB.
     - Medium
     - Throughput is measured on 176x144 pictures, the next job's setup
       overlaps the previous job's drain, and replays are in the budget.
     - Open: throughput measurement at 176x144 with 150-cycle reads and 10%
       write backpressure, with and without a slice cap.

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R-1
     - A light step makes every MB of picture N coded, so the noise floor
       of N+1 rises to the step's SAD. A smaller step in the other direction
       then falls below that floor, every MB is skipped, the reference stays
       at N, and the floor locks there until the next IDR.
     - High
     - The noise floor is clamped to the stream's FLOOR_MAX.
     - Pre-analysis unit test with two illumination steps in consecutive
       pictures where the clamp applies (``make test-pre``). Open: the same
       end to end.
   * - R-2
     - Two queued P jobs of one stream pass submission. The first spends
       the ring on its closing skip run after exhaustion, and the second
       starts as an IDR whose closing cost no longer fits.
     - High
     - At job start the writer compares free ring space with the closing
       cost of the picture type plus one cap, and if it is short the job
       completes with STATUS_RING_NO_ROOM, no bytes and the stream state
       unchanged.
     - Open: two queued jobs with the host not reading the ring.
   * - R-3
     - A ring write and its retry fail in slice 4 after slices 1 to 3 were
       published, leaving a picture with most MBs missing in the stream.
     - High
     - The write pointer is published once per picture, after all its ring
       writes are acknowledged. After a second failure the whole picture is
       dropped and the next picture is IDR.
     - Writer unit test with a repeated ring write error: the pointer stays
       at the start of the picture (``make test-bsw``). Open: end to end.
   * - R-4
     - An I_PCM MB after skipped rows at high QP is deblocked with the
       predicted QP, while a decoder uses qPp 0 for I_PCM.
     - High
     - I_PCM is deblocked with QP 0 (chroma QP derived from it), and QP
       prediction for the next MB keeps the previous value.
     - Open: I_PCM after skipped rows at high QP, reconstruction equal to
       the decoder's.
   * - R-5
     - An abort arrives when a P slice is within a few bytes of its cap, and
       the final skip run to the end of the picture overruns the cap.
     - High
     - In P slices the closing cost checked at every MB includes a skip run
       to the end of the picture and its possible emulation prevention byte.
     - Open: the rule is in the writer's commit check, but no test closes
       a picture next to the cap yet.
   * - R-6
     - At a row end, the window's padding columns take slots, the next
       row's first fetch does not fit, and S1 waits about 3,300 cycles, so
       the throughput budget has no row-end term.
     - Medium
     - The window replicates the left and right edge columns at read time,
       so padding takes no slots, and the row change is in the budget.
     - Partly covered: the window unit test measures about 272 cycles per
       MB at 150-cycle reads with padding taking no slots
       (``make test-refwin``). Open: the throughput measurement of DR-11.
