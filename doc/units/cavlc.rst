CAVLC macroblock coder
======================

The CAVLC macroblock coder (``gv_cavlc``) turns the decisions and quantized
levels of one macroblock (MB) into the bits of its ``macroblock_layer()``
(H.264 clause 7.3.5), apart from ``mb_skip_run``, which the bitstream writer
codes because its slice commit check counts the pending run. The coder takes
an MB from S3, reads the MB's levels from the producer's level buffer one per
cycle, and hands the bitstream writer a run of bit chunks that ends with the
MB's last chunk.

The coder is a pipeline of four parts. The scanner reads the level buffer and
turns each coded 4x4 block into a compact record of its nonzero levels, its
zero runs, TotalCoeff, TrailingOnes, total_zeros and the coeff_token table
chosen by nC. The records wait in an item buffer of three slots, each of
which looks up the coeff_token and total_zeros code words of its own block.
The emitter walks the header fields and the block records and issues one
syntax element per cycle. The code stage maps each element to its code word
through the other constant VLC tables. The packer gathers the code words
into 32-bit chunks in an on-chip chunk buffer and, once the MB is complete,
drains them to the writer with the MB's total bit count. Because the total is
only known at the end of the MB, the output of an MB starts after its last
code word is packed, while the scanner is already reading the next MB.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``syn_in``
     - ``gv_mbsyn_if.dst``
     - MB decisions and the level buffer read port
   * - ``bits_out``
     - ``gv_bits_if.src``
     - bit chunks of the MB layer to the bitstream writer

Level buffer
------------

An MB is presented with ``syn_in.valid`` and ``syn_in.syn``
(``gv_mb_syntax_t``), which must stay stable until ``syn_in.ready``. The coder
drives ``syn_in.lvl_addr`` and expects the signed level at that address on
``syn_in.lvl_data`` in the next cycle. The address is the block number times
16 plus the zigzag scan index, with scan index 0 holding the DC level.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Block
     - Contents
     - Scan indices read
   * - 0
     - Intra16x16 luma DC
     - 15 down to 0
   * - 1 to 16
     - luma 4x4 blocks, in the order of ``luma4x4BlkIdx``
     - 15 down to 0, or 15 down to 1 for Intra16x16 AC
   * - 17, 18
     - Cb DC, Cr DC
     - 3 down to 0
   * - 19 to 22
     - Cb AC, in the order of ``chroma4x4BlkIdx``
     - 15 down to 1
   * - 23 to 26
     - Cr AC
     - 15 down to 1

Only the blocks that the MB codes are read, in coding order, and within a
block the scan index counts down, so the levels arrive in the order in which
CAVLC codes them. Levels of blocks that are not coded, the DC position of AC
blocks and scan indices 4 to 15 of the chroma DC blocks are never read. A level
must lie within plus or minus 2063, which the bound checker asserts on every read.

For I_PCM the same port returns samples in bits 7:0 of ``lvl_data``:
addresses 0 to 255 hold luma in raster order, 256 to 319 Cb and 320 to 383 Cr.
They are read in ascending order.

``syn_in.ready`` is asserted for exactly one cycle, in the cycle in which the
data of the MB's last read arrives, so the producer may release or overwrite
its buffer after that clock edge. An MB that reads nothing (P_Skip, or an MB
without residual) is accepted in the cycle after it is presented. The scanner
takes the next MB one cycle after ``ready`` when the MB read nothing, and two
cycles after it otherwise. ``syn_in.ready`` is never asserted
while ``rst_n`` is low.

Output chunks
-------------

Each chunk carries ``len`` bits (1 to 32), right-aligned in ``bits_out.bits``,
with the most significant of them first in the stream. Every bit above ``len``
is zero. The last chunk of an MB has ``mb_last`` set. The MB fields below are
valid with every chunk of the MB and hold over all of them. ``bits_out`` uses
valid/ready, and valid and every payload field hold until ready.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``rec``
     - the MB record from ``syn_in.syn.rec``
   * - ``mb_kind``
     - the MB kind from ``syn_in.syn.kind``
   * - ``mb_bits``
     - total bits of the MB layer, the sum of ``len`` over the MB's chunks
       (alignment bits are not counted)
   * - ``tc``
     - total_coeff of the MB's bottom row and right column 4x4 blocks, for
       the neighbor store
   * - ``i4_bottom``
     - ``syn_in.syn.i4_bottom`` unchanged, the Intra4x4 modes of the bottom
       blocks for the neighbor store
   * - ``align``
     - set on the chunk that carries the first I_PCM sample; the writer
       inserts ``pcm_alignment_zero_bits`` ahead of it

