Residual and reconstruction stage
=================================

Stage S3 (``gv_s3``) turns the decision of S2 into the MB's quantized levels,
its reconstruction and its MB layer decisions. It predicts intra MBs exactly
from reconstructed neighbours, takes the prediction of inter MBs from the
sub-pel unit's buffer, sends the residual through the transform and
quantization unit (``gv_tq``, which it contains), hands the reconstruction and
a deblocking record to the reconstruction queue, and offers the MB's syntax
record and level buffer to the CAVLC coder.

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
     - committed bottom rows of B and D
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
   the bottom rows of B and, when D is available, of D.
#. An Intra16x16 MB starts both intra predictors once the neighbour rows have
   arrived. They write the prediction rows into the prediction registers.
#. Intra16x16 and P_L0_16x16 MBs feed the 24 blocks to ``gv_tq``: the luma
   blocks in ``luma4x4BlkIdx`` order, then Cb and Cr in ``chroma4x4BlkIdx``
   order, with ``last`` on the last Cr block. Levels go to the level buffer and
   reconstructions to the reconstruction queue. P_Skip and I_PCM MBs send their
   prediction or their source as the reconstruction, one block per cycle, and
   I_PCM writes its source samples into the level buffer.
#. ``recq_end`` is pulsed with the deblocking record, and ``src_release``
   with it.
#. The syntax record is offered on ``syn_out`` as soon as the coder has
   released the previous MB, and the unit takes the next MB.

Every prediction buffer handed over with ``pred_valid`` set is released once,
in the cycle after its last word arrives, or in the cycle after
``recq_begin`` for an MB that reads none (an intra MB of a P picture).

S2 does not decide Intra4x4 in this release. A record with that kind is coded
as Intra16x16, and the checker reports it.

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

A row buffer request names the current MB, and the response is the bottom row
of the MB above it. The left registers are not reset and survive a flush,
because the MB replayed after a flush is either the first of its slice or
I_PCM.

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
``TQ_LUMA16`` with ``intra`` set for Intra16x16 and ``TQ_LUMA4`` without it
for P_L0_16x16, and every block carries the record's QP. An Intra16x16 filler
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
block pattern have arrived. Intra16x16 and P_L0_16x16 MBs take at most 102
cycles from ``recq_begin`` to ``recq_end`` when no source read is refused.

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
     - the S2 record with ``mv_x``, ``mv_y`` set to the final vector: the
       chosen vector for P_L0_16x16, the P_Skip vector for P_Skip and 0 for
       intra MBs
   * - ``kind``
     - the S2 kind, with P_L0_16x16 coded as P_Skip when its vector equals the
       P_Skip vector and its coded block pattern is 0
   * - ``i16_mode``, ``chroma_mode``
     - the modes used, for Intra16x16
   * - ``mvd_x``, ``mvd_y``
     - vector minus predictor, for P_L0_16x16
   * - ``cbp_luma``, ``cbp_chroma``
     - from ``gv_tq``, for Intra16x16 and P_L0_16x16
   * - ``qp_delta``
     - for Intra16x16 and for P_L0_16x16 with a nonzero coded block pattern,
       ``rec.qp`` minus the QP predictor, wrapped into -26 to 25
   * - ``above_avail``, ``left_avail``
     - availability of B and A
   * - ``above_tc``
     - bottom counts of B's neighbour entry, 16 when B is I_PCM
   * - ``left_tc``
     - right column counts of the previous MB, 16 for I_PCM and 0 for P_Skip
   * - Intra4x4 fields
     - 0

``above_tc`` and ``left_tc`` are zero for MBs that code no residual blocks
(P_Skip and I_PCM), and when the neighbour is not available. The unit does
not know the left counts of an I_PCM MB replayed after a flush, and the
coder never reads them.

QP
--

The QP predictor is ``rec.qp`` for the first MB of a slice and otherwise the
QP of the previous MB. An MB that codes ``mb_qp_delta`` has ``rec.qp`` as its
QP, and every other MB, I_PCM included, has the predictor. The QP of each MB
is kept in a 16-entry table indexed by the low address bits, so an I_PCM MB
replayed after a flush finds the QP of its committed predecessor. This holds
while fewer than 16 MBs pass S3 between a commit and the next replay.

Deblocking record
-----------------

``mb_x``, ``mb_y`` and the final vector come from the record. ``left_avail``
and ``top_avail`` are set when ``mb_x`` and ``mb_y`` are not 0. ``intra`` is
set for Intra16x16 and I_PCM. ``qp`` is 0 for I_PCM and the MB's QP
otherwise. ``nz`` is 0 for P_Skip and I_PCM.

Flush and reset
---------------

A flush pulse drops the MB in the unit. Loads stop, their requests are
withdrawn, and no release, ``recq_end`` or ``src_release`` is sent for it.
Blocks already given to ``gv_tq`` cannot be withdrawn, because its DC groups
must close, so the rest of the MB's blocks are fed and all results are thrown
away before the next MB is taken. An MB on offer on ``syn_out`` stays there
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
     - the S2 kind is P_Skip, P_L0_16x16, Intra16x16 or I_PCM, and inter MBs
       have a prediction buffer
   * - ``a_modes_available``
     - the intra modes need only available neighbours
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
(``dv/model/gv_s3_ref.c``), and the row buffer returns the model's
reconstruction. The reader reads the coded blocks the way the coder does.

The tests cover IDR and P pictures with every MB kind and intra mode, fillers,
P_L0_16x16 MBs on the P_Skip vector or differing from it in one component,
QP 0 and 51, row QPs 26 apart in both directions, flushes at random points
(a third of them while blocks are in ``gv_tq``) followed by slice cap or
I_PCM replays, records of an old epoch, and resets in mid-picture followed by
a record in the first cycle after reset.

.. list-table:: Measured results
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Result
   * - Longest MB, ``recq_begin`` to ``recq_end``
     - 102 cycles
   * - IDR picture of Intra16x16 MBs, every port ready
     - 105 cycles per MB
   * - P picture of P_L0_16x16 MBs, every port ready
     - 88 cycles per MB

The throughput rows use a reader that takes each MB without reading its
levels. With the reader reading every coded level, the coder and not S3 sets
the pace of Intra16x16 MBs. The testbench passes in the simulator with seeds
1 and 2 and from random initial state, and in Verilator with seeds 1 to 12.

Synthesis
---------

Synthesis for ASAP7 at the slow corner and 1667 ps, with the level buffer and
the block store of ``gv_tq`` as black boxes, gives about 88,200 cells, 22,300
of them registers (``gv_tq`` included), and meets the clock with a worst setup
slack of 43 ps inside ``gv_tq``. The layout estimate puts the latest path
from the level buffer through the scan index select to ``syn_out.lvl_data``.
The source and prediction registers (3,072 bits each) stay below the size at
which an array must use a RAM wrapper.
