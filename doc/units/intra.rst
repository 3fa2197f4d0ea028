Intra cost estimation and MB type decision
==========================================

The intra decision unit (``gv_intra``) is the intra part of stage S2. It
estimates the Intra4x4, Intra16x16 and chroma prediction costs of every MB
while the sub-pel unit refines the same MB, and when the refinement result
arrives it makes the MB type decision, returns it to the sub-pel unit and
hands the MB with its decision to S3.

The unit learns of an MB from the sub-pel unit's ``mb_in`` handshake
(``fme_take``). It then reads the MB's 24 source rows and, when it costs the
MB, the bottom rows of the neighbours above. The modes 0 to 2 of each of the
16 luma 4x4 blocks, then every available Intra16x16 and chroma mode, pass
through one 4x4 Hadamard pipeline at one block per cycle. The costs wait in a
two-entry queue for the result of the same MB on ``fme_out``. Costing an MB
takes at most 182 cycles when the source buffer is always ready, and the
sub-pel unit needs about 146 cycles for a still MB, which is never costed,
and 579 for a refined one. The costs are therefore normally ready before the
result, and the decision is taken in the first cycle that the result is
offered.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``run_start``
     - input
     - one-cycle pulse, a run of MBs starts
   * - ``run_pic``
     - input ``gv_pic_t``
     - picture setup of the run, valid with ``run_start``
   * - ``flush``
     - ``gv_flush_if.dst``
     - drops every MB in the unit
   * - ``fme_take``
     - input
     - the sub-pel unit's ``mb_in`` handshake
   * - ``fme_take_rec``
     - input ``gv_mb_rec_t``
     - the record of that handshake
   * - ``fme_out``
     - ``gv_mb_if.dst``
     - results of the sub-pel unit, in order
   * - ``fme_res``
     - input ``gv_fme_res_t``
     - refinement result, valid with ``fme_out.valid``
   * - ``dec_valid``
     - output
     - one-cycle pulse, one cycle after each ``fme_out`` handshake
   * - ``dec``
     - output ``gv_fme_dec_t``
     - ``inter`` for P_L0_16x16 and P_Skip, with the MB's vector
   * - ``src_rd``
     - ``gv_srcbuf_rd_if.client``
     - source rows of the MB being costed
   * - ``row_rd``
     - ``gv_rowbuf_rd_if.client``
     - bottom rows of neighbours B and D
   * - ``s2_out``
     - ``gv_s2dec_if.src``
     - MB record and decision to S3
   * - ``idle``
     - output
     - no MB, cost or decision in the unit

Cost engine
-----------

MBs taken by the sub-pel unit are registered and queued in take order. An MB
whose record epoch differs from ``flush.epoch`` is dropped at the take
register and never read. The engine works on one MB at a time.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Step
     - Cycles
     - Work
   * - Load
     - 24 or more
     - Source rows 0 to 23 are requested in consecutive handshakes with
       ``req_mb_addr`` set to the MB. In the first four cycles the above rows
       are requested without a handshake: B luma (word 0) and B chroma (word
       1) at ``mb_x`` when B is available, then D luma and D chroma at
       ``mb_x - 1`` when D is available, all with the MB's own ``mb_y``.
   * - Intra4x4
     - 48
     - One block and mode a cycle: vertical, horizontal and DC of block 0,
       then of block 1, in raster order of the blocks. The setup of the
       Intra16x16 and chroma parameters runs in the first 4 cycles: edge
       sums and weighted gradients, then the gradient sums, DC values and
       ``a + 16``, then the slopes ``b`` and ``c``, then the terms of each
       block position and sample position, for luma, Cb and Cr.
   * - Run
     - 16 or 8 a mode
     - One 4x4 block a cycle: 16 blocks for each available luma mode in mode
       order, then 8 blocks for each available chroma mode (four Cb blocks,
       then four Cr blocks).
   * - Drain
     - 10
     - The last block leaves the prediction and SATD pipelines, and the
       costs are queued.

The source is read for every MB taken, also when it is forced, a filler,
bypassed or I_PCM, because the right column of its source gives the left
samples of the next MB. The column is copied when the MB's entry is queued.
Costs are computed only for MBs that can use them:

* ``PIC_IDR`` without ``force_pcm``;
* ``PIC_P`` without ``force_pcm``, ``still`` or ``filler``.

Other MBs get an entry without costs after the load, 28 cycles after the
take. A costed MB with every mode available has its entry 182 cycles after
the take when the source is always ready.

Each block passes through these stages:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - P1
     - source block, vertical, horizontal and DC prediction, selection of
       the plane terms of the block, Intra4x4 above and left samples
   * - P2
     - plane sum of each block row (``base + xterm + yterm + cterm``),
       Intra4x4 edge sums
   * - P3
     - plane samples (``+ bterm``), shift by 5 and clip, Intra4x4 DC, mode
       select
   * - S1
     - residual
   * - S2
     - horizontal Hadamard
   * - S3
     - vertical Hadamard and magnitudes
   * - S4
     - sums of the magnitudes of each half of the block, 8 each
   * - S5
     - sum of the halves
   * - A
     - sum of the mode's blocks, or the lowest sum of an Intra4x4 block
   * - C
     - comparison with the best mode so far, or the sum of the Intra4x4
       block minima
   * - T
     - ``cost4`` from the sum of the minima

