Rate control
============

Rate control (``gv_rc``) chooses the QP of every MB row and keeps the rate
state of each stream from one picture to the next. At picture start it
derives the picture QP from the stream state, which holds the size of a
reference picture and the QP it ended with, and from the level of a leaky
bucket. While the picture is coded it counts the bits of every accounting
event of the writer, and at the end of row ``r`` it sets the QP of row
``r + 2`` by comparing the bits committed so far with the picture's budget
for rows 0 to ``r``. The budget is shared among the rows in proportion to the
bits that the stream's last complete picture spent on them, so every picture
is steered to its own size. At picture end it updates the bucket, detects a
scene change from the zero-vector SADs of the committed MBs, counts how many
of them were decided still and returns the new rate state, which the
sequencer writes back to the stream context. The state asks for a skip-only
picture next when the bucket passes its high mark.

Every result is a function of the picture setup, the stream state, the
stream configuration, the accounted bits, the committed MBs and the row
table of the stream, never of the cycles at which they arrive. The
comparisons use products of small integers and no divider.

Rate rules
----------

The rules use these names. Every quantity is an unsigned integer unless it
is called signed, and every product and sum is exact (no wrap and no
rounding).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Name
     - Value
   * - ``s``
     - The stream state ``state_in`` sampled at the picture setup handshake
   * - ``T``
     - ``cfg.rc_target``, target bytes per picture (RC_TARGET, 24 bits)
   * - ``B``
     - ``cfg.rc_bucket_size``, bucket size in bytes (RC_BUCKET)
   * - ``H``
     - ``cfg.rc_bucket_high``, high mark in percent (RC_CTRL.BUCKET_HIGH)
   * - ``S``
     - ``cfg.scene_threshold``, SAD per MB (RC_CTRL.SCENE_THRESHOLD)
   * - ``Qmin``, ``Qmax``, ``Step``
     - ``cfg.qp_min``, ``cfg.qp_max``, ``cfg.qp_row_step`` (QP_LIMITS)
   * - ``R``
     - ``pic.mb_rows``
   * - ``A(r)``
     - The bits of the picture accounted up to and including the event
       that ends row ``r``, with ``A(-1) = 0``
   * - ``clip(x)``
     - ``Qmin`` when ``x < Qmin``, otherwise ``Qmax`` when ``x > Qmax``,
       otherwise ``x``
   * - ``count(c, M)``
     - the number of entries ``m`` of the list ``M`` for which the
       condition ``c(m)`` holds

Rate control is on when ``cfg.rc_enable`` (MODE.RC_EN) is set. The rules of
this section up to Rate control off apply only then.

Effective target
~~~~~~~~~~~~~~~~

The bucket holds the bytes sent above target and not yet paid back. A
picture aims at a target lowered by an eighth of the bucket level, and by at
most a 32nd of the target, so that the bucket drains over the following
pictures while the dead band of the picture step stays inside 15% of the
target:

.. code-block:: none

   D  = min(s.bucket_level >> 3, T >> 5)
   Te = T - D

Picture QP
~~~~~~~~~~

The state holds a reference picture for the QP: ``s.prev_qp`` is the QP at
which it ended, ``s.prev_bytes`` its size and ``s.prev_still`` whether its
MBs were mostly still. The picture QP ``Q`` is the first of these that
applies:

#. A skip-only picture (``pic.pic_type`` is ``PIC_P_SKIP``):
   ``Q = clip(s.prev_qp)``.
#. The first picture of the stream (``s.ref_valid`` clear):
   ``Q = clip(pic.qp)``, the QP of the job.
#. The picture after an IDR picture (``s.pics_since_idr`` is 0):
   ``Q = clip(s.prev_qp)``, because the size of an IDR picture says little
   about the pictures that follow it.
#. Any other picture, IDR or P: ``Q = clip(s.prev_qp + d)`` with the signed
   step

.. code-block:: none

   P = s.prev_bytes
   d = count(64 * P >= m * Te, {73, 96, 136, 192})
       - count(64 * P < m * Te, {57, 44, 32, 22})
   if s.prev_still: d = max(d, 0)

