Picture and macroblock rules
============================

This document gives the rules that span several units: how a job becomes a
picture, the order and contents of the MB records, the neighbour data each
stage sees, the MB type decision of S2 and the coding rules of S3. The unit
documents describe how each unit carries them out. The reference model
repeats every rule here exactly.

Picture setup
-------------

A job of stream ``s`` is set up from the job's parameters and the state of
``s`` (``gv_stream_state_t``) as they are when the job leaves the queue.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``mb_cols``, ``mb_rows``
     - width and height divided by 16, rounded up
   * - ``crop_right``, ``crop_bottom``
     - ``16 * mb_cols - width`` and ``16 * mb_rows - height``, in pixels
   * - ``pic_type``
     - ``PIC_IDR`` when any rule of the next table holds, otherwise
       ``PIC_P_SKIP`` when ``skip_next`` is set, otherwise ``PIC_P``
   * - ``new_sps``
     - set for an IDR picture
   * - ``qp``
     - the job's QP
   * - ``frame_num``
     - 0 for an IDR picture, otherwise the state's ``frame_num`` plus 1,
       modulo 65536
   * - ``idr_pic_id``
     - the state's ``idr_pic_id`` (used by IDR pictures only)
   * - reconstruction buffer
     - buffer 0 when the state has no valid reference, otherwise the buffer
       that is not ``ref_buf``
   * - ``ref_base``
     - ``recon_base0`` or ``recon_base1`` as named by ``ref_buf``
   * - ``analysed``
     - set for a ``PIC_P`` picture, and for a ``PIC_IDR`` picture whose
       stream has a valid reference of the same geometry (interface document,
       section Motion-map history)
   * - ``mmap_hist``
     - set when the picture has motion-map history (interface document,
       section Motion-map history)
   * - ``mmap_prev_base``
     - the state's ``mmap_prev_base``, where the history is read

.. list-table:: IDR rules
   :header-rows: 1
   :widths: 100

   * - Rule
   * - The state has no valid reference (``ref_valid`` clear)
   * - The job has ``FORCE_IDR`` set
   * - The reference is damaged (``ref_damaged`` set)
   * - ``idr_period`` is not 0 and ``pics_since_idr + 1`` is at least
       ``idr_period``
   * - The width, height, ``recon_stride``, ``recon_base0`` or
       ``recon_base1`` differ from those stored with the reference

When the job completes, the state of its stream is written back with
``ref_valid`` set, ``ref_buf`` naming the buffer just written, the
reference geometry and buffer addresses of this job, ``frame_num`` of this
picture, ``idr_pic_id`` plus 1 after an IDR picture, ``pics_since_idr`` 0
after an IDR picture and plus 1 otherwise, the fractional QP ``qp6`` that
rate control returns, and ``ref_damaged`` set when the writer reported
``idr_next``, a write error hit the reconstruction or the motion map, or a
read of the reference window failed in a picture other than IDR.
``mmap_hist_valid`` is set when the picture was analysed by pre-analysis with
``mmap_enable`` set and no motion map write failed, and ``mmap_prev_base``
takes the job's ``mmap_base``. A skip-only picture keeps both. A
job that ends with ``STATUS_RING_NO_ROOM`` or ``STATUS_ABORTED_QUEUED`` leaves the state
unchanged.

MB records
----------

The sequencer issues the MBs of a picture in raster order, from address 0
to ``mb_cols * mb_rows - 1``. Each record (``gv_mb_rec_t``) holds:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``mb_addr``, ``mb_x``, ``mb_y``
     - address and position
   * - ``slice_first_mb``
     - first MB of the current slice: 0, or the MB replayed after a slice cap
   * - ``first_in_slice``
     - set for MB 0 and for an MB replayed after a slice cap
   * - ``qp``
     - the row QP from rate control, replaced in S3 by the QP that the MB is
       coded with ("Residual and reconstruction stage", section QP)
   * - ``force_pcm``
     - set for an MB replayed after ``COMMIT_REPLAY_PCM``
   * - ``filler``
     - set by the issue unit after a failed read (section Filler MBs)
   * - ``unanalysed``
     - set by the issue unit after a failed window read in an IDR picture
       (section Filler MBs)
   * - ``still``, ``moving``, ``roi``, ``zero_sad``
     - set in S1 from pre-analysis
   * - ``best_sad``
     - set in S1: the SAD of the integer search's final vector, or
       ``zero_sad`` when the search ends at the zero vector or does not run
   * - ``mv_x``, ``mv_y``
     - set in S3: the final vector, the P_Skip vector for a P_Skip MB, and 0
       for an intra MB
   * - ``epoch``
     - the sequencer's current flush epoch

