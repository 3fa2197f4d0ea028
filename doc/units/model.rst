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
   * - ``gv_i4_ref.c``
     - Intra4x4 estimate of S2, block loop of S3 and the nine 4x4 predictors
   * - ``gv_ep_model.c``
     - emulation prevention and its checker
   * - ``test/gv_model_test.c``
     - self-test of all three against hand-computed values
   * - ``test/gv_cavlc_stream.c``
     - writes a decodable stream of random MBs coded by the writer
   * - ``test/gv_rc_rules_test.c``
     - the targets, bucket and picture loop of ``gv_enc_rc.c`` and of the
       rate control reference ``gv_rc_ref.c`` against rules of its own, run
       by ``tb_rc``
   * - ``gv_enc_model.c``
     - the encoder model: submission checks, picture setup, the MB loop
       with replays and early close, deblocking, stream state
   * - ``gv_enc_mb.c``
     - one pass of one MB through S1 to S4, and its commit
   * - ``gv_enc_inter.c``
     - picture store, integer search, sub-pel refinement, motion
       compensation
   * - ``gv_enc_intra.c``
     - Intra16x16 and chroma intra prediction
   * - ``gv_enc_bits.c``
     - bitstream writer: parameter sets, slice headers, ``mb_skip_run``,
       commit decision, early close
   * - ``test/gv_enc_model_main.c``
     - encodes an NV12 sequence with the encoder model, and cross-checks its
       search and refinement against the unit models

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

Intra4x4 reference
------------------

``gv_i4_ref.c`` holds the Intra4x4 rules of the Picture and macroblock rules
(sections Intra4x4 estimate and Intra4x4 coding) for the unit testbenches of
S2 and S3 and for the encoder model. The nine predictors are written from
H.264 clause 8.3.1.2 and the predicted mode from clause 8.3.1.1. The
residual path calls ``gv_ref_fwd4x4``, ``gv_ref_quant4x4`` (intra rounding,
all 16 positions), ``gv_ref_dequant_idct4x4`` without a separate DC and
``gv_ref_recon4x4``, and lambda is ``gv_ime_model_lambda``. Samples are
indexed ``[row][column]`` of the MB, and blocks by ``luma4x4BlkIdx``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Result
   * - ``gv_i4_estimate``
     - per block the unhalved Hadamard sum of the best of vertical,
       horizontal and DC on source samples and that mode (a tie goes to the
       lower mode), ``satd4`` and ``cost4 = satd4 + 64 x lambda(qp)``
   * - ``gv_i4_mb``
     - the 16 blocks in order: chosen mode, predicted mode,
       ``prev_intra4x4_pred_mode_flag``, ``rem_intra4x4_pred_mode``, the
       halved SATD of all nine modes, levels in zigzag order, nonzero count,
       prediction, reconstruction and ``cbp_luma``
   * - ``gv_i4_pred_block``
     - the prediction of one block in raster order from the MB's
       reconstruction so far and the neighbours of the input, or 0 when the
       mode's samples are not available

In the input of ``gv_i4_mb``, ``a_modes`` holds the modes of A's blocks 5,
7, 13 and 15 (top to bottom) and ``b_modes`` those of B's blocks 10, 11, 14
and 15 (left to right). The caller passes 2 for a neighbour that is not
Intra4x4, and the flags ``a_ok`` to ``d_ok`` decide availability, so the
modes and samples of an unavailable neighbour are never read. In the
output, ``rem_mode`` is 0 where ``prev_flag`` is set, and ``satd`` is -1
for a mode whose samples are not available. ``gv_i4_pred_block`` leaves
``pred16`` unchanged when it returns 0.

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

   cc -O2 -Idv/model dv/model/test/gv_model_test.c dv/model/gv_cavlc_model.c \
       dv/model/gv_tq_model.c dv/model/gv_ep_model.c -o gv_model_test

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

Encoder model
-------------

The encoder model produces, for one job, everything that the encoder writes
or reports: the NAL units of the picture, the deblocked reconstruction, the
motion map, the completion entry and the stream state that the next job of
the stream starts from. It takes the job as the register file hands it over
(the stream context and job window captured at submission) and the memory
images that the job reads. It follows the Interface document, the Picture
and macroblock rules and the unit documents, and it reuses the unit models
for transform and quantization, CAVLC, emulation prevention and deblocking.
The integer search and sub-pel refinement are repeated on the model's own
picture store, because the unit models hold pictures of a fixed maximum
size.

The model works MB by MB in raster order and finishes each MB before the
next one starts. The pipeline gives the same result, because the commit
interlock makes every neighbour that a stage reads committed, and the model
repeats the defined approximations exactly: the integer search takes its left
vector from the last MB it finished, the sub-pel unit takes its left
neighbour from the last decision, and the intra mode decision uses the source
samples of the left MB.

For every MB the model runs S1 to S4 once and offers the MB layer to the
writer:

* ``COMMIT_OK`` commits the MB. The neighbour data, the unfiltered
  reconstruction, the QP predictor, the pre-analysis statistics and the
  motion map byte are updated. The commit of the last MB of a row ends the
  row for rate control.
* ``COMMIT_REPLAY_CAP`` closes the slice, and the MB is run again as the
  first MB of a new slice.
* ``COMMIT_REPLAY_PCM`` runs the MB again with ``force_pcm``.
* ``COMMIT_CLOSED`` (ring exhaustion) and an abort close the picture early.

After the last MB the picture is deblocked, becomes the stream's reference
and the stream state is written back.

Intra4x4 MBs
~~~~~~~~~~~~

S2 computes ``cost16`` and ``cost4`` for every MB that reaches the intra
costs (every MB of an IDR picture, and every P picture MB that refinement
does not force). ``gv_i4_estimate`` gets the MB's source samples, the
unfiltered reconstructed bottom row of B and the source right column of A,
the same estimated samples as the Intra16x16 modes. The kind follows the
order of the section MB type decision: P_L0_16x16 when its cost is at most
the lower of the two, then I4x4 when ``cost4`` is below ``cost16`` and
I16x16 otherwise, in IDR pictures as well as in P pictures.

S3 codes an I4x4 MB with ``gv_i4_mb`` at the record's QP. The left samples
and A's modes come from the MB committed just before, the above,
above-right and above-left samples from the unfiltered reconstruction of B,
C and D, and B's modes from its neighbour entry, each only when that
neighbour is available by the neighbour rule. C is available when the
MB above and to the right lies in the picture and the slice, as S2's
``c_avail`` gives it. The chroma is predicted with S2's chroma mode and
coded as for Intra16x16, the coded block pattern is formed as for
P_L0_16x16, and the QP rule, the I_PCM replay over 3,200 bits and the cap
replay are those of every other MB. At commit the neighbour entry keeps all
16 modes, and ``gv_model_mb_t.i4_bottom`` reports the modes of blocks 10,
11, 14 and 15 as four 4-bit fields from bit 0 (0 for other kinds). The
deblocking filter sees I4x4 as intra.

Interface
~~~~~~~~~

The header ``gv_enc_model.h`` declares the functions below. Unlike the unit
models, they pass structures with fixed-width fields, so a testbench reaches
them through DPI-C with matching structures or through a small C wrapper.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Function
     - Action
   * - ``gv_model_stream_new``, ``gv_model_stream_free``
     - create and free the state of one stream context, reset as after
       ``rst_n``
   * - ``gv_model_encode``
     - encodes one job and returns the completion status, or the rejection
       code of a job that the submission checks refuse, which leaves the
       stream unchanged. It returns -1 for a P picture without a reference
       of the picture's size, for ROI_EN without a mask image, and when
       memory runs out
   * - ``gv_model_check``
     - the submission checks after the queue check, returning 0 or the
       rejection code
   * - ``gv_model_stream_reset``
     - ``STREAM_CMD.RESET_STATE``
   * - ``gv_model_stream_get_state``, ``gv_model_stream_set_state``
     - read or load the stream state (``gv_model_state_t``)
   * - ``gv_model_stream_set_reference``
     - load the reference picture from a reconstruction buffer image
   * - ``gv_model_stream_set_reference_sample``
     - replace one reference sample, as memory holds it after a failed
       write of the reconstruction