The step is 0 while ``P`` lies in the dead band from 57/64 to 73/64 of
``Te``. Because ``Te`` lies between 31/32 and 1 times ``T``, the band lies
between 0.863 and 1.141 times ``T``, so a picture outside 15% of the target
always moves the QP of the next one. The band's ratio of 1.28 is wider than
the size ratio of one QP step, which is about 1.12 for content whose size
halves every 6 QP, so one QP lands inside it and the QP settles. The step is
at most 4 either way, and with ``Te`` equal to 0 every raise entry holds, so
``d`` is 4. A reference of mostly still MBs never lowers the QP, because
their size does not depend on it (Scene change and still pictures).

Row QP
~~~~~~

Rows 0 and 1 are coded with ``Q``. The QP ``q[r + 2]`` of each further row is
set at the accounting event that ends row ``r``, for ``r`` from 0 to
``R - 3``. The committed bits ``A(r)`` are compared with the budget of rows
0 to ``r``, which is ``8 * Te * N(r) / N``, with ``N(r)`` and ``N`` taken from
the row table of the stream (next section) when it is usable, and
``N(r) = r + 1`` and ``N = R`` otherwise:

.. code-block:: none

   V = 32 * A(r) * N
   W = 8 * Te * N(r)
   o = count(V >= m * W, {34, 36, 54, 81, 122, 182, 273, 410, 615})
       - count(V < m * W, {30, 28, 19, 12, 8})                (signed)
   u = min(max(Q + o, q[r + 1] - Step), q[r + 1] + Step)      (signed)
   q[r + 2] = clip(u)

While the committed bits lie within 7/8 to 9/8 of the budget (``V`` from 28
to below 36 times ``W``) the offset ``o`` is -1, 0 or +1, and the rows stay
within 1 of ``Q``. Beyond that band the offset is at least 2, and it grows by
one for each further factor of about 1.5 of the error, up to +9 at 19 times
the budget and down to -5 below a quarter of it. The rows move towards
``Q + o`` by ``Step`` per row, so a full-frame illumination step coded at a
low QP is caught inside its own picture. The offset is taken from the picture
QP and not from the row above, so the rows follow the error without winding
up. A rule that raised every row by ``Step`` while the bits stayed beyond the
band was seen to swing the rows by 10 QP and more.

Only committed bits enter ``A(r)``. The bits of an MB that the slice cap
replays are taken back, and the MB is accounted only when it commits in the
new slice. The pending skip run and the trailing bits of the slice that the
cap closes form an event of their own ahead of the replayed MB's event, which
carries the header of the new slice. When the replayed MB is the first of row
``r + 1``, the closed slice's trailer and the new header therefore count after
the end of row ``r``, and when it is the last of row ``r`` both count in
``A(r)``. An emulation prevention byte counts in the event that completes the
byte it precedes. The row table takes its row bits from the same events.

Because ``q[r + 1]`` lies within the limits, every row differs from the row
above it by at most ``Step``. A ``Step`` of 0 keeps every row at ``Q``. A
skip-only picture codes every row with ``Q``.

Row table
~~~~~~~~~

Rate control keeps one row table for each of the two streams. It is not
part of the stream state and is not written back to the stream context. A
table holds 128 entries ``c[0..127]`` of 12 bits, a valid flag, an 8-bit row
count ``Rt`` and a 12-bit total ``Ct``. The entries are kept in a
``gv_ram_1r1w`` of 256 entries of 12 bits addressed by stream and row, and
the flag, count and total in registers. Reset clears both valid flags, and
nothing else clears them.

A picture uses the table of its stream when all of these hold at its setup:
rate control is on, the picture is not skip-only, ``s.ref_valid`` is set, the
table is valid, ``Rt`` equals ``R`` and ``Ct`` is at least 32. It then takes
``N(r) = c[r]`` as the table held it at the setup and ``N = Ct``. Note that
the picture also writes the table, so entry ``r`` must be read before the
picture's own entry ``r`` is written.

Every row end of a picture with rate control on that is not skip-only
writes the entry of its row. The bits of the row are brought back to the
picture QP by the weight ``2^(k / 6)`` of its offset ``k``, formed from a
mantissa and a shift:

.. code-block:: none

   sh      = max(len(T) - 6, 0)      len(x): bit length of x, len(0) = 0
   k       = min(max(q[r] - Q, -24), 24)                     (signed)
   g       = floor(k / 6)                                     (signed)
   w       = M[k - 6 * g]
   b       = A(r) - A(r - 1)
   Y(r)    = Y(r - 1) + ((b * w) << g) >> 4      when g >= 0
           = Y(r - 1) + (b * w) >> (4 - g)       when g < 0,   Y(-1) = 0
   n       = min(Y(r) >> sh, 4095)
   c[r]    = (n + 3 * N(r) + 2) >> 2             when the picture uses the table
           = n                                   otherwise

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - ``k - 6 * g``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - ``M``
     - 16
     - 18
     - 20
     - 23
     - 25
     - 29

The mantissa is 16 times ``2^((k - 6 * g) / 6)``, rounded. The shift ``sh`` places a
picture of the target size at 256 to 511 units, so an entry saturates only
above eight times the target. ``Y`` is kept in 40 bits. A picture that uses
the table moves each entry a quarter of the way from the old entry to its
own, because the size of content with sensor noise changes faster than the
weight assumes, and an entry taken whole from rows at other QPs made the row
offsets of the next picture flip. The first row end of a picture clears the
valid flag. A complete IDR or P picture sets it at its ``pic_end`` event,
with ``Rt = R`` and ``Ct = c[R - 1]``. A picture closed early therefore
leaves the table invalid once one of its rows has ended, and a picture
without a row end, a skip-only picture and a picture with rate control off
leave it as it was.

Bucket and skip-only pictures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the accounting event with ``pic_end``, ``Pb`` is the picture's size in
bytes (the sum of ``bits`` over its events, shifted right by 3). The bit sum
of a picture, here and in ``A(r)`` above, is kept in 32 bits, which no
picture fills. The bucket level becomes:

.. code-block:: none

   L = min(max(s.bucket_level + Pb - T, 0), B)      (signed)

A P picture that is complete and not skip-only asks for a skip-only picture
next when the level passes the high mark:

.. code-block:: none

   skip_next = (H != 0) and (100 * L > H * B)

A BUCKET_HIGH of 0 therefore turns skip-only pictures off. An IDR picture
never asks for one, because its size is expected to be large, and a
skip-only picture never asks for another, so at most every other picture is
skip-only. The sequencer makes the next picture skip-only when ``skip_next``
is set and the picture is not IDR for any other reason.

A skip-only picture leaves the reference of the picture QP and the scene
flag unchanged, so the next picture steps from the picture before it. Its
bytes still enter the bucket.

Scene change and still pictures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SAD sum ``Z``, the MB count ``Nz`` and the still count ``Ns`` of a
picture are counted from the commit broadcast exactly as pre-analysis counts
its statistics: every commit of kind ``COMMIT_OK`` with ``rec.filler`` clear
and ``rec.stream`` equal to the picture's stream, between the setup handshake
and the ``pic_end`` event (a commit in the cycle of that event included),
adds ``rec.zero_sad`` to the 32-bit ``Z`` and 1 to ``Nz``, and 1 to ``Ns``
when ``rec.still`` is set. Only an analysed picture counts, one whose setup
has ``pic.analysed`` set by the sequencer (interface document, section
Motion-map history). ``s.prev_sad_sum`` holds the sum of the last analysed
picture, written by pre-analysis.

.. code-block:: none

   scene_change = analysed and (S != 0) and (|Z - s.prev_sad_sum| > S * Nz)
   hold         = (pic.pic_type == PIC_P) and scene_change
                  and not s.scene_change and (s.pics_since_idr != 0)
   mostly_still = analysed and (2 * Ns > Nz)

A threshold of 0 turns the SAD test off. The picture of a scene change, such
as a light switched on, is mostly coded as intra MBs, so its size says
nothing about the pictures after it. Such a picture (``hold``) leaves the
reference of the picture QP as it was, and the next picture, which is
flagged as well when the SAD sum falls back, becomes the new reference
because ``s.scene_change`` is then set. The first P picture after an IDR
picture always becomes the reference.

A still MB is coded as P_Skip or with a zero vector whatever the QP, so the
size of a mostly still picture says nothing about what a lower QP buys. Such
a reference never lowers the picture QP, and a long static porch therefore
keeps the QP it had when the scene became still instead of sinking to
``Qmin`` before the light switches on.

