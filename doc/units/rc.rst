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
Every latency below is counted from the cycle in which the event, the
handshake or the pulse is on the port.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Result
     - Available
   * - QP of the rows below ``k``, and of every row with rate control off
       or in a skip-only picture
     - 9 cycles after the setup handshake
   * - QP of a decided row ``n``
     - 55 cycles (``k`` = 1) or 59 cycles (``k`` = 2) after the engine
       takes the decision, which is 58 or 62 cycles after the event of the
       decision MB when the engine is idle
   * - QP of a row without a decision event before ``pic_end``
     - 3 cycles after the ``pic_end`` event, once every waiting decision is
       made
   * - Row table ready for the first decision of a picture
     - 64 cycles after the setup handshake
   * - Report with state
     - 16 cycles after the ``pic_end`` event for a picture that moves
       neither the fractional QP nor the row table, up to 8 cycles later
       while the row table still writes the last row of a picture that uses
       the table in use, 70 cycles for a complete P picture coded normally
       that is mostly still, and 113 + ``R`` cycles for one that sets the
       table. Waiting decisions are made first
   * - Report without state
     - 2 cycles after ``pic_over``, or 10 cycles after the setup handshake
       when that is later

A decision is queued two cycles after the event of its decision MB, with
the bits of the picture up to and including that event, and the engine takes
it in the first cycle in which the engine is idle, the row table is ready
and both the event and the commit of the decision MB lie three cycles or more
back. The writer broadcasts that commit in the cycle of the accounting event.
A decision whose commit has not come when the picture ends is taken from the
third cycle after the ``pic_end`` event on, with the final counts. The engine is idle again in the cycle in which
the decided row becomes final, so a waiting decision is taken in that cycle.
The queue holds four decisions, and a second queue of four the still
counts. Because an MB is accounted only after the QP of its row was
answered, at most ``k`` decisions can wait.

The engine is a sequential datapath around one multiplier of 24 by 18 bits
with an input register and three pipeline stages. A decision reads the
floored entries of rows ``j0`` and, when ``k`` is 2, ``n - 1`` from the row
table (three cycles each), issues the five weight products back to back,
adds the sums of the prediction, normalises ``a1``, ``b1``, ``Rem``, ``Pt``
and ``Pu`` by their bit length, issues the three products of ``Z1`` and
``V1``, subtracts them in two halves, normalises ``Z`` and ``V`` and issues
the fourteen products of the ladder, one a cycle. Every ladder product is
compared with ``256 V`` in the cycle after it leaves the multiplier, and the
hits are counted in the next, so the compare and the count have separate
cycles. ``Pc`` and ``Sn`` are running sums, extended by one row per decision
in the order of the rows, so a decision reads at most two rows of the table.
The weight of ``x`` sixths is found without a divider as ``(x + 90) * 57 >>
10``, which equals ``(x + 90) div 18`` for every clamped ``x``, and ``q6 div
6`` as ``q6 * 171 >> 10``, exact up to 306. The same multiplier forms the
picture loop's products of ``Te`` at picture end. The plan of a picture is
formed in the seven cycles after the setup handshake by its own small
datapath, which adds ``T * I`` two bits of ``I`` a cycle.
The picture loop walks ``(12 Kq + R) div 2R`` by nine restoring steps and
then issues the 36 products of its ladder. The bucket level, the high mark,
the scene test and the still count keep their own short pipeline, which
forms the flags of the picture 12 cycles after the ``pic_end`` event.

The unit keeps the QPs of the last four decided rows and forms the planned
QP of any other row from its row number, with ``r mod 6`` found as ``r - 6 *
(r * 171 >> 10)``. The sum ``Kq`` of the row QPs is added at each row end
from the QP of the ending row.

Every picture set up gets one report, which is held with its stream and
data until ``state_ready``. The next setup handshake must not come before the
cycle in which that report is taken. The sequencer waits for the report
before it writes the stream state back, and takes the next job only after
that. ``pic_over`` must come after the picture's ``pic_end`` event or in its
cycle, and it is then ignored. A report with state comes only once the row
table has finished with the picture, so the next picture never meets a bank
swap or a floor walk in progress. A report without state waits for the plan,
so the row table has seen the setup of every picture.

Row table storage
-----------------

``gv_rc_table`` holds the row tables of both streams. The entries lie in one
``gv_ram_1r1w`` of 512 words of 32 bits, addressed by stream, bank and row,
and each word holds ``H[j]`` in its upper and ``Tt[j]`` in its lower 16 bits.
The wrapper maps it to four register-file macros of 128 words of 64 bits. A
picture writes only the spare bank of its stream and its decisions read only
the bank that was in use at its setup, so an entry is never read and written
in one picture. The rest of each table is kept in registers:

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 56

   * - Register
     - Bits
     - Reset
     - Content
   * - ``table_valid``
     - 1
     - 0
     - Valid flag
   * - ``table_bank``
     - 1
     - 0
     - Bank in use
   * - ``table_rows``, ``table_cols``
     - 8, 8
     - none
     - ``Rt`` and ``Wt``
   * - ``table_q6_of``, ``table_unit``
     - 9, 4
     - none
     - ``q6t`` and ``et``
   * - ``table_row_floor``, ``table_head_floor``
     - 16, 16
     - none
     - ``W * Fu`` and ``(c + 1) * Fu``
   * - ``table_sum``
     - 23
     - none
     - Sum of ``Tt'[j]`` over the ``Rt`` rows