``gv_model_job_t`` holds the raw 32-bit register values, the memory images
and the early close. A caller clears the whole structure before it fills
it, so that a field it does not know is 0. PRE_HIST, PRE_COLD and RC_IDR are
the exceptions, because their reset values are not 0, and a caller that does
not program them passes ``GV_MODEL_PRE_HIST_RESET``,
``GV_MODEL_PRE_COLD_RESET`` and ``GV_MODEL_RC_IDR_RESET``. An RC_IDR of 0
would be rejected at submission.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Content
   * - ``size`` to ``wake_threshold``
     - the stream context registers from SIZE to WAKE_THRESHOLD, one field
       per register
   * - ``ring_rdptr``, ``ring_wrptr``
     - RING_RDPTR and RING_WRPTR at job start. The free space is derived from
       them and taken as constant during the picture
   * - ``job_src_luma``, ``job_src_chroma``, ``job_ctrl``
     - the job window
   * - ``src_luma``, ``src_chroma``
     - the source planes, rows SRC_STRIDE bytes apart
   * - ``roi_mask``
     - the ROI mask as stored at ROI_BASE, read only when ROI_EN is set
   * - ``abort_after``
     - the picture is closed as for an abort of the running job once this
       many MBs have committed. -1, or a value not below the MB count,
       gives no abort
   * - ``abort_at_replay``
     - the abort was taken after the writer had closed the slice for a cap
       replay of MB ``abort_after``. Only ``commits`` depends on it, because
       the slice ends before that MB and the close starts a slice there in
       either case. When the model's writer does not replay that MB for the
       cap, the abort is taken before the MB
   * - ``src_luma_failed`` to ``ref_chroma_failed``
     - whole rows of the source and reference planes (first row and count)
       whose reads failed. The model marks the filler rows from them by the
       section Bus errors of the Interface document, S1 fillers for source
       rows and reference luma rows and S2 fillers for reference chroma rows.
       In an IDR picture the MB rows whose window holds a failed reference
       row make no fillers. They are coded as usual and left out of
       pre-analysis, and they write the map byte of a filler
   * - ``failed_beat``
     - the 16 bytes that a failed read beat returned, which replace the
       failed reference rows for the prediction of P_Skip fillers and for
       the zero-vector SAD
   * - ``ring_error``, ``ring_error_after``
     - a ring burst failed twice after this many MBs had committed
   * - ``recon_write_error``, ``mmap_write_error``
     - a write of the reconstruction or of the motion map failed
   * - ``pre_hist``, ``pre_cold``
     - the PRE_HIST and PRE_COLD registers
   * - ``mmap_prev``
     - the motion map at MMAP_PREV as memory holds it when the job starts,
       ``mb_rows`` rows of the map pitch, read only when the picture has
       history. NULL takes the map that the stream object wrote last
   * - ``mmap_read_failed``
     - MB rows (first row and count) whose motion map read failed. It has
       an effect only in a picture with history, because no other picture
       reads the map
   * - ``rc_idr``
     - the RC_IDR register

``gv_model_out_t`` holds the results. Its arrays belong to the stream
object and stay valid until the stream's next encode or free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Content
   * - ``status``, ``pic_type``, ``ref_buf``, ``wake``, ``bytes``,
       ``ring_start``, ``slices``, ``fillers``, ``committed_mbs``
     - the completion entry. ``committed_mbs`` is the MB count of a complete
       picture
   * - ``ring_wrptr``
     - RING_WRPTR after the picture is published
   * - ``state``, ``noise_floor``, ``bucket_level``
     - the STATE, NOISE_FLOOR and BUCKET_LEVEL registers after the job
   * - ``pic_qp``, ``row_qp``
     - the picture QP and the QP of every MB row, as rate control set them
   * - ``nal``
     - the ``bytes`` bytes that the picture writes to the ring, from
       ``ring_start`` on, before the wrap
   * - ``recon_written``, ``recon_buf``
     - the picture wrote reconstruction buffer ``recon_buf``. Every coded
       picture does, a skip-only picture included
   * - ``recon_luma``, ``recon_chroma``
     - the deblocked coded-size picture, luma and interleaved CbCr, rows
       ``coded_width`` bytes apart. In memory, luma row y is at
       RECON_BASEn + y x RECON_STRIDE and chroma row y at RECON_BASEn +
       RECON_STRIDE x (``coded_height`` + y)
   * - ``recon_complete``
     - the picture was not closed early
   * - ``mmap``, ``mmap_written``, ``mmap_pitch``, ``mmap_rows``
     - the motion map rows as stored at MMAP_BASE. Bytes without
       ``mmap_written`` are not written and keep their content
   * - ``moving_count``
     - committed moving MBs inside the ROI
   * - ``mmap_prev``, ``mmap_history``
     - the MMAP_PREV register after the job, and 1 when the picture had
       history
   * - ``mbs``, ``mb_count``
     - per MB in raster order: coded kind, QP, deblocking QP, vector, MB
       layer bits, coded block pattern, Intra16x16 and chroma modes,
       zero-vector SAD, slice number, flags (committed, filler, still,
       moving, ROI, counted by pre-analysis, decided with history) and
       ``i4_bottom``
   * - ``commits``, ``commit_count``
     - every writer decision in order, as MB address and
       ``GV_MODEL_COMMIT_*`` kind

``gv_model_state_t`` holds the fields of ``gv_stream_state_t`` that the
model uses, with the reference geometry (width, height, RECON_STRIDE and
both buffer bases) stored with the reference, and ``mmap_hist`` and
``mmap_prev`` (STATE.MMAP_HIST and MMAP_PREV).

Early close
~~~~~~~~~~~

After an abort or ring exhaustion the writer closes the open slice after the
last committed MB, with the pending skip run of that slice. In a P or
skip-only picture one new slice at the first uncommitted MB then holds a
single ``mb_skip_run`` over the rest of the picture, and in an IDR picture
the rest is coded as I16x16 fillers in new slices under the cap. Both take
the job's QP (JOB_CTRL.QP) as the slice QP, also under rate control. With
no open slice, which happens before the first commit and after a cap replay,
only the new slices are written. The new slice counts in the completion's
slice count, and every MB after the last committed one counts as a filler.

The model reconstructs the MBs of the close as the stream codes them. In a P
or skip-only picture each one is the co-located MB of the stream's reference
as the model holds it, which is the reference as the encoder reads it after
the close. The rows of ``ref_luma_failed`` and ``ref_chroma_failed`` hold
the failed beats there too, because the model takes a failed row to fail on
every read of the job. It is deblocked as a P_Skip MB with a zero vector, no
coefficients and the job's QP. In an IDR picture every sample of these MBs
is 128, and they are deblocked as intra MBs of the job's QP. Apart from
failed reads, the reconstruction of an early-closed picture is therefore
what a decoder shows. ``recon_complete`` is still clear, and the stream's
next picture is IDR.

Bus errors
~~~~~~~~~~

A filler of a read error runs the integer search in ``IME_BYPASS`` when it
is marked at S1, and the search runs as usual when only S2 marks it. In P
and skip-only pictures the refinement then forces P_Skip with the P_Skip
vector, and in IDR pictures the MB is coded as I16x16 with DC modes and its
prediction as its source. Fillers commit with ``GV_MODEL_MB_FILLER`` and
``GV_MODEL_MB_COMMITTED`` set, and pre-analysis leaves them out. A ring error
stops the MB loop as an abort does, but the writer codes no close and the
picture publishes no bytes. The reconstruction still receives the fillers of
an early close, which are told apart from read error fillers by a clear
``GV_MODEL_MB_COMMITTED``.

Motion-map history
~~~~~~~~~~~~~~~~~~

The model follows the section Motion-map history of the Interface document.
A picture is analysed when it is a P picture, or an IDR picture whose
stream has a valid reference of the same width, height, RECON_STRIDE and
reconstruction buffer bases. These are exactly the IDR pictures that search
the zero vector in the reference. The picture setup sets one flag for this,
and pre-analysis, the motion map, the noise floor, MMAP_HIST and rate control
all read it. A picture that is not analysed counts no MB, writes no map byte
and raises no wake. An IDR picture that is not analysed returns FLOOR_MAX as
the noise floor and leaves ``prev_sad_sum`` unchanged, so the next P picture
takes its thresholds from FLOOR_MAX.