Picture end and early close
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A picture is complete when the ``pic_end`` event ends its last row, that is
when ``R`` row ends were accounted. A picture closed early (abort or full
ring) ends with fewer, and like a skip-only picture it leaves the reference
of the picture QP and the scene flag as they were. The fields of the state
returned at picture end are:

.. list-table::
   :header-rows: 1
   :widths: 18 20 20 14 28

   * - Field
     - Complete P picture
     - Complete IDR picture
     - ``hold``
     - Closed early or skip-only
   * - ``prev_qp``
     - ``clip(Q + e)``
     - ``Q``
     - ``s.prev_qp``
     - ``s.prev_qp``
   * - ``prev_bytes``
     - ``Pb``
     - ``Pb``
     - ``s.prev_bytes``
     - ``s.prev_bytes``
   * - ``prev_still``
     - ``mostly_still``
     - ``mostly_still``
     - ``s.prev_still``
     - ``s.prev_still``
   * - ``bucket_level``
     - ``L``
     - ``L``
     - ``L``
     - ``L``
   * - ``scene_change``
     - ``scene_change``
     - ``scene_change``
     - 1
     - ``s.scene_change``
   * - ``skip_next``
     - as above
     - 0
     - as above
     - 0

Here ``e`` is the mean row offset rounded half away from zero, with ``K``
the sum of ``q[r] - Q`` over the ``R`` rows of the picture, and it never
lowers the QP of a mostly still picture:

.. code-block:: none

   e = sign(K) * count(2 * |K| >= (2 * j - 1) * R, j = 1 to 16)      (signed)
   if mostly_still: e = max(e, 0)

The reference then holds the QP at which most of the picture was coded,
which after a picture caught by its rows can be far from ``Q``.

The ``hold`` column applies to a complete P picture for which ``hold`` is
set. Every other field is returned as ``s``. A picture without a ``pic_end``
event before the next setup handshake (no room in the ring at its start)
returns no state, and the state it repeats keeps ``s.prev_still``.

Rate control off
~~~~~~~~~~~~~~~~

With ``cfg.rc_enable`` clear the picture QP is ``pic.qp`` without clipping
and every row is coded with it. The state is still returned, as ``s`` with
``prev_qp`` set to ``pic.qp``, ``prev_bytes`` to ``Pb`` (also after an early
close), ``bucket_level`` unchanged, and ``scene_change``, ``skip_next`` and
``prev_still`` cleared, so that a stream never stays skip-only after rate
control is turned off.

Limits of the rules
~~~~~~~~~~~~~~~~~~~

The last two rows of a picture are set before any of their bits are seen,
and inside the band every row lies within 1 of ``Q``. Content whose size
changes by more than the band's ratio of 1.28 per QP has no QP inside the
band, and its pictures are held near the target only by the row offsets.
The noisy 176x144 sequences of ``make rate-model`` change by about 1.4 per
QP, and their size at one QP spreads by about 15% from picture to picture,
so some of their pictures miss the 15% band after the step (see the rate
figures of :doc:`model`).
The bucket only counts bytes above target, so the long-run size follows the
target through the picture steps and the row offsets. A picture pays back at
most a 32nd of the target, so an excess of more than about 1.8 targets is not
fully paid back within 60 pictures. A bucket that is smaller than the excess
of a picture loses the part of it above ``B``, which is never paid back.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset
   * - ``pic_in``
     - ``gv_pic_if.mon``
     - The sequencer's picture setup, observed at its handshake with the
       writer
   * - ``acct``
     - ``gv_acct_if.dst``
     - Bit accounting from the writer
   * - ``commit``
     - ``gv_commit_if.dst``
     - Commit broadcast of the writer, for the zero-vector SADs
   * - ``row_qp``
     - ``gv_rowqp_if.ctl``
     - Row QP requests from the MB issue
   * - ``state_in``
     - input ``gv_stream_state_t``
     - Rate state of the picture's stream, sampled at the setup handshake
   * - ``pic_over``
     - input
     - One-cycle pulse of the sequencer, the picture has no further event
       (its ``pre_pic_end``)
   * - ``state_valid``, ``state_ready``, ``state_stream``, ``state_none``,
       ``state_out``
     - handshake
     - Report of the picture, held until ``state_ready``. ``state_none`` is
       set when the picture had no ``pic_end`` event, and ``state_out`` then
       repeats ``state_in``

Timing
------

