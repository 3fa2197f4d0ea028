Rate control
============

Rate control (``gv_rc``) chooses the QP of every MB row and keeps the rate
state of each stream from one picture to the next. Two loops run on the
committed bits only. The picture loop keeps the stream's QP in sixths of a
QP (``qp6`` in the stream state). A fraction of ``f`` sixths codes ``f`` of
every six rows one QP above the integer part, so the size of a picture can lie
anywhere between the sizes of two adjacent QPs. The row loop steers each
picture to its own budget. It decides the QP of a row at the accounting event
of an MB seven places before the row starts, from the bits committed so far
and a prediction of the bits still to come, which it takes from the row table
of the stream (the bits per row of the last P picture coded normally). At
picture end the unit updates the leaky bucket, detects a scene change from
the zero-vector SADs of the committed MBs, counts the MBs decided still, moves
the fractional QP from the QP at which the picture's rows were coded and
returns the new rate state, which the sequencer writes back to the stream
context. The state asks for a skip-only picture next when the bucket passes
its high mark.

Every result is a function of the picture setup, the stream state, the
stream configuration, the accounted bits, the committed MBs and the row
table of the stream, never of the cycles at which they arrive. The rules use
products of at most 24 by 18 bits, shifts and comparisons, and the two
divisions they contain are exact integer divisions that the unit computes by
a restoring walk.

Rate rules
----------

The rules use these names. Every quantity is an unsigned integer unless it
is called signed, and every product and sum is exact (no wrap and no
rounding) unless a shift or a clamp is written.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Name
     - Value
   * - ``s``
     - The stream state ``state_in`` sampled at the picture setup handshake
   * - ``T``
     - ``cfg.rc_target``, target bytes per P picture (RC_TARGET, 24 bits)
   * - ``I``
     - ``cfg.rc_idr_ratio``, IDR target in quarters of ``T`` (RC_IDR.IDR_RATIO,
       4 to 63)
   * - ``B``
     - ``cfg.rc_bucket_size``, bucket size in bytes (RC_BUCKET)
   * - ``Bh``
     - ``cfg.rc_bucket_high``, high mark in percent (RC_CTRL.BUCKET_HIGH)
   * - ``S``
     - ``cfg.scene_threshold``, SAD per MB (RC_CTRL.SCENE_THRESHOLD)
   * - ``Qmin``, ``Qmax``, ``Step``
     - ``cfg.qp_min``, ``cfg.qp_max``, ``cfg.qp_row_step`` (QP_LIMITS)
   * - ``W``, ``R``, ``N``
     - ``pic.mb_cols``, ``pic.mb_rows`` and ``N = W * R``
   * - ``A``
     - The bits of the picture accounted up to and including the current
       accounting event (32 bits)
   * - ``q(j)``
     - The QP of row ``j`` of the picture
   * - ``clip(x)``
     - ``Qmin`` when ``x < Qmin``, otherwise ``Qmax`` when ``x > Qmax``,
       otherwise ``x``
   * - ``count(c, M)``
     - The number of entries ``m`` of the list ``M`` for which the
       condition ``c(m)`` holds
   * - ``len(x)``
     - The bit length of ``x``, with ``len(0) = 0``
   * - ``x div y``, ``x mod y``
     - Integer division rounded down and its remainder, for ``x >= 0`` and
       ``y > 0``

The constants of the rules are:

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Constant
     - Value
     - Use
   * - ``L``
     - 6
     - MBs between the decision MB and the last MB of its row when ``k`` is 1
   * - ``RG``
     - 6
     - Range of the row QP around the picture QP
   * - ``XW``
     - 90
     - Clamp of the weight exponent, in sixths of a QP
   * - ``K0`` share
     - 1/8
     - Minimum of bits in the ratio of the row loop, of the budget
   * - Floor share
     - 1/4
     - Floor of a row table entry, of the table's mean per MB
   * - IDR_RATIO
     - 6
     - Reset value of RC_IDR.IDR_RATIO, an IDR target of 1.5 ``T``

