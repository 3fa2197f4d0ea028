Sub-pel refinement and motion compensation
==========================================

The sub-pel refinement unit (``gv_fme``) is the motion part of stage S2. For
every MB of a P picture it computes the true motion vector predictor and the
P_Skip vector, refines the integer vector of S1 to quarter-pel precision on a
SATD cost, and writes the luma and chroma predictions of the chosen vector and
of the P_Skip vector into a double-buffered prediction RAM that S3 reads. The
result goes to the mode decision, which reports its final decision back so
that the next MB has its left neighbour.

All luma work is done by one row pipeline. A pass takes a quarter-pel vector,
reads the 21 reference rows that the 16x16 prediction needs from the window,
interpolates one prediction row of 16 samples per cycle and sums the 4x4
Hadamard coefficients of the difference to the source. Passes follow each
other without a gap. Chroma is interpolated by a separate 16-sample datapath
after the luma passes.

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
   * - ``mb_in``
     - ``gv_mb_if.dst``
     - MB record from S1
   * - ``ime_in``
     - input ``gv_ime_res_t``
     - integer search result, valid with ``mb_in.valid``
   * - ``ctx_in``
     - input ``gv_fme_ctx_t``
     - neighbours B, C and D, valid with ``mb_in.valid``
   * - ``mb_out``
     - ``gv_mb_if.src``
     - MB record to the mode decision, unchanged
   * - ``res_out``
     - output ``gv_fme_res_t``
     - result, valid with ``mb_out.valid``
   * - ``dec_valid``
     - input
     - one-cycle pulse, the mode decision of the oldest result handed over is
       on ``dec``
   * - ``dec``
     - input ``gv_fme_dec_t``
     - final MB type and vector
   * - ``win``
     - ``gv_win_rd_if.client``
     - luma window reads
   * - ``cwin``
     - ``gv_win_crd_if.client``
     - chroma window reads
   * - ``src``
     - ``gv_src_rd_if.client``
     - source luma of the current MB
   * - ``pred``
     - ``gv_fme_pred_if.buffer``
     - prediction RAM read port and buffer release
   * - ``flush``
     - ``gv_flush_if.dst``
     - drops the MB in flight and every record of an old epoch
   * - ``idle``
     - output
     - no MB in the unit and no result waiting

Vectors are signed, ``MvW`` bits wide, in quarter-pel luma units, with x to
the right and y downwards. The private types are in ``gv_fme_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Field
     - Type
     - Meaning
   * - ``gv_fme_ctx_t.above``
     - ``gv_ime_nbr_t``
     - neighbour B
   * - ``gv_fme_ctx_t.above_right``
     - ``gv_ime_nbr_t``
     - neighbour C
   * - ``gv_fme_ctx_t.above_left``
     - ``gv_ime_nbr_t``
     - neighbour D
   * - ``gv_fme_dec_t.inter``
     - bit
     - the MB was decided P_L0_16x16 or P_Skip
   * - ``gv_fme_dec_t.mv_x``, ``mv_y``
     - ``MvW`` signed
     - its final vector (ignored when ``inter`` is low)
   * - ``gv_fme_res_t.inter``
     - bit
     - the MB was refined or forced and has predictions in the buffer
   * - ``gv_fme_res_t.forced``
     - bit
     - the MB type is fixed to ``forced_kind``
   * - ``gv_fme_res_t.forced_kind``
     - ``mb_kind_e``
     - ``MB_P_SKIP`` or ``MB_P_L0``
   * - ``gv_fme_res_t.buf_id``
     - bit
     - prediction buffer that holds the MB's predictions
   * - ``gv_fme_res_t.mv_x``, ``mv_y``
     - ``MvW`` signed
     - chosen vector
   * - ``gv_fme_res_t.satd``
     - ``SatdW`` (18) bits
     - SATD of the chosen vector
   * - ``gv_fme_res_t.cost``
     - ``FmeCostW`` (20) bits
     - cost of the chosen vector
   * - ``gv_fme_res_t.mvp_x``, ``mvp_y``
     - ``MvW`` signed
     - true motion vector predictor
   * - ``gv_fme_res_t.skip_mv_x``, ``skip_mv_y``
     - ``MvW`` signed
     - P_Skip vector
   * - ``gv_fme_res_t.skip_cost``
     - ``SatdW`` bits
     - cost of P_Skip, equal to the SATD of its prediction

Kinds of MB
-----------