The unit registers the accounting events and the commits at its ports and
drops those of the cycle of a setup handshake, which belong to no picture.
Every latency below is counted from the cycle in which the event is on the
port.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Result
     - Available
   * - QP of rows 0 and 1
     - 14 cycles after the setup handshake
   * - QP of row ``r + 2``
     - 15 cycles after the accounting event that ends row ``r``
   * - Report with state
     - ``state_valid`` 10 cycles after the ``pic_end`` event, or 23 cycles
       after the setup handshake when that is later
   * - Report without state
     - ``state_valid`` 2 cycles after ``pic_over``
   * - Row table entry ``c[r]``
     - Written 10 cycles after the accounting event that ends row ``r``
   * - Row table flag, count and total
     - Set 10 cycles after the later of the event that ends the last row and
       the ``pic_end`` event

The picture QP is found by walking both lists of the step table, one raise
and one lower factor per cycle, through two multipliers of the effective
target by an 8-bit factor. Row ``r + 2`` is set
by a pipeline that takes one row end per cycle, the row table is written by
another, and the state is formed by an eight-stage pipeline. The rounded mean
``e`` of the reference QP is found inside that pipeline by a restoring walk
over ``x = 2|K| + R``, which takes one quotient bit a cycle against ``2R``
shifted left by 3, 2, 1 and 0, while ``x`` is compared once with ``32R`` for
the cap. The walk takes four cycles and keeps only the bits of ``x`` below
the cap. ``x`` has a register of its own, because synthesis otherwise shares
one adder between the load and the walk and puts the load select in front of
its carry chain.

Every multiplier has three register stages. The first forms the products of
8-bit digits of the wider operand and 4-bit digits of the narrower one. The
products of one narrow digit and of every other wide digit do not overlap, so
they are packed into at most eight rows, which the second stage reduces to
two by carry-save adders before it adds their low halves. The third stage
adds the high halves and the carry, with the upper half of that sum formed
for both carries from its lower half. The two row multipliers and the weight
multiplier of the row table have an input stage in front, which registers the
narrow operand once for each digit of the wide one to cut its fan-out.

The row pipeline compares the committed bits with all fourteen factors of
the row offset ladder at once, so it takes one row end per cycle. It gives
each factor its own copy of the budget, forms the multiple from three 12-bit
pieces of the budget, adds the pieces over two stages, and compares the
multiple with four times the committed bits in two halves. The offset is the
number of factors reached less 5, the number of lower factors. The picture QP
less 5, and that sum plus and minus the row step, are formed beside the
count, so the stage after the compare holds one popcount and one add. The
sums of the state pipeline (bucket level, 100 times the level and both SAD
differences) are split at their middle bit over two register stages, while
its comparisons are single-stage. The picture's bit count, the bits of the
current row and the SAD sum are each kept as a 20-bit low part, a pending
carry and a high part, and are registered whole before they are used. The
bits of the row restart with the first event after a row end, so the row
table needs no subtraction. The bucket level less the target and the product
of the bucket size and the high mark depend only on the setup, so they are
formed while the picture is coded.

The weight of the row table is applied in the cycle after the row end. The
position ``k + 24`` of the clamped offset is split into an octave and a step
of the mantissa by multiplying it by 171 and dropping 10 bits, which equals a
division by 6 for every value up to 48. The bits of the row are shifted left
by the octave (``g + 4``, 0 to 8) into 40 bits, multiplied by the 5-bit
mantissa, and the product is taken from its bit 8 up. This keeps every bit that the rule's
shift right keeps, so the sum is exact. The weighted sum ``Y`` is kept as a
low part, a pending carry and a high part like the bit count, and the entry
is shifted and saturated in the two stages after it. The share ``N(r)`` read
at the row end follows the row down the pipeline one stage behind its bits,
``3 N(r) + 2`` is formed beside the shift, and a shaped picture writes the
smoothed entry.

Entry ``r`` of the row table is read in the cycle after the event that ends
row ``r`` is registered, and the picture writes its own entry ``r`` later,
so the read always sees the entry of the picture before. The sums and the row
table's pipeline are cleared one cycle after the setup handshake, because
its ``valid`` arrives late at the port. No event of the new picture reaches
them before that.