The registers without reset are read only under a set valid flag, and every
one of them is written by the accept that sets it.

Row writes
~~~~~~~~~~

Heads (bits up to column ``c``) and tails (bits of the whole row) enter a
queue of eight row writes, a head before the tail of the same event. The
offset ``6 q(j) - q6`` is formed and clamped as a row is taken, and its
octave and mantissa index come from comparisons of ``x + 90`` with the
multiples of 18 before it enters the queue. The bits, clamped to 24 bits,
are multiplied by the 15-bit mantissa in a multiplier with an input stage
(four cycles). The product is shifted right by ``19 + e`` less the octave (9
to 30 places) in the next stage and clamped to 16 bits after it.

A picture on the table in use reads the word of row ``j`` of that bank when
the head of row ``j`` reaches the front of the queue. Both of its entries
are weighted by the picture's ``q6t - q6``, which is split into its octave
and mantissa two cycles after the setup. The weighted entry of the bank in
use is issued in the cycle before the row's own bits, so the two products
leave the multiplier one cycle apart and the mean is formed in the stage
after the own entry is clamped. A head entry is held in a register until the
tail of its row, which writes the word. The sum ``St`` of the tail entries is
kept as they are written.

A row takes at most nine cycles of the sequence (a read of the bank in use,
then two products for the head and two for the tail). The rows of a picture
therefore must not come faster than that on average, which the row QP
interlock of the MB issue guarantees with a wide margin.

Setup and accept
~~~~~~~~~~~~~~~~

A small sequential datapath forms every other product and quotient, with
shift-add products by an 8-bit factor (8 cycles) and restoring walks of 23
quotient bits (23 cycles). After a setup it forms ``N = W * R``, then
``U = Bu div N``, ``min(W * U, 65535)``, ``min((c + 1) * U, 65535)`` and
``R`` times the first, the flat table's total. It then selects the table of
the stream or the flat table and raises ``ready``, 56 cycles after the setup
in either case. The floored entries are formed at each read as the larger of
the entry and the stored floor.

A spoilt picture clears the valid flag at its ``finish``, and a discarded one
changes nothing. An accepted picture waits for its row writes to drain and
then forms ``Fu = St div (4 N)``, ``W * Fu`` and ``(c + 1) * Fu``, then
reads its ``R`` rows from the spare bank and sums ``max(Tt[j], W * Fu)``.
The bank becomes the one in use, and the flag, ``Rt``, ``Wt``, ``q6t``,
``et``, the floors and the sum are set, all in the cycle after the last sum.
Decision reads take the read port first, then the reads of the bank in use
for the mean, then the walk, so a decision read always takes three cycles.

Timing of the table
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - ``setup`` to ``ready``
     - 56
   * - ``read_valid`` to ``read_done``
     - 3
   * - ``tail_valid`` to the word written in the spare bank (end of the
       cycle), queue empty
     - 9 on the flat table, 10 on the table in use
   * - ``finish`` (discard or spoil) to ``busy`` low
     - at most 8
   * - ``finish`` with ``finish_accept`` to ``busy`` low
     - ``R`` + 55 at most, without decision reads

``busy`` is high in the cycle of ``finish``, while rows are in the write
pipeline and until an accept is done. A setup must not come while it is
high. A setup may come before the setup before it is ready (a picture that
ends at once), and the flat table and the selection then start again. ``read_head`` and ``read_total`` hold from
``read_done`` until the next read.

The bound checker ``gv_rc_table_chk`` holds these properties:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - Bank in use
     - No write goes to the bank in use, every write goes to the spare bank
       of the picture, and decision reads go to the bank in use at the setup
   * - Bank swap
     - The bank in use changes, and a valid flag is set, only after an
       accept, and only for the picture's stream
   * - Handshakes
     - No setup while ``busy``, decision reads only while ``ready`` and one
       at a time, no row write in the cycle of a setup or the cycle after it,
       no more row writes than the queue holds, a tail only after the head
       of its row, a picture end only after a setup, and an accept only
       after every row was written
   * - Latencies
     - ``ready`` 56 cycles after a setup, ``read_done`` 3 cycles after a
       read, and ``busy`` low within 600 cycles of a picture end

Synthesis of the table alone (``make synth SYNTH_TOP=gv_rc_table``) gives
7,329 cells, 1,683 of them registers, and an area of 2,162 um\ :sup:`2`, of
which the four macros take 1,101 um\ :sup:`2`. The worst slack by ideal
clocks is +196 ps, on the sum ``St`` of the tail entries.