A neighbour N of the MB at (x, y) is available when it lies inside the
picture and its address is at least ``slice_first_mb``. The neighbours are A
(x-1, y), B (x, y-1), C (x+1, y-1) and D (x-1, y-1).

The sequencer issues an MB only after the MB at address ``mb_addr -
mb_cols + 1`` has committed (or when that address is below the slice's first
MB), so B, C and D are committed and final when any stage works on the MB.

Filler MBs
----------

An MB needs failed data when a beat of its source, or of the reference window
around it, came back from the bus with an error. Such an MB and every later MB
of its row are filler MBs. The source buffer marks the MB as S1 takes it, the
window marks it at the S1 advance (luma) and at the S2 advance (luma and
chroma), and the issue unit sets ``filler`` in the record. An MB forced to
I_PCM is never a filler, because its reconstruction is its source, but it
still makes the rest of its row fillers. The marks follow the picture across
replays, so a replayed MB inside the marked part of a row stays a filler.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Picture
     - Filler
   * - ``PIC_P``, ``PIC_P_SKIP``
     - P_Skip with the P_Skip vector, forced by the sub-pel unit
   * - ``PIC_IDR``
     - I16x16 with DC luma and chroma prediction and no residual

Both reconstruct exactly as the decoder does when they pass through the
pipeline, except a P_Skip filler whose window held failed data. That
prediction differs from the decoder's, so a failed window read in a picture
other than IDR damages the reference, and the next picture of the stream is
IDR. A failed source read loses no reference data. Fillers commit like any
other MB, pre-analysis leaves them out of its statistics, and the completion
counts them with the fillers of an early close.

In an IDR picture the window is read only for the zero-vector SAD of
pre-analysis, so a bad window mark there makes no filler and does not carry
to the rest of the row. The issue unit sets ``unanalysed`` instead on each
MB whose window was marked at S1 or S2, forced I_PCM MBs included. The MB is
coded as without the error, and pre-analysis and rate control leave it out
of their statistics as they do a filler, while pre-analysis writes it the
map byte of a filler. A source mark in an IDR picture still makes fillers.

The reference model takes the failed rows of each plane as an input, and the
top-level testbench compares the pictures with read errors and every picture
after them.

Search mode
-----------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Record
     - Integer search mode
   * - ``PIC_P``, not ``force_pcm``
     - ``IME_SEARCH``
   * - ``PIC_P`` with ``force_pcm``, or ``PIC_IDR`` with a valid reference
       of the same geometry
     - ``IME_ZERO_ONLY``, so pre-analysis still runs
   * - any other
     - ``IME_BYPASS``

A forced I_PCM MB is searched with the zero vector only, so that
pre-analysis gives it the SAD and flags of its first pass. In bypass it
would reach its commit with a SAD of 0 and every flag clear, and a moving MB
coded as I_PCM at low QP would be missing from the motion map, the moving
count and the histogram.

Neighbour data
--------------

The neighbour store holds one ``gv_nbr_t`` per MB column, written when an MB
commits with ``COMMIT_OK``. ``inter`` is set for P_L0_16x16 and P_Skip,
``intra`` for I16x16, I4x4 and I_PCM, and the vector is the record's final
vector. The total coefficient counts of the bottom blocks come from the
commit report, and so do ``i4_bottom``, the Intra4x4 modes of blocks 10,
11, 14 and 15 (index 0 leftmost) of an Intra4x4 MB, which are 0 for every
other MB. The sequencer reads B, C and D for the integer search and sub-pel
refinement (``gv_ime_nbr_t``, with ``avail`` from the rule above), and S3
reads B for the CAVLC coder's ``above_tc`` and for the Intra4x4 modes above.

MB type decision (S2)
---------------------

The decision is made on each MB after sub-pel refinement, in this order:

#. ``force_pcm``: I_PCM.
#. A filler of an IDR picture: I16x16 with DC modes.
#. A P picture with ``forced`` in the refinement result (still, filler or
   skip-only MB): ``forced_kind`` with the refinement's vector.