The kind of work depends on the record.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Record
     - Work
   * - ``pic_type`` is ``PIC_P``, not ``filler``, not ``still``
     - predictor, P_Skip vector, refinement, both predictions
   * - ``pic_type`` is ``PIC_P``, ``still`` set, not ``filler``
     - predictor, P_Skip vector, both predictions with the chosen vector
       (0, 0), ``forced`` set with ``MB_P_SKIP`` when the P_Skip vector is
       (0, 0), otherwise ``MB_P_L0``
   * - ``pic_type`` is ``PIC_P`` with ``filler``, or ``PIC_P_SKIP``
     - as a still MB, but ``forced_kind`` is always ``MB_P_SKIP`` and the
       chosen vector is the P_Skip vector
   * - any other ``pic_type``
     - bypass: no reads, no buffer, ``inter`` low and every other result
       field 0

Predictor and P_Skip vector
---------------------------

The predictor follows H.264 clause 8.4.1.3 for a 16x16 partition with
reference index 0. Neighbour A is the MB to the left. It is available when
``mb_x`` is not 0 and ``mb_addr`` differs from ``slice_first_mb``, and its
type and vector are the last ``dec`` received. B, C and D come from
``ctx_in``. A neighbour that is available but not inter has reference index
-1 and vector (0, 0), like an unavailable one.

.. code-block:: none

   if not C.avail: C = D
   if not B.avail and not C.avail and A.avail: B = A, C = A
   for N in A, B, C:
       ref_ok[N] = N.avail and N.inter
       mv[N] = ref_ok[N] ? N.mv : (0, 0)
   if exactly one of ref_ok[A], ref_ok[B], ref_ok[C]:
       mvp = mv of that neighbour
   else:
       mvp = (median(mv[A].x, mv[B].x, mv[C].x), median(mv[A].y, mv[B].y, mv[C].y))

The P_Skip vector follows clause 8.4.1.1, with A and B as they are before the
substitutions above:

.. code-block:: none

   if not A.avail or not B.avail
      or (A.inter and A.mv == (0, 0)) or (B.inter and B.mv == (0, 0)):
       skip = (0, 0)
   else:
       skip = mvp

An MB that needs A waits until the decision of every earlier result has been
received, so the mode decision must send ``dec`` once for every result it
takes from ``mb_out``, in order, bypassed MBs included.

Luma interpolation
------------------

A luma prediction at vector (mx, my) is the 16x16 block whose sample (i, j)
is the sample of the reference picture at quarter-pel position
(4i + mx, 4j + my) relative to the MB's top-left sample, computed exactly as
in H.264 clause 8.4.2.2.1. Half samples use the six-tap filter
(1, -5, 20, 20, -5, 1) with ``(b1 + 16) >> 5`` and the centre sample with
``(j1 + 512) >> 10``, each clipped to 0 to 255, where j1 is filtered from the
unrounded intermediate values. Quarter samples are ``(p + q + 1) >> 1`` of the
two nearest integer or half samples as in that clause. The window replicates
the picture edges, so no clamp is applied inside the unit.

Luma passes
~~~~~~~~~~~

With ``ix = mx >>> 2`` and ``iy = my >>> 2`` (arithmetic shifts), a pass reads
six groups g = 0 to 5 of four rows, each as two window requests in consecutive
handshakes:

.. code-block:: none

   row(g) = iy - 2 + min(4*g, 17)
   request (ix - 2, row(g)), then request (ix + 3, row(g))

The first request gives columns ix - 2 to ix + 13, the second ix + 14 to
ix + 18 from its last five samples. Group 5 contributes only its last row, so a
pass uses rows iy - 2 to iy + 18. The second request of a group is made at
least four cycles after the second request of the previous group.

Every read of an MB therefore lies in -64 <= ``req_x`` <= 64 and
-40 <= ``req_y`` <= 52 (``FmeReadX``, ``FmeReadYMin``, ``FmeReadYMax``),
because every vector that the unit uses has -247 <= mx <= 247 and
-151 <= my <= 151.

SATD and cost
~~~~~~~~~~~~~

The SATD of a prediction is computed on the difference ``src - pred`` over the
sixteen 4x4 blocks of the MB. Each block is transformed with the unnormalized
4x4 Hadamard matrix (entries +1 and -1) on rows and on columns, the absolute
values of its 16 coefficients are summed, and

.. code-block:: none

   satd = (sum over the 16 blocks of the sum of |coefficient|) >> 1

which truncates. The cost of a vector is

.. code-block:: none

   cost(mx, my) = satd(mx, my) + lambda[qp] * (se_bits(mx - mvp_x) + se_bits(my - mvp_y))

with ``qp`` from the record, the lambda table of the integer search unit
(``gv_ime_pkg::lambda_of``) and ``se_bits`` the length of the signed
exp-Golomb code (H.264 clause 9.1.1). The P_Skip cost is its SATD alone.