The stream state holds ``mmap_hist`` and ``mmap_prev``, and at picture setup
the three validity conditions decide whether the picture has history: an
analysed picture with MMAP_EN set, ``mmap_hist`` set, and a map base equal to ``mmap_prev`` or a map that does not
overlap the one at ``mmap_prev``. The old map is the image in
``gv_model_job_t.mmap_prev``, or the model's own copy of the last map it
wrote when the caller passes none. Because the whole old map is read before
the picture's first MB, a map updated in place and two alternating maps give
the same result, as they do in the encoder, whose read of a map row comes
before the writes of its MBs.

Each MB takes its old level from the old map when the picture has history
and its map row is not among ``mmap_read_failed``, and it is then decided
against the picture threshold and its level threshold. Every other MB of the
picture is decided against the cold threshold. The new level of a counted MB
uses the SAD of the best integer vector of the MB's last pass, which is the
zero-vector SAD when the search stopped at the zero vector: for a still MB,
in an IDR picture searched with the zero vector only, and for an MB replayed
as I_PCM, whose pass searches the zero vector only. Such an MB is never
explained, so its level rises by LEVEL_STEP when its SAD level is above the
old one. A counted MB without history writes level 0 when it was decided
moving and its SAD level otherwise.

Fillers of read errors write their byte at commit, and the MBs of an early
close write theirs when the close is modelled, with the old level (0 without
history), bit 0 clear, the ROI bit from the mask (1 with ROI_EN clear) and
bit 2 set in a P picture. These bytes are written only in an
analysed picture with MMAP_EN set, like every other map byte, so the map of
such a picture has every MB byte written.

At the end of a job that ran, ``mmap_hist`` is set for an analysed picture
with MMAP_EN set and no map write error, and ``mmap_prev`` takes the job's
MMAP_BASE. A skip-only picture, a rejected job and a job that completes with
RING_NO_ROOM leave both unchanged, and so does the model's copy of the last
map. ``gv_model_stream_reset`` clears the whole stream state,
so MMAP_PREV also reads 0 after RESET_STATE. A map read error gives
READ_ERROR, after the writer's own statuses and before WRITE_ERROR, and it
neither makes fillers nor damages the reference.

The top-level testbench reaches the history through ``tb_top_model.c``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - Action
   * - ``tb_top_model_hist_regs(stream, pre_hist, pre_cold)``
     - the stream's PRE_HIST and PRE_COLD from now on. The reset values
       apply until the first call
   * - ``tb_top_model_mmap_image(stream, index, value)``
     - one byte of the map at MMAP_PREV as memory held it when the stream's
       next job started, at ``row x pitch + column``. The next encode of the
       stream uses the image and then drops it
   * - ``tb_top_model_mmap_read_error(stream, first_row, rows)``
     - the MB rows whose map read fails in the stream's next job
   * - ``tb_top_model_field(22)``, ``tb_top_model_field(23)``
     - MMAP_PREV after the job, and 1 when the picture had history

Rate control
~~~~~~~~~~~~

``gv_enc_rc.c`` follows the section Rate rules of the Rate control
document. At picture setup it takes the stream state as the job found it,
derives the targets, the fractional QP and the planned QP of every row, and
floors the row table in use or forms the flat one. Every MB record of row
``r`` carries ``row_qp[r]``, and the first MB of a slice gives the slice its
QP. Every committed MB is one accounting event, with the bits of the picture
accounted up to it. These are 8 times the bytes already written (the
parameter sets, finished slice NAL units, and the start code, header byte
and full RBSP bytes of the open slice after emulation prevention) plus the
bits of the open slice that do not fill a byte yet. The bits of a pending
skip run are not written yet and do not count. For the last MB of a picture
they are taken before the writer closes the slice, because the writer
accounts the skip run and the trailing bits of the close in its own event
with ``pic_end``. At the event of an MB in the decision column the model
writes ``H[j]`` of the spare bank and decides the row ``k`` rows below, and
at the event of the last MB of a row it writes ``Tt[j]``. The model sums the
weighted rows of a decision afresh each time, which gives the same value as
a running sum because every term is rounded on its own. At the end of the
picture the rate fields of the state are written as the rules give them,
with the SAD sum, MB count and still MB count of the MBs that pre-analysis
counted at commit. A picture that is not analysed gives neither a scene
change nor a mostly still picture. The state keeps ``prev_still``, which
STATE shows as PREV_STILL. A picture is complete when every MB committed,
whatever its status. After a ring error before the last MB the rate fields
are not written, apart from ``qp6``, which becomes 6 times the job's QP. The
row table of the rules, with both banks, is kept in the stream object beside
the state. ``gv_model_stream_reset`` and ``gv_model_stream_set_state`` leave
it as it is, because a reset of the stream state does not clear the table of
rate control either, and only a new stream object starts without one, as the
block does after reset.

Rules fixed by the model
~~~~~~~~~~~~~~~~~~~~~~~~

Where the documents leave a detail open, the model uses the rules below.

* The ring reserve R of the Interface document (section Encoding rules) is
  checked as F - U < R, where F is the free space at job start and U is the
  bytes of the picture so far including the NAL unit of the open slice with
  this MB (start code, header and emulation prevention bytes included).
* An I_PCM MB replayed after a slice cap loses ``force_pcm``, because the
  sequencer starts a cap replay with only ``run_first_in_slice``. It is coded
  again and falls back to I_PCM once more if it still exceeds 3,200 bits.
* ``idr_pic_id`` counts modulo 65536.
* An emulation prevention byte is accounted with the RBSP byte that follows
  the two zero bytes, because only that byte decides it.

The documents fix these consequences, which the model repeats:

* An IDR picture after a change of geometry runs the integer search in
  ``IME_BYPASS``, so every MB reaches its commit with ``zero_sad`` 0 and
  with still, moving and ROI clear. The picture is not analysed, so none of
  these values is counted.
* An MB replayed with ``force_pcm`` runs the integer search in
  ``IME_ZERO_ONLY`` in a P picture and in an IDR picture that is searched so,
  and pre-analysis counts it with the SAD and flags of its first pass.

Driver and decoder check
~~~~~~~~~~~~~~~~~~~~~~~~

``test/gv_enc_model_main.c`` encodes a file of NV12 pictures at the given
size with one stream context. It writes the Annex B stream, the model's
reconstructions cropped to the display size as planar 4:2:0, and the motion
maps, and it checks every NAL unit for start code emulation and every slice
NAL unit against the cap. Options set the QP, the IDR period, forced IDR
pictures, the slice cap, the pre-analysis gains, offsets, percentile and
floor clamp, the wake threshold, an ROI mask, aborts (also at a cap replay),
the ring's free space per picture and skip-only pictures. Each picture's
line gives its MB counts per kind, and a picture that completes with
RING_NO_ROOM prints its status alone. ``--replays`` lists the writer's
replays. ``--rc TARGET,BUCKET,BUCKET_HIGH,SCENE_THRESHOLD``
sets MODE.RC_EN with RC_TARGET, RC_BUCKET and RC_CTRL, and ``--qp-limits
MIN,MAX,STEP`` sets QP_LIMITS (0, 51 and 0 by default). The job QP
(``--qp``) then sets the QP of the first picture and of slices opened by an
early close, and ``--idr-ratio N`` sets RC_IDR (6, its reset value, by default). Under rate
control each picture's line also gives the picture's target in bytes (``Te``
or ``Ti``), ``qp6`` before and after the picture (``qp6`` and ``next``), the
integer part and fraction of the picture QP (``qi`` and ``f``) and the mean
offset of the rows from their planned QP, in QP with one decimal
(``offset``). ``--rate-trace`` adds a line with the fractional QP, whether
the row table was used, every row's QP with its offset from the decision
and the bits accounted at its end, the rate state after the picture and the
size term of the picture loop.