#. A P picture: P_L0_16x16 with the refined vector when the record's
   ``moving`` is clear or its ``cost`` is at most the intra cost.
#. Intra4x4 when ``cost4`` is below ``cost16``, and I16x16 otherwise.

An MB of a P picture that pre-analysis does not flag as moving is never
coded intra other than as an I_PCM replay, because the intra estimate
misjudges exactly those MBs. It predicts from source samples, while the
inter cost is measured against the reconstructed reference. On noisy static content at high QP the reference of
some MBs holds a coding error of several levels per sample that the intra
estimate does not see and that an intra MB at the same QP does not remove
either. Such an MB was coded as I16x16 in every
picture, and up to 10% of the MBs of a static scene were not P_Skip. As
P_L0_16x16 it is coded as P_Skip whenever its residual quantizes to zero.

The Intra16x16 cost is ``cost16 = satd16 + lambda(qp) * 8``, with ``lambda``
the table of the integer search. ``satd16`` is the smallest SATD of the
available Intra16x16 modes, taken over the 16 luma 4x4 blocks as the sub-pel
unit defines SATD. The Intra4x4 cost is ``cost4 = satd4 + lambda(qp) * 64``
(section "Intra4x4 estimate"), and the intra cost is the lower of the two.
The 64 stands for the 16 block modes at 4 bits each. The estimate knows
neither the predicted modes nor the reconstructed neighbours, and a smaller
term let Intra4x4 replace P_Skip and P_L0_16x16 MBs of noisy static content
at high QP in the reference model and more than doubled their size at QP 51.

The Intra16x16 and chroma modes are chosen in S2 on estimated neighbour
samples, because the left MB is not reconstructed yet:

* The above samples are the unfiltered reconstructed bottom row of B, and
  the above-left sample is the last sample of D's bottom row.
* The left samples are the source samples of the right column of A.

Availability follows the neighbour rule above. Vertical needs the above
samples, horizontal the left samples and plane all three, and DC is always
available. Prediction follows H.264 clause 8.3.3 on these samples. The mode
with the smallest SATD is chosen, and a tie goes to the lower mode number
(vertical 0, horizontal 1, DC 2, plane 3). The chroma mode is chosen the same
way from H.264 clause 8.3.4, with the SATD summed over the eight chroma 4x4
blocks of both components, and a tie goes to the lower mode number (DC 0,
horizontal 1, vertical 2, plane 3). A chroma mode is chosen for every intra
MB.

The decision returns ``inter`` set for P_L0_16x16 and P_Skip to the sub-pel
unit, with the vector, so that the next MB's neighbour A is known there.

Intra4x4 estimate
-----------------

S2 estimates the Intra4x4 cost on source samples, because the blocks of the
MB are not reconstructed yet and S3 chooses their modes. Each of the 16 luma
blocks, at block column ``bx`` and block row ``by`` of the MB, is predicted
with the vertical, horizontal and DC modes of H.264 clause 8.3.1.2 (modes 0,
1 and 2) from these samples:

* above: source row ``4 by - 1`` of the MB when ``by`` is above 0, and the
  estimated above samples of the Intra16x16 modes (the bottom row of B) when
  ``by`` is 0;
* left: source column ``4 bx - 1`` of the MB when ``bx`` is above 0, and the
  estimated left samples (the source right column of A) when ``bx`` is 0.

The above samples of a block in row 0 are available when B is, and the left
samples of a block in column 0 when A is. Vertical needs the above samples,
horizontal the left samples, and DC is always available and follows the
clause for missing samples. The cost of a block is the smallest sum of the
absolute Hadamard coefficients of its residual over its available modes, not
halved, and a tie goes to the lower mode number. ``satd4`` is the sum of the 16 block costs, halved and truncated.
The estimate uses no above-right sample and no mode bits, so it is a coarse
bound of what S3 reaches with nine modes.

A C availability flag (``c_avail``) goes with the decision to S3 for every
MB. C is available when ``mb_y`` is above 0, ``mb_x + 1`` is below the width
in MBs and ``mb_addr - width + 1`` is at least ``slice_first_mb``.

Coding rules (S3)
-----------------

S3 predicts from true reconstructed samples with the chosen modes: the
unfiltered reconstruction of A for the left samples, and the committed bottom
rows of B and D for the above and above-left samples. Inter MBs use the
prediction of the chosen vector, and P_Skip MBs the prediction of the P_Skip
vector, both from the sub-pel unit.

