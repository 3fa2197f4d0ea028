C reference model
=================

The C reference model in ``dv/model`` is an implementation of the entropy
coder, the transform and quantization path and emulation prevention that is
independent of the RTL. It is written from H.264 clauses 7.3.5, 7.4.1, 7.4.5,
8.5 and 9.2 and from the unit specifications, and it never reads the RTL.
Testbenches call it through DPI-C, so every entry point takes and returns
``int`` values and ``int`` arrays, and every header declares its functions
inside ``extern "C"`` when compiled as C++. The files are plain C99 with no
library beyond the C standard library. A testbench lists the ``.c`` files it
needs in its ``tb.f``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``gv_cavlc_model.c``
     - MB layer writer and parser, table self-check, coverage counters
   * - ``gv_tq_model.c``
     - forward and inverse 4x4 transforms, quantization, luma and chroma DC
       paths, chroma QP mapping, reconstruction
   * - ``gv_ep_model.c``
     - emulation prevention and its checker
   * - ``test/gv_model_test.c``
     - self-test of all three against hand-computed values
   * - ``test/gv_cavlc_stream.c``
     - writes a decodable stream of random MBs coded by the writer

CAVLC writer and parser
-----------------------

``gv_cavlc_write`` produces the ``macroblock_layer()`` of one MB as this
encoder codes it, one bit per array element in stream order, together with
the MB's edge totals and its bit count. ``gv_cavlc_parse`` decodes such a bit
string back to the MB description, the levels and the edge totals, given the
slice type and the neighbour context. ``gv_cavlc_compare`` parses a bit string
and reports every field, level or edge total that differs from an expected
MB. The writer and the parser share only the code tables, so a wrong table
entry is not caught by a round trip. The tables are therefore typed from
H.264 Tables 9-4, 9-5, 9-7, 9-8, 9-9 and 9-10, and ``gv_cavlc_table_check``
confirms that every code set is prefix-free, that the total_zeros and
run_before sets fill their code space (TotalCoeff 1 of Table 9-7 and the
zerosLeft above 6 set leave one code unused), and that both columns of the
coded_block_pattern mapping are permutations of 0 to 47.

The MB description is a flat array of 59 integers, one per field of
``gv_mb_syntax_t`` plus the slice type.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Index
     - Field
     - Meaning
   * - 0
     - kind
     - ``mb_kind_e`` value (0 P_Skip, 1 P_L0_16x16, 2 I16x16, 3 I4x4, 4 I_PCM)
   * - 1
     - slice_i
     - 1 in an I slice (IDR picture), 0 in a P slice
   * - 2, 3
     - i16_mode, chroma_mode
     - Intra16x16 and chroma prediction modes
   * - 4, 5
     - mvd_x, mvd_y
     - motion vector difference
   * - 6, 7
     - cbp_luma, cbp_chroma
     - coded block pattern
   * - 8
     - qp_delta
     - mb_qp_delta
   * - 9, 10
     - above_avail, left_avail
     - neighbour MB availability
   * - 11 to 26
     - i4_prev_flag
     - prev_intra4x4_pred_mode_flag per block, in block index order
   * - 27 to 42
     - i4_rem_mode
     - rem_intra4x4_pred_mode per block
   * - 43 to 50
     - above totals
     - above MB's ``luma_bottom[0..3]``, ``cb_bottom[0..1]``, ``cr_bottom[0..1]``
   * - 51 to 58
     - left totals
     - left MB's ``luma_right[0..3]``, ``cb_right[0..1]``, ``cr_right[0..1]``

A bottom total is indexed by the 4x4 block column and a right total by the
4x4 block row, counted from the MB's top left corner. The edge totals of the
current MB are returned as 16 integers in the field order of
``gv_tc_edge_t`` (luma bottom, luma right, Cb bottom, Cb right, Cr bottom, Cr
right). The level array holds the 432 entries of the level buffer, addressed
as block x 16 + scan index, or the 384 PCM samples of an I_PCM MB.

