Pre-analysis
============

Pre-analysis (``gv_pre``) classifies every MB of an analysed picture as still,
moving or neither from its zero-vector SAD, supplies the MB's region-of-interest
(ROI) bit, writes the motion map and collects the statistics that the next
picture of the same stream uses. The motion map is also the history of the
stream: the unit reads the map that the stream's previous picture wrote and
decides each MB against the background level held there, then writes the
MB's new level. The decision is taken in S1, while the integer motion search
waits for it. Everything else is counted when the MB commits, from the values
carried in the MB record, so an MB that is replayed after a slice cap or an
I_PCM fallback is counted once.

A picture is analysed when ``pic.analysed`` is set. The sequencer sets it for
a P picture (``PIC_P``) and for an IDR picture (``PIC_IDR``) whose reference
window runs (interface document, section Motion-map history). In any other
picture the unit answers no decision request, counts nothing and writes no
motion map.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``pic``
     - ``gv_pic_if.dst``
     - picture setup, ``gv_pic_t`` with the stream configuration,
       ``analysed``, ``mmap_hist`` and ``mmap_prev_base``
   * - ``state_in``
     - input ``gv_stream_state_t``
     - state of the picture's stream, sampled with the ``pic`` handshake
   * - ``pic_end``
     - input
     - one-cycle pulse, the picture has no further commit
   * - ``pic_empty``
     - input
     - with ``pic_end``, the picture was never started (no room in the ring)
   * - ``state_out_valid``
     - output
     - the end-of-picture results are valid
   * - ``state_out_ready``
     - input
     - the sequencer takes the results
   * - ``state_out``
     - output ``gv_stream_state_t``
     - ``state_in`` with ``noise_floor`` and ``prev_sad_sum`` updated
   * - ``moving_count``
     - output ``[MbAddrW-1:0]``
     - committed moving MBs inside the ROI, valid with ``state_out_valid``
   * - ``pic_wake``
     - output
     - the picture raised the wake event, valid with ``state_out_valid``
   * - ``pa_sad_valid``
     - input
     - one-cycle pulse from the search, the zero-vector SAD is on ``pa_sad``
   * - ``pa_sad``
     - input ``[SadW-1:0]``
     - zero-vector luma SAD
   * - ``pa_quad_sad``
     - input ``[QuadSadW-1:0]`` (14 bits)
     - largest 8x8 quadrant SAD of the zero vector, valid with ``pa_sad_valid``
   * - ``pa_rec``
     - input ``gv_mb_rec_t``
     - record of the MB, only ``mb_x`` and ``mb_y`` are used
   * - ``pa_ans_valid``
     - output
     - the decision is valid
   * - ``pa_ans_ready``
     - input
     - the search takes the decision
   * - ``pa_still``, ``pa_moving``, ``pa_roi``
     - output
     - decision flags, valid with ``pa_ans_valid``
   * - ``commit``
     - ``gv_commit_if.dst``
     - commit broadcast from the bitstream writer, with ``rec.best_sad`` for
       the level rule
   * - ``flush``
     - ``gv_flush_if.dst``
     - pipeline flush
   * - ``roi_rd``
     - ``gv_rd_if.client``
     - ROI mask reads
   * - ``hist_rd``
     - ``gv_rd_if.client``
     - motion map history reads (read client ``RD_CLIENT_MMAP``)
   * - ``mmap_wr``
     - ``gv_wr_if.client``
     - motion map writes
   * - ``wake``
     - output
     - one-cycle wake event
   * - ``wake_stream``
     - output ``stream_e``
     - stream of the picture, valid with ``wake``
   * - ``idle``
     - output
     - no picture set up, no motion map beat waiting and no decision request
       pending

The three decision flags map onto ``gv_ime_pa_t`` of the search unit as
``still``, ``moving`` and ``roi``.

Picture sequence
----------------