A P_Skip MB is one chunk with ``len`` 0 and ``mb_last``, ``mb_bits`` 0 and
``tc`` all zero. An I_PCM MB is the ``mb_type`` chunk followed by 96 chunks of
four samples each, the first of them with ``align``, so its ``mb_bits`` is 3081
in both slice types. Every other chunk except the last of an MB carries 32
bits.

In ``tc`` (``gv_tc_edge_t``) index 0 is the leftmost block of a bottom row and
the top block of a right column. An I_PCM MB reports 16 for every block, a
P_Skip MB 0, a block in an 8x8 quadrant whose ``cbp_luma`` bit is clear 0, and
an Intra16x16 MB the TotalCoeff of its AC blocks. Chroma blocks report the
TotalCoeff of their AC blocks, which is 0 unless ``cbp_chroma`` is 2.

Syntax
------

The slice type follows ``rec.pic_type``: ``PIC_IDR`` gives I slices, and every
other picture type gives P slices. ``num_ref_idx_active`` is 1, so
``ref_idx_l0`` is never coded. The elements are coded in this order.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Element
     - Code
     - Coded for
   * - ``mb_type``
     - ue(v)
     - every MB except P_Skip
   * - ``pcm_sample_luma``, ``pcm_sample_chroma``
     - u(8)
     - I_PCM, after the alignment
   * - ``prev_intra4x4_pred_mode_flag``, ``rem_intra4x4_pred_mode``
     - u(1), u(3)
     - Intra4x4, blocks 0 to 15 in order, the mode only when the flag is clear
   * - ``intra_chroma_pred_mode``
     - ue(v)
     - Intra4x4 and Intra16x16
   * - ``mvd_l0`` x, then y
     - se(v)
     - P_L0_16x16
   * - ``coded_block_pattern``
     - me(v)
     - Intra4x4 (intra mapping) and P_L0_16x16 (inter mapping)
   * - ``mb_qp_delta``
     - se(v)
     - Intra16x16, and every other MB with a nonzero coded block pattern
   * - ``residual()``
     - residual_block_cavlc
     - as below

.. list-table:: mb_type values
   :header-rows: 1
   :widths: 30 35 35

   * - MB
     - I slice
     - P slice
   * - P_L0_16x16
     - not used
     - 0
   * - Intra4x4
     - 0
     - 5
   * - Intra16x16
     - 1 + ``i16_mode`` + 4 x ``cbp_chroma`` + 12 when ``cbp_luma`` is 15
     - the I slice value plus 5
   * - I_PCM
     - 25
     - 30

The residual of H.264 clause 7.3.5.3 is coded as follows:

#. Intra16x16 DC (maxNumCoeff 16), then the 16 AC blocks (maxNumCoeff 15)
   when ``cbp_luma`` is 15. ``cbp_luma`` of an Intra16x16 MB must be 0 or 15.
#. For other MBs, the four 4x4 blocks of every 8x8 quadrant whose
   ``cbp_luma`` bit is set (maxNumCoeff 16). A coded block with no nonzero
   level still codes its coeff_token.
#. Cb DC then Cr DC (maxNumCoeff 4, nC = -1) when ``cbp_chroma`` is nonzero.
#. The four Cb AC blocks, then the four Cr AC blocks (maxNumCoeff 15) when
   ``cbp_chroma`` is 2.

Each block follows residual_block_cavlc (clause 7.3.5.3.2): coeff_token from
H.264 Table 9-5, the trailing_ones_sign_flag of each trailing one, the
remaining levels as level_prefix and level_suffix with the suffixLength
adaptation of clause 9.2.2.1, total_zeros from Tables 9-7, 9-8 and 9-9 when
TotalCoeff is below maxNumCoeff, and run_before from Table 9-10 while zeros are
left. A level that does not fit below level_prefix 14 uses the level_prefix 14
escape (suffixLength 0) or level_prefix 15 with a 12-bit suffix. Levels within
plus or minus 2063 never need a larger prefix.

