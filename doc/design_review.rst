Design review
=============

The microarchitecture was reviewed before design by reviewers who had no part
in writing it. They worked concrete cases through the plan (operations that
meet on the same state, full queues, errors and resets in mid-operation) and
recomputed its budgets. A second review of the plan added cases R-1 to R-6.
Each fault below was fixed in the plan before its RTL was written. The last
column names the test or run that covers it. Top-level cases are run by
``make test-top`` and named by their ``+case`` name, and :doc:`verification`
gives their seeds. A case marked open has no test yet, for the reason given.
The open cases and the tests that fail are also listed in
:doc:`known_issues`.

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
     - Top case ``backpressure``: 64x64 P pictures under write backpressure
       of 0 to 70% changed every 300 cycles and reads of 1 to 150 cycles, on
       three seeds, bytes equal to the model.
   * - DR-2
     - An I16x16 MB above a P_Skip MB. When the deblocking filter reaches the
       top edge of the lower MB, the neighbor store already describes the
       lower MB, so the edge gets strength 0 and the wrong QP instead of 4.
     - High
     - The deblocking filter keeps its own edge row per MB column, updated
       when it finishes an MB.
     - The deblocking unit test has an intra row above inter and skip MBs,
       checked against the C model of the filter (``make test-dbf``). Top
       case ``intra_above``: P pictures with new content over the top half
       and an intra MB above a P_Skip or inter MB, reconstruction equal to
       the model and to ffmpeg's output.
   * - DR-3
     - A slice cap closes the slice before MB m after S1 has already counted
       MBs m to m+k into the histogram, scene statistics and wake count. They
       are counted again after the replay, so the next noise floor depends on
       bus timing.
     - High
     - The MB record carries its zero-vector SAD and moving flag, and the
       statistics are updated at commit.
     - The pre-analysis unit test sends replayed MBs and checks that the
       histogram, wake count and motion map count them once
       (``make test-pre``). Top case ``cap_latency``: a sequence with cap
       replays at 1-cycle and at 100 to 150-cycle reads, bytes, motion maps,
       NOISE_FLOOR and WAKE equal to each other and to the model.
   * - DR-4
     - An IDR picture of noise or flare at QP 0 produces Intra4x4 MBs of
       4,500 to 6,500 bits, over the 3,200-bit limit of H.264 Annex A.3.1,
       and up to 1.4 KB, over the writer's staging.
     - High
     - An MB over 3,200 bits is replayed as I_PCM, staging is 640 bytes and
       levels are clamped to plus or minus 2063.
     - The CAVLC unit test codes levels of plus or minus 2063 with the
       level_prefix 14 and 15 escapes (``make test-cavlc``), and the writer
       requests PCM replays in its unit test and in the chain test
       (``make test-bsw``, ``make test-s4``). Top case ``pcm``: noise and
       flare at QP 0 and 51, I_PCM replays and both escapes present, bytes
       equal to the model, decoded by ffmpeg. Every top case parses every
       MB of its stream and checks its bit count against 3,200 and the
       model.
   * - DR-5
     - Jobs run main, preview, main. The second main picture steps its QP
       from the preview picture and compares its scene statistics with the
       preview's, so every picture looks like a scene change.
     - High
     - Previous QP, size and zero-vector statistics are kept per stream.
     - The per-stream state registers are exercised by the register test
       (``make test-regs``). Top case ``streams``: main and preview at QP 24
       and 36, interleaved with a job aborted in the queue, each stream's
       bytes, motion maps, STATE and NOISE_FLOOR equal to its solo run and
       to the model. Top case ``streams_rc``: the same with rate control
       on, so that each stream steps its own QP.
   * - DR-6
     - A 1,200-byte cap is reached exactly after MB k, and 40 skipped MBs
       follow. They stage no bytes, so they commit, and closing the slice
       must still write ``mb_skip_run`` 40, which overruns the cap.
     - High
     - The commit check includes the pending skip run, its possible
       emulation prevention byte and the trailer, for skipped MBs too.
     - Writer unit test sweeping the cap by one byte over coded MBs followed
       by 40 skipped MBs (``make test-bsw``), and the chain test checking
       every NAL unit against the cap (``make test-s4``). Top case
       ``cap_sweep``: one P picture of a static scene with a moving figure
       under six caps one byte apart, closing before the last coded MB of
       a row or after it with a skip run of 8, no NAL unit over the cap and
       bytes equal to the model.
   * - DR-7
     - The preview size changes, or its reconstruction buffers move, between
       jobs, and the next picture is coded as P with the old SPS.
     - High
     - At job start the width, height, reconstruction stride and both
       reconstruction buffer addresses are compared with those of the
       reference, and any change forces an IDR with new parameter sets.
     - Top case ``geometry``: preview size change, reconstruction buffer
       move and reconstruction stride change between jobs, each followed by
       an IDR picture, the stream decoded by ffmpeg across the changes.
   * - DR-8
     - One ring burst of slice 3 gets SLVERR, and the picture is published
       with 64 bytes of stale ring data inside a NAL unit.
     - Medium
     - The writer retries a failed ring burst once. If the retry fails,
       nothing more of the picture is published (see R-3).
     - Writer unit test with a single and a repeated ring write error
       (``make test-bsw``). Top case ``ring_error``: a single SLVERR retried
       with the picture equal to the model, then a persistent one with
       RING_ERROR, RING_WRPTR unchanged, an IDR picture next and the stream
       decoded by ffmpeg.
   * - DR-9
     - The host aborts a queued job while the 8-entry completion FIFO is
       full, so the ABORTED entry has nowhere to go.
     - Medium
     - Abort marks the queue entry, which retires in order through the
       completion FIFO.
     - Register test: abort of a queued job with the completion FIFO full,
       every job retires once and APB never stalls (``make test-regs``). Top
       case ``cpl_full``: the same through the encoder, with eight pictures
       waiting in the FIFO and two queued jobs aborted behind them.
   * - DR-10
     - Ring exhaustion or an abort near the start of a 2560x1920 IDR picture
       needs about 19.4 KB of I16x16 fillers and slice headers to close it,
       far more than a constant reserve.
     - High
     - The closing reserve is recomputed every MB, and submission requires
       the ring to hold a whole picture's closing cost plus one cap.
     - Submission check covered by the register test (``make test-regs``).
       Top cases ``ring_full`` (ring exhaustion a few MBs into an IDR
       picture) and ``abort_idr`` (abort near the start of an IDR picture
       under a cap): every MB present, decoded by ffmpeg, IDR picture next.
   * - DR-11
     - With about 3,000 cycles between pictures and 2,000 to 7,000 cycles
       per replay, a 64x32 picture averages about 1,040 cycles per MB.
     - Medium
     - Throughput is measured on 176x144 pictures, with the gap between
       pictures included, and replays are in the budget. Consecutive jobs
       do not overlap: the next job starts after the previous one has
       completed (the architecture's section Jobs), which the later review
       of sequential jobs found costs about 40 cycles per MB at 176x144.
     - Top cases ``throughput`` and ``throughput_cap``: 176x144 with
       150-cycle reads and 10% write backpressure, without a cap and with a
       cap of 800 that the P pictures reach.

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
       pictures where the clamp applies (``make test-pre``). Top case
       ``light_steps``: a step up and a smaller step down, NOISE_FLOOR held
       at FLOOR_MAX and the step down coded.
   * - R-2
     - Two queued P jobs of one stream pass submission. The first spends
       the ring on its closing skip run after exhaustion, and the second
       starts as an IDR whose closing cost no longer fits.
     - High
     - At job start the writer compares free ring space with the closing
       cost of the picture type plus one cap, and if it is short the job
       completes with STATUS_RING_NO_ROOM, no bytes and the stream state
       unchanged.
     - Top case ``ring_full``: a P picture fills the ring and the job queued
       behind it ends with RING_NO_ROOM, no bytes and the state unchanged.
   * - R-3
     - A ring write and its retry fail in slice 4 after slices 1 to 3 were
       published, leaving a picture with most MBs missing in the stream.
     - High
     - The write pointer is published once per picture, after all its ring
       writes are acknowledged. After a second failure the whole picture is
       dropped and the next picture is IDR.
     - Writer unit test with a repeated ring write error: the pointer stays
       at the start of the picture (``make test-bsw``). Top case
       ``ring_error``: the same end to end, with an IDR picture next.
   * - R-4
     - An I_PCM MB after skipped rows at high QP is deblocked with the
       predicted QP, while a decoder uses qPp 0 for I_PCM.
     - High
     - I_PCM is deblocked with QP 0 (chroma QP derived from it), and QP
       prediction for the next MB keeps the previous value.
     - Top case ``rc_pcm_skip``: a P picture under rate control whose
       still rows keep the QP of the last coded MB as skipped MBs, and whose
       bottom row, at a lower QP, starts with a coded MB followed by binary
       noise replayed as I_PCM, so that I_PCM MBs lie below P_Skip MBs of
       another QP. Its bytes and reconstruction equal the model and
       ffmpeg's output. Top case ``pcm_skip`` no longer reaches the
       condition, because every MB of its bottom row is I_PCM and takes the
       QP of the skipped MBs as its prediction, and it is listed as failing
       in :doc:`known_issues`.
   * - R-5
     - An abort arrives when a P slice is within a few bytes of its cap, and
       the final skip run to the end of the picture overruns the cap.
     - High
     - In P slices the closing cost checked at every MB includes a skip run
       to the end of the picture and its possible emulation prevention byte.
     - The writer unit test closes P pictures by abort with the open slice
       within a few bytes of its cap (``make test-bsw``). Top case
       ``cap_sweep`` checks the skip run to the end of the picture in the
       commit check under caps one byte apart. Top case ``abort_cap`` aborts
       the P picture with the closing slice 0 to 4 bytes below the cap.
   * - R-6
     - At a row end, the window's padding columns take slots, the next
       row's first fetch does not fit, and S1 waits about 3,300 cycles, so
       the throughput budget has no row-end term.
     - Medium
     - The window replicates the left and right edge columns at read time,
       so padding takes no slots, and the row change is in the budget.
     - The window unit test measures about 272 cycles per MB at 150-cycle
       reads with padding taking no slots (``make test-refwin``), and top
       cases ``throughput`` and ``throughput_cap`` measure the whole block
       (DR-11).

Review of the motion-map history
--------------------------------

A third review covered the plan's motion map as the per-MB history of a
stream, the picture step band of rate control and jobs that no longer
overlap. It found no fault in running jobs one after another, whose gap
DR-11 now measures. The other cases are below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-12
     - The background level rises by its step whenever an MB's SAD is high,
       moving or not. A person who walks up and stands at the door drops out
       of the motion map after a few pictures, and the wake count falls while
       someone is there.
     - High
     - The level rises only when the integer search finds no vector that
       explains the change (best SAD below EXPLAIN sixteenths of the
       zero-vector SAD), and it falls at once.
     - Top case ``hist_door``: a figure walks in and stands at the door for
       ten pictures, moving by one pixel a picture, and at least 95% of its
       MBs are flagged in every picture. ``make porch`` and ``make
       porch-model`` at every QP.
   * - DR-13
     - Rows stay within 1 of the picture QP. On a static porch at a low QP
       the light switches on, and the step picture is coded at most 1 QP
       above, 10 to 30 times its target, which fills the bucket and pushes
       skip-only pictures into the five-picture window.
     - High
     - Rows stay within 1 of the picture QP only while the committed bits
       lie within 7/8 to 9/8 of the pro-rata budget, and beyond it they move
       toward an offset that grows with the error, by the row step per row.
       A reference picture whose MBs were mostly still never lowers the
       picture QP.
     - Top case ``rate_porch_light_on`` (``make rate``): a static noisy porch
       for 20 pictures under the default pre-analysis settings, then the
       light switching on, with the picture QPs, the step picture's size
       against the target and the bucket, and any skip-only picture listed.
       The rate control unit test checks rows beyond the band and mostly
       still references against the unit's reference (``make test-rc``).
   * - DR-14
     - A picture without history (first P picture, after a geometry change,
       after MMAP_EN is set again, after a map write error) falls back to the
       picture threshold alone, which flagged up to 1.84% of a high-QP porch.
       Picture 2 of a stream would also take the map of an IDR picture
       without pre-analysis as history.
     - Medium
     - History needs a previous picture that ran pre-analysis with MMAP_EN
       and no map write error, the same size and a map that is the same or
       disjoint. Without history the level starts from the current SAD, and
       the MB is decided with COLD_GAIN and COLD_OFFSET.
     - Top cases ``hist_rules`` and ``hist_write_error`` (each rule, with
       STATE.MMAP_HIST and MMAP_PREV read back), ``hist_read_error``, and
       the porch cases with the first P picture counted.
   * - DR-15
     - The dead band of the picture step is taken around the effective
       target, which the bucket lowers. With the effective target at 0.94 of
       the configured one, a band of 7/8 to 9/8 holds a picture at -17%
       without moving the QP. A band narrower than one QP step would
       oscillate.
     - Medium
     - The bucket lowers the effective target by at most 1/32, and the dead
       band is 57/64 to 73/64 of it, which lies within 0.863 to 1.141 of the
       configured target and is 1.28 wide, more than one QP step.
     - ``make rate`` and ``make rate-model``, from the fifth picture after
       the step, with the picture QPs listed. The rate control unit test runs
       a steady sequence whose size at two neighbouring QPs straddles the
       band and checks that the QP settles (``make test-rc``).
   * - DR-16
     - Filler and early-close MBs copy the whole old map byte, so the map
       shows the last picture's moving flags and ROI in MBs that were never
       analysed and disagrees with the wake count.
     - Low
     - They carry only the old level, with the moving bit clear and this
       picture's skip and ROI bits.
     - Top cases ``hist_abort`` (a P and an IDR picture closed by aborts)
       and ``hist_ring_full`` (a P picture closed by a full ring), with a
       moving figure in the old map and the ROI mask changed, every byte
       checked.

Review of the rate control redesign
-----------------------------------

A fourth review covered the redesigned rate control: a fractional picture
QP realized by rows one QP above the integer part, a picture loop on the
logarithm of the size error, and a row loop that decides each row inside
the row above from the budget that is left. The cases assume 176x144, content
that grows 1.4 times per QP, a row step of 2 and a range of 6 around the
picture QP. The reviewer found the row decisions deterministic under slice
cap replays, read-error fillers, early closes and interleaved streams, and no
deadlock at 4 MBs wide. The dead band of DR-15 went away with the picture
step it belonged to, and the cap of 1/32 on the bucket's pull holds only
while the bucket is at most half full or the last picture was mostly still
(Rate control document, section Targets).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-17
     - The porch light switches on after an all-skip picture, whose row
       table holds about 40 bits in row 0 and nearly nothing elsewhere. The
       ratio of committed to predicted bits reads 84 after five MBs, the
       rest of the picture is predicted far below what is left, and the rows
       step down, so the picture ends at 2.4 to 2.9 times the target. The P
       picture after an IDR picture and the first picture of a stream fail
       the same way.
     - High
     - The table holds each row's bits up to the decision column and its
       total, every row is floored at a quarter of the table mean, a flat
       table stands in when the last complete P picture was mostly still or
       no table is usable, only P pictures write the table, and the ratio is
       blended toward 1 until an eighth of the budget is committed.
     - Top case ``rate_porch_light_on`` (the step picture and the one after
       it against the target, ``make rate``), the porch light-on runs of
       ``make rate-model``, and the all-skip table followed by a full
       picture in the rate control unit test (``make test-rc``)
   * - DR-18
     - An IDR picture or a scene change fills the bucket, the next picture is
       skip-only at about 10 bytes, and it becomes the reference of the
       picture loop, so the QP drops by about 12 and full and skip-only
       pictures alternate.
     - High
     - Skip-only, early-closed and held pictures move neither the fractional
       QP nor the row table, and a hold passes to the next P picture coded
       normally.
     - Top case ``rate_scene_skip`` (QPs and sizes equal to the model, the
       picture after the skip-only one inside the band), and the held,
       skip-only and normal sequence of the unit test
   * - DR-19
     - A static porch with an IDR period of 30: each IDR picture costs about
       ten targets, the rows drive its lower half up by 6 QP, and its size
       steps the picture QP up by 2.6, which the still P pictures cannot
       lower again.
     - Medium
     - IDR pictures steer to their own target (IDR_RATIO quarters of the P
       target, 6 by default) and never move the fractional QP. Their excess
       enters the bucket.
     - Top case ``rate_idr_period`` and the IDR period runs of ``make
       rate-model`` (QP before and after each IDR picture, 60-picture total)
   * - DR-20
     - After a step the picture QP is 3 below the right one, the rows close
       the gap at an offset of about +4, the picture lands on target, and
       the picture loop does not move, so every later picture repeats the
       split between its top rows and the rest.
     - Medium
     - The picture loop steps from the mean coded QP of the picture, and the
       size term only trims it. A decision never lowers a row below its
       plan while the picture's committed MBs are mostly still.
     - ``make rate`` and ``make rate-model`` list the fractional QP and the
       mean row offset of every picture and fail a run that keeps a mean
       offset beyond 1 QP for more than two pictures after the step
   * - DR-21
     - At 176 pixels wide the stage buffers hold up to 10 MBs, so a decision
       point counted from what can be in flight falls two rows above. With a
       lead of 6 MBs the first decision rests on 5 of 11 MBs of row 0, and
       detail on the right half of a row reads as a ratio of 0.11.
     - Medium
     - The decision MB lies 6 MBs before the end of the row above, S1
       waits at a new row for its QP, and the table keeps each row's bits up
       to its decision column, so the ratio compares the same MBs.
     - Throughput cases ``throughput``, ``throughput_cap`` and
       ``i4_throughput`` with the interlock (cycles per MB in the README),
       top cases ``rate_right_detail`` and ``rate_narrow`` (4 and 6 MBs
       wide), and the right-detail runs of ``make rate-model``

Review of the early close
-------------------------

The review took the requirements and the changed plan, in which an early
close codes the rest of the picture in new slices at the job's QP, so that
the reconstruction queue can build the closed MBs from the reference (P) or
as 128 (IDR) without the pipeline. It confirmed the zero P_Skip
vector of every MB of a P close and the prediction of 128 for every filler
of an IDR close, and found the 96-byte reserve of the new slice sufficient
at 2560x1920 (22 bytes at most). Each fault below is fixed, and the last
column names its test.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-22
     - A ring burst that fails twice after MB 100 of a 320x240 P picture is
       listed as an early close in one section and as an end that codes
       nothing more in another. Under the first reading a 2560x1920 IDR
       picture would push 19,100 fillers into a ring that has stopped, and
       the writer would wait for room forever.
     - Medium
     - A ring failure is not an early close. It codes nothing more, and the
       reconstruction queue still fills the rest of the picture as a close
       at that point would code it.
     - Top cases ``ring_error`` and ``ring_error_rc`` (completion, map and
       reconstruction against the model), and the model's self-test of the
       close after a ring error
   * - DR-23
     - The reference window flushes its read client only at a run start,
       which a close does not give. A 2560x1920 P picture aborted right after
       the window issued a group of 144 bursts leaves them queued on the
       client, so the first 576 beats that reach the copy are window data.
     - Medium
     - The queue takes the client only once no window request waits at
       the read DMA and every window read has returned its last beat
       (DR-27), so the DMA holds nothing of the window's, and hides the
       port from the window until the copy ends.
     - Queue testbench (closes with window reads in flight, assertions on
       the ownership, the flush and every copy beat), top case
       ``close_abort`` (decoded frame against the reconstruction)
   * - DR-24
     - The submission floor of the ring was 2 bytes per coded MB plus 1024
       and the cap, while an IDR picture starts only with 96 bytes plus 4 per
       MB plus the cap free. A 640x480 stream with a cap of 800 and a ring of
       4,224 bytes is accepted, and every IDR job ends with RING_NO_ROOM, so
       the stream never starts.
     - Medium
     - The floor is 4 bytes per coded MB plus 1024 and the effective cap.
     - Register testbench at the exact floor, top cases ``regs`` and
       ``reject`` at the floor, top case ``ring_start_wrap`` at the least
       legal ring
   * - DR-25
     - Read literally, a close after the last MB has committed would open a
       slice whose first MB lies past the picture, which a decoder rejects.
     - Low
     - The writer takes a close only while an MB is left, and the interface
       document says that such a close codes no new slice.
     - Writer testbench (closes with and without an open slice), sequencer
       testbench (abort around the last MB)
   * - DR-26
     - A 2560x1920 P job that completes with RING_NO_ROOM would copy every
       reference MB (460,800 reads) for a buffer that is not the stream's
       reference after the job, and a failed read would report a bus error
       for a job that coded nothing.
     - Low
     - Such a picture is filled with 128 and reads nothing.
     - Queue testbench (fill without ring room)

Review of the take-over of the window's read client
---------------------------------------------------

The review took the requirements, the documents and the changed take-over,
in which the reconstruction queue counts the window's requests that the read
DMA has accepted and whose last beat has not returned, clears the count when
a flush of the window completes, takes the port only when the count is zero
and no window request waits, copies, and returns the port once every copy
read has returned. It worked through closes in the
first cycles of a picture, at the hand-over between jobs and just after a
replay's run start, a window request in the cycle of the close, window reads
split at 4 KB or failing with SLVERR or DECERR, a window flush still in
progress at the take-over, an S1 advance pending at the close, resets, aborts
of queued jobs, ring exhaustion, RING_NO_ROOM, skip-only and IDR closes, and
found no hang. Window requests raised during the copy wait for the hand-back,
and a pending S1 advance then completes, because nothing in the copy waits
for the window.

The wait is bounded. After the close's flush the issue unit offers no MB,
``s2_release`` is 0, and each stage completes at most the one advance that
the flush left pending, so the window fetches no more than its 16 slots and
the columns that one S2 advance frees. At 150-cycle reads that is about five
groups of about 1,100 cycles at 2560x1920, about 5,500 cycles against about
5 million for the close, and the two groups of 48 bursts of a whole 64x32
picture, under 1,000 cycles against about 2,300. The count stays
small. Every window request is at least 16 bursts long (16 chroma rows at a
height of 32), so at most one of them can have every burst in the 16 tag
entries, and the read DMA holds at most five accepted window requests: two in
its request queue, one in its splitter, one in the tag entries and one whose
last beat is in its data register. A client of one-burst requests could reach
20.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-27
     - The documents still give the take-over that hung. The architecture's
       section Early close has the queue hold the client from the close to
       the next run start. The buffers document's section Reference copy,
       the assertion ``a_port_take`` and the fix of DR-23 take the port in
       any cycle without a waiting window request, and say that the window
       never waits for the reads that the flush drops because it uses its
       store only after its next start. An S1 advance pending at the close
       disproves this. The issue unit keeps the advance across the flush,
       the window answers it only once the MB's columns are resident, and
       the sequencer completes the job only with the issue unit idle.
     - Medium
     - The architecture's section Early close and the buffers document
       give the count, its clear at a completed window flush, the window
       requests held back during the wait, the take-over without a flush,
       the hand-back once the last copy read has returned and the bound of
       the count.
     - Assertions ``a_port_window_done``, ``a_window_reads`` and
       ``a_window_beat`` in ``gv_recq_chk`` against the checker's own list
       of unanswered window reads, in the queue testbench and every
       top-level case
   * - DR-28
     - With the wait in place the queue testbench cannot pass. Its run fails
       unless a copy took the port with window reads in flight, which the
       change forbids. Its window model checks beats only until a copy takes
       the port and never checks that each of its requests is answered, so
       the testbench passed while the copy dropped window reads, and the
       hang was found only at the top level.
     - Medium
     - The window model checks every beat after a close too and requires
       each of its reads to return within 20,000 cycles. The run fails
       unless a copy waited for window reads in flight at 100 to 150-cycle
       reads, a close fell in the window's flush after a run start, a
       window request waited through the wait and one was raised while the
       copy owned the port. The model has no search advance, so an advance
       pending at the close is covered only at the top level.
     - Queue testbench. Top cases ``close_latency`` (P pictures aborted at
       random moments at 4 to 150-cycle reads), ``close_handover`` (an abort
       in every cycle from 16 before to 16 after the previous job's
       completion) and ``close_ring_latency``, each job required to complete
       within a cycle limit
   * - DR-29
     - The read DMA drops a request that it accepts while the client's flush
       is high, and the count is cleared when a window flush completes. A
       request accepted in the cycle of ``flush_done`` is both counted and
       dropped, and if the increment is applied after the clear the count
       stays at 1, so the next close of a P picture waits for ever. The
       window presents no request while it flushes, but the queue's window
       port is a DMA client port, whose rules allow such a request, and the
       source buffer presents one during its own flush.
     - Low
     - The clear at a completed window flush takes precedence over an
       increment in the same cycle, and a client keeps its flush high until
       ``flush_done``, so a request accepted during the flush is cleared
       with the reads that the flush drops.
     - Assertion ``a_window_reads`` (the count against the checker's list,
       which the same ``flush_done`` clears). Not exercised, because the
       window and the testbench's window model present no request while
       they flush

Review of the bucket pull above half the bucket
-----------------------------------------------

The review took the requirements, the documents and the changed rules of
rate control, in which the pull of the bucket on a P picture's target is
capped at ``T >> 2`` while the level before the picture lies above ``B >> 1``
and PREV_STILL is clear, and at ``T >> 5`` otherwise, and in which the
picture loop rounds the coded mean with ``max(R, 2c)``. The cases were run on
the encoder model with the settings of ``make rate-model`` (a bucket of eight
targets, BUCKET_HIGH 80, QP 10 to 45 and a row step of 1, still detection off
where a run is held to the band) or of the detailed pans of ``make rate``
(Verification, section Rate cases). The model gives +1.40% to +6.73% for the
totals of seeds 110 to 114, the range measured on the RTL for the change.

The rounding term holds. Pictures have at least two rows, because the height
is at least 32. For every ``R`` from 2 to 12 and 128 and every ``f``, ``c``
equals ``R f`` less six times the rows planned one QP up, so a picture whose
rows took their plan returns ``qm6 = q6`` exactly, and ``c`` raises the term
above ``R`` only at 2 to 5 and 7 rows. Written as ``qm6 = floor(q6 + 6 (Kq -
Kp) / R + (max(R, 2c) - 2c) / 2R)``, with ``Kp`` the planned sum, the last
term lies between 0 and one half. Rows coded below their plan therefore never
raise ``qm6`` above ``q6``, and rows coded above it never lower it. One row
one QP up holds ``qm6`` at ``q6`` only from 7 rows on (at 7 rows for ``f`` of
3 to 5), as the plain rounding does. Row 0 is always coded at ``Qi``, so
``qm6`` never exceeds 306, and ``n6`` is clamped to ``6 Qmax``. ``R mod 6``
by the factor 171 is exact for every ``R`` below 515.

The cap itself holds at the edges. A bucket of 0 keeps the level at 0 and
``Te = T``. A bucket of 1 selects the quarter at a level of 1, whose eighth
is 0. For an odd bucket ``L > B >> 1`` is the same as a level above half, and
with BUCKET_HIGH 50 it is the same condition as the high mark, so every P
picture that leaves the level above half asks for a skip-only picture. The
skip-only picture keeps PREV_STILL, and the picture after it sees a level
lower by ``T`` less about 10 bytes. With three targets of 700 bytes, as in
``rate_scene_skip``, that picture aims at about 569 bytes (-19%) only when
the step left more than 1,740 bytes, which the step of that case does not. IDR
pictures keep their own target, and the P picture after a forced or periodic
IDR picture, or one after a change of geometry, takes the cap from the IDR
picture's level and ``mostly_still``, which is clear for an IDR picture that
is not analysed. A still picture sets PREV_STILL, and the
moving picture after it keeps the cap of a 32nd whatever the level, while the
still pictures drain the bucket by nearly ``T`` each. An early close returns
the level with PREV_STILL unchanged, and RING_NO_ROOM returns no state.
Two interleaved streams keep their own level, PREV_STILL and bucket size. No
cap lets ``Te`` fall below ``0.75 T``.

The faults are in the size and place of the cap. The pull of a 32nd pays back
at most ``60 T / 32``, about 1.9 targets, over 60 pictures, and 5% of 60
targets is 3 targets. The excess of a 60-picture total is the final level
plus whatever the clamp at ``B`` dropped. The quarter stops at half the
bucket, 4 targets in a bucket of eight, so a stream that falls to half at picture 12 ends at
``4 T - 48 T / 32 = 2.5 T`` (+4.2%) even when every later picture meets its
target exactly. That leaves half a target for everything else, one IDR
excess at the reset IDR_RATIO or less than a single illumination step. The
room that the Bucket section gives for two IDR pictures and a step is room in
a sequence whose excess stays below about 4.9 targets (3 allowed and 1.9 paid
back). A stream whose first pictures fill the bucket to its high mark (6.4
targets) has spent it before its first step, and the quarter pays back only
the part above half. The quarter was then removed, and the pull is capped
at ``T >> 5`` at every level. That fixes DR-31, DR-32 and DR-37 and leaves
DR-30 open with larger misses. The Fix column gives the state of each row,
and its last column names the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-30
     - The 60-picture total still misses for streams that start below the
       QP of their target, the case the quarter was made for. The porch
       with the light step (``illumination_step``, 176x144, 700 bytes)
       from a first QP of 24: the IDR picture is 2,823 bytes against 1,050
       and leaves 2,123 bytes (38%), below half, so only the 32nd acts, and
       the level is 2,078 at picture 29. The step picture (1,835 bytes)
       takes it to 3,213, and the total ends at +5.80% with a final level
       of 2,438 (3.5 targets). From QP 20 the quarter brings the level to
       2,698 at picture 12, and the total ends at +7.27%. Seeds 110, 112
       and 114 end at +5.90%, +6.73% and +5.53% with final levels of 3.5,
       4.0 and 3.3 targets. Their pictures 3 to 59 average 1.15, 1.11 and
       1.06 times their own target, more than a 32nd, so the level climbs
       to half and the quarter holds it there (mean 4.0, 3.7 and 3.7
       targets). Use case 4 asks for 5%.
     - High
     - Open, listed in the known issues (Targets). The quarter was
       removed to hold the band (DR-31), so the pull is a 32nd at every
       level and these totals are missed by more (``porch_light_q20``
       +10.0% and +11.6%, seeds 110, 112 and 114 at +10.1%, +9.4% and
       +10.3%). Caps set in targets, caps continuous in the level and strong
       pulls only after an IDR picture were measured on the model, and none
       met these totals with the band kept.
     - Runs ``porch_light_q20``, ``porch_light_q24`` and ``pan_noise4_q20``
       of ``make rate-model`` (from first QPs 20 and 24 at 176x144) and top
       cases 110, 112 and 114 (``make rate``), listed as missed
   * - DR-31
     - The quarter aims pictures 25% below the target after an
       illumination step. The Bucket section keeps it above half because no
       step of the runs from QP 30 passes 44%, but a stream that starts
       lower sits just below half when the step comes. The porch from QP 20
       is at 2,388 bytes (43%) at picture 29, the step picture takes it to
       3,523, and pictures 31 to 36 aim at 525 bytes instead of 679.
       Pictures 35 and 36 are 535 and 506 bytes, within 4% of their own
       target but 23.6% and 27.7% under the configured one. In seed 110
       (64x32, 160 bytes, held to the band) the level lies above 640 at
       pictures 26 to 31 and 52 to 55, and pictures 30, 31 and 54 are 129,
       131 and 134 bytes against an aim of 120, outside 15% of 160.
     - High
     - Fixed. The pull is capped at ``T >> 5`` at every level, whatever
       PREV_STILL holds (Rate control document, sections Targets and
       Bucket). ``porch_light_q20`` keeps the band (+14.1% and -8.9%). The
       skip-only pictures that the high mark brings after a step in streams
       that start far below their QP are listed in the known issues
       (Targets).
     - Top case ``rate_low_start_step`` (seed 115, ``make rate``), the
       detailed pan at 176x144 from QP 20 with the level above half the
       bucket at the step and pictures 13 to 17 checked against 15% of
       ``T``, which fails on the quarter (five pictures 16% to 30% low) and
       passes now (worst +8.7%). The full-bucket group of the rate control
       testbench and its rules check, which fail on the quarter
   * - DR-32
     - The cap is a step in the level. At 160 bytes and a bucket of 1,280,
       a level of 640 gives a target of 155 and 641 a target of 120, so one
       byte moves the target by 22% and ``d6`` of the same picture by 3
       sixths. Content that spends over its target holds the level at half,
       and the cap changes side 8, 10 and 6 times in seeds 110, 112 and
       114. In seed 110 pictures 27 to 32 aim at 120 and take ``qp6`` from
       221 up to 237 and back to 229, the level falls to 555, and pictures 33
       to 38 aim at 155 and take it down to 213.
     - Medium
     - Fixed by the cap of ``T >> 5`` at every level (DR-31), which has no
       threshold. ``Te`` moves by at most one byte for one byte of level.
     - The rules check of the rate control testbench, at levels next to
       half the bucket and next to the cap. Top-level rate case 110
   * - DR-33
     - Rows below ``k`` take their plan without the row step clamp, so the
       rule that a ``Step`` of 0 codes every row at ``Qi`` is false for
       pictures less than 7 MBs wide. At 64x32 (``k = 2``, two rows) with
       ROW_STEP 0 and ``q6`` of 183 (``f = 3``), row 0 is coded at QP 30
       and row 1 at 31.
     - Low
     - The row decisions section says that the rows below ``k`` take their
       plan without the row step clamp, and that a ``Step`` of 0 codes the
       later rows at the QP of row ``k - 1``. The design is unchanged.
     - Unit test of rate control with ROW_STEP 0 on pictures 4 to 6 MBs
       wide and a fraction of 3 to 5
   * - DR-34
     - The documents give figures of the rules before the change. The
       Rate cases section of the verification document gives the detailed
       pans at +7.9% to +10.3% with the old ``qp6`` lists, and the model's
       runs of them at +7.9% to +10.5%, while the current rules give
       +1.40% to +6.73% in seeds 110 to 114, and all five still miss the
       band. The Targets section of :doc:`known_issues` says that every
       60-picture case of ``make rate`` held to the total meets it (within
       +3.8%), and gives the walk-through at -23.6% and -25.3% and, with
       still detection off, +7.2% and +6.7% (missed), as the README does,
       while the model's document gives -27.85%, -29.65%, -0.08% and
       -0.72%. The failing seeds 110 to 114 are not among the failing tests
       of :doc:`known_issues`, and the model's document gives no figures
       for the detailed pan runs it describes.
     - Low
     - Fixed. The figures were taken again from ``make rate`` and ``make
       rate-model`` on the rules of the cap of a 32nd, the detailed pans
       are among the failing tests of :doc:`known_issues`, and the model's
       document gives the figures of every detailed pan run.
     - ``make rate`` and ``make rate-model``
   * - DR-35
     - The documents leave open what PREV_STILL holds after a ring burst
       fails twice before the last MB. Section Bus errors of
       :doc:`interface` lists QP6, the stored size, BUCKET_LEVEL, the scene
       flag and SKIP_NEXT, and not PREV_STILL.
     - Low
     - Open. The interface states that PREV_STILL keeps its value, as the
       sequencer's document has it.
     - Top-level case ``ring_error_rc`` with PREV_STILL read back
   * - DR-36
     - The documents leave open how the bucket serves a link that changes.
       The level is kept in bytes, is read only and is cleared only by a
       reset or by RESET_STATE, which forces an IDR picture. After RC_TARGET is halved
       from 700 to 350 with RC_BUCKET at 5,600, a level of 2,000 is 5.7 new
       targets. The pull of a 32nd (10 bytes) pays back 600 bytes in 60
       pictures, so 60 pictures at the new rate end at least 1,400 bytes
       (6.7%) over. Because the level settles near half the bucket (DR-30),
       the total also depends on RC_BUCKET, yet :doc:`interface` gives no
       RC_BUCKET for which use case 4 holds.
     - Low
     - Open. The interface states the bucket sizes, in targets, for which
       use case 4 is met, and what a change of RC_TARGET or RC_BUCKET does
       to the level.
     - Model run with RC_TARGET and RC_BUCKET changed in mid-sequence
   * - DR-37
     - Rate control off keeps the level and clears PREV_STILL. A stream at
       700 bytes and a bucket of 5,600 has a level of 3,000 after a still
       picture, which selects the 32nd, and is then coded for a while with
       RC_EN clear. Its first P picture after RC_EN is set again aims at 525
       bytes instead of 679, from a level that no picture since has
       entered. The documents do not say whether that is intended.
     - Low
     - Fixed by the cap of ``T >> 5`` at every level (DR-31). The picture
       aims at 679 bytes, as after any other picture, and the Rate control
       off section states that the level is kept and that the next P
       picture aims from it.
     - The rules check of the rate control testbench, whose random pictures
       turn rate control off and on with their level and PREV_STILL passed
       on
