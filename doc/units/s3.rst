Residual and reconstruction stage
=================================

Stage S3 (``gv_s3``) turns the decision of S2 into the MB's quantized levels,
its reconstruction and its MB layer decisions. It predicts intra MBs exactly
from reconstructed neighbours, takes the prediction of inter MBs from the
sub-pel unit's buffer, sends the residual through the transform and
quantization unit (``gv_tq``, which it contains), hands the reconstruction and
a deblocking record to the reconstruction queue, and offers the MB's syntax
record and level buffer to the CAVLC coder. For an Intra4x4 MB it also
chooses the mode of each 4x4 luma block in a predict, transform and
reconstruct loop.

The stage works on one MB at a time. It loads the source rows, the prediction
and the neighbour data into registers, computes the intra prediction when the
MB needs one, feeds the unit one 4x4 block per cycle and collects its levels,
reconstructions and coded block pattern. The level buffer has two banks, so
the coder reads one MB while the next is being transformed.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``flush``
     - ``gv_flush_if.dst``
     - flush pulse and current epoch
   * - ``commit``
     - ``gv_commit_if.dst``
     - commit reports of the writer, for the QP of the last committed MB
   * - ``s2_in``
     - ``gv_s2dec_if.dst``
     - MB record and S2 decision
   * - ``pred``
     - ``gv_fme_pred_if.reader``
     - prediction buffer reads and releases
   * - ``src_rd``
     - ``gv_srcbuf_rd_if.client``
     - source rows of the MB
   * - ``src_release``, ``src_release_mb_addr``
     - output
     - one-cycle pulse, the source of that MB is no longer needed
   * - ``row_rd``
     - ``gv_rowbuf_rd_if.client``
     - committed bottom rows of B, C and D
   * - ``nbr_rd``
     - ``gv_nbr_rd_if.client``
     - neighbour store entry of B
   * - ``recq_ready``
     - input
     - the reconstruction queue has room for an MB
   * - ``recq_begin``, ``recq_begin_addr``, ``recq_begin_epoch``
     - output
     - one-cycle pulse, an MB starts
   * - ``recq_blk_valid``, ``recq_blk_plane``, ``recq_blk_pos``, ``recq_blk_pix``
     - output
     - one reconstructed 4x4 block, samples in raster order
   * - ``recq_end``, ``recq_dbf``
     - output
     - one-cycle pulse, the MB is complete, with its deblocking record
   * - ``syn_out``
     - ``gv_mbsyn_if.src``
     - syntax record and level buffer read port
   * - ``idle``
     - output
     - no MB in the unit and none on offer

``recq_blk_plane`` is 0 for luma, 1 for Cb and 2 for Cr. ``recq_blk_pos`` is
4 times the block row plus the block column for luma and 2 times the block
row plus the block column for chroma. Every MB sends its 24 blocks between
``recq_begin`` and ``recq_end``, each once and in no fixed order.

MB sequence
-----------

#. ``s2_in.ready`` is high while the unit holds no MB. A record whose epoch
   differs from ``flush.epoch`` is taken and dropped at once.
#. When ``recq_ready`` is high, ``recq_begin`` is pulsed and the loads start
   together: the 24 source rows (not for P_Skip), the 24 prediction words (for
   P_L0_16x16 and P_Skip) and, when B is available, the neighbour entry of B,
   the bottom rows of B, of D when D is available and of C for an Intra4x4 MB
   whose ``c_avail`` is set.
#. An Intra16x16 MB starts both intra predictors once the neighbour rows have
   arrived, and an Intra4x4 MB the chroma predictor only. They write the
   prediction rows into the prediction registers.
#. Intra16x16 and P_L0_16x16 MBs feed the 24 blocks to ``gv_tq``: the luma
   blocks in ``luma4x4BlkIdx`` order, then Cb and Cr in ``chroma4x4BlkIdx``
   order, with ``last`` on the last Cr block. Levels go to the level buffer and
   reconstructions to the reconstruction queue. P_Skip and I_PCM MBs send their
   prediction or their source as the reconstruction, one block per cycle, and
   I_PCM writes its source samples into the level buffer. An Intra4x4 MB runs
   the block loop (section Intra4x4 loop), which sends the luma blocks one at a
   time, and the chroma blocks go between them.