* A P_Skip MB has no residual, and its reconstruction is its prediction.
* A P_L0_16x16 MB whose vector equals the P_Skip vector and whose coded block
  pattern is 0 is coded as P_Skip.
* An I_PCM MB codes its source samples, which are its reconstruction.
* ``mvd`` is the vector minus the predictor of the sub-pel unit.
* The QP predictor is the slice QP for the first MB of a slice and otherwise
  the QP of the previous MB of the slice. ``mb_qp_delta`` is coded for
  I16x16 MBs and for MBs with a nonzero coded block pattern, and it is the
  record's QP minus the predictor. Every other MB takes the predictor as its
  QP. The QP given to the deblocking filter is the MB's QP, and 0 for I_PCM,
  whose own QP for the predictor is the predictor.

Intra4x4 coding (S3)
--------------------

S3 codes the 16 luma blocks of an Intra4x4 MB one at a time in
``luma4x4BlkIdx`` order, because each block is predicted from the
reconstruction of the blocks before it. For every block it forms the
neighbour samples of H.264 clause 8.3.1.2 from true reconstructed samples:
the MB's own reconstructed blocks inside the MB, the unfiltered
reconstruction of A on the left, and the committed bottom rows of B above,
C above right and D above left. Availability follows clause 6.4.11.4 with
the neighbour rule of this document:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Samples of the block
     - Available when
   * - left, in column 0
     - A is available
   * - above, in row 0
     - B is available
   * - above-left, block 0
     - D is available
   * - above-left, other blocks in row 0
     - B is available
   * - above-left, other blocks in column 0
     - A is available
   * - above-right, blocks 0, 1 and 4
     - B is available
   * - above-right, block 5
     - C is available (``c_avail`` of the decision)
   * - above-right, blocks 3, 7, 11, 13 and 15
     - never
   * - every sample inside the MB
     - always

When the above-right samples are not available and the above samples are,
the above-right samples are replaced with the last above sample, as the
clause states. The modes need these samples:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Mode
     - Needs
   * - 0 vertical, 3 diagonal down left, 7 vertical left
     - above
   * - 1 horizontal, 8 horizontal up
     - left
   * - 2 DC
     - nothing
   * - 4 diagonal down right, 5 vertical right, 6 horizontal down
     - above, left and above-left

The predicted mode ``predIntra4x4PredMode`` follows clause 8.3.1.1. The
neighbouring block in A or B gives its own mode when that MB is Intra4x4 and
2 when it is any other kind (inter MBs included, because
``constrained_intra_pred_flag`` is 0), and the predicted mode is 2 when A or B
is not available. A's modes are those of the MB coded just before in the same
slice, and B's come from ``i4_bottom`` of the neighbour store.

Each available mode ``m`` is costed as

.. code-block:: text

   cost(m) = satd(m) + (m == predIntra4x4PredMode ? 0 : 4 * lambda(qp))

with ``satd(m)`` the sum of the absolute Hadamard coefficients of the
block's residual, halved and truncated, and ``qp`` the record's QP. The mode
with the lowest cost is chosen, and a tie goes to the lower mode number. The
residual of that mode passes the forward transform and the quantizer as a
block of 16 coefficients with the intra rounding offset at the record's QP,
and its reconstruction (prediction plus inverse path, clipped) is what later
blocks predict from. ``prev_intra4x4_pred_mode_flag`` is 1 when the chosen
mode equals the predicted mode, and ``rem_intra4x4_pred_mode`` is otherwise
the chosen mode when it is below the predicted mode and the chosen mode minus
1 when it is above (the syntax record carries 0 when the flag is 1).

The chroma of an Intra4x4 MB is predicted with the chroma mode chosen in S2
and coded as for Intra16x16. ``coded_block_pattern`` is formed as for
P_L0_16x16 from the 16 luma blocks and the chroma, and ``mb_qp_delta``
follows the QP rule above. An Intra4x4 MB whose coded block pattern is 0
takes the predictor as its QP, and its reconstruction is its prediction,
whatever QP quantized it. The deblocking filter sees the MB as intra.

S3 takes at most 600 cycles for an Intra4x4 MB, from the start of the MB
until its last block has been reconstructed.