``pic.ready`` is high when the unit holds no picture. The ``pic`` handshake
captures ``pic.pic`` and ``state_in``. The unit then clears its counters and
histogram, computes the still, motion and cold thresholds, which takes 5
cycles, and builds the level threshold table, which is complete 34 cycles
after the handshake. Decision requests that arrive earlier wait for the
thresholds, and in a picture with history also for the table.

The sequencer pulses ``pic_end`` once for every picture that was set up,
after the picture's last commit, also when the picture was closed early. The
unit then waits 3 cycles for the last commit to pass its pipeline, writes the
map bytes of the MBs after the last committed MB when the picture was closed
early (section Early close), writes its last motion map beat, withdraws the
ROI and history reads still in flight (``flush`` until ``flush_done`` on both
clients), scans the histogram and raises ``state_out_valid``. It holds
``state_out``, ``moving_count`` and ``pic_wake`` stable until
``state_out_ready``, and ``pic.ready`` rises in the cycle after that
handshake. In a picture that ran to its last MB, ``state_out_valid`` rises 78
cycles after the ``pic_end`` pulse when the picture is analysed and 11 cycles
after it otherwise, when ``flush_done`` is high in the first cycle of each
flush. An early close adds one cycle for every MB written after ``pic_end``,
and the waits for the map and ROI rows that these MBs need and for room in
the beat queue.

``state_out`` equals the captured ``state_in`` except for ``noise_floor`` and
``prev_sad_sum``, and the sequencer writes back these two fields. In a picture
that is not analysed both fields are returned unchanged, except for the floor
of an IDR picture (section Noise floor). The history
fields of the stream state (``mmap_hist_valid``, ``mmap_prev_base``) are
returned as captured and are kept by the sequencer.

Decision
--------

At picture setup the thresholds are computed from the captured floor
``F = state_in.noise_floor`` and the stream configuration (gains are unsigned
4.4 numbers, and the shift truncates):

.. code-block:: none

   still_threshold    = ((F * still_gain)  >> 4) + still_offset
   motion_threshold   = ((F * motion_gain) >> 4) + motion_offset
   cold_threshold     = ((F * cold_gain)   >> 4) + cold_offset
   level_threshold[L] = (((256 * L + 128) * level_gain) >> 4) + level_offset

The first three are 21-bit values and the 32 level thresholds (L from 0 to 31)
are 18-bit values, so none of them wraps. Each MB is decided from its
zero-vector SAD S (``pa_sad``) and from Q (``pa_quad_sad``), the largest of
the SADs of its four 8x8 luma quadrants at the zero vector. An MB has history
when its picture has history (section Motion-map history) and the read of its
map row returned no beat with ``data_bad`` set. Lo is the old level of the MB,
bits 7:3 of its byte in the map read.

.. code-block:: none

   scale  = L ? 16 : 13
   Qs     = (Q * scale) >> 2

   with history:     moving = (S  > motion_threshold and S  > level_threshold[Lo])
                           or (Qs > motion_threshold and Qs > level_threshold[Lo])
   without history:  moving = S > cold_threshold or Qs > cold_threshold

   still  = S < still_threshold and not moving

The product is an 18-bit value and Qs a 16-bit value, compared with the
thresholds unsigned. Without history the motion threshold is not used, so an
MB of a picture with ``mmap_enable`` clear is always decided by the cold
threshold. L is set when the last answer taken in the
picture was for MB (``mb_x - 1``, ``mb_y``) and had ``pa_moving`` set. The
unit keeps the ``mb_x``, ``mb_y`` and moving flag of every answer handshake
for this, clears the flag at picture setup and keeps all three at a flush. A
replayed MB always finds L clear, because the last answer taken was for the
MB itself or a later one. The decision does not look at ``unanalysed`` of
the record, so an MB left unanalysed after a failed window read is decided
like any other, and its answer sets L for the MB to its right.