#. ``recq_end`` is pulsed with the deblocking record, and ``src_release``
   with it.
#. The syntax record is offered on ``syn_out`` as soon as the coder has
   released the previous MB, and the unit takes the next MB.

Every prediction buffer handed over with ``pred_valid`` set is released once,
in the cycle after its last word arrives, or in the cycle after
``recq_begin`` for an MB that reads none (an intra MB of a P picture).

Neighbours
----------

A neighbour is available when it lies inside the picture and inside the
slice. The unit has no picture size, so it keeps the position of the last MB
whose address equals ``slice_first_mb`` and compares positions in raster
order. A is available when ``mb_x`` is not 0 and the MB is not the slice's
first.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Samples
     - Source
   * - left (A)
     - right column of the previous MB's reconstruction, luma 16 and Cb, Cr 8
       samples each, kept in registers as the blocks leave the unit
   * - above (B)
     - ``row_rd`` at (``mb_x``, ``mb_y``), word 0 luma and word 1 CbCr
   * - above-left (D)
     - ``row_rd`` at (``mb_x`` - 1, ``mb_y``), the last luma sample and the
       last CbCr pair
   * - above-right (C), Intra4x4 only
     - ``row_rd`` at (``mb_x`` + 1, ``mb_y``), luma word, samples 0 to 3
   * - Intra4x4 modes of A
     - modes of blocks 5, 7, 13 and 15 of the previous MB to reach
       ``recq_end``, or 2 each when it was not Intra4x4
   * - Intra4x4 modes of B
     - ``i4_bottom`` of B's neighbour entry when its ``i4`` is set, or 2 each

A row buffer request names an MB, and the response is the bottom row of the
MB above it. C is requested only for an Intra4x4 MB with ``c_avail`` set,
in the cycle after the request for D's chroma. The left registers and A's
modes are not reset by a flush and survive it, because the MB replayed after
a flush is either the first of its slice or I_PCM, and neither reads A. A's
modes are reset to 2.

Intra4x4 loop
-------------

``gv_s3_i4`` codes the 16 luma blocks of an Intra4x4 MB in
``luma4x4BlkIdx`` order, following the section "Intra4x4 coding (S3)" of the
picture and macroblock rules. It starts when the loads are complete and the
chroma prediction is written, and it takes a copy of A's right column then,
because the MB's own right column blocks overwrite the left registers during
the loop. Each block passes these steps:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycles
     - Work
   * - 1
     - neighbour samples into the edge registers, availability and
       ``predIntra4x4PredMode``
   * - 1
     - the candidate registers: the 13 edge samples, their 12 two-tap and 13
       three-tap averages and the DC value
   * - 5
     - two cost lanes take one mode each per cycle, even modes in lane 0 and
       odd modes in lane 1
   * - 5
     - lane pipeline: residual, horizontal and vertical Hadamard, four partial
       sums, halved sum with ``4 * lambda(qp)``, then the lowest cost
   * - 1
     - the chosen block goes to the block register in front of ``gv_tq``
   * - 17
     - ``gv_tq`` accepts it and returns its reconstruction, whose bottom row and
       right column are kept

Every predicted sample of every mode is one of the 39 candidates, chosen by a
constant table (``i4_select`` in ``gv_s3_pkg``), so the lanes and the final
prediction are plain selects. The edge runs from p[-1,3] through the corner
to p[7,-1], and the three-tap average of each end repeats its end sample,
which gives the two special values of the diagonal down left and horizontal
up modes. Unavailable above-right samples are replaced with p[3,-1] when the
edge is formed. A mode that needs an unavailable sample is costed but never
chosen. The mode penalty is added as ``8 * lambda`` before the halving, which
gives the same value as halving first.

Only the bottom row and the right column of each reconstructed block are
kept (two arrays of 4 by 16 samples), because later blocks read nothing
else. The chosen modes are kept by raster position for the predicted mode of
later blocks, ``i4_bottom`` and the next MB's A.