MMAP_EN is set unless ``--no-mmap`` is given, and the map is updated in place
at one base, or in two buffers used in turn with ``--mmap-alternate``.
``--hist LEVEL_GAIN,LEVEL_STEP,EXPLAIN,LEVEL_OFFSET`` and ``--cold
COLD_GAIN,COLD_OFFSET`` set PRE_HIST and PRE_COLD (their reset values by
default), and ``--mmap-read-error PIC:FIRST_ROW,ROWS`` makes the map reads
of those MB rows fail in picture PIC. Each picture's line ends with ``hist``,
1 when the picture had history.

``--porch`` prints the porch figures of the requirements over the P
pictures and fails when one misses its target, and ``--figure
FROM,X,Y,WIDTH,HEIGHT,STEP`` gives it the figure of ``porch_cases.sh`` (section
Results). ``--ellipse`` with the same values gives it the ellipse inside
that rectangle, which ``porch_cases.sh`` draws when its last argument is
``ellipse``, and the ``porch:`` line then also gives the flagged share of the
MBs with at least 16 of their 256 luma samples inside it. ``--walk
FROM,X,Y,WIDTH,HEIGHT,STEP,WALK,SWAY`` gives it the figure of
``walkin_cases.sh``, which stops after WALK pictures and then moves SWAY
pixels to the right and back in turn. The figure then moves in every
picture it is in, so each of these pictures must reach the figure target of
95% on its own, and a ``walk:`` line reports each of them.

``--rate-check STEP_PIC`` measures the targets of the rate requirement over
the pictures encoded and fails when one is missed: the total size must lie
within 5% of the target times the picture count, and every picture from
the fifth after the illumination step at ``STEP_PIC`` to the last must lie
within 15% of the target. Skip-only pictures count like any other. A
``STEP_PIC`` of -1 checks the total alone. The driver also prints the first
picture after the step that lies within 15%, and how many pictures lie
outside 15% before the step (from picture 5) and after it.

``--selftest N`` compares the encoder model with the other references on N
random pictures: the integer search and sub-pel refinement with
``gv_ime_model_mb`` and ``gv_fme_model_mb``, the intra mode decision with
``gv_intra_ref_mb``, and, on 20 N random MBs, the S3 residual path with
``gv_s3_ref_mb``. It also checks the rate rules on values worked out by hand:
the targets and units of a P and an IDR picture, the plan of a fraction of
one sixth, a decision on the flat table with its ladder, its clamp to
QP_LIMITS.ROW_STEP and its entry in the spare bank, a decision after the
budget is spent, a lowered row held at its plan by a mostly still count,
an entry averaged with the table in use, the decision column of a 4-MB-wide
picture, a skip-only picture, the picture loop from the coded mean with its
size term and a mostly still picture that keeps the QP and drops the table,
the picture of a scene change and the one after it, an early close, IDR
pictures and the first picture of a stream, rate control off, the target of
a bucket over half full and the loop of a picture of two rows, whose plan
leaves out a sixth of the fraction.
It then checks the history rules on a 64x64 picture whose one changed MB is
worked out by hand: the moving decision on both sides of the level
threshold and of the cold threshold, with level 0 for the moving MB and the
SAD level for the other, a level that rises by its step, one that a vector
explains, one that falls, each validity rule (MMAP_HIST, overlapping and
disjoint maps, MMAP_EN clear, a map write error), RING_NO_ROOM and
RESET_STATE, a map read error and the bytes of an early close. A skip-only
picture, with MMAP_HIST set and clear, must keep MMAP_HIST and MMAP_PREV and
write no map byte, and the P picture after it must read its history at the
MMAP_PREV that was kept.

The self-test also encodes an IDR picture after a change of width, of
RECON_STRIDE or of RECON_BASE1, with rate control on and a stored SAD sum of
5,000. It must count no MB, write no map byte, return FLOOR_MAX and the
stored SAD sum, raise no scene change and clear MMAP_HIST. The P picture after it must have no history and must
not flag the changed MB, whose SAD of 5,120 lies above the cold threshold of
the floor of 64 that SADs of 0 would give and below that of FLOOR_MAX. A
forced IDR picture of the same geometry must still be analysed, with
history.

The early close is checked against slice NAL units that the self-test
builds with a bit writer of its own from H.264 clauses 7.3.3 and 7.3.4. The
writer alone closes an open slice after a coded MB of 100 bits at QP 30,
with four skipped MBs after it and with none, and closes a picture with no
open slice, and its bytes, slice count and filler count must equal the
built ones. The same MB puts the ring reserve to the test at its limit: it
commits with exactly 99 bytes left after its slice in a P slice and 156 in
an I slice, and closes the picture with one byte less. Whole 64x64 pictures
then close after MB 5, as a P picture, a skip-only picture, a P picture
with a ring error, a P picture with failed reference rows and a forced IDR
picture. Every MB of the close must be a filler of the job's QP, must hold
the reference (with the failed beats in the failed rows) or, where no
committed MB is near, 128, and must have the motion map byte of section
Motion-map history. The bytes of the P and skip-only pictures must be the
two built skip-run slices. Pictures of 64x2048 and 64x2034 (4 by 128 MBs),
an IDR picture, a P picture and a P picture aborted inside row 127, must
commit every MB up to the close and give level 3.1, 127 as ``pic_height_in_map_units_minus1``
and a bottom crop of 7 in the SPS, which the self-test parses, and the
close slice at MB 509. The ring start must be the write offset without the
wrap bit, also when the picture wraps the ring.

.. code-block:: sh

   gcc -O2 -Idv/model -o build/model/gv_enc_model_main \
       dv/model/test/gv_enc_model_main.c dv/model/gv_enc_*.c \
       dv/model/gv_cavlc_model.c dv/model/gv_tq_model.c dv/model/gv_ep_model.c \
       dv/model/gv_dbf_model.c dv/model/gv_ime_model.c dv/model/gv_fme_model.c \
       dv/model/gv_intra_ref.c dv/model/gv_s3_ref.c dv/model/gv_i4_ref.c
   build/model/gv_enc_model_main --input pan_176x144.nv12 --size 176x144 \
       --qp 26 --cap 800 --stream pan.264 --recon pan.yuv
   ffmpeg -v error -err_detect explode -i pan.264 -fps_mode passthrough \
       -f rawvideo -pix_fmt yuv420p pan_decoded.yuv
   cmp pan.yuv pan_decoded.yuv

The test content comes from ``dv/tests/cases``. ``gen_cases.py`` writes
NumPy sequences (a moving figure over a noisy scene, a sub-pel pan, a static
scene with Gaussian noise, an illumination step, a whole-pel pan with an
illumination step, a growing flare, uniform noise, all-zero and saturated
pictures, a figure that crosses a still scene in nine of every twelve
pictures), and ``lavfi_cases.sh`` writes the same kinds of content from
ffmpeg's lavfi sources and its noise filter. Both take the output folder on
the command line. The illumination step comes half way through the
sequence, or at ``--step-at`` in ``gen_cases.py``. The pans with a step
(``pan_step`` and ``lavfi_pan_step``) cost bits in every picture, so that
rate control has something to steer, while the static scenes code most MBs
as P_Skip (section Results).

Results
~~~~~~~

Every run below decoded in ffmpeg 7.1 without an error, every picture that
was not closed early equals the model's reconstruction bit for bit inside
the crop window, and no slice exceeded its cap. Each of the 15 contents
(8 NumPy, 7 lavfi, 4 to 8 pictures each) ran at 64x64, 176x144 and 100x70
(cropped from 112x80) and at QP 0, 26 and 51 in each variant, 1,080 runs in
all. These runs, and every other run of this section unless it says
otherwise, were made with the Intra4x4 header term of ``64 x lambda(qp)``
and before the three porch rules given with the porch figures below. With
those rules the plain and cap 800 variants of the 21 contents at the three
sizes and QP 0, 26 and 51 passed the same check again (378 runs).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variant
     - Pictures
   * - plain
     - IDR, then P pictures
   * - cap 800, cap 1234
     - slice cap replays, and I_PCM replays at QP 0
   * - IDR period
     - IDR period 3 and a forced IDR picture
   * - abort
     - P pictures aborted after 0, 2 and 17 MBs with a cap of 900, each
       followed by an IDR picture
   * - abort with fillers
     - IDR pictures aborted after 5 MBs (I16x16 fillers), and P pictures
       aborted at the writer's decision on MBs 6 and 10, with a cap of 800
   * - ring
     - ring space at the start of three P pictures of 705, 900 and 1,300
       bytes, closing with ``STATUS_RING_FULL`` where the picture does not
       fit
   * - skip-only
     - two skip-only pictures, with an ROI mask and a wake threshold

