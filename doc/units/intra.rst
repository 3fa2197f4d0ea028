Intra cost estimation and MB type decision
==========================================

The intra decision unit (``gv_intra``) is the intra part of stage S2. It
estimates the Intra16x16 and chroma prediction costs of every MB while the
sub-pel unit refines the same MB, and when the refinement result arrives it
makes the MB type decision, returns it to the sub-pel unit and hands the MB
with its decision to S3.

The unit learns of an MB from the sub-pel unit's ``mb_in`` handshake
(``fme_take``). It then reads the MB's 24 source rows and, when it costs the
MB, the bottom rows of the neighbours above, and runs every available
Intra16x16 and chroma mode through one 4x4 Hadamard pipeline at one block per
cycle. The costs wait in a two-entry queue for the result of the same MB on
``fme_out``. Costing an MB takes at most 137 cycles when the source buffer is
always ready, and the sub-pel unit needs about 140 cycles for a still MB and
560 for a refined one. The costs are therefore normally ready before the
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
   * - Setup
     - 4
     - Edge sums and weighted gradients, then the gradient sums, DC values
       and ``a + 16``, then the slopes ``b`` and ``c``, then the terms of
       each block position and sample position, for luma, Cb and Cr.
   * - Run
     - 16 or 8 a mode
     - One 4x4 block a cycle: 16 blocks for each available luma mode in mode
       order, then 8 blocks for each available chroma mode (four Cb blocks,
       then four Cr blocks).
   * - Drain
     - 9
     - The last block leaves the prediction and SATD pipelines, and the
       costs are queued.

The source is read for every MB taken, also when it is forced, a filler,
bypassed or I_PCM, because the right column of its source gives the left
samples of the next MB. The column is copied when the MB's entry is queued.
Costs are computed only for MBs that can use them:

* ``PIC_IDR`` without ``force_pcm``;
* ``PIC_P`` without ``force_pcm``, ``still`` or ``filler``.

Other MBs get an entry without costs after the load, 28 cycles after the
take. A costed MB with every mode available has its entry 137 cycles after
the take when the source is always ready.

Each block passes through these stages:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - P1
     - source block, vertical, horizontal and DC prediction, selection of
       the plane terms of the block
   * - P2
     - plane sum of each block row (``base + xterm + yterm + cterm``)
   * - P3
     - plane samples (``+ bterm``), shift by 5 and clip, mode select
   * - S1
     - residual
   * - S2
     - horizontal Hadamard
   * - S3
     - vertical Hadamard and magnitudes
   * - S4
     - sum of the 16 magnitudes of the block
   * - A
     - sum of the mode's blocks
   * - C
     - comparison with the best mode so far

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
The unit keeps it from the records of MB row 1, where it equals
``mb_addr - mb_x``, and uses the stored value for rows 2 and below. Every MB
of rows 0 and 1 of a picture reaches the sub-pel unit before any MB of row 2,
also after a flush, because a replay starts after the last committed MB. The
stored width is kept over a flush and cleared by reset.

The SATD of a mode is the sum of the absolute Hadamard coefficients of its
blocks, halved and truncated, as the sub-pel unit defines it: over the 16
luma blocks for an Intra16x16 mode, over the four Cb and four Cr blocks for a
chroma mode. Modes are compared on these truncated values, and a mode
replaces the best one only when its SATD is strictly lower, so a tie keeps
the lower mode number. The intra cost is ``satd16 + 8 * lambda(qp)`` with the
record's QP.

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
   * - ``PIC_IDR``
     - I16x16
   * - ``forced`` in the result
     - ``forced_kind``
   * - ``inter`` in the result and (no costs, or ``cost`` at most the intra
       cost)
     - P_L0_16x16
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
   * - ``i16_mode``, ``chroma_mode``
     - the chosen modes for I16x16, otherwise 0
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
state as a flush and the stored picture width. An MB taken in the first cycle
after reset is accepted.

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
     - I_PCM exactly for ``force_pcm``, I16x16 for every other MB of an IDR
       picture, a prediction for every inter MB, DC modes for a filler of an
       IDR picture and P_Skip for a filler of a P picture
   * - modes available
     - vertical needs ``mb_y`` above 0 and ``mb_addr - slice_first_mb``
       above ``mb_x``, horizontal needs ``mb_x`` above 0 and ``mb_addr``
       above ``slice_first_mb``, plane needs both and a distance above
       ``mb_x + 1``

The testbench (``dv/tb/intra``) replaces the sub-pel unit, the source buffer
and the row buffer with models. The C reference model of the decision,
written from the pipeline rules and H.264 clauses 8.3.3 and 8.3.4, gives the
availability, the SATD of every mode, the chosen modes, the intra cost and the
MB type, and the testbench replaces the modes of an IDR filler with DC as the
decision rules require. The testbench compares every mode SATD and cost entry inside the
unit, every ``dec`` and every MB on ``s2_out`` with the model. It runs IDR, P,
skip-only and bypassed pictures of random, smooth, striped, flat and extreme
content, refinement costs at and next to the intra cost, short refinements
that take two MBs before the first result, backpressure on every port, flushes
with cap and PCM replays followed by records of the old epoch, flushes in the
cycle after a take, and resets in
mid-picture followed by a take in the first cycle after reset. It fails a
decision that comes more than 3 cycles after a result whose costs were ready.

Synthesis
---------

Synthesis of the unit alone for ASAP7 at the slow corner and 1667 ps gives
about 27,800 cells, 7,100 of them registers, and meets the clock with a worst
setup slack of 56 ps. The worst path is the sum of the 16 magnitudes of a
block. The 24 source rows (3,072 bits) are kept in registers.