Row QP
------

A stage asks for the QP of MB row ``r`` by driving ``req_valid`` and ``row``,
held until ``req_ready``. ``qp`` is valid with ``req_ready``. The answer comes
once the QP of row ``r`` is final: at once for the rows below ``k``, after
the accounting event of its decision MB for every other row (section Row
decisions), and for every row after the picture's ``pic_end`` event. A row
ends with the accounting event of its last MB (``row_end``).

The unit answers for the rows of the last picture set up until the next setup
handshake, also after its ``pic_end`` event, so that a request left over by an
early close is answered. It keeps the QPs of the last four decided rows, so a
request must name a row no more than three rows above the last decided row.
The MB issue asks for row ``n`` only once the decision MB of row ``n`` has
committed, and it holds S1 at the first MB of every row until that row is
answered. A request therefore never waits on an MB that has not been issued,
and no MB is accounted before its row was answered, which bounds the
decisions waiting for the engine. A request for row 0 made before the first
setup after reset waits for that setup.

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

Reset clears the picture, the engine's state, the decision queue, the end
sequence, the row counts and the valid flags of both row tables.
``req_ready`` and ``state_valid`` are gated with ``rst_n``, so they are low
from the first cycle of reset. The setup fields, the sums, the row QP slots
and the engine's data registers are not reset, because they are written
before they are read, and neither are the row table entries, which are read
only under a set flag.

Synthesis
---------

Synthesis of the unit alone for ASAP7 (RVT cells) at the slow corner and a
1,667 ps clock, with the project's port budgets, gives 25,304 cells, 5,843 of
them registers, and an area of 4,798 um\ :sup:`2`, of which the four
register file macros of the row table take 1,101 um\ :sup:`2` (``make synth
SYNTH_TOP=gv_rc``). The worst slack by ideal clocks is +165.3 ps, and the
synthesis estimate of the layout meets the clock with 189.5 ps to spare. The
latest path runs from the weight exponent of row ``j0`` through the split of
the clamped exponent into an octave and a mantissa step to the mantissa
register. The layout (``make pnr UNIT=gv_rc``) has 30,682 standard cells
beside the four macros, a worst setup slack of +174.2 ps at the slow corner
and a worst hold slack of +9.4 ps at the fast corner.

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
     - A row is answered only when it is final: at once below ``k``, after
       the event of its decision MB, or after ``pic_end``. A request for a
       final row is answered within 200 cycles
   * - Decision queue
     - No decision and no still count is queued while its queue is full
   * - Limits and range
     - With rate control on every row QP lies within ``qp_min`` and
       ``qp_max`` and within ``RG`` below and ``RG + 1`` above the picture
       QP, and with it off every row QP is the job's QP
   * - Plan
     - Rows below ``k`` and rows without a decision event before
       ``pic_end`` take their planned QP, and every row of a skip-only
       picture takes ``clip(Qi)``
   * - Row steps
     - A decided row differs from the row above by at most
       ``qp_row_step``, and a row answered twice has one QP
   * - State report
     - One report per picture set up, for its stream and held until taken,
       with state only after its ``pic_end`` event and without state only
       after a ``pic_over`` that had none. Every field that rate control does
       not own is unchanged, the level lies within the bucket and
       ``skip_next`` follows only a P picture. The fractional QP is ``q6``
       when the stream had no reference, unchanged after an IDR or
       skip-only picture, and otherwise unchanged or within the limits. With
       rate control off it is six times the job's QP, the bucket is
       unchanged and ``scene_change``, ``skip_next`` and ``prev_still`` are
       clear
   * - Picture end order
     - No setup handshake while a report is owed, one ``pic_over`` per
       picture, and no ``pic_end`` event after it

The testbench ``tb_rc`` checks every row QP, the cycle in which every row
request is answered and every returned state against a C reference of the
rules above (``dv/model/gv_rc_ref.c``, called through DPI). The reference is
written from this document alone, apart from the RTL and from the encoder
model. It keeps the row tables of both streams, which the testbench does not
see, so the tables are checked through the decisions that read them. A
request is answered in the cycle that Timing gives for the way its row became
final (a planned row, a decided row or a row taken at ``pic_end``), and the
report rises in its own window and is held until it is taken. With
``RC_TRACE`` set in the environment the reference prints the operands of
every decision (``Pc``, ``Pt``, ``Pu``, ``a``, ``b``, ``Z``, ``V`` and ``o``) and
the floored entries each picture reads. The testbench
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

On the RTL of this document, ``make test-rc`` passes seeds 1 to 4 in the
simulator and from a random start state, and seeds 2 to 4 in Verilator.
Seed 1 in Verilator stops at the reset in mid-picture on the row table's
checker (see the known issues). Seeds 5 to 12 were also run once in the
simulator. Every row QP, answer cycle and state of them equals the
reference, and seed 11 meets the same checker report at its reset.