The early close of section Early close was checked the same way, and here
the early-closed pictures were compared with the decoder's output too. The
26 contents of ``gen_cases.py`` and ``lavfi_cases.sh`` ran with 8 pictures
at 64x64, 176x144 and 100x70 and at QP 0, 26 and 51 in three variants: aborts
after 17, 5 and 0 MBs and at the cap replay of MB 6 with ring spaces of 1,300
and 705 bytes under a cap of 800 bytes, ring spaces of 1,000 and 2,500 bytes
with an abort at the cap replay of MB 24 and an aborted skip-only picture
under a cap of 1,000 bytes, and aborts and a ring space of 1,500 bytes under
rate control. The 702 runs coded 5,148 pictures, of which 1,872 closed
early (504 IDR, 1,076 P and 292 skip-only pictures), and every picture
equalled the decoder's output bit for bit. So did the pan and
the moving figure at 64x2048 and 64x2034 (4 pictures each), plain, with
aborts after 509 and 300 MBs, and with a ring space of 3,000 bytes and an
abort at a cap replay under a cap of 900 bytes.

Sequences of 30 pictures at 176x144 (with and without a cap), 640x480 and
1920x1080 (with a cap of 4,000 bytes) passed the same check before Intra4x4
was added, and they were not repeated since. With the current rules, 30
pictures at 640x480 (QP 28, and QP 12 with a cap of 2,000 bytes) and 6
pictures at 1920x1080 (QP 28, cap 4,000 bytes) of the lavfi moving figure,
pan, pan with a step and flare pass it, 12 runs in all.

Intra4x4 was checked on its own with the ``diagonal``, ``diagonal_noise``,
``reveal`` and ``pcm_skip`` cases of ``gen_cases.py`` (6 pictures each), 300
runs at 64x48, 176x144 and 100x70 and at QP 0, 12, 28, 40 and 51 in five
variants: IDR then P pictures, IDR pictures only, a cap of 800 bytes, a cap
of 800 bytes with an IDR period of 2, and aborts after 0 and 17 MBs and at
the cap replay of MB 6 with a cap of 900 bytes. All nine modes were chosen,
and many MBs were replayed as I_PCM at QP 0 in every content and at QP 12 in
``pcm_skip``. The share of committed MBs coded as I4x4 over the QPs was as
below. It is highest at QP 12 or 28 and falls to 7% or less at QP 51, where
the header term outweighs most of the SATD that Intra4x4 saves.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Content
     - IDR pictures
     - P pictures
   * - ``diagonal``
     - 6% to 71%
     - 4% to 70%
   * - ``diagonal_noise``
     - 7% to 65%
     - 7% to 67%
   * - ``reveal``
     - 1% to 92%
     - 0% to 19%
   * - ``pcm_skip``
     - 7% to 62%
     - 2% to 9%
   * - the 15 contents of the 1,080 runs above, plain variant
     - 2% to 99%
     - 0% to 42%

The static porch and the moving figure of the requirements are measured by
``make porch-model`` at 640x480, and with ``PORCH_SIZE=176x144`` at the size
of the top-level porch cases, with the default settings of the Interface
document (section Stream contexts) at every QP from 0 to 51. MMAP_EN is set
and the map is updated in place, so every P picture after the first decides
its MBs with history, and the first P picture, which has none, counts like
the others. The content comes from ``porch_cases.sh``: SMPTE HD bars of
ffmpeg's lavfi source with ffmpeg's Gaussian noise filter at strengths 6, 12
and 18, renewed in every picture, and the same scene with a figure of a sine
texture that appears in picture 2 and moves 6 pixels to the right in every
later picture (160x256 at (40, 160) at 640x480, 64x96 at (10, 24) at
176x144). Each run encodes 12 pictures of each content, an IDR picture and
11 P pictures. P_Skip and false motion are counted over the MBs of P
pictures that the figure covers in neither the picture nor the one before,
and the flagged share over the MBs that the figure covers in part or in
whole. The target fails the run when it is missed on either content, and
the table gives the worst content.

.. code-block:: sh

   make porch-model
   make porch-model PORCH_SIZE=176x144
   # one run of it by hand
   sh dv/tests/cases/porch_cases.sh cases 640x480 12 12 2 40 160 160 256 6
   build/model/gv_enc_model_main --input cases/porch_figure_s12_640x480.nv12 \
       --size 640x480 --qp 51 --figure 2,40,160,160,256,6

.. list-table::
   :header-rows: 1
   :widths: 12 16 24 24 24

   * - Size
     - Noise strength
     - Lowest P_Skip share
     - Highest false motion share
     - Lowest flagged share of the figure
   * - 640x480
     - 6
     - 99.7% (QP 50)
     - 0.03% (QP 50)
     - 99.5% (QP 51)
   * - 640x480
     - 12
     - 99.8% (QP 51)
     - 0.02% (QP 49)
     - 99.4% (QP 47)
   * - 640x480
     - 18
     - 99.9% (QP 49)
     - 0.01% (one MB)
     - 99.1% (QP 51)
   * - 176x144
     - 6
     - 99.3% (QP 51)
     - 0.83% (QP 51, 6 of 725 MBs)
     - 97.9% (QP 51)
   * - 176x144
     - 12
     - 97.5% (QP 51)
     - 0.14% (QP 50)
     - 97.0% (QP 51)
   * - 176x144
     - 18
     - 97.8% (QP 51)
     - 0.28% (QP 51)
     - 95.8% (QP 51)

At 176x144 the script also runs a 28x60 ellipse of the same texture, from
``porch_cases.sh`` with the argument ``ellipse``, which appears in picture 4
at (4, 40) and moves 20 pixels to the right in every later picture, and
prints its flagged share at each strength and over all runs. Its still MBs
meet the P_Skip and false motion targets, but the figure target is missed,
and ``make porch-model PORCH_SIZE=176x144`` fails for it.

.. list-table::
   :header-rows: 1
   :widths: 16 30 20 34

   * - Noise strength
     - MBs that the ellipse overlaps, flagged
     - Runs below 95%
     - MBs with 16 or more of its samples, flagged
   * - 6
     - 95.1% (82.6% to 96.7% a run)
     - 11 of 52
     - 99.1%
   * - 12
     - 91.6% (82.6% to 95.7% a run)
     - 51 of 52
     - 95.9%
   * - 18
     - 88.9% (82.6% to 92.4% a run)
     - 52 of 52
     - 93.8%

An MB that the ellipse covers with a few samples changes its SAD by less
than the noise spreads the SAD of a still MB, so it is often not flagged.

With the figure of the porch cases all three targets hold at every QP,
strength and size, in 312 runs. The margins are smallest at 176x144 and QP
51, where the scene has more bar
edges per MB and the figure covers only 336 MBs over the 10 P pictures that
show it. At the QPs of the porch cases the 176x144 runs give the figures
below, over the 1,814 still MBs of both contents and the 336 figure MBs.

.. list-table::
   :header-rows: 1
   :widths: 16 12 24 24 24

   * - Noise strength
     - QP
     - P_Skip
     - False motion
     - Figure flagged
   * - 6
     - 0, 28, 51
     - 100.0%, 100.0%, 99.6%
     - 0.0%, 0.0%, 0.33%
     - 100.0%, 100.0%, 97.9%
   * - 12
     - 0, 28, 51
     - 100.0%, 100.0%, 98.7%
     - 0.0%, 0.0%, 0.06%
     - 99.7%, 100.0%, 97.0%
   * - 18
     - 0, 28, 51
     - 100.0%, 100.0%, 98.5%
     - 0.0%, 0.0%, 0.11%
     - 99.7%, 100.0%, 95.8%

