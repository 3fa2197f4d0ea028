Transform and quantization
==========================

The transform and quantization unit (``gv_tq``) is the arithmetic core of
stage S3. It takes one 4x4 block per cycle as source and prediction samples,
forms the residual, and runs the forward integer transform and the quantizer.
The levels of every block leave on a level port in zigzag order, and the
inverse path dequantizes them, runs the inverse transform and adds the
prediction, so that the reconstructed block leaves on a second port. The S3
controller and the intra predictor surround the unit. The controller writes
the levels into the level buffer that the CAVLC coder reads, and the
reconstruction goes back to the predictor and to the reconstruction buffer.

A 4x4 luma block of an Intra4x4 or inter MB goes straight through, and its
reconstruction leaves 16 cycles after the block is accepted, which keeps the
Intra4x4 predict and reconstruct loop short. Blocks whose DC coefficient is
coded separately (the 16 luma blocks of an Intra16x16 MB and every chroma
block) cannot be reconstructed before their DC levels are known. Their DC
coefficients are collected per group, and their AC levels and prediction are
parked in a block store. When the last block of a group has been transformed,
the group's DC block (the 4x4 or 2x2 Hadamard of the collected DC
coefficients) takes one quantizer slot, its levels leave on the level port,
and its inverse Hadamard and DC scaling give one dequantized DC value per
block. The block store then replays the group's blocks into the inverse path
with those values, one block per cycle.

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work
   * - 1
     - residual, chroma QP mapping
   * - 2
     - horizontal forward transform, qp/6 and qp%6 by table
   * - 3
     - vertical forward transform, DC collection
   * - 4
     - coefficient magnitude, quantization multiplier and rounding offset
   * - 5
     - three times the magnitude, radix-4 digit selects of the multiplier
   * - 6
     - radix-4 partial products and the offset reduced to a sum and a carry
       vector by four rounds of 3:2 compressors
   * - 7
     - sum and carry added, with the upper 13 bits formed for both carries
       from the lower 16, shift decoded
   * - 8
     - shift, clamp and sign, giving the levels
   * - 9
     - level port (zigzag, nonzero count), and the inverse path entry, where
       direct and replayed blocks meet
   * - 10
     - level times normAdjust as two partial sums
   * - 11
     - partial sums added and shifted by qp/6, DC substitution
   * - 12 to 15
     - inverse transform, rows then columns, two cycles each
   * - 16
     - rounding, prediction added, clip, reconstruction port

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``in_valid``, ``in_ready``
     - input, output
     - block handshake
   * - ``in_blk``
     - ``gv_tq_blk_t``
     - one block, held stable while ``in_valid`` is high and ``in_ready`` low
   * - ``lvl_valid``
     - output
     - ``lvl`` holds a block of levels, for one cycle
   * - ``lvl``
     - ``gv_tq_lvl_t``
     - levels of one block for the level buffer
   * - ``rec_valid``
     - output
     - ``rec`` holds a reconstructed block, for one cycle
   * - ``rec``
     - ``gv_tq_rec_t``
     - reconstructed samples of one block
   * - ``cbp_valid``
     - output
     - ``cbp`` holds the coded block pattern of an MB, for one cycle
   * - ``cbp``
     - ``gv_tq_cbp_t``
     - ``cbp_luma`` and ``cbp_chroma`` of the MB
   * - ``idle``
     - output
     - no block in flight and no group waiting

The output ports have no ready. The level buffer and the reconstruction
buffer must take one block in every cycle.

Block input
-----------

.. list-table:: ``gv_tq_blk_t``
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``kind``
     - ``TQ_LUMA4`` (luma of an Intra4x4 or inter MB), ``TQ_LUMA16`` (luma of
       an Intra16x16 MB), ``TQ_CB`` or ``TQ_CR``
   * - ``idx``
     - ``luma4x4BlkIdx`` (0 to 15) for luma, ``chroma4x4BlkIdx`` (0 to 3) for
       chroma
   * - ``qp``
     - QP\ :sub:`Y` of the MB, 0 to 51. The unit maps it to QP\ :sub:`C`
       for chroma blocks (H.264 Table 8-15, ``chroma_qp_index_offset`` 0).
   * - ``intra``
     - the MB is Intra4x4 or Intra16x16, which selects the intra rounding
       offset
   * - ``last``
     - the last block of the MB
   * - ``src``, ``pred``
     - 16 source and 16 prediction samples in raster order

The controller sends the 16 ``TQ_LUMA16`` blocks of an Intra16x16 MB, and the
four blocks of each chroma component of every MB, in any order within the
group and interleaved with other groups as it likes. The unit counts the
blocks of each group, and the fourth chroma block or the sixteenth
``TQ_LUMA16`` block closes the group. Every group must therefore be sent
whole. The MB's ``last`` block is normally the last chroma block.