Plane prediction needs no general multiplier. The weights of the gradients
(1 to 8), the slopes ``(5 * H + 32) >> 6`` and ``(34 * H + 32) >> 6`` and the
block and sample terms are products with constants, made with shifts and adds
over three register stages of the setup.

Costs
-----

The estimated neighbour samples and the availability of A, B and D follow the
rules of the pipeline document (sections "MB type decision (S2)" and "MB
records"). The above samples come from ``row_rd`` and the left samples from
the unit's own copy of the previous MB's source. The above-left sample of
each component is the last luma sample, the last Cb sample (byte 14) and the
last Cr sample (byte 15) of D's rows.

Availability needs the picture width in MBs, which the record does not carry.
The unit loads ``run_pic.mb_cols`` at every ``run_start``, as the other units
of the pipeline do. A run starts only when the pipeline is idle or has just
been flushed, and the runs of one picture share its geometry, so the stored
width always belongs to the MBs in the unit.

The SATD of a mode is the sum of the absolute Hadamard coefficients of its
blocks, halved and truncated, as the sub-pel unit defines it: over the 16
luma blocks for an Intra16x16 mode, over the four Cb and four Cr blocks for a
chroma mode. Modes are compared on these truncated values, and a mode
replaces the best one only when its SATD is strictly lower, so a tie keeps
the lower mode number. The Intra16x16 cost is ``cost16 = satd16 + 8 *
lambda(qp)`` with the record's QP.

The Intra4x4 estimate follows the pipeline document (section "Intra4x4
estimate"). Inside the MB a block takes its above and left samples from the
MB's own source rows in registers, and at the MB edge from the estimated
samples of the Intra16x16 modes. Vertical is available for a block in block
row 0 when B is, horizontal for a block in block column 0 when A is, and an
unavailable mode is still run but left out of the minimum. The block minimum
is kept unhalved, the 16 minima are summed, and ``cost4`` is the sum halved
plus ``64 * lambda(qp)``, formed as ``lambda << 6``.

The cost entry holds ``cost16``, ``cost4``, the intra cost (the lower of the
two), the Intra4x4 choice (``cost4`` below ``cost16``), the chosen modes and
the C availability. C is available when ``mb_y`` is above 0, ``mb_x + 1`` is
below the stored width and ``mb_addr - slice_first_mb + 1`` is at least the
width. It is computed at the take for every MB, costed or not.

Decision
--------

The result at the head of ``fme_out`` is taken when its cost entry is at the
head of the cost queue and the output buffer has room. The MB type is the
first that applies:

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition
     - MB type
   * - ``force_pcm``
     - I_PCM
   * - ``PIC_IDR`` and ``filler``
     - I16x16 with DC modes
   * - not ``PIC_IDR``, ``forced`` in the result
     - ``forced_kind``
   * - not ``PIC_IDR``, ``inter`` in the result and (no costs, ``moving``
       clear in the record, or ``cost`` at most the intra cost)
     - P_L0_16x16
   * - ``cost4`` below ``cost16``
     - Intra4x4
   * - otherwise
     - I16x16

The "no costs" case arises only for records that the sub-pel unit never
refines without forcing them. An I16x16 MB without costs takes the DC modes,
and so does a filler of an IDR picture, whose costs are computed but not
used. A filler of a P picture is always forced to P_Skip by the sub-pel unit.

.. list-table:: ``gv_s2_dec_t`` on ``s2_out``
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``kind``
     - the MB type above
   * - ``i16_mode``
     - the chosen mode for I16x16, otherwise 0
   * - ``chroma_mode``
     - the chosen mode for I16x16 and Intra4x4, otherwise 0
   * - ``c_avail``
     - C is available, for every MB
   * - ``pred_valid``, ``buf_id``
     - ``inter`` and ``buf_id`` of the result
   * - ``mv_x``, ``mv_y``
     - the result's vector for P_L0_16x16 and P_Skip, otherwise 0
   * - ``mvp_x``, ``mvp_y``, ``skip_mv_x``, ``skip_mv_y``
     - copied from the result

``dec`` carries ``inter`` and the same vector. ``s2_out.rec`` is the record of
``fme_out`` unchanged. The output buffer holds two MBs, and it is the only
place where the decision waits for S3.

Flush and reset
---------------

A flush pulse empties the take register, the queues, the engine and its
pipelines and the output buffer, and it cancels a ``dec_valid`` due in the
same cycle. Responses to reads made before the flush are ignored.
``fme_out.ready``, ``dec_valid`` and ``s2_out.valid`` are low in the flush
cycle. The left samples and the stored
picture width are kept, because a replayed MB is the first of its slice or
I_PCM and uses no left samples.

While ``rst_n`` is low, ``fme_out.ready``, ``dec_valid``, ``s2_out.valid``,
``src_rd.req_valid`` and ``row_rd.req_valid`` are low. Reset clears the same
state as a flush. The stored picture width is not reset, because the
sequencer starts a run before it issues an MB. An MB taken in the first cycle
after reset is accepted, also when ``run_start`` comes in the same cycle.

Verification
------------

``gv_intra_chk`` is bound to ``gv_intra`` and checks these properties:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Rule
   * - reset
     - no valid or ready output is high in reset, and none is unknown after
   * - handshakes
     - ``s2_out`` and source requests are stable while valid and not ready,
       except after a flush, and ``fme_out.ready``, ``dec_valid`` and
       ``s2_out.valid`` are low in a flush cycle
   * - environment
     - no take in a flush cycle, never more takes than the queues hold
   * - cost order
     - the cost entry used for a result belongs to the result's MB
   * - one decision per result
     - ``dec_valid`` exactly one cycle after each ``fme_out`` handshake, and
       ``dec`` agrees with the MB's type and vector on ``s2_out``
   * - record
     - the record on ``s2_out`` equals the one taken from ``fme_out``, in
       order
   * - rules
     - I_PCM exactly for ``force_pcm``, I16x16 or Intra4x4 for every other
       MB of an IDR picture, a prediction for every inter MB, I16x16 with DC
       modes for a filler of an IDR picture, P_Skip for a filler of a P
       picture, and an inter kind for every MB of another picture with an
       inter result and ``moving`` clear
   * - modes available
     - vertical needs ``mb_y`` above 0 and ``mb_addr - slice_first_mb``
       above ``mb_x``, horizontal needs ``mb_x`` above 0 and ``mb_addr``
       above ``slice_first_mb``, plane needs both and a distance above
       ``mb_x + 1``, for the chroma mode of an Intra4x4 MB too, and an
       Intra4x4 MB has ``i16_mode`` 0
   * - C available
     - ``c_avail`` follows the rule above, with the width of the last
       ``run_start``
   * - predictor blocks
     - no chroma block number above 7 enters the predictor, whose chroma
       source index uses the low three bits of the block number

The testbench (``dv/tb/intra``) replaces the sub-pel unit, the source buffer
and the row buffer with models. The C reference model of the decision,
written from the pipeline rules and H.264 clauses 8.3.3 and 8.3.4, gives the
availability of A, B, C and D, the SATD of every mode, the chosen modes,
``cost16`` and the MB type, and the testbench replaces the modes of an IDR
filler with DC as the decision rules require. The Intra4x4 estimate comes
from the reference function of the Intra4x4 model (``gv_i4_estimate``). The
testbench compares every mode SATD, every Intra4x4 block minimum and every
cost entry inside the unit, every ``dec`` and every MB on ``s2_out`` with the
models. It runs IDR, P, skip-only and bypassed pictures of random, smooth,
striped, flat and extreme content, refinement costs at and next to the intra
cost with ``moving`` set or clear at random, short refinements that take two
MBs before the first result, backpressure on every port, flushes with cap and
PCM replays followed by records of the old epoch, flushes in the cycle after a
take, and resets in mid-picture followed by a take in the first cycle after
reset, once with a run that resumes with a new slice in MB row 2. It fails a
decision that comes more than 3 cycles after a result whose costs were ready,
and a run in which no MB without ``moving`` kept its inter kind against a
lower intra cost.

Some content is aimed at the choice between the intra kinds, and the
testbench fails a scenario whose content no longer gives the intended result:

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Content
     - Picture
     - Intended result
   * - diagonal
     - two flat areas split by a diagonal edge in each MB
     - Intra4x4 wins most MBs
   * - texture
     - stripes two pixels wide that turn between vertical and horizontal in
       each 8x8 quarter of an MB, QP 20
     - Intra4x4 wins most MBs
   * - smooth at QP 51, flat at QP 30
     - gradients and a flat picture
     - I16x16 wins most MBs
   * - level
     - every sample 135, QP 36
     - equal costs at every slice start, where I16x16 is chosen

Synthesis
---------

Synthesis of the unit alone for ASAP7 at the slow corner and 1667 ps, with the
constraints of the whole design (``make synth SYNTH_TOP=gv_intra``), gives
about 29,700 cells, 7,500 of them registers, and meets the clock with a worst
setup slack of 185 ps, in the plane rows of the predictor. The sum of the 16
magnitudes of a block is split over two cycles, because in the whole design it
held only a few picoseconds, and the neighbour availability at the take
compares with the registered picture width. The Intra4x4 minimum, the sum of
the minima and ``cost4`` each have a register stage of their own. The 24
source rows (3,072 bits) are kept in registers.