The SATD pipeline takes one prediction row per cycle in seven stages: the
difference, the horizontal transform, the vertical transform with the
magnitudes, sums of four magnitudes, the sum of each quarter of a band of four
rows, the band sum, and the total over the four bands of a pass. The SATD of a
pass is therefore ready seven cycles after its last prediction row, and its
cost four cycles after that.

Refinement
~~~~~~~~~~

The candidates are evaluated in the order below. A candidate replaces the
running best only when its cost is strictly lower, so on a tie the earlier
candidate is kept.

.. code-block:: none

   offsets = (-1,-1), (0,-1), (1,-1), (-1,0), (1,0), (-1,1), (0,1), (1,1)
   centre = (ime.mv_x, ime.mv_y)
   best = centre; best_cost = cost(centre)
   for (dx, dy) in offsets:
       c = centre + 2*(dx, dy)
       if cost(c) < best_cost: best = c, best_cost = cost(c)
   centre = best
   for (dx, dy) in offsets:
       c = centre + (dx, dy)
       if cost(c) < best_cost: best = c, best_cost = cost(c)
   chosen = best

A quarter candidate can coincide with the integer vector and is then
evaluated again, which never changes the result.

Passes run in this order: P_Skip, the centre and the eight half candidates,
then (after their costs are compared) the eight quarter candidates, then the
final pass at the chosen vector. The P_Skip pass and the final pass write
their predictions. ``res.satd`` and ``res.cost`` come from the final pass. A
still, filler or skip-only MB runs only the P_Skip pass and the final pass.

Chroma interpolation
--------------------

Both chroma predictions follow H.264 clause 8.4.2.2.2 with the luma vector as
an eighth-pel chroma vector. With ``cx = mx >>> 3``, ``cy = my >>> 3``,
``xf = mx & 7`` and ``yf = my & 7``, sample (i, j) of the 8x8 Cb or Cr block is

.. code-block:: none

   ((8-xf)*(8-yf)*A + xf*(8-yf)*B + (8-xf)*yf*C + xf*yf*D + 32) >> 6

where A, B, C and D are the chroma samples at (cx + i, cy + j),
(cx + i + 1, cy + j), (cx + i, cy + j + 1) and (cx + i + 1, cy + j + 1).

The chroma window returns 8 CbCr pairs by 4 rows at a pair offset x and a
chroma row offset y from the MB's top-left chroma sample. Byte 2p of a row is
the Cb sample of pair p and byte 2p + 1 its Cr sample. A chroma pass reads
three groups, each as two requests in consecutive handshakes:

.. code-block:: none

   row(g) = cy + min(4*g, 5)        for g = 0 to 2
   request (cx, row(g)), then request (cx + 1, row(g))

The ninth pair comes from pair 7 of the second request, and group 2 gives only
its last row. Chroma reads lie in -31 <= ``req_x`` <= 31 and
-19 <= ``req_y`` <= 23. The chosen vector's chroma is made before the P_Skip
vector's.

Prediction buffer
-----------------

The prediction RAM holds two buffers of 48 words of 128 bits, in two
``fakeregfile_128x64`` macros in layout. A word holds 16
samples, sample k in bits 8k+7 to 8k.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Word
     - Content
   * - 0 to 15
     - luma prediction of the chosen vector, row = word
   * - 16 to 31
     - luma prediction of the P_Skip vector, row = word - 16
   * - 32 to 39
     - chroma of the chosen vector, row = word - 32, Cb in samples 0 to 7
       and Cr in samples 8 to 15
   * - 40 to 47
     - chroma of the P_Skip vector, row = word - 40, same layout

``gv_fme_pred_if`` has these signals:

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Signal
     - Direction
     - Meaning
   * - ``rd_valid``
     - to the unit
     - read request
   * - ``rd_buf``
     - to the unit
     - buffer
   * - ``rd_word``
     - to the unit
     - word address, 0 to 47
   * - ``rd_data``
     - from the unit
     - the word, one cycle after the request
   * - ``release_buf``
     - to the unit
     - one-cycle pulse, the oldest buffer handed over is free again

The unit writes a buffer from the P_Skip pass of an MB until its result is
taken. An inter MB starts only when a buffer is free. Buffers are used in turn,
starting with buffer 0 after reset or a flush. The reader must send one
``release_buf`` for every result with ``inter`` set, after its last read of that
buffer.

Handshakes and timing
---------------------