Every picture set up gets one report, which is held with its stream and
data until ``state_ready``. The next setup handshake must not come before the
cycle in which that report is taken. The sequencer waits for the report
before it writes the stream state back, and takes the next job only after
that. ``pic_over`` must come after the picture's ``pic_end`` event or in its
cycle, and it is then ignored. The writer's ``pic_end`` event comes before
its picture end report, and the sequencer pulses ``pre_pic_end`` at least
four cycles after taking that report. A setup handshake abandons the picture
QP of the picture before when it is not yet known. The row table of a
complete picture is set in the cycle in which its report rises at the
earliest, so a setup in the cycle of the report sees it. The last entry may
still be written in that cycle, which the new picture does not read.

Row QP
------

A stage asks for the QP of MB row ``r`` by driving ``req_valid`` and ``row``,
held until ``req_ready``. ``qp`` is valid with ``req_ready``. The answer comes
once the QP of row ``r`` is final, which is never before ``r - 2`` rows of
the picture have ended (rows 0 and 1 need none). A row ends with the
accounting event of its last MB (``row_end``).

The unit answers for the rows of the last picture set up until the next setup
handshake, also after its ``pic_end`` event, so that a request left over by an
early close is answered. It keeps the QPs of four rows, so a request must
name a row at or after the first row that has not ended, which the commit
interlock of the MB issue guarantees also for a request made again after a
replay. A request for row 0 made before the first setup after reset waits
for that setup.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Signal
     - Direction (stage)
     - Meaning
   * - ``req_valid``
     - output
     - Request for row ``row``
   * - ``req_ready``
     - input
     - The QP of that row is final
   * - ``row``
     - output
     - MB row
   * - ``qp``
     - input
     - Row QP, valid with ``req_ready``

Reset
-----

Reset clears the picture, the pipelines, the row counts and the valid flags
of both row tables. ``req_ready`` and
``state_valid`` are gated with ``rst_n``, so they are low from the first cycle
of reset. The setup fields, the sums and the pipeline data registers are not
reset, because they are written before they are read, and neither are the
row table entries, counts and totals, which are read only under a set flag.

Synthesis
---------

Synthesis of the unit alone for ASAP7 (RVT cells) at the slow corner and a
1,667 ps clock, with 500 ps input and output delays on every port, gives
32,878 cells, 9,124 of them registers, and an area of 5,039
um\ :sup:`2` (``make synth SYNTH_TOP=gv_rc``). The 3,072 bits of the row
table are flip-flops, because the RAM wrapper keeps arrays of up to 4,096
bits in flip-flops. The worst slack by ideal clocks is +92.8 ps, and
the synthesis estimate of the layout meets the clock with 170 ps to spare.
The latest paths, by ideal clocks and in the layout estimate, end in the
pieces of the budget multiple by the largest factor (615) of the row
pipeline.

Verification
------------

The bound checker ``gv_rc_chk`` holds these properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - Reset
     - ``req_ready`` and ``state_valid`` are low while ``rst_n`` is low
   * - Handshakes
     - The picture setup and the row request are held until taken
   * - Lag
     - A row is answered only after ``r - 2`` rows have ended, and a request
       that the lag allows is answered within 32 cycles
   * - Limits
     - With rate control on every row QP lies within ``qp_min`` and
       ``qp_max``, and with it off every row QP is the job's QP
   * - Row steps
     - Rows 0 and 1 have the same QP, and every later row differs from the
       row above by at most ``qp_row_step``, or not at all in a skip-only
       picture or with rate control off. A row answered twice has one QP
   * - Row band
     - The checker sums the accounted bits up to each row end and forms
       ``V`` and ``W`` from them, from the effective target of the setup and
       state, and from the shares ``N(r)`` and ``N`` that the row pipeline
       takes. When ``28 W <= V < 36 W`` at the end of row ``r``, row
       ``r + 2`` lies within 1 of row 0, or has moved toward it from the row
       above by exactly ``qp_row_step``. When ``V >= 36 W`` it lies at least 2
       above row 0, or ``qp_row_step`` above the row above, or at
       ``qp_max``, and when ``V < 28 W`` the same holds downward with
       ``qp_min``
   * - State report
     - One report per picture set up, for its stream and held until taken,
       with state only after its ``pic_end`` event and without state only
       after a ``pic_over`` that had none. Every field that rate control does
       not own is unchanged, the level lies within the bucket, ``skip_next``
       follows only a P picture, and with rate control off the bucket is
       unchanged and ``scene_change``, ``skip_next`` and ``prev_still`` are
       clear
   * - Picture end order
     - No setup handshake while a report is owed or the row table of the
       picture before is still being written, one ``pic_over`` per picture,
       and no ``pic_end`` event after it