An object edge that covers only a few columns of an MB changes one quadrant
much more than the whole MB, and the noise of a quadrant is a quarter of the
MB's. The scale of 13 keeps the steady coding error of a poor reference at
high QP below the threshold, and the full scale of 16 is used next to a
moving MB, where the rest of an object is likely. A moving MB is never
still, so an MB whose reference keeps a residue of an object that has left
is coded again instead of being skipped in every later picture.

The search pulses ``pa_sad_valid`` with ``pa_sad``, ``pa_quad_sad`` and
``pa_rec`` for one cycle. ``pa_ans_valid`` rises 3 cycles after the pulse at
the earliest and stays high, with stable flags, until the cycle in which
``pa_ans_ready`` is high. It is later when the thresholds, the level table or
the MB's ROI or map row are not yet available. The unit holds one request. A new pulse may only come after the
previous answer was taken or dropped by a flush.

``pa_roi`` is 1 when ``roi_enable`` is 0. Otherwise it is bit ``mb_x mod 8`` of
byte ``mb_x / 8`` of the MB's mask row (LSB first), and 1 for every MB of a
row whose mask read returned a beat with ``data_bad`` set.

A flush pulse drops a request that is waiting for its answer, including one
whose answer is valid but not yet taken. ``pa_ans_valid`` is low in the flush
cycle and in the cycle after it. Flushing does not affect the row buffers,
counters or the motion map.

Row buffers
-----------

The ROI mask and the map history are read in the same way, each by its own
reader. Each row is one read request of whole beats with the buffer index in
the tag, and each reader keeps three row buffers.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Reader
     - Row r, and its size
     - Read in
   * - ROI mask
     - ``roi_base + r * RowBytes``, ``RowBytes = 16 * ceil(mb_cols / 128)``
       (16 bytes up to 128 MB columns, 32 bytes above), one bit per MB
     - analysed pictures with ``roi_enable`` set
   * - map history
     - ``mmap_prev_base + r * Pitch``, ``Pitch`` the MB columns rounded up
       to 16 (at most 10 beats), one byte per MB of which bits 7:3 are kept
     - pictures with history

Both bases must be 16-byte aligned. Rows 0 and 1 are requested from the
second cycle after the ``pic`` handshake. After that, row k is requested once
a decision request for row k - 1 has been seen, or once the early close has
reached row k - 1, so with h the highest such row, rows up to h + 1 are read,
and the buffer of row k is reused for row k + 3. A decision request for row
h - 1, which happens when a replay restarts in the previous row, still finds
its row. A request is presented only while its buffer is free, so room for
every beat is reserved. The buffers are selected by comparing the request
index and the data tag with each buffer number, so a tag past the last buffer
selects none. A beat with ``data_bad`` set marks its whole row: every MB of a
ROI row read with an error is inside the ROI, and every MB of a map row read
with an error has no history.

The rows are looked up twice, for the decision and for the map byte of a
committed MB. The commit interlock of the MB issue keeps both within the
buffers. MB j is prepared only after MB ``j - mb_cols + 1`` has committed, so
when the first decision request for row h + 1 lets the buffer of row h - 1 be
taken for row h + 2, every MB of row h - 1 has committed, and its lookup,
made in the cycle after its commit, is done. The lookup of a committed MB
therefore always finds its row, which the bound checker asserts. This relies
on every MB of an analysed picture being decided before it commits, a filler
included, which the search does.

Commit
------

Only commits of kind ``COMMIT_OK`` of an analysed picture with ``rec.filler``
and ``rec.unanalysed`` clear are counted. Every other commit kind, every
filler MB and every unanalysed MB (an MB of an IDR picture whose window read
failed) is ignored by the statistics. For each counted MB, with
S = ``rec.zero_sad``:

* histogram bin ``min(63, S >> 6)`` is incremented,
* S is added to the 32-bit picture SAD sum,
* the committed MB count is incremented,
* the moving count is incremented when ``rec.moving`` and ``rec.roi`` are
  both set.

