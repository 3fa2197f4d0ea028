Integer motion estimation
=========================

The integer motion estimation unit (``gv_ime``) is the search of stage S1. For
every MB of a P picture it measures the zero vector, hands that SAD to
pre-analysis, waits for the still decision and, for an MB that is not still,
runs a small diamond search at full-pel positions from the better of the zero
vector and the median predictor. The result is the integer vector with the
lowest cost, where the cost is the 16x16 luma SAD plus a lambda-weighted
estimate of the bits of the motion vector difference. Sub-pel refinement in S2
starts from this vector.

One candidate takes four cycles of a 16x4 SAD array, one cycle per group of
four rows. The window is read one 16x4 block per cycle, and the source buffer
returns the matching four source rows. For the zero vector the array also
keeps the sums of its left and right eight columns, and two cycles of them
add up to the four 8x8 quadrant SADs, whose largest goes to pre-analysis
with the 16x16 SAD. A finished result goes into a
two-entry output buffer, so the unit starts the next MB while the previous
result waits for S2.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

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
     - MB record from the sequencer
   * - ``ctx_in``
     - input ``gv_ime_ctx_t``
     - search mode and above neighbours, valid with ``mb_in.valid``
   * - ``mb_out``
     - ``gv_mb_if.src``
     - MB record to S2, with ``zero_sad``, ``best_sad``, ``still``,
       ``moving`` and ``roi`` filled in
   * - ``res_out``
     - output ``gv_ime_res_t``
     - search result, valid with ``mb_out.valid``
   * - ``win``
     - ``gv_win_rd_if.client``
     - reference window reads
   * - ``src``
     - ``gv_src_rd_if.client``
     - source buffer reads
   * - ``pa_sad_valid``
     - output
     - one-cycle pulse, the zero vector SAD of the current MB is on
       ``pa_sad``
   * - ``pa_sad``
     - output ``[SadW-1:0]``
     - zero vector SAD
   * - ``pa_quad_sad``
     - output ``[QuadSadW-1:0]`` (14 bits)
     - largest 8x8 quadrant SAD of the zero vector, valid with
       ``pa_sad_valid``
   * - ``pa_rec``
     - output ``gv_mb_rec_t``
     - record of the current MB, valid with ``pa_sad_valid``
   * - ``pa_ans_valid``
     - input
     - pre-analysis answer valid
   * - ``pa_ans_ready``
     - output
     - the unit waits for the answer
   * - ``pa_ans``
     - input ``gv_ime_pa_t``
     - still, moving and ROI flags of the MB
   * - ``flush``
     - ``gv_flush_if.dst``
     - drops the MB in flight and every record of an old epoch
   * - ``idle``
     - output
     - no MB in the search and the output buffer is empty

The private types and constants are in the package ``gv_ime_pkg``. Vectors are
signed, ``MvW`` bits wide, in quarter-pel units, with x to the right and y
downwards.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Field
     - Type
     - Meaning
   * - ``gv_ime_ctx_t.mode``
     - ``ime_mode_e``
     - ``IME_SEARCH`` (0), ``IME_ZERO_ONLY`` (1) or ``IME_BYPASS`` (2)
   * - ``gv_ime_ctx_t.above``
     - ``gv_ime_nbr_t``
     - neighbour B, the MB above
   * - ``gv_ime_ctx_t.above_right``
     - ``gv_ime_nbr_t``
     - neighbour C, the MB above and to the right
   * - ``gv_ime_ctx_t.above_left``
     - ``gv_ime_nbr_t``
     - neighbour D, the MB above and to the left
   * - ``gv_ime_nbr_t.avail``
     - bit
     - the MB is inside the picture and its address is at least the slice's
       first MB address
   * - ``gv_ime_nbr_t.inter``
     - bit
     - the MB is coded P_L0_16x16 or P_Skip
   * - ``gv_ime_nbr_t.mv_x``, ``mv_y``
     - ``MvW`` signed
     - the MB's final vector, quarter-pel
   * - ``gv_ime_pa_t.still``
     - bit
     - the MB is still, the search stops with the zero vector
   * - ``gv_ime_pa_t.moving``
     - bit
     - copied into the record
   * - ``gv_ime_pa_t.roi``
     - bit
     - copied into the record
   * - ``gv_ime_res_t.mv_x``, ``mv_y``
     - ``MvW`` signed
     - best integer vector, quarter-pel (a multiple of 4)
   * - ``gv_ime_res_t.cost``
     - ``CostW`` (18) bits
     - cost of the best vector
   * - ``gv_ime_res_t.sad``
     - ``SadW`` bits
     - SAD of the best vector
   * - ``gv_ime_res_t.mvp_x``, ``mvp_y``
     - ``MvW`` signed
     - median predictor, quarter-pel, before rounding
   * - ``gv_ime_res_t.candidates``
     - ``CandW`` (7) bits
     - number of candidates evaluated