The testbench ``tb_rc`` checks every row QP, the cycle in which every row
request is answered and every returned state against a C reference of the
rules above (``dv/model/gv_rc_ref.c``, called through DPI). The reference is
written from this document alone, apart from the RTL and from the encoder
model. It keeps the row tables of both streams, which the testbench does not
see, so the tables are checked through the decisions that read them. A
request is answered in the cycle that Timing gives for the way its row became
final (a planned row, a decided row or a row taken at ``pic_end``), and the
report rises in its own window and is held until it is taken. The testbench
keeps the stream contexts as the sequencer does, pulses ``pic_over`` up to 40
cycles after each picture end, and drives ``state_ready`` at random, now and
then low for up to 60 cycles.

Each seed runs 320 pictures of both streams. About 45 of them form directed
groups on the main stream, in a random order of the groups and with pictures
of the preview stream between them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Pictures
   * - Skipped table
     - A picture that sets the table, a complete picture of skipped MBs that
       are not still, a bright picture, a mostly still picture of skipped MBs
       and a bright picture. The first bright picture reads the floored
       all-skip table and the second the flat table
   * - Hold
     - A picture that sets the table, a bright picture with a scene change
       and the bucket over its high mark, a skip-only picture, a normal
       picture that takes the place of the held one, and a picture that sets
       the table
   * - IDR
     - IDR pictures with a ratio of 4 to 63, every third picture, one of them
       closed early by fillers
   * - Right detail
     - Four pictures whose MBs in the right half of each row carry 19 times
       the bits of those in the left half
   * - Fractions
     - Six pictures whose ``qp6`` has the fractions 0 to 5
   * - Clamps
     - A bright picture with a row step of 1, bright or skipped pictures with
       a row step of 7, and a picture with QP limits 2 apart
   * - Steady
     - 16 pictures whose MB size depends only on the row QP (1.12 to 1.40 per
       QP), with twice the size from the fifth picture on. Every picture from
       the fifth after the step must lie within 15% of its target

The other pictures are random: sizes (seven streams in ten are 4 to 12 MBs
wide, so decision points fall one and two rows up), limits, targets, IDR
ratios, buckets, high marks and thresholds, rate control on and off, IDR, P
and skip-only pictures, and pictures that end complete (half of them with the
``pic_end`` event after the last MB, as the writer's trailing bits), early (a
skip run in a P picture, fillers in an IDR picture), at once before the plan
is known, or without a ``pic_end`` event. MB sizes follow the row QP at 1.08
to 1.5 per QP with a spread of 0.25 to 1.75, and a fifth of the pictures are
bright, skipped or have their detail on the right. Each MB's commit report
comes one or more cycles before its accounting event (15%), in its cycle, or
up to three cycles after it, and never after the ``pic_end`` event. The
fillers of an early close are accounted without an MB, a few to an event. A
slice cap replay (the closing event, then the MB with the header of its new
slice) comes before 2% of the MBs and before a quarter of the MBs next to a
decision MB. At 40% of
the MB events of random pictures the testbench searches the reference for
bits next to a step of the offset ladder, and at half the picture ends for
bits next to a step of the size ladder, the high mark or a SAD next to the
scene threshold. The other stream's events and commits, replay and filler
commits, repeated requests for rows that have not ended, a request before the
first setup and a reset in mid-picture, which clears both tables, are mixed
in. Of the IDR pictures of a stream with a valid reference, three in ten are
set up as not analysed.

At its end a seed lists its cover points and fails when one was not reached:
decisions one and two rows ahead, rows taken at ``pic_end``, offsets up and
down, budgets spent, each of the three clamps, rows kept up by still MBs,
commits before and after their events, every fraction, pictures on the
table, on the flat table and with floored rows, tables accepted and dropped,
each directed sequence, holds, still pictures that keep ``qp6``, size steps
both ways, replays next to decision MBs, aimed values, early closes by
fillers, reports without state and held, and the reset.