The luma blocks are ``TQ_LUMA4`` with ``intra`` set. Cb is sent in the gap
after luma block 0 is taken and Cr after block 1, so that each chroma group
is replayed before the next luma block arrives, because ``gv_tq`` holds back
``TQ_LUMA4`` blocks while a group waits. Luma block 15 carries ``last`` and
waits for the chroma, which it never does in practice. At most one luma
block is in ``gv_tq`` during the loop, and its reconstruction leaves in order
with the chroma reconstructions.

Intra prediction
----------------

The Intra16x16 predictor follows H.264 clause 8.3.3 and the chroma predictor
clause 8.3.4 for both components side by side, with the modes that S2 chose.
S3 trusts those modes to be available. An Intra16x16 filler MB is predicted
with DC for luma and chroma, whatever S2 sent.

Each predictor runs a six-cycle setup and then writes one row per cycle (16
luma rows, 8 chroma rows). The setup forms the differences and pair sums, the
weighted gradient terms, the gradients H and V with the edge sums, the plane
coefficients b and c with a and the DC values, the row 0 base and the column
terms b(x - 7) or b(x - 3), and finally the plane values of row 0. All weights are small constants and are
built from shifts and adds, one or two adds per cycle. Each plane row adds c
to 16 accumulators of 17 bits, which hold the largest intermediate value of
either plane formula.

Residual path
-------------

Blocks leave a register in front of ``gv_tq`` at up to one per cycle. The
unit's ``in_ready`` holds them back around DC groups. Luma blocks are
``TQ_LUMA16`` with ``intra`` set for Intra16x16, ``TQ_LUMA4`` with ``intra``
set for Intra4x4 and ``TQ_LUMA4`` without it for P_L0_16x16. The chroma
blocks of intra MBs have ``intra`` set, and every block carries the record's
QP. An Intra16x16 filler
MB sends its prediction as its source, so its levels are zero and its
reconstruction is the prediction.

The results are collected as they leave the unit:

* the levels of each block into the level buffer, word ``lvl.blk``;
* ``lvl.nz`` of each luma block, and for Intra16x16 the nonzero DC levels,
  as the ``nz`` flags of the deblocking record (bit 4 by + bx);
* ``lvl.total`` of the right column blocks (luma 5, 7, 13 and 15, chroma 1
  and 3) for the next MB's ``left_tc``;
* the coded block pattern.

The MB is complete when the reconstruction marked ``last`` and the coded
block pattern have arrived. Intra16x16 and P_L0_16x16 MBs take at most 103
cycles from ``recq_begin`` to ``recq_end`` and Intra4x4 MBs at most 509 when
no source read is refused.

Level buffer
------------

The level buffer is a ``gv_ram_1r1w`` of 64 words of 208 bits, one word per
block, with 16 levels of 13 bits. Bank b holds words 32 b to 32 b + 26, in the
layout of the CAVLC coder. ``syn_out.lvl_addr`` selects word
``lvl_addr[8:4]`` of the bank on offer, and the level at scan index
``lvl_addr[3:0]`` leaves sign-extended on ``lvl_data`` in the next cycle. An
I_PCM MB writes its source into words 0 to 23, luma rows first, then for Cb
and for Cr one word per two rows, so that the address of each sample is its
raster position in the CAVLC coder's I_PCM order.

The bank written is never the bank on offer. The offered bank changes with
each offer, and the unit offers the next MB only after ``syn_out.ready``.

Syntax record
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``rec``
     - the S2 record with ``mv_x``, ``mv_y`` set to the final vector (the
       chosen vector for P_L0_16x16, the P_Skip vector for P_Skip and 0 for
       intra MBs) and ``qp`` set to the MB's QP (section QP)
   * - ``kind``
     - the S2 kind, with P_L0_16x16 coded as P_Skip when its vector equals the
       P_Skip vector and its coded block pattern is 0
   * - ``i16_mode``
     - the mode used, for Intra16x16
   * - ``chroma_mode``
     - the mode used, for Intra16x16 and Intra4x4
   * - ``i4_prev_flag``, ``i4_rem_mode``
     - per ``luma4x4BlkIdx``, for Intra4x4. ``i4_rem_mode`` is 0 where the flag
       is set
   * - ``i4_bottom``
     - modes of blocks 10, 11, 14 and 15, index 0 leftmost, for Intra4x4
   * - ``mvd_x``, ``mvd_y``
     - vector minus predictor, for P_L0_16x16
   * - ``cbp_luma``, ``cbp_chroma``
     - from ``gv_tq``, for Intra16x16, Intra4x4 and P_L0_16x16
   * - ``qp_delta``
     - for Intra16x16, and for Intra4x4 and P_L0_16x16 with a nonzero coded
       block pattern, ``rec.qp`` minus the QP predictor, wrapped into -26 to 25
   * - ``above_avail``, ``left_avail``
     - availability of B and A
   * - ``above_tc``
     - bottom counts of B's neighbour entry, 16 when B is I_PCM
   * - ``left_tc``
     - right column counts of the previous MB, 16 for I_PCM and 0 for P_Skip
   * - other fields
     - 0