Modes
-----

The sequencer chooses the mode per MB. ``IME_SEARCH`` is used in P pictures
and runs the full search. ``IME_ZERO_ONLY`` is used in IDR pictures whose
stream has a valid reference of the same geometry and for forced I_PCM MBs of P pictures, so that
pre-analysis still sees every MB. It
evaluates the zero vector, sends its SAD, takes the answer and ends with the
zero vector. ``IME_BYPASS`` is used for filler MBs, for pictures without a
reference and for an IDR picture after a change of geometry. It reads nothing, sends no SAD, waits for no answer and passes the
record through with only ``best_sad`` replaced by the record's ``zero_sad``.
An unused mode value (3) behaves as ``IME_BYPASS``.

Search
------

All positions are full-pel offsets (x, y) of the candidate block from the MB's
top-left sample. A candidate is inside the range when -61 <= x <= 61 and
-37 <= y <= 37 (``SearchRangeX``, ``SearchRangeY``), whatever the MB's place in
the picture. The window replicates the picture's edges, so positions outside
the picture are valid. A candidate outside the range is never evaluated.

SAD and cost
~~~~~~~~~~~~

The SAD of a candidate is the sum over the 256 luma samples of the MB of the
absolute difference between the source sample in column i and row j of the MB
and the window sample at offset (x + i, y + j). The cost is

.. code-block:: none

   cost(x, y) = sad(x, y) + lambda[qp] * (se_bits(4*x - mvp_x) + se_bits(4*y - mvp_y))

where ``mvp`` is the quarter-pel median predictor before rounding, ``qp`` is
the record's QP and ``se_bits(v)`` is the length of the signed exp-Golomb code
of v (H.264 clause 9.1.1). With ``k = 2*v - 1`` for v > 0 and ``k = -2*v``
otherwise, ``se_bits(v) = 2*floor(log2(k + 1)) + 1``.

The lambda table for QP 0 to 51 is
round(sqrt(0.85 x 2^((QP - 12) / 3))), at least 1:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - QP
     - lambda
   * - 0 to 16
     - 1
   * - 17 to 20
     - 2, 2, 2, 2
   * - 21 to 30
     - 3, 3, 3, 4, 4, 5, 5, 6, 7, 7
   * - 31 to 40
     - 8, 9, 10, 12, 13, 15, 17, 19, 21, 23
   * - 41 to 51
     - 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83

Predictor
~~~~~~~~~

The predictor follows the median rule of H.264 clause 8.4.1.3 for a 16x16
partition with reference index 0. It uses the neighbours A (left), B (above)
and C (above right). The unit keeps A itself. A is available when the MB's
``mb_x`` is not 0 and its ``mb_addr`` differs from ``slice_first_mb``. Its
vector is the best integer vector of the last MB that the unit finished, in
any mode, and A always counts as inter. The sequencer must therefore issue
MBs in raster order, and after a flush the next MB must start a slice or
repeat the row from its start. B, C and D come from ``ctx_in``.