``in_ready`` is low in these cases:

* while ``rst_n`` is low;
* three cycles after a block that closed a group, because the group's DC
  block takes that quantizer slot;
* one and two cycles after the ``last`` block of an MB when that block closed
  a group, so that the MB's DC levels leave before the next MB's first levels;
* for a ``TQ_LUMA16``, ``TQ_CB`` or ``TQ_CR`` block whose group is closed and
  not yet completely replayed;
* for a ``TQ_LUMA4`` block while any group is closed and not yet completely
  replayed, so that reconstructions leave in the order in which blocks came in.

``in_ready`` depends on ``in_blk.kind``, never on ``in_valid``.

Level port
----------

``lvl.level`` holds the 16 levels of one block in the frame zigzag scan of
H.264 Table 8-13, sign-extended to ``LevelW`` bits. The level buffer address of
``lvl.level[k]`` is ``lvl.blk`` times 16 plus ``k``, so a level buffer of 16
banks, one per scan index, takes a whole block in one write.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - ``lvl.blk``
     - Contents
   * - 0
     - Intra16x16 luma DC, in zigzag order of the 4x4 DC matrix
   * - 1 to 16
     - luma block ``luma4x4BlkIdx`` plus 1. For Intra16x16 the DC position
       (index 0) is zero
   * - 17, 18
     - Cb DC, Cr DC at indices 0 to 3 in the order c[0,0], c[0,1], c[1,0],
       c[1,1]. Indices 4 to 15 are zero
   * - 19 to 22
     - Cb AC, ``chroma4x4BlkIdx`` plus 19, index 0 zero
   * - 23 to 26
     - Cr AC, ``chroma4x4BlkIdx`` plus 23, index 0 zero

``lvl.nz`` is set when any of the 16 levels is nonzero, and ``lvl.total`` is
the number of nonzero levels. ``lvl.mb_end`` marks the MB's last level block.
A block leaves on the level port 9 cycles after it is accepted, and a DC block
12 cycles after the block that closed its group, so a DC block can follow up
to two blocks of the next group. A ``cbp`` result leaves with the cycle after
``lvl.mb_end``:

* ``cbp.luma`` bit ``i`` is set when a level of 8x8 quadrant ``i`` is
  nonzero. An MB with ``TQ_LUMA16`` blocks has 15 when any AC level is
  nonzero and 0 otherwise.
* ``cbp.chroma`` is 2 when a chroma AC level is nonzero, 1 when only chroma
  DC levels are nonzero, and 0 otherwise.

Reconstruction port
-------------------

``rec.pix`` holds the 16 reconstructed samples of the block ``rec.kind``,
``rec.idx`` in raster order, and ``rec.last`` marks the MB's last
reconstruction. A ``TQ_LUMA4`` block leaves 16 cycles after it is accepted.
The first block of a DC group leaves 27 cycles after the block that closed
the group, and the others follow in index order, one per cycle unless a
``TQ_LUMA4`` block takes the inverse path in that cycle.

Arithmetic
----------

The forward transform is the integer core transform of H.264 without scaling.
A coefficient at row ``i`` and column ``j`` belongs to class 0 when both are
even, class 1 when both are odd and class 2 otherwise. It is quantized as

``level = sign(w) x min(2063, (|w| x MF + f) >> qbits)``

with ``qbits`` = 15 + qp/6, ``f`` = (1 << ``qbits``) / 3 for intra MBs and
(1 << ``qbits``) / 6 for inter MBs, rounded down, and ``MF`` from this table.

.. list-table:: Quantization multiplier MF
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Class
     - qp%6 = 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - 0
     - 13107
     - 11916
     - 10082
     - 9362
     - 8192
     - 7282
   * - 1
     - 5243
     - 4660
     - 4194
     - 3647
     - 3355
     - 2893
   * - 2
     - 8066
     - 7490
     - 6554
     - 5825
     - 5243
     - 4559

The Intra16x16 DC block is the 4x4 Hadamard of the 16 DC coefficients (a 4x4
raster of blocks), and every result is halved towards zero. The chroma DC
block is the 2x2 Hadamard of the four DC coefficients, without halving. Both
are quantized with class 0, ``qbits`` + 1 and the offset 2\ ``f``, where ``f``
belongs to ``qbits``. Note that 2\ ``f`` can be one less than
(1 << (``qbits`` + 1)) / 3. The AC blocks of these groups quantize every
position except (0, 0), whose level is 0.

The inverse path follows H.264 clauses 8.5.10, 8.5.11 and 8.5.12 with flat
scaling lists. Because LevelScale4x4 is 16 times normAdjust4x4, the shifts of
those clauses reduce exactly to these forms, with ``v`` the normAdjust4x4 value
of the position and ``p`` = ``c`` x ``v`` x 2\ :sup:`qp/6`:

* AC coefficient: ``p``;
* Intra16x16 DC after the inverse Hadamard: (``p`` + 2) >> 2;
* chroma DC after the inverse Hadamard: ``p`` >> 1, at QP\ :sub:`C`.

Levels reach the inverse path only from the unit's own quantizer, and the
residual is limited to plus or minus 255. The largest level of each position
and QP then bounds every scaled coefficient and DC value below 2\ :sup:`19`,
a row result of the inverse transform below 2\ :sup:`21` and a column result
below 2\ :sup:`23`. The inverse path is sized to these bounds and no
intermediate result wraps. It is not meant for levels from elsewhere. Each sample is
Clip1(pred + ((x + 32) >> 6)).

Implementation notes
--------------------

* Every multiplier is split across registers. The quantizer registers the
  seven radix-4 digits of MF as one-hot selects together with the magnitude.
  The next cycle forms three times the magnitude. The cycle after selects
  the seven partial products and reduces them and the rounding offset to a
  sum and a carry vector, and the next adds the two with a carry select at
  bit 16. The shift amount leaves that cycle as a one-hot select of its ten
  values (15 to 24), and the clamp and the negation of the last cycle work
  side by side. The dequantizers form two shifted partial sums of the value
  and normAdjust in one cycle and add them in the next. The luma DC
  dequantizer adds its rounding constant (2 for qp/6 of 0, 1 for qp/6 of 1)
  in that add, so that its last cycle only shifts.
* qp/6 and qp%6 come from a registered table lookup, and QP\ :sub:`C` from a
  constant table. The unit has no divider.
* The block store is a ``gv_ram_1r1w`` of 24 words of 344 bits (levels,
  prediction, qp/6 and qp%6), eight ``fakeregfile_32x46`` macros in layout.
  Groups whose DC values are ready wait in a four-entry FIFO and are
  replayed in closing order.
* The chroma DC block is read out of its collection registers in the cycle
  of the closing block, with that block's DC coefficient put in its place, so
  that the 2x2 Hadamard starts from registers. The block takes the place of
  row 0 of the luma matrix, whose four row sums are its Hadamard outputs in
  another order, so that the block type selects results and never the
  inputs of the adders. A replay read is not
  issued in a cycle where a ``TQ_LUMA4`` block will enter the inverse path.
* Every valid bit, group counter, busy flag and the replay state are reset.
  The data registers are not, because no valid bit points at them after reset.

Verification
------------

The testbench ``tb_tq`` drives whole MBs and compares every level block,
nonzero count, reconstruction and coded block pattern with the C reference
model through DPI-C. It covers all QPs from 0 to 51 in Intra4x4, inter and
Intra16x16 MBs, random residuals, residuals of plus and minus 255 everywhere,
checkerboards and flat blocks at QP 0 and 51 (which reach the level clamp),
random gaps between blocks, Cb and Cr sent in sequence or interleaved, the
Intra4x4 loop that waits for each reconstruction, a reset in mid-MB followed
by a block in the first cycle after reset, and a start from random state. The
bound checker ``gv_tq_chk`` checks the input handshake, that no block is
accepted while its group or the DC slot is taken, that the inverse path has
one source per cycle, that ``lvl.nz`` and ``lvl.total`` match the levels, that
levels stay within the clamp, and that outputs are known out of reset.

.. list-table:: Measured results
   :header-rows: 1
   :widths: 50 50

   * - Measurement
     - Result
   * - ``TQ_LUMA4`` block, acceptance to reconstruction
     - 16 cycles
   * - Intra4x4 MB, each luma block waiting for the previous one
     - 287 to 289 cycles
   * - Inter MB, blocks back to back
     - 47 to 49 cycles
   * - Intra16x16 MB, blocks back to back
     - 51 cycles

Every MB type stays well within the S3 budget of 600 cycles per MB. The
Intra4x4 figure is the one that the 4x4 latency sets, because each of its 16
luma blocks waits for the reconstruction of the one before.

The testbench passes in the simulator with seeds 1 and 2 and from random
initial state, and in Verilator with seeds 1 to 10, each run taking about a
second.

Synthesis
---------

Synthesis of the unit for ASAP7 at the slow corner and 1667 ps (``make synth
SYNTH_TOP=gv_tq``), with the block store mapped to its macro, gives about
45,100 cells, 10,700 of them registers, and 7,600 um² of area, and meets the
clock with a worst setup slack of 131 ps in the partial sums of the DC
dequantizer. Synthesis builds adders as ripple chains of about 55 ps per bit
at this corner, so the quantizer gives three times the magnitude and the
carry-save reduction a cycle each, and it splits the final add in two halves.
It registers the magnitude, its triple and the sum and carry vectors rather
than the seven partial products of each lane, because these are narrower.