``mb_in.ready`` is high when no MB is in the unit, while the previous result
may still wait on ``mb_out``. ``ime_in`` and ``ctx_in`` are sampled with the
``mb_in`` handshake. The result is held on ``mb_out`` until ``mb_out.ready``.

The MB's source rows are read at the start with ``req_group`` 0 to 3 in
consecutive cycles. Window responses are taken ``WinReadLatency`` cycles after
the handshake and the source response one cycle after the request, and
``rsp_valid`` is not used. Window requests are held with their offsets until
``req_ready``.

With the window always ready, every MB's result is on ``mb_out`` within 700
cycles of the cycle in which it may start (``FmeCycleBound``). An MB may start
when it has been accepted, a prediction buffer is free and, if it needs A,
every earlier decision has been received. The unit waits for the costs of all
half candidates, of all quarter candidates and of the final pass, so every
cycle of latency in the SATD and cost pipeline adds three cycles to a refined
MB and two to a still MB. In the unit testbench a refined MB takes at most 579
cycles and a still MB at most 146.

Flush
-----

A flush pulse drops the MB in the unit and the result in the output register,
forgets the reads in flight, frees both prediction buffers, forgets the
decisions still expected and sets the left neighbour to unavailable data
(not inter, vector (0, 0)). ``mb_in.ready`` is low in the flush cycle. The
units downstream drop their MBs too, and they send neither a decision nor a
release for an MB dropped by a flush. An MB whose record epoch differs from
``flush.epoch`` is accepted and dropped at once, without reads and without a
result. A window request waiting for ``req_ready`` is withdrawn by a flush.

Reset
-----

While ``rst_n`` is low, ``mb_in.ready``, ``mb_out.valid``, ``win.req_valid``,
``cwin.req_valid`` and ``src.req_valid`` are low. Reset clears the same state
as a flush.

Verification
------------

``gv_fme_chk`` is bound to ``gv_fme`` and checks these properties:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Rule
   * - handshakes
     - ``mb_out``, ``res_out`` and window requests are stable while valid and
       not ready, and nothing is offered in reset
   * - read range
     - every luma request inside -64 <= x <= 64 and -40 <= y <= 52, every
       chroma request inside -31 <= x <= 31 and -19 <= y <= 23
   * - result range
     - the chosen and the P_Skip vector inside -247 to 247 by -151 to 151,
       and for a refined MB the chosen vector within 3 quarter-pel steps of
       the integer vector in each direction
   * - still
     - a still MB has the chosen vector (0, 0), or the P_Skip vector when
       it is a filler or in a skip-only picture
   * - cycle bound
     - at most 700 cycles from the start of an MB to its result on
       ``mb_out``, not counting cycles with a window request refused
   * - one result per MB
     - without a flush, every accepted MB of the current epoch leaves
       ``mb_out`` exactly once and in order
   * - buffers
     - no more than two buffers handed over and not released, and no
       release without one
   * - chroma weights
     - the eight copies of the chroma weights are equal in every cycle in
       which products are formed

Synthesis
---------

Synthesis for ASAP7 at the slow corner and 1667 ps gives about 63,600 cells,
17,400 of them registers, and meets the clock with a worst setup slack of
93 ps. Against the estimate of the layout, which aims at 90% of the period,
the latest paths run from ``dec_valid`` into the neighbour registers of the
predictor (69 ps to spare) and through the vertical six-tap sum of the centre
half samples (72 ps). Synthesis spends spare time on area and builds adders
that have room as ripple adders, so most wide adders end close to the aim and
the latest paths change from one build to the next.

Four datapaths are split or rebalanced to meet the clock, and none of them
changes the timing at the ports. The predictor registers the neighbours A, B
and C after substitution when an MB starts and takes the medians in the next
cycle, each from three comparisons made side by side. The predictor and the
P_Skip vector are therefore ready two cycles after the start, while the source
rows are still being read. The SATD pipeline keeps a negative Hadamard
coefficient in one's complement and adds the missing one in the sums of four
magnitudes, which keeps an incrementer out of the vertical transform. The sum
of the 64 magnitudes of a band takes three stages (sums of four, quarters of
the band, the band), because the sum of a quarter in one stage missed the
clock in synthesis of the whole design. The cost adds the two code lengths
where they are formed, so the lambda multiply starts from a register. The
chroma datapath selects the two reference rows of each output row one cycle
ahead of the multipliers. It holds the weights in eight copies, one for each
pair of output lanes, each a cycle behind the one before, to split their
fan-out in the whole design. The last copy follows the start by eight cycles,
and the first product is formed at least ten cycles after the start. Each
product is kept as two partial products, of the low four and the high three
weight bits, and the rounding stage adds all eight.