.. code-block:: none

   if not C.avail: C = D                       (availability, before inter)
   if not B.avail and not C.avail and A.avail: B = A, C = A
   for N in A, B, C:
       ref_ok[N] = N.avail and N.inter
       mv[N] = ref_ok[N] ? N.mv : (0, 0)
   if exactly one of ref_ok[A], ref_ok[B], ref_ok[C]:
       mvp = mv of that neighbour
   else:
       mvp = (median(mv[A].x, mv[B].x, mv[C].x), median(mv[A].y, mv[B].y, mv[C].y))

The start candidate P is the predictor rounded to the nearest full-pel
position and clamped into the range. Halves round towards plus infinity, so
``px = (mvp_x + 2) >> 2`` with an arithmetic shift (quarter-pel -2 gives 0,
-6 gives -1, 2 gives 1), and likewise for y. Then px is clamped to -61 to 61
and py to -37 to 37.

Order of evaluation
~~~~~~~~~~~~~~~~~~~

The search runs as below. ``evaluate`` computes the cost of a candidate and
adds one to the candidate count. A candidate replaces the running best only
when its cost is strictly lower, so on a tie the candidate evaluated first is
kept. In an iteration the centre is the running best at its start, and the
neighbours are taken in the order up, left, right, down.

.. code-block:: none

   best = (0, 0); best_cost = evaluate(0, 0); count = 1
   send sad(0, 0) and its largest 8x8 quadrant SAD to pre-analysis and wait for the answer
   if still: result = (0, 0), count = 1, stop
   if P != (0, 0) and evaluate(P) < best_cost: best = P
   previous = none
   for iteration in 1 .. 20:
       centre = best
       for (dx, dy) in (0, -1), (-1, 0), (1, 0), (0, 1):
           c = centre + (dx, dy)
           if c is inside the range and c != previous:
               if evaluate(c) < best_cost: best = c
       if best == centre: stop
       previous = centre
   result = best

The position the search just came from (``previous``) is skipped because its
cost is known to be no better. Other positions can be evaluated again. They give
the same cost as before, which can never be strictly lower than the running
best, so a repeat changes the count but never the result. The unit keeps no
list of visited positions.

The search therefore evaluates at most 2 + 4 + 19 x 3 = 63 candidates
(``CandMax``) in at most 20 iterations (``IterMax``), and the result lies at
most 20 steps from its start. The search ends early when an iteration leaves
the centre best.

Window and source reads
~~~~~~~~~~~~~~~~~~~~~~~

A candidate (x, y) is read as four window requests in consecutive handshakes,
group g = 0 to 3 at ``req_x = x`` and ``req_y = y + 4*g``, and one source
request per group (``req_group = g``) in the cycle after the window handshake
of that group. Candidates are read in the order of evaluation, with one
exception. In ``IME_SEARCH`` mode the candidate P (when it is not the zero
vector) is read right after the zero vector, before the answer arrives, to hide
the pre-analysis latency. For a still MB these reads are discarded, and P is
neither counted nor considered. The reads of an iteration start only after the
previous iteration's costs are all compared.

Output
------

The result enters the output buffer when the search stops. ``mb_out`` carries
the input record with these changes:

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Field
     - ``IME_SEARCH``, ``IME_ZERO_ONLY``
     - ``IME_BYPASS``
   * - ``rec.zero_sad``
     - sad(0, 0)
     - unchanged
   * - ``rec.best_sad``
     - SAD of the best vector, which is sad(0, 0) in ``IME_ZERO_ONLY``, for
       a still MB and whenever the search ends at the zero vector
     - ``rec.zero_sad``
   * - ``rec.still``, ``moving``, ``roi``
     - from ``pa_ans``
     - unchanged
   * - ``res.mv_x``, ``mv_y``
     - best vector times 4
     - 0
   * - ``res.cost``, ``res.sad``
     - cost and SAD of the best vector
     - 0
   * - ``res.mvp_x``, ``mvp_y``
     - predictor
     - 0
   * - ``res.candidates``
     - count (1 in ``IME_ZERO_ONLY`` and for a still MB)
     - 0