When ``wake_threshold`` is nonzero and the moving count reaches it, ``wake``
pulses with ``wake_stream`` 3 cycles after that commit. It pulses at most once
per picture.

Motion map
----------

When ``mmap_enable`` is set in an analysed picture, every MB of the picture
writes exactly one byte: a counted MB (section Commit) and a filler or
unanalysed MB (``COMMIT_OK`` with ``rec.filler`` or ``rec.unanalysed`` set)
when they commit, and every MB after
the last committed MB of a picture closed early after ``pic_end`` (section
Early close). A picture that is not analysed writes no byte.

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - Bits
     - Counted MB
     - Filler or unanalysed MB, MB of an early close
   * - 0
     - ``rec.moving``
     - 0
   * - 1
     - ``rec.roi``
     - the MB's ROI bit, as ``pa_roi`` gives it
   * - 2
     - 1 when ``mb_kind`` is ``MB_P_SKIP``
     - a committed MB as for a counted MB, an MB of an early close 1 in a
       ``PIC_P`` picture and 0 in an IDR picture
   * - 7:3
     - the new level ``Ln`` (section Motion-map history)
     - the old level ``Lo`` when the MB has history, 0 otherwise

The byte of MB (x, r) is at ``mmap_base + r * Pitch + x``. ``mmap_base`` must
be 16-byte aligned. The padding bytes between ``mb_cols`` and ``Pitch`` are
never written and keep their previous content.

The bytes of one group of 16 MB columns of a row form one beat. The beat is
written as a one-beat burst when the byte of the group's last column
(``x mod 16 = 15`` or ``x = mb_cols - 1``) is made, or at the end of the
picture for a group that is still open. Its strobes select the bytes made
for the group. A beat is aligned to 16 bytes, so no burst crosses a 4 KB
boundary.

Beats wait in an 8-entry queue. Commits fill it only when group ends come
faster than the write DMA takes beats for 8 groups in a row, which the commit
rate of the pipeline does not allow. An early close can make bytes faster
than the write DMA takes them while the reconstruction queue writes its
fillers, so it makes a byte only while the queue holds fewer than 6 beats.
The byte and those still in the two stages ahead of the queue push at most
two beats, so no beat is pushed into a full queue. Write responses, including
errors, are not used by the unit because the write DMA reports errors to the
sequencer.

Motion-map history
------------------

A picture has history when ``pic.mmap_hist`` and ``mmap_enable`` are set and
the picture is analysed. The sequencer decides ``mmap_hist`` from the stream
state and gives the base of the map to read as ``mmap_prev_base``, which may
equal ``mmap_base`` (the map updated in place) or not. Without history no map
row is read. The bytes of the map are read by rows (section Row buffers), and
the new level of a counted MB is made from its old level ``Lo``, from
``cur = min(31, S >> 8)`` and from ``B = rec.best_sad``, the SAD of the best
integer vector of its search (S when the search stopped at the zero vector):

.. code-block:: none

   without history, rec.moving set:  Ln = 0
   without history, otherwise:       Ln = cur
   cur <= Lo:                        Ln = cur
   16 * B < explain * S (explained): Ln = Lo
   otherwise:                        Ln = min(cur, Lo + level_step)

When the map is updated in place, the byte of every MB is read before its
new byte is written. The decision of an MB waits for its map row, every MB is
decided before it commits, and an early close waits for the row as well, so
a beat of row r enters the write queue only after the read of row r has
returned all its beats. The bound checker asserts this. A read error on the
map makes no filler MB and is reported by the read DMA, not by this unit.

Early close
-----------

The unit keeps the position after the last ``COMMIT_OK`` commit of the
picture. After ``pic_end`` and the 3 cycles that the last commit takes
through the commit pipeline, it makes the bytes of the MBs from that
position to the end of the picture, in raster order, one MB a cycle while
the MB's ROI row and map row are held and the beat queue has room. It asks for the following rows as it
goes, as the search does. In a picture that ran to its last MB the position
is past the picture and no byte is made.