The writer follows the CAVLC unit specification exactly:

- P_Skip produces no bits. The writer does not code ``mb_skip_run``.
- For I_PCM the alignment is not written. The writer returns the bit position
  at which alignment is requested (the length of ``mb_type``), and the bits
  that follow are the samples. The bit count excludes the alignment.
- Every field that the MB type does not code is ignored, and so are the
  levels of uncoded blocks, the DC position of Intra16x16 AC and chroma AC
  blocks, and entries 4 to 15 of the chroma DC blocks.
- nC follows clause 9.2.1 with the neighbour totals given, availability from
  the two flags, and -1 for chroma DC. An Intra16x16 MB counts its AC blocks.
  A block whose 8x8 cbp bit is clear counts 0, and every block of an I_PCM MB
  counts 16.
- A level that would need ``level_prefix`` above 15 makes the writer return
  -1. Levels within plus or minus 2063 never do.

The parser rejects ``level_prefix`` above 15, unknown ``mb_type`` values, a
chroma prediction mode above 3, ``mb_qp_delta`` outside -26 to 25 and any run
that overflows its block, and it returns -1 for these and for a bit string
that ends early.

Transform and quantization
--------------------------

The functions of ``gv_tq_model.c`` follow the transform and quantization
rules of the unit specification and H.264 clauses 8.5.10 to 8.5.12 and
8.5.14. Blocks in the pixel domain are in raster order (index row x 4 +
column), and levels are in zigzag scan order (H.264 Table 8-13, frame scan).

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Function
     - Result
   * - ``gv_ref_fwd4x4``
     - core transform ``C X C^T`` without scaling
   * - ``gv_ref_quant4x4``
     - quantized levels with intra (1/3) or inter (1/6) rounding, position 0
       left at 0 when ``ac_only`` is set, clamped to plus or minus 2063
   * - ``gv_ref_luma_dc``
     - Intra16x16 DC levels after the 4x4 Hadamard and the halving, and the
       dequantized DC of each block by clause 8.5.10
   * - ``gv_ref_chroma_dc``
     - chroma DC levels after the 2x2 Hadamard, in the order c[0,0], c[0,1],
       c[1,0], c[1,1], and the dequantized DC by clause 8.5.11
   * - ``gv_ref_dequant_idct4x4``
     - scaling with flat weights and the inverse transform of clause 8.5.12,
       with position 0 replaced by the already scaled DC when ``use_dc`` is set
   * - ``gv_ref_chroma_qp``
     - QPc from H.264 Table 8-15 with a chroma QP offset of 0
   * - ``gv_ref_recon4x4``
     - prediction plus residual, clipped to 0 to 255

The luma DC path is always quantized with intra rounding, because only
Intra16x16 MBs use it. The DC rounding offset is twice the 4x4 offset,
computed as ``2 x ((1 << qbits) / 3)`` (or ``/ 6``) and not as
``(2 << qbits) / 3``.

Emulation prevention
--------------------

``gv_ref_ep`` copies an RBSP and inserts 0x03 before every byte of value 0 to
3 that follows two zero bytes, as H.264 clause 7.4.1 requires. When the RBSP
ends in a zero byte, a final 0x03 is appended. The output array must hold
``n + n / 2 + 1`` bytes. ``gv_ref_ep_check`` returns nonzero when a NAL unit
payload contains 00 00 00, 00 00 01 or 00 00 02, or 00 00 03 followed by a
byte above 3.

Self-test
---------

``test/gv_model_test.c`` builds with a plain C compiler and checks the
transform of a single nonzero sample, quantization at QP 0, the flat-DC luma
path, the inverse of a lone DC level at QP 28, the chroma QP table, emulation
prevention of four zero bytes, the checker on three patterns, the table
self-check, the coding of the residual block 0 3 0 1 -1 -1 0 1 with nC 0
(``0000100 011 1 0010 111 10 1 1 01``), and 2,000 random writer and parser
round trips.

