Pre-analysis
============

Pre-analysis (``gv_pre``) classifies every MB of an analysed picture as still,
moving or neither from its zero-vector SAD, supplies the MB's region-of-interest
(ROI) bit, writes the motion map and collects the statistics that the next
picture of the same stream uses. The decision is taken in S1, while the
integer motion search waits for it. Everything else is counted when the MB
commits, from the values carried in the MB record, so an MB that is replayed
after a slice cap or an I_PCM fallback is counted once.

A picture is analysed when it is a P picture (``PIC_P``), or an IDR picture
(``PIC_IDR``) whose stream state has ``ref_valid`` set when the picture is set
up. In any other picture the unit answers no decision request, counts nothing
and writes no motion map.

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
     - picture setup, ``gv_pic_t`` with the stream configuration
   * - ``state_in``
     - input ``gv_stream_state_t``
     - state of the picture's stream, sampled with the ``pic`` handshake
   * - ``pic_end``
     - input
     - one-cycle pulse, the picture has no further commit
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
     - commit broadcast from the bitstream writer
   * - ``flush``
     - ``gv_flush_if.dst``
     - pipeline flush
   * - ``roi_rd``
     - ``gv_rd_if.client``
     - ROI mask reads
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
     - no picture set up, no motion map beat waiting and no ROI read in flight

The three decision flags map onto ``gv_ime_pa_t`` of the search unit as
``still``, ``moving`` and ``roi``.

Picture sequence
----------------

``pic.ready`` is high when the unit holds no picture. The ``pic`` handshake
captures ``pic.pic`` and ``state_in``. The unit then clears its counters and
histogram and computes both thresholds, which takes 5 cycles. Decision
requests that arrive earlier wait for the thresholds.

The sequencer pulses ``pic_end`` once for every picture that was set up,
after the picture's last commit, also when the picture was closed early. The
unit then writes its last motion map beat, withdraws the ROI reads still in
flight (``roi_rd.flush`` until ``flush_done``), scans the histogram and raises
``state_out_valid``. It holds ``state_out``, ``moving_count`` and ``pic_wake``
stable until ``state_out_ready``, and ``pic.ready`` rises in the cycle after
that handshake. ``state_out_valid`` rises 74 cycles after the ``pic_end``
pulse in an analysed picture and 6 cycles after it in any other, when
``roi_rd.flush_done`` is high in the first cycle of the ROI flush.

``state_out`` equals the captured ``state_in`` except for ``noise_floor`` and
``prev_sad_sum``, and the sequencer writes back these two fields. In a picture
that is not analysed both fields are returned unchanged, except for the floor
of an IDR picture without a valid reference (section Noise floor).

Decision
--------

At picture setup the thresholds are computed from the captured floor
``F = state_in.noise_floor`` and the stream configuration (gains are unsigned
4.4 numbers, and the shift truncates):

.. code-block:: none

   still_threshold  = ((F * still_gain)  >> 4) + still_offset
   motion_threshold = ((F * motion_gain) >> 4) + motion_offset

Both thresholds are 21-bit values, so they never wrap. Each MB is decided
from its zero-vector SAD S (``pa_sad``) and from Q (``pa_quad_sad``), the
largest of the SADs of its four 8x8 luma quadrants at the zero vector:

.. code-block:: none

   scale  = L ? 16 : 13
   moving = S > motion_threshold  or  ((Q * scale) >> 2) > motion_threshold
   still  = S < still_threshold   and not moving

The product is an 18-bit value and the shifted term a 16-bit value, compared
with the threshold unsigned. L is set when the last answer taken in the
picture was for MB (``mb_x - 1``, ``mb_y``) and had ``pa_moving`` set. The
unit keeps the ``mb_x``, ``mb_y`` and moving flag of every answer handshake
for this, clears the flag at picture setup and keeps all three at a flush. A
replayed MB always finds L clear, because the last answer taken was for the
MB itself or a later one.