A picture that the writer never started because the ring had no room
(``STATUS_RING_NO_ROOM``) ends with ``pic_empty`` set beside ``pic_end``.
It writes no map byte, so the map that the stream's state names as its
history stays as it was.

Noise floor
-----------

After ``pic_end`` the histogram is scanned from bin 0 upwards with a running
sum C. With N the committed MB count and P = ``floor_percentile``, the first
bin i at which ``C * 64 >= N * P`` gives the new floor:

.. code-block:: none

   noise_floor = min(64 * (i + 1), floor_max)

The floor is left at its previous value when N is 0 (an empty or closed
picture with no counted MB). ``prev_sad_sum`` is set to the picture SAD sum in
every analysed picture. The clamp to ``floor_max`` keeps an illumination step
from raising the floor so far that every MB of the following pictures is
still.

An IDR picture that is not analysed returns ``floor_max`` as ``noise_floor``.
Its stream has no valid reference (after reset or ``RESET_STATE``) or a
reference of another geometry, so the P picture after it is the first that
is compared with a reference of its geometry, and that picture takes both
thresholds from ``floor_max``. A floor of 0 would flag every MB of it as
moving. The floor measured in that P picture is used from the next P
picture on.

Storage
-------

All state is in flip-flops, and no array exceeds 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Store
     - Size
   * - histogram
     - 64 bins of ``MbAddrW`` (15) bits
   * - ROI row buffers
     - 3 rows of 256 bits, with row number, state and bad flag
   * - map history row buffers
     - 3 rows of 160 levels of 5 bits (800 bits), with row number, state and
       bad flag
   * - level threshold table
     - 32 entries of 18 bits
   * - motion map beat queue
     - 8 beats of 144 bits (data and strobes) and 8 addresses of 32 bits

Synthesis
---------

The figures below are for the slow corner of the ASAP7 library (RVT cells) at
a clock period of 1,667 ps, with 500 ps input and output delays on every port,
as the synthesis step of ``make pnr UNIT=gv_pre`` reports them. The slack is taken from ideal
clocks and fan-out wire loads, before any buffer is inserted.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Result
   * - cells
     - 33,652
   * - registers
     - 7,981
   * - area
     - 4,893 um\ :sup:`2`
   * - worst setup slack
     - +134 ps

The worst path adds the offset of a row to the registered base in the row
reader of the motion-map history (the ROI reader has the same adder), and
the next ones multiply the committed MB count by a half of the floor
percentile for the floor target. Each threshold product is formed from four 8 by 4 bit partial
products of the floor and gain halves in one cycle, summed per floor half in
the next and summed whole in the third, because the picture setup register
that feeds them has a high fan-out. The level threshold of the MB is taken
from the table by its old level, a register, and compared in the cycle before
the answer register, so the decision keeps its latency of 3 cycles. The
explained test of the level rule multiplies S by the 4-bit EXPLAIN in the
cycle after the commit, and the new level is chosen in the next. The floor
target is split into two halves over the percentile, so neither multiply
needs retiming. The row readers, the level table and the histogram start
from the registered picture setup, one cycle after the ``pic`` handshake, to
keep that input off their wide enables and resets. The addresses of row 1 are
added from the registered setup in the cycle of the start, because an add
from the ``pic`` input at the handshake missed the clock behind the input
delay. The walk over the MBs of an early close is marked by a flag register
of its own, which selects the MB coordinates of the ROI and history row
readers, so their lookups start from a flop and not from a decode of the
phase. Each histogram bin has its own incrementer, and the SAD sum adds in its low 20 bits and takes its upper bits plus one from a register,
which lags a change by one cycle. After a carry or a clear the low bits hold
less than one SAD, so the sum cannot carry again in that cycle.

Reset
-----