The history and its defaults were chosen on these runs, changing one value
at a time from the final set. With the picture threshold alone (three times
the floor plus 1,024, the earlier default, and no history) the figure missed
95% at 176x144 at strength 6 and QP 50 and 51 (94.3%, 92.3%) and at strength
12 and QP 49 to 51 (94.0% to 94.9%), and the still scene at strength 6 and
QP 49 had 1.84% false motion, from two bar edges whose QP 49 reference
differs from the source in one quadrant in every picture. The level
threshold now holds off such an edge, so the picture threshold came down to
twice the floor plus 512. With history and the earlier picture threshold the
figure stays at 92.0% at 176x144 and QP 51, because the MBs at its edges lie
below that threshold, which is 7,168 there with the floor clamped at 2,048.
At 176x144 the other values gave the results below. All but the last were
measured before the two latest rules of the Interface document (a skip-only
picture keeps the history, and a moving MB without history starts from
level 0) and were not repeated since.

* LEVEL_STEP 2: the figure at 89.6% (strength 18, QP 51) and below 95% in
  six more runs from QP 49 up.
* EXPLAIN 12: every porch target met, but the figure of ``make hist-model``
  that stands at the door, here swaying by 3 pixels instead of 4, fell to
  41.9% of its MBs flagged in a standing picture at QP 51, against 92.0%
  with 15. At high QP the best vector of the figure's MBs explains only
  part of their SAD (0.8 to 0.9 of it), because the reference is coded
  coarsely, so their levels rose one step in every picture.
* LEVEL_GAIN 0x14: up to 2.76% false motion and 95.6% P_Skip. LEVEL_GAIN
  0x1C: the figure at 91.7%.
* LEVEL_OFFSET 512: 96.4% of the figure content's still MBs P_Skip at
  strength 18 and QP 51 (MBs that the figure had left two pictures before,
  coded again as P_L0_16x16). LEVEL_OFFSET 1024: the figure at 94.9% there.
* COLD_OFFSET 1024: 2.34% and 2.62% false motion at strength 6 and 18 and
  QP 51. COLD_OFFSET 1536 and 1664: 1.79% at strength 18 and QP 51. Every
  value tried from 1792 to 3072 (1792, 1856, 1920, 1984, 2048, 2112, 2240,
  2304, 2560 and 3072) gives the figures of the tables above. The cold
  threshold acts only in the first P picture of these runs, where a still
  MB that it flags starts from level 0 and stays moving in the later
  pictures. At 640x480 and in ``make hist-model``, 1024, 1536, 2048, 2560
  and 3072 were tried, and each met every target.

COLD_OFFSET is 2048 because a higher offset loses more of a figure that is
already present in the first P picture. This was measured apart from the
make targets, with the figure of ``make porch-model`` appearing in picture
1 and each picture of the figure checked on its own:

.. code-block:: sh

   sh dv/tests/cases/porch_cases.sh cases 640x480 12 12 1 40 160 160 256 6
   build/model/gv_enc_model_main --input cases/porch_figure_s12_640x480.nv12 \
       --size 640x480 --qp 48 --walk 1,40,160,160,256,6,20,0

At 640x480, over every QP and the three strengths, the first P picture
flags at least 96.0% of the figure's MBs with COLD_OFFSET 2048, 95.5% with
2560 and 93.8% with 3072, and with 2048 every run meets the three targets
over its pictures and every later picture flags at least 95.5%. At 176x144
the same content misses targets with every offset tried (1024, 2048, 2560,
3072). With 2048 the first P picture flags as little as 80.0% of the
figure's 35 MBs, the figure share of a run is as low as 93.0%, and 12 of
the 156 runs, at QP 47 to 51, have 1.2% to 5.4% false motion (Known issues,
section Weaknesses).

Four earlier rules are also needed for these figures. Before them the first
P picture after the first IDR picture flagged every MB as moving, because the noise floor was 0,
at QP 51 only 89.5% to 95.6% of the MBs of the lavfi static scene were
P_Skip from the second P picture on, mostly I16x16 MBs that were neither
still nor moving, and the figure was flagged in 94.8% of its MBs at strength
18 and QP 47 to 49 at 640x480, and in 69.9% to 97.0% at 176x144 and the
QPs of the porch cases:

* The first P picture takes its floor from FLOOR_MAX (Pre-analysis, section
  Noise floor).
* An MB of a P picture that is not moving is never coded intra (Picture and
  macroblock rules, section MB type decision (S2)).
* A forced I_PCM MB is searched with the zero vector, which keeps its flags
  (Picture and macroblock rules, section Search mode). Without it the figure
  was flagged in 76.5% of its MBs at strength 18 and QP 0.
* An MB is also moving when its largest 8x8 quadrant SAD, scaled by 13/4 or
  by 4 next to a moving MB on its left, exceeds the motion threshold, and a
  moving MB is never still (Pre-analysis, section Decision). The full scale
  of 4 everywhere met the figure target at 176x144 too, but gave up to 3.3%
  false motion there from QP 38 up and 2.8% at 640x480, strength 6 and QP
  50. Without the left neighbour the figure fell to 84.8% to 89.6% at QP 51
  at 176x144. While a moving MB could still be still, the residue of the
  figure in MBs it had left stayed in the reference and gave up to 2.1%
  false motion at 176x144 and QP 38 to 46.

History runs
^^^^^^^^^^^^

``make hist-model`` runs ``scripts/hist_model.sh`` at 640x480, the size of
the preview stream, with the default settings and MMAP_EN set, at noise
strengths 6, 12 and 18. It fails when a run misses a target.

* The porch and figure contents of ``porch_cases.sh``, 30 pictures each,
  under rate control at the doorbell's preview target: 2,000 bytes a
  picture, a bucket of 16,000 bytes, BUCKET_HIGH 80, SCENE_THRESHOLD 2000,
  QP limits 10 to 51 with a row step of 2, and a first QP of 30. The three
  porch targets are checked as in ``make porch-model``.
* A figure that walks in and stands at the door, from ``walkin_cases.sh``:
  the 160x256 figure of the porch cases appears in picture 2 at x = -120,
  y = 160, walks 24 pixels to the right in each of 12 pictures, and then
  stands for ten pictures, 4 pixels to the right of where it stopped in
  every other one, at every QP from 0 to 51. The figure moves in every
  picture that shows it, so every such picture must have at least 95% of
  the figure's MBs flagged, as well as the porch targets over the sequence.

.. code-block:: sh

   make hist-model
   # one walk-in run by hand
   sh dv/tests/cases/walkin_cases.sh cases 640x480 12 2 -120 160 160 256 24 12 4
   build/model/gv_enc_model_main --input cases/walkin_s12_640x480.nv12 \
       --size 640x480 --qp 51 --walk 2,-120,160,160,256,24,12,4

Every run met its targets. Under rate control the bucket asks for two
skip-only pictures (pictures 3 and 5) in the figure run at strength 18 and
for none in the other runs. A skip-only picture keeps the history, so only
the first P picture of a run is decided with the cold threshold. The sizes
are the mean of pictures 10 to 29, and the fractional QP is the same in each
of them. The porch pictures with the figure are mostly still, so their
rows keep the planned QP and the figure at strength 6 stays below the
target at QP 30.

.. list-table::
   :header-rows: 1
   :widths: 14 12 16 16 16 26

   * - Content
     - Noise strength
     - P_Skip
     - False motion
     - Figure flagged
     - Size, ``qp6`` from picture 10
   * - porch
     - 6, 12, 18
     - 100.0%
     - 0.00%
     -
     - 12 bytes, 180 (held by the still pictures)
   * - figure
     - 6
     - 100.0%
     - 0.00%
     - 99.7%
     - 493 bytes, 180
   * - figure
     - 12
     - 100.0%
     - 0.00%
     - 99.5%
     - 1,252 bytes, 196
   * - figure
     - 18
     - 100.0%
     - 0.00%
     - 99.3%
     - 879 bytes, 230