.. code-block:: sh

   cc -O2 -Idv/model dv/model/test/gv_model_test.c dv/model/gv_*_model.c -o gv_model_test

Because the writer and the parser share their tables, the writer is also
checked by a decoder. ``test/gv_cavlc_stream.c`` writes an Annex B stream of
128x96 pictures (an IDR picture, then P pictures, one slice each, with
deblocking disabled) whose MBs are random P_Skip, P_L0_16x16, I16x16, I4x4 and
I_PCM MBs with random levels up to plus or minus 2063, coded by
``gv_cavlc_write`` with the neighbour totals of the MBs already coded. All
prediction modes are DC, so that every MB is decodable wherever it lies. A
decoder must decode every picture without an error. The syntax elements are
all checked this way, but a wrong level value that leaves the bit count
unchanged is not, because the decoded pictures are not compared.

.. code-block:: sh

   cc -O2 -Idv/model dv/model/test/gv_cavlc_stream.c dv/model/gv_cavlc_model.c \
       dv/model/gv_ep_model.c -o gv_cavlc_stream
   ./gv_cavlc_stream random.264 1 30
   ffmpeg -v error -err_detect explode -i random.264 -f null -

Streams from seeds 1 to 5 of 30 pictures each decode without an error in
ffmpeg 7.1.

CAVLC unit testbench
--------------------

``tb_cavlc`` drives ``gv_cavlc`` with random MBs and checks every MB twice:
the concatenated chunks must equal the writer's bits, with the alignment
request on the chunk that starts at the writer's alignment position, and the
parser must decode the emitted bits back to the presented MB, its coded
levels and the edge totals seen on the port. ``mb_kind``, ``rec``,
``mb_bits`` and ``tc`` are compared with the model and must be stable over
every chunk of the MB and while a chunk waits for ``ready``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stimulus
     - Range
   * - MB kinds
     - P_Skip 10%, P_L0_16x16 28%, I16x16 22%, I4x4 30%, I_PCM 10%, intra MBs
       in I and P slices
   * - Levels
     - per block 0 to 3 levels, any count, half to all, or all positions,
       scattered or in one run. Per MB the magnitudes are mostly 1 with some
       2 and 3, mixed up to 2063, uniform up to 2063 with a quarter at 2063,
       or within 40 of 2063
   * - Syntax
     - every cbp, mvd at -2048 and 2047 and small, qp_delta at -26 and 25,
       random prediction modes, neighbour totals 0 to 16 with random
       availability
   * - Stray data
     - random values in every field the MB does not code, in 30% of MBs in
       the uncoded levels, and in the whole buffer once it is released
   * - Port timing
     - ``ready`` on the chunk output at 100%, 80%, 40% or 10%, changed every
       512 cycles, MBs back to back or 1 to 4 cycles apart, level addresses
       beyond the buffer answered with random data
   * - Reset
     - a one-cycle reset while a chunk waits for ``ready``, and a reset of 1
       to 4 cycles at a random point, each followed by an MB in the first
       cycle after it
   * - Throughput
     - 40 MBs with all 384 coefficients nonzero and small, back to back,
       without backpressure

The testbench also checks that ``syn_in.ready`` completes each MB's
handshake no later than the chunk with ``mb_last``, that chunk lengths are 1
to 32 outside P_Skip, and that neither ``bits_out.valid`` nor
``syn_in.ready`` is asserted from the second cycle of a reset. It prints the
coverage counters of the writer at the end: MBs per kind and slice type,
blocks per nC range, TotalCoeff and TrailingOnes values, ``level_prefix`` 14
and 15, the suffixLength values reached, the total_zeros and run_before
table entries hit, coded_block_pattern codes and Intra16x16 types, and MBs
with every coefficient nonzero. It also prints the cycles per coefficient
of the throughput phase, which is reported and not checked, because the unit
specification asks for about one coefficient per cycle without a bound. The
coder measured 1.11 to 1.12 cycles per coefficient. ``+mbs=N`` sets the
number of random MBs (3,000 by default).