``above_tc`` and ``left_tc`` are zero for MBs that code no residual blocks
(P_Skip and I_PCM), and when the neighbour is not available. The unit does
not know the left counts of an I_PCM MB replayed after a flush, and the
coder never reads them.

QP
--

The QP predictor is ``rec.qp`` for the first MB of a slice and otherwise the
QP of the previous MB. An MB that codes ``mb_qp_delta`` has ``rec.qp`` as its
QP, and every other MB, I_PCM included, has the predictor. The MB's QP
replaces ``rec.qp`` in the syntax record, so the writer's commit report
carries it. For the first MB of a slice the two are equal, which keeps the
slice QP of the header unchanged.

The QP of the previous MB is kept in one register, loaded with the QP of
every MB at ``recq_end``. A flush drops every MB after the last commit, and
the MB that follows it is the first of its slice or an I_PCM replay of the MB
after the last committed one. The flush therefore loads the register with the
QP of the last ``COMMIT_OK`` report, taken from the report itself when it
comes in the flush cycle. The writer reports every commit before the replay
decision that causes the flush, so that report is always the predecessor's.

Deblocking record
-----------------

``mb_x``, ``mb_y`` and the final vector come from the record. ``left_avail``
and ``top_avail`` are set when ``mb_x`` and ``mb_y`` are not 0. ``intra`` is
set for Intra16x16, Intra4x4 and I_PCM. ``qp`` is 0 for I_PCM and the MB's QP
otherwise. ``nz`` is 0 for P_Skip and I_PCM.

Flush and reset
---------------

A flush pulse drops the MB in the unit. Loads stop, their requests are
withdrawn, and no release, ``recq_end`` or ``src_release`` is sent for it.
Blocks already given to ``gv_tq`` cannot be withdrawn, because its DC groups
must close, so the rest of the MB's blocks are fed and all results are thrown
away before the next MB is taken. A flush stops the Intra4x4 loop at once,
and the blocks it has not sent are fed from the source and prediction
registers, chroma first, so that the MB still ends with luma block 15. An MB on offer on ``syn_out`` stays there
until the coder takes it. ``s2_in.ready`` is low in the flush cycle. A source
or prediction row returned in the flush cycle is still written into its store,
because the flush arrives late for the stores' wide enables, and the next MB
writes every row again before it reads one.

Reset clears every control register. While ``rst_n`` is low every valid and
ready output is low.

Checker
-------

``gv_s3_chk`` is bound to ``gv_s3``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Property
   * - ``a_quiet_in_reset``, ``a_known``
     - no handshake output in reset, and every one known after it
   * - ``a_flush_not_ready``
     - no record is taken in the flush cycle
   * - ``a_kind_supported``, ``a_inter_has_pred``
     - the S2 kind is P_Skip, P_L0_16x16, Intra16x16, Intra4x4 or I_PCM, and
       inter MBs have a prediction buffer
   * - ``a_modes_available``
     - the Intra16x16 and chroma modes need only available neighbours
   * - ``a_i4_mode_available``
     - each chosen Intra4x4 mode needs only the samples that the availability
       table of its block allows
   * - ``a_i4_one_block``
     - during the loop, a luma block enters ``gv_tq`` only when no luma block
       is in it
   * - ``a_i4_last``
     - the block that ends an Intra4x4 MB is luma block 15
   * - ``a_right_request``
     - a row request at ``mb_x`` + 1 is made only for an Intra4x4 MB with
       ``c_avail`` set
   * - ``a_release_owed``, ``a_read_owned``
     - buffers are read and released only while handed over
   * - ``a_src_hold``, ``a_src_response``, ``a_src_release_addr``
     - source requests hold until taken or flushed, their responses come in
       the next cycle, and the release names the MB in the unit
   * - ``a_begin_ready``, ``a_blk_in_mb``, ``a_end_complete``
     - one ``recq_begin`` and ``recq_end`` pair per MB, with each of the 24
       blocks once in between
   * - ``a_budget``
     - at most 600 cycles between ``recq_begin`` and ``recq_end``, not
       counting refused source requests
   * - ``a_syn_stable``
     - the syntax record and its bank hold until ``syn_out.ready``
   * - ``a_lvl_owner``, ``a_lvl_clamp``, ``a_lvl_block``
     - no write to the bank on offer, levels within plus or minus 2063, and
       only the 27 block words are written
   * - ``a_idle``
     - ``idle`` only without an MB in the unit or on offer