Over the 156 walk-in runs the lowest P_Skip share was 99.8% (strength 6, QP
50), the highest false motion 0.03% (strength 6, QP 48), the lowest flagged
share over a whole run 98.9% (strength 18, QP 44 to 46), and the lowest share
of a single picture 95.5% (strength 12 and 18, standing pictures). With a sway of
3 pixels instead of 4, a standing picture of strength 12 reaches only 94.9%,
93.8% and 92.0% at QP 36, 45 and 51 (the QPs tried), because the MB column
that the figure's edge enters by 3 pixels changes too little to be flagged,
with or without history.

Before Intra4x4 was added to the decision, and not repeated since, the same
check passed with rate control on in 539 runs: the 17 NumPy and
lavfi contents of 8 pictures at 64x64 and 176x144 (NumPy also at 100x70)
and of 60 pictures at 64x64 and 176x144, each with the seven settings
below. Targets and bucket sizes are given in bytes per MB. The smallest
target drives the QP to its maximum and makes the bucket ask for skip-only
pictures, and the target of 100,000 bytes drives the QP to its minimum.

.. list-table::
   :header-rows: 1
   :widths: 22 20 16 14 28

   * - Target, bucket (bytes per MB)
     - BUCKET_HIGH, SCENE_THRESHOLD
     - QP limits, row step
     - First QP
     - Other options
   * - 3, 12
     - 60, 1000
     - 0 to 51, 2
     - 30
     -
   * - 15, 60
     - 80, 2000
     - 10 to 45, 1
     - 20
     -
   * - 0.5 plus 1 byte, 4
     - 30, 500
     - 0 to 51, 7
     - 40
     -
   * - 40, 400
     - 90, 100
     - 0 to 51, 4
     - 26
     - cap 800
   * - 100,000 and 200,000 bytes
     - 50, 3000
     - 0 to 51, 3
     - 26
     - cap 1234, IDR period 7
   * - 8, 8
     - 50, 0
     - 20 to 24, 3
     - 30
     - cap 900, aborts after 17 MBs and at the cap replay of MB 6, a
       forced skip-only picture
   * - 5, 20
     - 70, 1500
     - 5 to 40, 2
     - 30
     - ring space 705 and 1,300 bytes, a forced IDR picture

The rate targets of the requirements were measured on the model with ``make
rate-model``, which runs ``scripts/rate_model.sh`` on the sequences of the
top-level rate cases at 176x144 and 640x480, with scene detection at 2000
and off: 60 pictures with the step at picture 30, a first QP of 30, a bucket
of eight targets, BUCKET_HIGH 80, the reset value of IDR_RATIO (6) and QP
limits 10 to 45 with a row step of 1. The NumPy pans were made with noise of
4 and 8 luma levels, and the porch is the NumPy scene with noise 4, 1.5
times brighter from the step on (``illumination_step``) or before it
(``illumination_off``). ``right_detail`` is the noise 4 pan in the right
half of every row over smooth shading in the left half, so the decision
column of 176x144 (column 4) ends where the detail begins. The pan with an
IDR period of 30 codes IDR pictures at 0 and 30 and steps at picture 40.
These run with still detection off (``--pre 0,48,0,1024``). The 64x32
walk-through (``walk_through`` of ``gen_cases.py``, noise 4, 160 bytes a
picture) has a 16x24 figure that crosses a still scene in nine of every
twelve pictures and a step at picture 20. It runs once with still detection
off and once with the default pre-analysis settings, and both are held to
the 60-picture total alone, because its pictures without the figure cannot
reach the 15% band. The detailed pan of the top-level rate cases
(``detail_pan`` of ``gen_cases.py``, noise 4, a light step at picture 20)
runs at 64x32 with a target of 160 bytes and at 96x48 with 360 bytes, from a
first QP of 30 and of 37, and at 96x48 from QP 30 with a slice cap of 800.
It also runs at both sizes from QP 30 in two more textures, made with
generator seeds 2 and 3 (``detail_pan_texture2`` and
``detail_pan_texture3``) instead of the default seed 1. These runs keep the
default pre-analysis settings, take QP limits 0 to 51 and a scene threshold
of 1024 where scene detection is on, and are held to the band and the total.
The porch with the light switching on and the noise 4 pan at 176x144 also
run from a first QP of 20, and the porch from 24, with the settings of their
runs from 30. The moving texture and the static porch before the light
switches on (``lavfi_texture_step`` and ``lavfi_porch_light_on``, both under
noise 12) run with the default pre-analysis settings, and the runs with the
light off, the texture and the porch have a slice cap. One run reads as
below.

.. code-block:: sh

   python3 dv/tests/cases/gen_cases.py cases --size 640x480 --frames 60 \
       --case pan_step --sigma 8
   build/model/gv_enc_model_main --input cases/pan_step_640x480.nv12 \
       --size 640x480 --qp 30 --cap 0 --idr-period 0 \
       --rc 16000,128000,80,2000 --qp-limits 10,45,1 --pre 0,48,0,1024 \
       --rate-check 30

The table gives the error of the total over the 60 pictures, the worst error
of a picture from the fifth after the step on (with the number of pictures
outside 15% when there are any), both against the target, and the longest
run of pictures after the step whose mean row offset lies beyond 1 QP, with
scene detection on and off. The script also lists ``qp6`` of every picture
from the step on, ``qp6`` before and after each IDR picture after the first,
and whether ``qp6`` swings up and down by more than 1 QP from picture to
picture after the step, which it did only in nine runs of the detailed pan,
one to four times each. The detailed pan and the runs from QP 20 and 24 are
listed last, under their first QP.

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 9 10 7 9 10 7

   * - Content
     - Size
     - Target
     - Total, scene on
     - Worst, scene on
     - Run, scene on
     - Total, scene off
     - Worst, scene off
     - Run, scene off
   * - ``pan_step``, noise 4
     - 640x480
     - 6,000
     - +0.96%
     - -5.8%
     - 2
     - +0.81%
     - -7.5%
     - 2
   * - ``pan_step``, noise 8
     - 640x480
     - 16,000
     - -0.01%
     - -2.9%
     - 1
     - -0.15%
     - +1.9%
     - 1
   * - ``lavfi_pan_step``
     - 640x480
     - 8,000
     - +2.03%
     - -5.4%
     - 1
     - +2.08%
     - -4.7%
     - 3
   * - ``illumination_step``
     - 640x480
     - 6,000
     - +1.15%
     - -5.2%
     - 2
     - +1.10%
     - -5.8%
     - 2
   * - ``illumination_off``
     - 640x480
     - 6,000
     - +1.28%
     - -4.4%
     - 1
     - +1.33%
     - -4.5%
     - 2
   * - ``lavfi_texture_step``
     - 640x480
     - 24,000
     - -0.00%
     - -2.5%
     - 1
     - -0.00%
     - -1.3%
     - 1
   * - ``pan_step``, noise 4, IDR period 30
     - 640x480
     - 6,000
     - +3.03%
     - -7.0%
     - 2
     - +2.94%
     - -6.5%
     - 2
   * - ``right_detail``, noise 4
     - 640x480
     - 4,500
     - +0.16%
     - -5.1%
     - 2
     - +0.15%
     - -5.6%
     - 2
   * - ``pan_step``, noise 4
     - 176x144
     - 700
     - +1.13%
     - +18.7% (2)
     - 1
     - +0.34%
     - +19.3% (3)
     - 2
   * - ``pan_step``, noise 8
     - 176x144
     - 1,500
     - +0.08%
     - +8.9%
     - 1
     - -0.04%
     - -7.9%
     - 1
   * - ``lavfi_pan_step``
     - 176x144
     - 800
     - +3.64%
     - -11.2%
     - 2
     - +2.90%
     - -14.1%
     - 0
   * - ``illumination_step``
     - 176x144
     - 700
     - +2.18%
     - -9.9%
     - 0
     - +1.46%
     - -16.6% (1)
     - 2
   * - ``illumination_off``
     - 176x144
     - 700
     - +2.50%
     - -9.7%
     - 1
     - +2.64%
     - -9.0%
     - 1
   * - ``lavfi_texture_step``
     - 176x144
     - 2,000
     - +0.04%
     - -4.5%
     - 0
     - -0.12%
     - +2.9%
     - 1
   * - ``pan_step``, noise 4, IDR period 30
     - 176x144
     - 700
     - +3.24%
     - -12.3%
     - 1
     - +2.93%
     - +14.0%
     - 2
   * - ``right_detail``, noise 4
     - 176x144
     - 500
     - +1.19%
     - +16.4% (1)
     - 0
     - +0.30%
     - +13.4%
     - 2
   * - ``detail_pan``, QP 30
     - 64x32
     - 160
     - +10.07%
     - -93.8% (23)
     - 0
     - +8.84%
     - -93.8% (25)
     - 0
   * - ``detail_pan``, QP 37
     - 64x32
     - 160
     - +7.94%
     - +78.1% (21)
     - 0
     - +4.15%
     - +88.1% (25)
     - 0
   * - ``detail_pan``, QP 30
     - 96x48
     - 360
     - +9.43%
     - +191.9% (18)
     - 0
     - +10.13%
     - +115.3% (21)
     - 0
   * - ``detail_pan``, QP 37
     - 96x48
     - 360
     - +5.48%
     - +117.5% (19)
     - 0
     - +1.40%
     - +50.0% (16)
     - 0
   * - ``detail_pan``, QP 30, cap 800
     - 96x48
     - 360
     - +10.32%
     - +103.6% (18)
     - 0
     - +9.44%
     - +76.7% (19)
     - 0
   * - ``detail_pan``, texture 2, QP 30
     - 64x32
     - 160
     - +8.82%
     - +145.6% (28)
     - 0
     - +9.70%
     - +170.0% (23)
     - 0
   * - ``detail_pan``, texture 3, QP 30
     - 64x32
     - 160
     - +9.09%
     - +108.1% (30)
     - 0
     - +10.03%
     - +100.6% (27)
     - 0
   * - ``detail_pan``, texture 2, QP 30
     - 96x48
     - 360
     - +9.70%
     - -96.9% (21)
     - 0
     - +9.46%
     - -96.9% (20)
     - 0
   * - ``detail_pan``, texture 3, QP 30
     - 96x48
     - 360
     - +7.94%
     - -96.9% (22)
     - 0
     - +8.64%
     - -96.9% (20)
     - 0
   * - ``illumination_step``, QP 20
     - 176x144
     - 700
     - +11.61%
     - +14.1%
     - 0
     - +10.04%
     - -8.9%
     - 2
   * - ``illumination_step``, QP 24
     - 176x144
     - 700
     - +7.02%
     - +15.1% (1)
     - 0
     - +6.20%
     - -16.6% (1)
     - 2
   * - ``pan_step``, noise 4, QP 20
     - 176x144
     - 700
     - +10.83%
     - +20.6% (3)
     - 0
     - +10.00%
     - -16.7% (1)
     - 2