nC follows clause 9.2.1. Neighbors inside the MB always exist and supply the
TotalCoeff that the scanner found for them. Across the MB edge the coder takes
``syn.left_tc`` and ``syn.above_tc`` (right column of the left MB, bottom row
of the above MB), and a neighbor counts only when ``syn.left_avail`` or
``syn.above_avail`` is set. The producer supplies 16 for an I_PCM neighbor and
0 for a P_Skip neighbor. The Intra16x16 DC block takes the nC of luma block 0.

Throughput and latency
----------------------

The scanner reads one level per cycle without gaps between blocks, so an MB
takes one cycle per scan index of its coded blocks (at most 384) plus three
cycles. The emitter issues one syntax element per cycle: coeff_token with the
trailing one signs, each remaining level, total_zeros, and the run_before codes
two at a time. A 4x4 block with TotalCoeff levels, T of them trailing ones and
R coded runs therefore takes 2 + TotalCoeff - T + R/2 cycles (rounded up)
against its 16 read cycles, and the emitter falls behind the scanner only in
blocks with more than about ten levels. The scanner registers each level
before it compacts it, and the emitter reads each item straight from its
slot, so a block record reaches the emitter three cycles after the block's
last read. The packer forms one chunk per cycle and writes it into the
chunk buffer a cycle later, as it does with the descriptor at the MB's end.
The first chunk of an MB is therefore offered four cycles after the packer
takes the MB's end, when no earlier MB is draining. The output drains one
chunk per cycle with a gap of about two cycles between MBs.

In simulation with the output never stalled, a stream of Intra4x4 MBs whose
384 levels are all nonzero (about 10,000 bits each) ran at about 460 cycles
per MB. The slowest pattern found places nonzero levels everywhere except the
two lowest scan positions of every block, so each block codes total_zeros and
13 runs. It ran at about 595 cycles per MB for Intra4x4 and P_L0_16x16 MBs and
525 for Intra16x16 MBs.

The chunk buffer holds 512 chunks in a ``gv_ram_1r1w``, four
``fakeregfile_128x64`` macros in layout. Its fill count follows the writes
and reads a cycle late, so one chunk is kept spare and at most 511 are held. Every MB must fit in it, because the drain of an MB waits
for its last code word. The largest MB that levels within plus or minus 2063
allow is about 11,400 bits (357 chunks), so no MB stalls the coder for lack of
space once the previous MBs have drained. A descriptor FIFO of four entries carries the MB fields of the
MBs in the buffer.

Reset
-----

``rst_n`` clears the scanner, the emitter, the code stage and the packer, and
empties every queue, the chunk buffer included. An MB in progress is dropped,
and its remaining chunks are never sent. While ``rst_n`` is low,
``syn_in.ready`` and ``bits_out.valid`` are held low.

Checker
-------

The bound checker (``gv_cavlc_chk``) holds these properties, each as a
concurrent assertion.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Property
   * - ``a_syn_stable``
     - the producer holds ``syn_in.valid`` and ``syn`` until ready
   * - ``a_ready_with_valid``
     - ``syn_in.ready`` is only asserted with ``syn_in.valid``
   * - ``a_ready_pulse``
     - ``syn_in.ready`` lasts one cycle
   * - ``a_bits_stable``
     - valid and every payload field of ``bits_out`` hold until ready
   * - ``a_len_range``
     - ``len`` is 1 to 32 for every MB kind other than P_Skip
   * - ``a_skip_chunk``
     - a P_Skip MB is one empty chunk with ``mb_last``, ``mb_bits`` 0 and
       ``tc`` 0
   * - ``a_bits_right_aligned``
     - the bits above ``len`` are zero
   * - ``a_mb_last_once``
     - every ``mb_last`` belongs to an MB that was taken from the level
       buffer
   * - ``a_mb_fields_hold``
     - ``rec``, ``mb_kind``, ``mb_bits``, ``tc`` and ``i4_bottom`` are equal
       on every chunk
       of an MB
   * - ``a_mb_bits_sum``
     - ``mb_bits`` equals the sum of ``len`` over the MB's chunks
   * - ``a_align_pcm_once``
     - ``align`` appears only in I_PCM MBs, at most once per MB
   * - ``a_level_clamp``
     - every level read from the level buffer lies within plus or minus
       2063, the clamp of S3, beyond which the coder would code it wrongly
   * - ``a_item_room``, ``a_chunk_room``
     - the item buffer and the chunk buffer are never written when full