Handshakes and timing
---------------------

``mb_in.ready`` is high when no MB is in the search, so the unit accepts the
next MB in the cycle after the previous result enters the output buffer, while
that result may still wait on ``mb_out``. A search that finishes while the
buffer is full waits for room. ``ctx_in`` is sampled with the ``mb_in``
handshake.

``pa_sad_valid`` is a single-cycle pulse once per MB in ``IME_SEARCH`` and
``IME_ZERO_ONLY`` mode. ``pa_ans_ready`` rises in the cycle after the pulse and
stays high until the answer handshake. Pre-analysis must answer every pulse
exactly once, in order, unless a flush intervenes.

Every read of an MB falls between its acceptance and the cycle in which its
result enters the output buffer, so the window and the source buffer can
switch to the next MB at the ``mb_in`` handshake. A window request is held
with its offsets until ``req_ready``. The response is taken ``WinReadLatency``
cycles after the handshake, and the source response one cycle after the source
request. ``rsp_valid`` of either is expected then and is
otherwise not used.

With the window always ready, the answer given in the cycle after the pulse and
room in the output buffer, every MB's result enters the output buffer within
620 cycles of its acceptance (``CycleBound``). One iteration of four
candidates takes 27 cycles and one of three takes 23, so the longest search
(20 iterations, 63 candidates) takes about 480 cycles. The bound was 600
cycles with a window read latency of 2, and each iteration waits one cycle
more for its last SAD since the window registers its read address.

Flush
-----

A flush pulse drops the MB in the search, forgets the reads in flight and
empties the output buffer. ``mb_in.ready`` and ``pa_ans_ready`` are low in the
flush cycle. A flush cancels an unanswered pre-analysis request, and
pre-analysis must drop its own pending answer. An MB whose record epoch
differs from ``flush.epoch`` is accepted and dropped at once, without reads,
without a pulse and without a result. An MB dropped before its result enters
the output buffer does not change the left vector. A window request that is
waiting for ``req_ready`` is withdrawn by a flush.

Reset
-----

While ``rst_n`` is low, ``mb_in.ready``, ``mb_out.valid``, ``win.req_valid``,
``src.req_valid``, ``pa_sad_valid`` and ``pa_ans_ready`` are low. Reset clears
the search, the output buffer and the left vector (A is then zero and the MB
after reset normally starts a slice). An MB presented in the first cycle after
reset is accepted in that cycle.

Verification
------------

``gv_ime_chk`` is bound to ``gv_ime`` and checks these properties:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - handshakes
     - ``mb_out``, ``res_out``, window requests and ``pa_ans`` are stable
       while valid and not ready, and nothing is offered in reset
   * - range
     - every window request has -61 <= ``req_x`` <= 61 and
       -37 <= ``req_y`` - 4g <= 37, and the groups of a candidate come in
       order 0 to 3 at one position
   * - iterations
     - at most 20 diamond iterations per MB
   * - flush
     - ``mb_in.ready`` and ``pa_ans_ready`` low in the flush cycle
   * - result range
     - ``res_out`` vector inside the range times 4 and a multiple of 4
   * - candidate bound
     - at most 63 candidates counted and at most 63 read per MB, and at most
       2 read for a still MB
   * - cycle bound
     - at most 620 cycles from acceptance to the result, not counting cycles
       with a window request refused, cycles with ``pa_ans_ready`` high, and
       cycles in which a finished result waits for room in the output buffer
   * - one result per MB
     - without a flush, every accepted MB leaves ``mb_out`` exactly once and
       in order, and ``pa_sad_valid`` pulses once per MB in search and
       zero-only modes
   * - answer
     - ``pa_ans`` is accepted only after a pulse and at most once per pulse