An object edge that covers only a few columns of an MB changes one quadrant
much more than the whole MB, and the noise of a quadrant is a quarter of the
MB's. The scale of 13 keeps the steady coding error of a poor reference at
high QP below the threshold, and the full scale of 16 is used next to a
moving MB, where the rest of an object is likely. A moving MB is never
still, so an MB whose reference keeps a residue of an object that has left
is coded again instead of being skipped in every later picture.

The search pulses ``pa_sad_valid`` with ``pa_sad``, ``pa_quad_sad`` and
``pa_rec`` for one cycle. ``pa_ans_valid`` rises 3 cycles after the pulse at the earliest and
stays high, with stable flags, until the cycle in which ``pa_ans_ready`` is
high. It is later when the thresholds or the MB's ROI row are not yet
available. The unit holds one request. A new pulse may only come after the
previous answer was taken or dropped by a flush.

``pa_roi`` is 1 when ``roi_enable`` is 0. Otherwise it is bit ``mb_x mod 8`` of
byte ``mb_x / 8`` of the MB's mask row (LSB first), and 1 for every MB of a
row whose mask read returned a beat with ``data_bad`` set.

A flush pulse drops a request that is waiting for its answer, including one
whose answer is valid but not yet taken. ``pa_ans_valid`` is low in the flush
cycle and in the cycle after it. Flushing does not affect ROI rows, counters
or the motion map.

ROI mask
--------

The mask has one bit per MB. MB row r starts at byte address
``roi_base + r * RowBytes``, where ``RowBytes = 16 * ceil(mb_cols / 128)``
(16 bytes up to 128 MB columns, 32 bytes above). ``roi_base`` must be 16-byte
aligned. Each row is one read request of ``RowBytes / 16`` beats, one row, with
the buffer index in the tag.

Three row buffers are kept. Rows 0 and 1 are requested from the second cycle
after the ``pic`` handshake. After that,
row k is requested once a decision request for row k - 1 has been seen, so
with h the highest row requested for a decision so far, rows up to h + 1 are
read, and the buffer of row k is reused for row k + 3. A decision request for
row h - 1, which happens when a replay restarts in the previous row, still
finds its row. The commit interlock of the sequencer keeps every replay within
one row of the search position, so a request for an older row never occurs.
A request is presented only while its buffer is free, so room for every beat
is reserved. The buffers are selected by comparing the request index and the
data tag with each buffer number, so an index past the last buffer selects
none and never reads beyond the buffer arrays.

Commit
------

Only commits of kind ``COMMIT_OK`` of an analysed picture with ``rec.filler``
clear are counted. Every other commit kind and every filler MB is ignored by
the statistics. For each counted MB, with S = ``rec.zero_sad``:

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

When ``mmap_enable`` is set, every counted MB writes one byte:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Value
   * - 0
     - ``rec.moving``
   * - 1
     - ``rec.roi``
   * - 2
     - 1 when ``mb_kind`` is ``MB_P_SKIP``
   * - 7:3
     - ``min(31, S >> 8)``

The byte of MB (x, r) is at ``mmap_base + r * Pitch + x``, where ``Pitch`` is
``mb_cols`` rounded up to a multiple of 16. ``mmap_base`` must be 16-byte
aligned. Bytes of MBs that are not counted (fillers, MBs of a closed picture
that never commit, MBs of pictures that are not analysed) and the padding
bytes between ``mb_cols`` and ``Pitch`` are never written and keep their
previous content.

The bytes of one group of 16 MB columns of a row form one beat. The beat is
written as a one-beat burst when the commit of the group's last column
(``x mod 16 = 15`` or ``x = mb_cols - 1``, filler or not) is seen, or at
``pic_end`` for a group that is still open. Its strobes select the bytes of the
counted MBs, and a beat without any strobe is not written. A beat is aligned
to 16 bytes, so no burst crosses a 4 KB boundary.