The 64x32 walk-through meets the total with still detection off (-0.08% and
-0.72%, scene detection on and off) and misses it with the default settings
(-27.85% and -29.65%), with no run of mean row offsets beyond 1 QP. Under
the default settings the pictures without the figure are mostly still and
code in about 10 bytes, and the bucket holds only the bytes sent above the
target, so what they leave is never spent. With still detection off the
fractional QP swings between about 148 and 172 in each cycle of twelve
pictures after the first one, falling while the figure is out of the
picture.

The bucket lowers the aim of a P picture by an eighth of its level and by at
most a 32nd of the target at every level (Rate control, section Bucket),
which is 5 bytes at a target of 160, 11 at 360 and 21 at 700. A stream that
starts several QP below the QP of its target therefore keeps most of its
early excess in the bucket for the whole sequence.

The detailed pan misses the total in 16 of its 18 runs, from +5.48% to
+10.32%, and meets it only from QP 37 without scene detection (+4.15% at
64x32 and +1.40% at 96x48). Every run misses the band, with 16 to 30 of the
pictures from the fifth after the step outside 15% (worst +191.9%). The runs
from QP 30, in all three textures, climb over the target in their first
pictures by more than the pull of a 32nd can pay back, so the level stays
high and passes the high mark in every run. They code two to nine skip-only
pictures each and end with 60% to 77% of the bucket, and a skip-only picture
(10 or 11 bytes, -93.8% and -96.9%) is the worst picture of the run from QP
30 at 64x32 and of both other textures at 96x48. The runs from QP 37 code no
skip-only picture, and their pictures of 8 and 18 MBs still swing beyond the
band with their content, before the light step as well as after it, like
those of every other run of the pan.

The runs from a first QP of 20 and 24 miss the total, from +6.20% to
+11.61%. At QP 20 the IDR picture (4,887 bytes for the porch and 4,757 for
the pan) and picture 1 (2,889 bytes) fill the bucket to its size of 5,600
bytes, and pictures 2 and 4 are skip-only. The level stays between about
3,400 and 5,000 bytes up to the last picture, the step picture takes it past
the high mark (4,938 and 5,012 bytes), and picture 31 is skip-only. At QP 24
the IDR picture is 2,823 bytes, the level stays between about 2,100 and
3,300 bytes, and no skip-only picture is coded. With the aim lowered by 21
bytes, the porch from QP 20 meets the band (worst +14.1% with scene
detection and -8.9% without it). The porch from QP 24 misses it in one
picture, picture 49 at +15.1% with scene detection and picture 35 at -16.6%
without it, like the run from QP 30 without scene detection. The pan from QP
20 misses it at pictures 35 (+15.7%), 36 (-15.3%) and 47 (+20.6%) with scene
detection and at picture 36 (-16.7%) without it, pictures that the runs from
QP 30 also miss.

In the other runs at 176x144 and 640x480 from QP 30 the totals lie within -0.2% and
+3.7% and no slice exceeds its cap. At 640x480 every picture after the step lies within 15%
(worst -7.5%), and the
mean row offset stays within 1 QP after at most two pictures, except in the
fractal pan without scene detection, whose step picture takes ``qp6`` from
160 to 202 and whose rows need three pictures to bring it back (offsets
-2.6, -1.3 and -1.1). The fractal's bits lie mostly in its lower rows, so
the mean over the rows moves less than the QP of the rows that cost the
bits. At 176x144 four runs miss the 15% band in one to three pictures:
the noise 4 pan (pictures 35 and 47, +18.7% with scene detection and up to
+19.3% without it, and picture 36 at -15.6% without it), the right-half pan
(picture 35, +16.4%) and the porch with the light switching on without
scene detection (picture 35, -16.6%). In the pans of pictures 35 and 47 a
bright edge of the scene slides into the bottom MB row, whose QP is decided
seven MBs before the row starts, so the picture ends about 130 bytes over
before any rule can see it.

The IDR picture at 30 leaves ``qp6`` as it was (168 before and after it at
176x144, 167 at 640x480). The static porch runs, held only to the slice cap
and to the step picture, code 11 bytes a picture before the step. The step
picture is 1,339 bytes against a target of 700 at 176x144 (+91%), leaving
the bucket at 639 of 5,600 bytes, and 5,998 bytes against 6,000 at 640x480.
The picture after it codes the lit porch, which is still again, in 11 and
12 bytes, and no skip-only picture follows. The rows of the still porch keep
their plan, because a decision does not lower a row while the picture is
mostly still.

The self-test with 500
random pictures (10,000 residual MBs) finds no difference between the
encoder model and the other references, and the rate rules give the values
worked out by hand.

``make porch-model`` at both sizes and ``make hist-model`` were run again
on the rules of the fractional picture QP. Every run of the figure of the
porch cases met its targets (156 runs at each size), and so did every run
of ``make hist-model`` (162 runs). The porch figures, the ellipse, the
walk-in figures and the table of the rate runs of ``make hist-model`` above
are those of these runs. Under the current rules, with the pull of the
bucket capped at a 32nd of the target at every level and the rounding term
of the picture loop, ``make porch-model`` at both sizes and ``make
hist-model`` were run again and gave the same verdicts and the figures
above (156 runs of the figure met at each size, 114 of 156 ellipse runs
below 95%, 162 runs of ``make hist-model`` met). In the runs of ``make
hist-model`` under rate control the first P picture aims at 1,938 bytes, a
32nd below the target, because every IDR picture leaves at least 1,004
bytes in the bucket.