Rate control is on when ``cfg.rc_enable`` (MODE.RC_EN) is set. The rules of
this section up to Rate control off apply only then.

Targets
~~~~~~~

The bucket holds the bytes sent above the P target and not yet paid back. A
P picture aims at a target lowered by an eighth of the bucket level, so that
the bucket drains over the following pictures. That pull is capped at a
32nd of the target at every level (section Bucket). An IDR picture has a
target of its own, ``I / 4`` times the P target, and the bucket does not
lower it:

.. code-block:: none

   Te = T - min(s.bucket_level >> 3, T >> 5)
   Ti = (T * I) >> 2
   Tp = Ti for an IDR picture, Te for a P picture

The row loop and the row table count bits in units of ``2^e`` bits, where
``e`` places the bits of a P picture of the target size below 2^16:

.. code-block:: none

   e  = max(len(8 * T) - 16, 0)
   Bu = (8 * Tp) >> e                 budget of the picture, in units
   K0 = Bu >> 3

Picture plan
~~~~~~~~~~~~

The fractional picture QP ``q6`` and its integer part ``Qi`` and fraction
``f`` are:

.. code-block:: none

   q6 = s.qp6               when s.ref_valid is set
      = 6 * clip(pic.qp)    otherwise
   q6 = min(max(q6, 6 * Qmin), 6 * Qmax)
   Qi = q6 div 6
   f  = q6 mod 6

Each row has a planned QP ``p(r)``. Of every six rows, ``f`` are planned one
QP above ``Qi``, spread evenly down the picture:

.. code-block:: none

   up(f, m) = ((m + 1) * f) div 6 - (m * f) div 6      for m = 0 to 5
   p(r)     = clip(Qi + up(f, r mod 6))

.. list-table:: Rows planned at ``Qi + 1`` (``r mod 6``)
   :header-rows: 1
   :widths: 20 80

   * - ``f``
     - Rows
   * - 0
     - none
   * - 1
     - 5
   * - 2
     - 2, 5
   * - 3
     - 1, 3, 5
   * - 4
     - 1, 2, 4, 5
   * - 5
     - 1, 2, 3, 4, 5

Row 0 is always planned at ``Qi``. A skip-only picture (``pic.pic_type`` is
``PIC_P_SKIP``) codes every row at ``clip(Qi)`` and makes no decision. IDR
and P pictures are planned the same way, and each steers to its own target.

Row decisions
~~~~~~~~~~~~~

The QP of a row is decided once, at the accounting event of an MB that lies
``D = L + 1 = 7`` MBs before the first MB of the row, so that the four
pipeline stages and a margin of two MBs are still ahead of the row when its
QP is known. The decision MB and the number of rows ``k`` between its row and
the decided row are:

.. code-block:: none

   k = 1 when W >= 7, 2 when W < 7       (ceil(D / W), W >= 4)
   c = k * W - 7                          decision column, 0 to W - 1
   row n (n >= k) is decided at the event of MB (n - k) * W + c

At 176 pixels (``W = 11``) the decision column is 4, and at 64 pixels
(``W = 4``) the QP of row ``n`` is decided at column 1 of row ``n - 2``.
Rows below ``k`` have no decision MB and take ``p(r)``. When the picture's
``pic_end`` event comes, every row not yet decided takes ``p(r)``, so that a
request left over by an early close is answered.

L counts the four stages and not the two-entry buffers between them. An L
counted from every MB that can be in flight would be 11 or more, and at 176
pixels every row would be decided inside the row two above. S1 therefore
waits at the first MB of a row until the row's QP is known. This costs
little, because a later stage is the bottleneck whenever the buffers are
full.

At the decision of row ``n``, with ``j0 = n - k`` the row of the decision
MB, the bits of the picture are predicted from the table that the picture
uses (section Row table): ``H'[j]`` and ``Tt'[j]`` are its floored entries
(the bits of row ``j`` up to column ``c``, and of the whole row), and
``q6t`` the fractional QP of the picture they were taken from. A row coded
at QP ``q`` is predicted to cost ``wt(entry, q6t - 6 * q)`` (section
Weights):