Beats wait in an 8-entry queue. The queue fills only when commits of group
ends come faster than the write DMA takes beats for 8 groups in a row, which
the commit rate of the pipeline does not allow. Write responses, including
errors, are not used by the unit because the write DMA reports errors to the
sequencer.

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

An IDR picture whose captured state has ``ref_valid`` clear is not analysed,
and it returns ``floor_max`` as ``noise_floor``. The first P picture of a
stream, after reset or ``RESET_STATE``, therefore takes both thresholds from
``floor_max``. No picture of the stream has been compared with a reference
yet, and a floor of 0 would flag every MB of that picture as moving. The
floor measured in that P picture is used from the second P picture on.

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
   * - motion map beat queue
     - 8 beats of 144 bits (data and strobes) and 8 addresses of 32 bits

Synthesis
---------

The figures below are for the slow corner of the ASAP7 library (RVT cells) at
a clock period of 1,667 ps, with 500 ps input and output delays on every port,
as ``make synth SYNTH_TOP=gv_pre`` reports them. The slack is taken from ideal
clocks and fan-out wire loads, before any buffer is inserted.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Result
   * - cells
     - 18,153
   * - registers
     - 4,577
   * - area
     - 2,647 um\ :sup:`2`
   * - worst setup slack
     - +90 ps

Each threshold product is formed from four 8 by 4 bit partial products of the
floor and gain halves in one cycle, summed per floor half in the next and
summed whole in the third, because the picture setup register that feeds them
has a high fan-out. The floor target is split into two halves over the
percentile, so neither multiply needs retiming. The ROI reader and the
histogram start from the registered picture setup, one cycle after the
``pic`` handshake, to keep that input off their wide enables and resets. The
mask address of row 1 is added from the registered setup in the cycle of the
start, because an add from the ``pic`` input at the handshake missed the
clock behind the input delay. Each histogram bin has its own incrementer, and the SAD
sum adds in its low 20 bits and takes its upper bits plus one from a register,
which lags a change by one cycle. After a carry or a clear the low bits hold
less than one SAD, so the sum cannot carry again in that cycle.

Reset
-----

While ``rst_n`` is low ``pic.ready``, ``pa_ans_valid``, ``state_out_valid``,
``roi_rd.req_valid``, ``mmap_wr.req_valid``, ``mmap_wr.wvalid`` and ``wake``
are low. Reset clears the picture, the pending request, the row buffers'
state, the counters, the histogram and the beat queue. A picture set up in the
first cycle after reset is accepted. The ROI and motion map clients of the
DMAs must be reset together with the unit.

Verification
------------

``gv_pre_chk`` is bound to ``gv_pre`` and checks these properties:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Rule
   * - handshakes
     - ``pa_ans``, ROI requests, motion map requests and beats and the
       end-of-picture results are stable while valid and not ready
   * - one decision per SAD
     - ``pa_ans_valid`` only with a request pending, at most one answer per
       pulse, no pulse while a request is pending
   * - one byte per MB
     - at ``state_out_valid`` the strobes queued for the picture equal the
       counted MBs when ``mmap_enable`` is set, and are zero otherwise
   * - wake
     - at most one ``wake`` per picture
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
     - an IDR picture without ``ref_valid`` returns ``floor_max`` as its
       floor
   * - ROI buffers
     - every ROI request and data beat carries a tag below 3, the number of
       row buffers

The unit testbench (``tb_pre``) drives the search, commit and sequencer sides
and answers both DMA clients from a memory model. Its scoreboard follows this
document. It covers decisions on random SADs and on SADs equal to a threshold,
quadrant SADs next to the threshold at both scales,
gains of 0 and 255, floors over random pictures with several percentiles and
the clamp in two consecutive illumination steps, floors after pictures whose
counted MBs were all still, the floor of IDR pictures without a reference,
ROI masks with a bad read,
motion maps byte for byte at widths of 4 and 160 MBs, replays and early
closes, wake at the threshold, and a reset in mid-picture.