While ``rst_n`` is low ``pic.ready``, ``pa_ans_valid``, ``state_out_valid``,
``roi_rd.req_valid``, ``hist_rd.req_valid``, ``mmap_wr.req_valid``,
``mmap_wr.wvalid`` and ``wake`` are low. Reset clears the picture, the pending
request, the row buffers' state, the level table count, the counters, the
histogram and the beat queue. A picture set up in the first cycle after reset
is accepted. The ROI, map history and motion map clients of the DMAs must be
reset together with the unit.

Verification
------------

``gv_pre_chk`` is bound to ``gv_pre`` and checks these properties:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Rule
   * - handshakes
     - ``pa_ans``, ROI and history requests, motion map requests and beats
       and the end-of-picture results are stable while valid and not ready
   * - one decision per SAD
     - ``pa_ans_valid`` only with a request pending, at most one answer per
       pulse, no pulse while a request is pending
   * - one byte per MB
     - at ``state_out_valid`` the bytes queued for the picture are
       ``mb_cols * mb_rows`` in an analysed picture with ``mmap_enable`` set
       and 0 otherwise, none of them twice and none a padding byte, and at
       idle every byte queued has been written
   * - history before write
     - when the map is updated in place, every beat of row r enters the
       write queue only after the read of row r returned its last beat
   * - history reads
     - requests only in a picture with history and never while the client
       flushes, one row of ``Pitch / 16`` beats, 16-byte aligned, inside
       ``[mmap_prev_base, mmap_prev_base + mb_rows * Pitch)``, tag below 3 and
       never the tag of a read still outstanding, data tags below 3
   * - rows held
     - a committed MB finds its map row in a picture with history, a filler
       finds its ROI row when ``roi_enable`` is set, and an early close never
       waits on a row whose buffer was taken
   * - wake
     - at most one ``wake`` per picture
   * - left out
     - a commit with ``rec.filler`` or ``rec.unanalysed`` set is never
       counted (``a_left_out``)
   * - histogram
     - at the start of the scan the bins add up to the committed MB count
   * - map bounds
     - every motion map burst is one beat, inside
       ``[mmap_base, mmap_base + mb_rows * Pitch)``
   * - queue
     - no beat is pushed into a full queue
   * - moving not still
     - no answer has both ``pa_still`` and ``pa_moving`` set
   * - first floor
     - an IDR picture that is not analysed returns ``floor_max`` as its
       floor
   * - ROI buffers
     - every ROI request and data beat carries a tag below 3, the number of
       row buffers

The unit testbench (``tb_pre``) drives the search, commit and sequencer sides
and answers the three DMA clients from a memory model. Its scoreboard follows
this document. It covers decisions on random SADs and on SADs equal to a
threshold, quadrant SADs next to the threshold at both scales, gains of 0 and
255, floors over random pictures with several percentiles and the clamp in
two consecutive illumination steps, floors after pictures whose counted MBs
were all still, the floor of IDR pictures without a reference and of IDR
pictures after a change of geometry (with commits of random SADs that must not
be counted), ROI masks with a bad read, motion maps byte for byte at widths of
4 and 160 MBs, replays and early closes, wake at the threshold, and a reset in
mid-picture. For the
history it covers pictures without history, maps updated in place, history
in a buffer of its own, chains of pictures that read the map the previous
picture wrote (in place and alternating), map rows read with an error in one
burst of the row, SADs and quadrant SADs next to the level and cold
thresholds, levels that fall, are held by an explained change, rise in full
and rise by the step, levels of moving and other MBs without history, level
gains, steps and EXPLAIN values at their limits, filler bytes and the bytes
of unanalysed MBs, which are left out of every count, early closes
from the first MB and from mid-picture while the write DMA is slow, and the
history buffer left unchanged. A seed fails unless maps in place, in a buffer
of its own and chained, analysed pictures without history, each outcome of
the level rule, map rows read with an error, filler bytes, the byte of an
unanalysed MB and an early close all occurred in it.