Verification
------------

The testbench ``tb_s3`` runs pictures of 4 to 6 by 2 to 4 MBs of noise,
gradients, flat and checkered content. Stubs stand in for S2, the prediction
buffers, the source buffer, the row buffer, the neighbour store, the
reconstruction queue and the CAVLC coder, with random ready and delays. The
expected levels, reconstruction, syntax and deblocking records come from the
C models of transform and quantization and of the intra predictors
(``dv/model/gv_s3_ref.c``), and for Intra4x4 luma from the block loop of the
Intra4x4 reference model (``dv/model/gv_i4_ref.c``), which gives the modes,
flags, levels and reconstruction. The row buffer returns the model's
reconstruction and refuses a read of an MB that has not committed or lies
outside the picture. The neighbour store returns the committed entries,
with their Intra4x4 modes. The reader reads the coded blocks the way the
coder does.

The tests cover IDR and P pictures with every MB kind and intra mode, fillers,
P_L0_16x16 MBs on the P_Skip vector or differing from it in one component,
QP 0 and 51, row QPs 26 apart in both directions, commit reports with the
model's QP of each MB taken by the reader, flushes at random points
(a third of them while blocks are in ``gv_tq``) followed by slice cap or
I_PCM replays, records of an old epoch, and resets in mid-picture followed by
a record in the first cycle after reset. Intra4x4 MBs appear in every
picture, with A and B of every kind, in the first row and column, in the last
column (C outside the picture), after slices that start inside a row (C and
B outside the slice, or C inside it with B outside), at QP 0 and 51, under
flushes and resets inside the loop, and as the record in the first cycle
after a reset. The testbench prints how often each of these cases and each
of the nine modes occurred.

.. list-table:: Measured results
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Result
   * - Longest Intra16x16 or P_L0_16x16 MB, ``recq_begin`` to ``recq_end``
     - 103 cycles
   * - IDR picture of Intra16x16 MBs, every port ready
     - 106 cycles per MB
   * - P picture of P_L0_16x16 MBs, every port ready
     - 88 cycles per MB
   * - Longest Intra4x4 MB, ``recq_begin`` to ``recq_end``
     - 509 cycles
   * - IDR picture of Intra4x4 MBs, every port ready
     - 512 cycles per MB

The throughput rows use a reader that takes each MB without reading its
levels. With the reader reading every coded level, the coder and not S3 sets
the pace of Intra16x16 MBs. The testbench passes in the simulator with seeds
1 and 2 and from random initial state, and in Verilator with seeds 1 to 12.

Synthesis
---------

Synthesis for ASAP7 at the slow corner and 1667 ps (``make synth
SYNTH_TOP=gv_s3``), with the level buffer and the block store of ``gv_tq``
mapped to their macros, gives about 103,700 cells, 24,200 of them registers
(``gv_tq`` included), and meets the clock with a worst setup slack of 91 ps in
the MB sequencer of the controller. In the whole design the path from the
block number through the edge selects and the three-tap averages into the
candidate registers missed by up to 243 ps, so the edge samples are registered
before the averages, which costs one cycle per block. The source and
prediction registers (3,072 bits each) stay below the size at which an array
must use a RAM wrapper, and so do the loop's edge arrays (1,024 bits).