.. code-block:: none

   Pc   = sum over j < j0 of wt(Tt'[j], q6t - 6 * q(j))
          + wt(H'[j0], q6t - 6 * q(j0))
   Pt   = wt(Tt'[j0] - H'[j0], q6t - 6 * q(j0))
          + wt(Tt'[n - 1], q6t - 6 * q(n - 1))       the second term when k = 2
   Sn   = sum over j >= n (to R - 1) of Tt'[j]
   Pu   = wt(Sn, q6t - q6)

``Pc`` predicts the MBs already committed, ``Pt`` those of decided rows not
yet committed, and ``Pu`` the rows not yet decided at the picture's
fractional QP. Each ``wt`` term is rounded down on its own, so a running sum
kept over the rows gives the same value. The committed bits in units and
the budget left are:

.. code-block:: none

   Au  = A >> e                       A at the event of the decision MB
   Rem = Bu - Au                      (signed)

The prediction is scaled by the ratio of the committed bits to their
prediction, both raised by ``K0``, and the row takes the offset ``o`` that,
applied to every row not yet decided, would spend the rest of the budget:

.. code-block:: none

   (Au + K0) / (Pc + K0) * (Pt + Pu * 2^(-o / 3)) = Rem

``K0`` holds the ratio near 1 until about an eighth of the budget has been
committed. Without it a ratio taken from the first few MBs of a picture
swings with their content (a porch whose light has just switched on reads
as 84 times a table of skipped MBs after five MBs). The solution is rounded
to the nearest integer by comparisons, without a divider:

.. code-block:: none

   if Rem <= 0:  o = RG + 1
   else:
     a1 = Au + K0,  b1 = Pc + K0
     s1 = the smallest s >= 0 with a1 >> s < 2^18 and b1 >> s < 2^18
     a  = a1 >> s1, b = b1 >> s1
     s2 = the smallest s >= 0 with Rem >> s, Pt >> s and Pu >> s all < 2^24
     r  = Rem >> s2, t = Pt >> s2, v = Pu >> s2
     Z1 = r * b - t * a               (signed)
     V1 = v * a
     if Z1 <= 0:  o = RG + 1
     else:
       s3 = the smallest s >= 0 with Z1 >> s < 2^24 and V1 >> s < 2^24
       Z = Z1 >> s3, V = V1 >> s3
       o = count(256 * V >= F[i] * Z, i = 1 to RG + 1)
           - count(256 * V < G[i] * Z, i = 1 to RG + 1)       (signed)

``F[i]`` and ``G[i]`` are 256 times ``2^((2i - 1) / 6)`` and
``2^(-(2i - 1) / 6)``, rounded, so that ``o`` is ``3 log2(V / Z)`` rounded
and lies within ``-(RG + 1)`` and ``RG + 1``:

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - ``i``
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``F[i]``
     - 287
     - 362
     - 456
     - 575
     - 724
     - 912
     - 1149
   * - ``G[i]``
     - 228
     - 181
     - 144
     - 114
     - 91
     - 72
     - 57

A row of a picture that is mostly still so far is never planned lower.
With ``Nz(d)`` and ``Ns(d)`` the MB count and still count of the scene
statistics (section Scene change and still pictures) taken over the commits
of MBs with an address up to and including the decision MB ``d``:

.. code-block:: none

   if 2 * Ns(d) > Nz(d):  o = max(o, 0)

The commit of ``d`` itself counts whether its broadcast comes before, with or
after the accounting event of ``d``, so the decision waits for it. The size of
still MBs does not depend on their QP, and rows lowered under a static porch
would buy nothing. ``Nz(d)`` is 0 in a picture that is not analysed, which
leaves ``o`` as it is.

The QP of row ``n`` is then clamped three times, in this order:

.. code-block:: none

   u    = min(max(p(n) + o, Qi - RG), Qi + 1 + RG)            (signed)
   u    = min(max(u, q(n - 1) - Step), q(n - 1) + Step)
   q(n) = clip(u)

Every row from ``k`` on therefore differs from the row above by at most
``Step``. The rows below ``k`` take ``p(r)`` without that clamp, so a
``Step`` of 0 codes them at their plan (``Qi`` or ``Qi + 1``) and every later
row at the QP of row ``k - 1``. Rows far from the picture QP are
reached a ``Step`` per row, so a full-frame illumination step coded at a low
porch QP is caught inside its own picture.

Only committed bits enter ``A``. The bits of an MB that the slice cap
replays are taken back, and the MB is accounted only when it commits in the
new slice. The pending skip run and the trailing bits of the slice that the
cap closes form an event of their own ahead of the replayed MB's event, which
carries the header of the new slice. When the replayed MB is the decision
MB, both therefore count in ``A``. An emulation prevention byte counts in the
event that completes the byte it precedes. The row table takes its row bits
from the same events.

Weights
~~~~~~~

The size of a row is taken to double every three QP. A row entry taken at
``q6t`` is brought to QP ``q`` by ``2^(x / 18)`` with ``x = q6t - 6 q`` in
sixths of a QP, and the bits of a row coded at ``q`` are brought to the
picture's ``q6`` by ``x = 6 q - q6``. The factor is a mantissa and a shift,
with every shift to the right:

.. code-block:: none

   xc         = min(max(x, -XW), XW)                          (signed)
   g          = floor(xc / 18)                                 (signed, -5 to 5)
   wt(v, x)   = (v * M[xc - 18 * g]) >> (14 - g)
   wte(v, x)  = (v * M[xc - 18 * g]) >> (14 + e - g)

``v`` is below 2^24 in every use. The mantissa ``M[i]`` is 2^14 times
``2^(i / 18)``, rounded:

.. list-table::
   :header-rows: 1
   :widths: 16 17 16 17 16 17

   * - ``i``
     - ``M[i]``
     - ``i``
     - ``M[i]``
     - ``i``
     - ``M[i]``
   * - 0
     - 16384
     - 6
     - 20643
     - 12
     - 26008
   * - 1
     - 17027
     - 7
     - 21453
     - 13
     - 27029
   * - 2
     - 17696
     - 8
     - 22295
     - 14
     - 28090
   * - 3
     - 18390
     - 9
     - 23170
     - 15
     - 29193
   * - 4
     - 19112
     - 10
     - 24080
     - 16
     - 30339
   * - 5
     - 19863
     - 11
     - 25025
     - 17
     - 31530

Row table
~~~~~~~~~

Rate control keeps a row table for each of the two streams. It is not part
of the stream state and is not written back to the stream context. A table
has two banks of 128 rows, one in use and one spare, and each row holds two
16-bit entries ``H[j]`` and ``Tt[j]`` in units of ``2^e`` bits. Beside the
banks a table holds which bank is in use, a valid flag, the row count
``Rt``, the column count ``Wt``, the fractional QP ``q6t`` (9 bits) and the
unit ``et`` (4 bits) of the bank in use. The banks are kept behind the RAM
wrapper, and the rest in registers. Reset clears both valid flags, and
nothing else but the rules below changes them.

Every row of a picture with rate control on that is not skip-only writes
row ``j`` of the spare bank. With ``A0`` the value of ``A`` at the event of
MB ``j * W - 1`` (0 for row 0), ``b1`` is ``A - A0`` at the event of MB
``j * W + c`` and ``b2`` is ``A - A0`` at the event of MB ``j * W + W - 1``:

.. code-block:: none

   h = min(wte(min(b1, 2^24 - 1), 6 * q(j) - q6), 65535)
   t = min(wte(min(b2, 2^24 - 1), 6 * q(j) - q6), 65535)

When the picture uses the table in use (below), each entry is the mean of
its own value and the entry of the bank in use (``Hu[j]``, ``Tu[j]``, not
floored) brought to the picture's ``q6``. A picture on the flat table writes
its own values:

.. code-block:: none

   H[j]  = min((h + wt(Hu[j], q6t - q6)) >> 1, 65535)     table in use
         = h                                               flat table
   Tt[j] = min((t + wt(Tu[j], q6t - q6)) >> 1, 65535)     table in use
         = t                                               flat table

``H[j]`` is written at the event of the MB in column ``c`` and ``Tt[j]`` at
the event of the last MB of the row. A picture reads only the bank in use,
so its own entries never reach its decisions. The mean halves the weight of
one picture's rows, because new content that enters a row after its
decision point (a bright edge sliding into the bottom row, say) costs that
picture alone and would otherwise lower every row of the next.

A picture with rate control on that is not skip-only uses the table when
at its setup the valid flag is set, ``Rt = R``, ``Wt = W`` and
``et = e``. The entries it reads are floored at a quarter of the table's
mean per MB, so that a row that was nearly empty in the table picture does
not read as free:

.. code-block:: none

   St     = sum over j < R of Tt[j]
   Fu     = St div (4 * N)
   Tt'[j] = max(Tt[j], W * Fu)
   H'[j]  = max(H[j], (c + 1) * Fu)

Otherwise it uses a flat table, an equal share of the budget per MB at the
picture's own QP:

.. code-block:: none

   U      = Bu div N
   Tt'[j] = min(W * U, 65535)
   H'[j]  = min((c + 1) * U, 65535)
   q6t    = q6

The clamp keeps every entry in 16 bits. It acts only on an IDR picture with
a large IDR_RATIO and few rows, because ``W * U`` of a P picture is below
2^16.

The table is changed at the ``pic_end`` event of a picture with rate control
on, and only by a complete P picture (``pic.pic_type`` is ``PIC_P``) for
which ``hold`` is clear (Scene change and still pictures):

* When ``mostly_still`` is clear, the spare bank becomes the bank in use,
  with the valid flag set, ``Rt = R``, ``Wt = W``, ``q6t = q6`` and
  ``et = e``.
* When ``mostly_still`` is set, the valid flag is cleared, because the bits
  of still MBs say nothing about the bits of the rows once they move.

The setup of an IDR picture with ``pic.analysed`` clear (the first picture of
the stream or a change of geometry) also clears the flag, whether rate
control is on or not. The clear comes before the picture's own check, so
that picture uses the flat table. IDR pictures, skip-only pictures, pictures closed
early and pictures for which ``hold`` is set leave the table in use as it
was. An intra table would make every P picture after an IDR picture read as
far below its prediction.

Picture loop
~~~~~~~~~~~~

At the ``pic_end`` event of a complete P picture for which ``hold`` is
clear, the new fractional QP starts from the mean QP at which the picture's
rows were coded, rounded to sixths, and moves by half of the logarithm of
the picture's size against its target:

.. code-block:: none

   Pb   = the picture's size in bytes (Bucket)
   Kq   = sum over j < R of q(j)
   c    = ((R mod 6) * f) mod 6
   qm6  = (12 * Kq + max(R, 2 * c)) div (2 * R)
   d6   = count(256 * Pb >= E[i] * Te, i = 1 to 18)
          - count(256 * Pb < Dl[i] * Te, i = 1 to 18)          (signed)
   n6   = min(max(qm6 + d6, 6 * Qmin), 6 * Qmax)
   if mostly_still:  n6 = max(n6, q6)

``E[i]`` and ``Dl[i]`` are 256 times ``2^((2i - 1) / 18)`` and
``2^(-(2i - 1) / 18)``, rounded, so that ``d6`` is ``9 log2(Pb / Te)``
rounded, at most 18 sixths either way:

.. list-table::
   :header-rows: 1
   :widths: 16 17 17 16 17 17

   * - ``i``
     - ``E[i]``
     - ``Dl[i]``
     - ``i``
     - ``E[i]``
     - ``Dl[i]``
   * - 1
     - 266
     - 246
     - 10
     - 532
     - 123
   * - 2
     - 287
     - 228
     - 11
     - 575
     - 114
   * - 3
     - 310
     - 211
     - 12
     - 621
     - 106
   * - 4
     - 335
     - 196
     - 13
     - 670
     - 98
   * - 5
     - 362
     - 181
     - 14
     - 724
     - 91
   * - 6
     - 391
     - 168
     - 15
     - 782
     - 84
   * - 7
     - 422
     - 155
     - 16
     - 845
     - 78
   * - 8
     - 456
     - 144
     - 17
     - 912
     - 72
   * - 9
     - 493
     - 133
     - 18
     - 985
     - 67

The loop starts from the coded mean and not from ``q6``, because a picture
that its rows pulled onto the target would otherwise leave the next picture
to repeat the same correction from its first row. The size term then only
trims. Its gain is half of the size model's (18 sixths per factor of 2), so
the loop settles without overshoot for content that changes size by up to
1.5 per QP and still closes a factor of 2 in a few pictures at 1.08 per QP.
A mostly still picture never lowers the QP, because its size does not
depend on it, and a long static porch therefore keeps the QP it had when the
scene became still.

``c`` is the number of sixths of the fraction that the plan of ``R`` rows
leaves out, that is ``R f`` less six times the number of rows planned at
``Qi + 1``. The rounding term is raised to ``2c`` where that is above ``R``,
so that ``qm6`` equals ``q6`` for a picture whose rows all took their plan.
This matters only for pictures of 2 to 5 and of 7 rows, because a picture
has at least two rows (the term is also raised for one row). A picture of two
rows plans no row up for a fraction of 1 or 2 and one row for 3 to 5, and
with the plain rounding the loop would fall back to those two steps and hold
a picture up to about 20% over its target without moving.

Bucket
~~~~~~

At the accounting event with ``pic_end``, ``Pb`` is the picture's size in
bytes (the sum of ``bits`` over its events, shifted right by 3). The bit sum
of a picture, here and in ``A`` above, is kept in 32 bits, which no picture
fills. The bucket level becomes:

.. code-block:: none

   Lb = min(max(s.bucket_level + Pb - T, 0), B)      (signed)

IDR pictures enter the bucket against ``T`` like P pictures, so their excess
over the P target is paid back by the P pictures that follow. The pull of
a 32nd of the target pays back at most about 1.9 targets over 60 pictures,
so the reset value of IDR_RATIO keeps the excess of an IDR picture at half
a target, which leaves room for two IDR pictures and an illumination step
within 5% of a 60-picture total.

The cap is kept at a 32nd at every level because the pictures from the
fifth after an illumination step are held to 15% of ``T``. While the
picture loop settles after a step, pictures land several percent either
side of their own target, so an aim lowered by more than a few percent
takes some of them out of that band. A stream whose first QP lies several QP below the QP that its target needs overshoots by more than
the pull can pay back. Its IDR picture and first P pictures fill a bucket of
eight targets to its high mark, the clamp at ``B`` drops the rest, and the
level stays near the high mark for the rest of a 60-picture sequence. Its
total then ends above 5%, and the picture after an illumination step, or a
later one, can pass the high mark and be followed by a skip-only picture.

A P picture that is complete and not skip-only asks for a skip-only picture next when
the level passes the high mark:

.. code-block:: none

   skip_next = (Bh != 0) and (100 * Lb > Bh * B)

A BUCKET_HIGH of 0 therefore turns skip-only pictures off. An IDR picture
never asks for one, and a skip-only picture never asks for another, so at
most every other picture is skip-only. The sequencer makes the next picture
skip-only when ``skip_next`` is set and the picture is not IDR for any other
reason.

Scene change and still pictures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SAD sum ``Z``, the MB count ``Nz`` and the still count ``Ns`` of a
picture are counted from the commit broadcast exactly as pre-analysis counts
its statistics: every commit of kind ``COMMIT_OK`` with ``rec.filler`` and
``rec.unanalysed`` clear and ``rec.stream`` equal to the picture's stream, between the setup handshake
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
as a light switched on, is mostly coded as intra MBs, so its size and rows
say nothing about the pictures after it. Such a picture (``hold``) changes
neither the fractional QP nor the row table, and the next P picture coded
normally, which is flagged as well when the SAD sum falls back, takes their
place because ``s.scene_change`` is then set. A skip-only picture keeps the
scene flag, so the hold passes over it.

Picture end and early close
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A picture is complete when the ``pic_end`` event ends its last row, that is
when every MB of the picture was accounted. A picture closed early (abort or
full ring) ends with fewer. The fields of the state returned at picture end
are:

.. list-table::
   :header-rows: 1
   :widths: 18 20 20 14 28

   * - Field
     - Complete P picture
     - Complete IDR picture
     - ``hold``
     - Closed early or skip-only
   * - ``qp6``
     - ``n6``
     - ``s.qp6``
     - ``s.qp6``
     - ``s.qp6``
   * - ``prev_still``
     - ``mostly_still``
     - ``mostly_still``
     - ``s.prev_still``
     - ``s.prev_still``
   * - ``bucket_level``
     - ``Lb``
     - ``Lb``
     - ``Lb``
     - ``Lb``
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

When ``s.ref_valid`` is clear, ``qp6`` is returned as ``q6`` in every
column, so that the picture loop starts from the QP of the stream's first
job. The ``hold`` column applies to a complete P picture for which ``hold``
is set. Every other field is returned as ``s``. A picture without a
``pic_end`` event before the next setup handshake (no room in the ring at
its start) returns no state.

Rate control off
~~~~~~~~~~~~~~~~

With ``cfg.rc_enable`` clear the picture QP is ``pic.qp`` without clipping
and every row is coded with it. The state is still returned, as ``s`` with
``qp6`` set to ``6 * pic.qp``, ``bucket_level`` unchanged, and
``scene_change``, ``skip_next`` and ``prev_still`` cleared, so that a stream
never stays skip-only after rate control is turned off. The first P picture
after rate control is turned on again therefore aims at ``Te`` from the level
kept, like any other. The row table is
not written and not changed, apart from the clear at the setup of an IDR
picture that is not analysed.

Widths
~~~~~~

The values below bound every quantity of the rules. The RTL may keep a
quantity in more bits, and it must give the same results.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Quantity
     - Bits
     - Bound
   * - ``A``, ``Au``
     - 32
     - A picture's bits
   * - ``Tp``, ``Bu``
     - 28, 20
     - ``Bu`` below 2^20 because ``8 T >> e`` is below 2^16 and ``I`` below 64
   * - ``Rem``
     - 33 signed
     -
   * - ``Pc``
     - 30
     - 128 rows of 16 bits, a weight below 2^6
   * - ``Pt``, ``Pu``, ``Sn``, ``St``
     - 24, 30, 23, 23
     -
   * - ``a1``, ``b1``
     - 33, 30
     -
   * - ``Z1``, ``V1``
     - 43 signed, 42
     -
   * - ``Kq``, ``qm6``
     - 13, 9
     -
   * - ``q6``, ``n6``, ``qp6``
     - 9
     - 0 to 306

The multiplies of a decision are the weights (``v`` below 2^24 by a 15-bit
mantissa, also for each blended table entry), the three products of ``Z1`` and ``V1`` (24 by 18 bits) and the
ladder (``Z`` below 2^24 by an 11-bit factor). The picture loop multiplies
``Te`` by a 10-bit factor. The divisions ``qm6``, ``Fu`` and ``U`` are exact
integer divisions.

The rate figures of the rules, measured on the encoder model by ``make
rate-model``, are given in :doc:`model`.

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
datapath, which adds ``T * I`` two bits of ``I`` a cycle, and it forms ``max(R, 2c)`` for the
picture loop from ``R mod 6``, found as ``R - 6 * (R * 171 >> 10)``.
The picture loop walks ``(12 Kq + max(R, 2c)) div 2R`` by nine restoring steps and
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
``R`` times the first, the flat table's total. The choice between the table
of the stream and the flat table is made two cycles after the setup, so that
row writes can start, and ``ready`` rises 56 cycles after the setup in either
case. The floored entries are formed at each read as the larger of the entry
and the stored floor.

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
   * - last ``tail_valid`` to ``busy`` low, discard or spoil
     - 11 on the flat table, at most 17 on the table in use
   * - ``finish`` with ``finish_accept`` to ``busy`` low
     - ``R`` + 55 at most, without decision reads

``busy`` is high in the cycle of ``finish``, while rows are in the write
pipeline and until an accept is done. A setup must not come while it is
high. A setup may come before the setup before it is ready (a picture that
ends at once), and the flat table and the selection then start again.
``read_head`` and ``read_total`` hold from ``read_done`` until the next
read.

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
1,667 ps clock, with the project's port budgets, and its layout give the
results below, as ``make pnr UNIT=gv_rc`` reports them. The cells and the
area of synthesis include the four register file macros of the row table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result
     - Value
   * - Cells after synthesis
     - 25,724, of them 5,872 registers
   * - Area after synthesis
     - 4,839 um\ :sup:`2`
   * - Worst slack by ideal clocks
     - +141.9 ps, from the QP limits to the offset of a row write of the
       row table
   * - Synthesis estimate of the layout
     - +168 ps
   * - Standard cells of the layout
     - 33,083 beside the four macros
   * - Worst setup slack, slow and fast corner
     - +156.2 ps and +412.9 ps
   * - Worst hold slack, slow and fast corner
     - +54.5 ps and +19.3 ps
   * - Router DRC violations and unrouted nets
     - 0 and 0

The routed netlist is equal to the RTL (``make equiv UNIT=gv_rc``). The old
unit, with its parallel ladders, took 32,878 cells.

The engine registers its lookup row a state ahead, because the row QP
lookup, which takes a row number through the planned QP and the slots of
decided rows, does not fit in the cycle behind the decode of the engine's
state in synthesis of the whole design (195 ps short). The last
run of ``make synth`` met the clock by +37.5 ps with the IDR target sum of the
plan as the latest path of the design.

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

Before its first picture each seed also runs a check of the rules of Targets,
Picture loop and Bucket that is written from this document apart from both C
models (``dv/model/test/gv_rc_rules_test.c``). It compares the unit reference
and the rate control of the encoder model (``gv_enc_rc.c``) with its own
rules on every target below 40, bucket below 20 and level up to three above
the bucket, and on random targets and buckets at the levels next to half the
bucket and next to the cap. It compares ``max(R, 2c)`` and ``qm6`` for
every row count from 1 to 128 and every fraction, the latter over every sum
of row QPs that the row range allows, and the returned state of 1,200 random
pictures of one stream. Each of these pictures is set up from the state that
the rules returned for the picture before, so early closes, holds, skip-only
and IDR pictures, changes of geometry and rate control off pass their level
and ``prev_still`` on. A difference fails the seed, and so does a seed in
which no picture loop ran under a capped pull above half the bucket, with
``prev_still`` clear and with it set.

Each seed runs 320 pictures of both streams. About 50 of them form directed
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
   * - Full bucket and two rows
     - Three pictures with the bucket over half full after a picture that
       was not mostly still, then three complete P pictures of two rows and 4
       to 6 columns whose ``qp6`` has a fraction of 1, 2, 4 or 5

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
both ways, capped pulls with the bucket over half full, loops whose rounding
term is raised to ``2c``, replays next to decision MBs, aimed values, early
closes by fillers, reports without state and held, and the reset.

On the RTL of this document, ``make test-rc`` passes seeds 1 to 4 in the
simulator, in Verilator and from a random start state, and seeds 5 to 12
were also run once in the simulator. Every row QP, answer cycle and state of
them equals the reference.
