Reference window cache
======================

The reference window cache (``gv_refwin``) holds the part of the reference
picture that stages S1 and S2 read for the MBs they work on. The reference
picture is the previous reconstruction of the stream, stored at
``ref_base`` with ``recon_stride`` bytes per row, luma first and the
interleaved CbCr plane at ``ref_base + recon_stride * 16 * mb_rows``.

The luma window is a ring of 16 column slots. A slot is 16 pixels wide and 96
rows tall and holds rows ``y0 - 40`` to ``y0 + 55`` of one MB column, where
``y0`` is the top row of the MB row that the column belongs to. MB ``m`` uses
columns ``m - 4`` to ``m + 4`` of its own MB row, which gives plus or minus 64
pixels horizontally. The chroma window has 16 slots alongside, each 8 CbCr
pairs (16 bytes) wide and 48 rows tall, holding chroma rows ``y0/2 - 20`` to
``y0/2 + 27``. Rows and columns outside the coded picture are never fetched
and take no slot space. Reads replicate the nearest sample of the coded
(MB-aligned) picture instead, so a vector may point past every edge and
corner.

The integer search range is plus or minus 61 pixels horizontally and 37
vertically (``SearchRangeX`` and ``SearchRangeY``), so every refined vector
and its six-tap support stays inside columns ``m - 4`` to ``m + 4`` and
inside the 96 rows.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``start``
     - input
     - one-cycle pulse, a new picture or a replay begins
   * - ``start_pic``
     - input ``gv_pic_t``
     - picture, valid with ``start``. Only ``mb_cols``, ``mb_rows``,
       ``ref_base`` and ``recon_stride`` are used
   * - ``start_mb_x``, ``start_mb_y``
     - input
     - first MB of the run, valid with ``start``
   * - ``s1_adv_valid``, ``s1_adv_ready``
     - input, output
     - S1 moves to its next MB
   * - ``s1_bad``
     - output
     - the current S1 MB's window holds data of a failed read
   * - ``s1_win``
     - ``gv_win_rd_if.win``
     - S1 luma reads
   * - ``s2_adv_valid``, ``s2_adv_ready``
     - input, output
     - S2 moves to its next MB and releases its current one
   * - ``s2_release``
     - input
     - one-cycle pulse, S2 releases its current MB without taking another
   * - ``s2_bad``
     - output
     - the current S2 MB's window holds data of a failed read
   * - ``s2_win``
     - ``gv_win_rd_if.win``
     - S2 luma reads
   * - ``s2_cwin``
     - ``gv_win_crd_if.win``
     - S2 chroma reads
   * - ``rd``
     - ``gv_rd_if.client``
     - fill requests to the read DMA

The private types and constants are in the package ``gv_refwin_pkg``, and the
chroma read interface ``gv_win_crd_if`` is placed in the unit's own directory.

Runs and MB order
-----------------

A pulse on ``start`` begins a run at MB (``start_mb_x``, ``start_mb_y``). It
is used for a new picture and for a replay from MB ``m`` alike, and it may
come in any cycle, including while a fill is in flight. Both stages then walk
the MBs in raster order from the start MB to the end of the picture, one
advance handshake per MB. The unit tracks the positions itself, so the
handshakes carry no address.

A stage has no current MB after ``start`` until its first advance. An advance
in cycle ``t`` makes the next MB current from cycle ``t + 1``, and ``s1_bad``
or ``s2_bad`` is valid from the same cycle until the next advance.
``adv_ready`` of a stage is high when every column of its next MB is resident
and the fill is not flushing. ``s2_adv_ready`` in addition requires S1 to have
advanced to that MB, so S2 never passes S1. Both are low in the cycle of
``start`` and for at least two cycles after ``start`` or an advance, while the
next MB's window is worked out.

S2 releases its current MB when it advances or with ``s2_release``. The slots
of an MB stay resident until S2 releases it. S1 releases nothing, so its lead
over S2 is limited by the 16 slots (see Fill). In the middle of a row S1 can
start an MB at most seven MBs after the oldest MB that S2 has not released.

Reads
-----

A read is a 16x4 luma block (``gv_win_rd_if``) or a block of 8 CbCr pairs by
4 rows (``gv_win_crd_if``) at a signed offset (``req_x``, ``req_y``) from the
top-left sample of the stage's current MB. Luma offsets count pixels and
chroma offsets count CbCr pairs and chroma rows. The block is returned with
``rsp_valid`` exactly ``WinReadLatency`` (3) cycles after the handshake.
A stage may present a read in every cycle, and reads are answered in order.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Port
     - ``req_x``
     - ``req_y``
     - ``rsp`` layout
   * - ``s1_win``, ``s2_win``
     - -64 to 64
     - -40 to 52
     - ``rsp_pixels[row][column]``
   * - ``s2_cwin``
     - -32 to 32
     - -20 to 24
     - ``rsp_bytes[row][2 * pair]`` is Cb, ``[2 * pair + 1]`` is Cr

Every sample of the block is read at its clamped position. A luma sample at
picture position (``x``, ``y``) returns the reference sample at
(``min(max(x, 0), 16 * mb_cols - 1)``, ``min(max(y, 0), 16 * mb_rows - 1)``),
and a chroma pair is clamped the same way to ``8 * mb_cols - 1`` pairs and
``8 * mb_rows - 1`` rows. The picture is the coded, MB-aligned one, so the
cropped area, if any, is replicated from the coded samples beyond the crop
edge. Offsets outside the table are not allowed.

The luma store serves one read per cycle, shared by S1 and S2. When both stages
present a read in the same cycle, the stage that was not served last goes
first, so each stage waits at most one cycle per read. ``req_ready`` is also
low while the stage has no current MB, while the fill is flushing and in the
cycle of ``start``. The luma ``req_ready`` of each stage depends
combinationally on ``req_valid`` of the other stage and on ``start``, so
neither stage may derive its ``req_valid`` from its ``req_ready``. The chroma
store is read by S2 alone and never stalls a read of a current MB.

A stage may withdraw a waiting read in the cycle of a pipeline flush (a slice
cap or I_PCM replay, or an abort), because it drops its current MB then. The
window serves only reads that are taken, so a withdrawn read leaves no state
behind. The requesting stage's checker holds the rule that a read is kept
until it is taken outside a flush.

Storage and banking
-------------------

Each store is split into four row banks (row modulo 4) and two column banks
(slot parity), eight ``gv_ram_1r1w`` instances of 128-bit words. A word is one
row of one slot. A block at any offset touches at most two adjacent slots,
which have different parities, and at most four consecutive rows, which lie
in different row banks, so every block is read in one cycle. Clamped rows are
repeats of one of those rows and need no extra read. The selected words are
then shifted and clamped sample by sample.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Store
     - Banks
     - Words per bank
     - Address
   * - Luma
     - 8 of 128 bits
     - 192
     - ``(slot / 2) * 24 + row / 4``
   * - Chroma
     - 8 of 128 bits
     - 96
     - ``(slot / 2) * 12 + row / 4``

The row is counted from the top of the slot, and the slot top is a multiple
of four picture rows, so the bank of a row is the same in the picture and in
the slot. Fill writes use the write ports of the same RAMs, so a fill never
delays a read.

A read takes three cycles. In the handshake cycle the offsets are clamped and
the bank addresses are formed, and they are registered. The banks are read in
the next cycle, and in the third the words are shifted, clamped and
registered as the response. The address register keeps the clamps and the
slot and row sums off the path into the RAM macros. A fill write to a word
that a registered read address names in the same cycle is not a hazard,
because a slot is refilled only after both stages have released it.

In layout each luma bank (192 words) is four ``fakeregfile_128x64`` macros and
each chroma bank (96 words) two.

Fill
----

The columns of a run are numbered in fetch order: column ``max(start_mb_x -
4, 0)`` of the start MB row is number 0, and the numbering runs on through
every column of the following MB rows. Column number ``n`` is placed in slot
``n mod 16``. An MB's window is at most nine consecutive numbers, and the
first columns of the next MB row follow the last column of the current row,
so they are fetched while the current row finishes.

The fill issues one request group at a time, of up to four columns of one MB
row (fewer at the right edge). A group is one luma request of ``rows`` rows of
up to 4 beats and one chroma request of the same width, with ``rows`` cut to
the rows inside the picture (96 and 48 rows away from the picture edges). A
group is issued when all of these hold:

* every column of the group fits in the slots that no unreleased MB needs,
  that is, the group's last number is below the first window column of the
  oldest MB that S2 has not released, plus 16,
* the descriptor queue has room for both requests (eight entries),
* the run is not flushing.

Because a slot is reserved before its request is issued, every beat has room
when it arrives. The slot tags (MB row, MB column, resident, bad) are written
when the luma request is issued, and a column becomes resident when the last
beat of its chroma request has arrived. Beats arrive in request order, and a
descriptor queue gives the slot, the width and the first slot row of each
request.

The address of a request is ``ref_base + row * recon_stride + 16 * column``,
where ``row`` is the first picture row fetched for luma and ``16 * mb_rows``
plus the first chroma row for chroma. The multiply takes six 2-bit parts of
the row index and sums them in pairs and then whole, with a register stage
after each step, so a request is presented six cycles after the group starts. The request tag
holds the chroma flag in bit 7 and the first slot in bits 3 to 0.

The fill's client reaches the read DMA through the reconstruction queue,
which copies the reference over the same client after an early close of a P
or skip-only picture. The queue then holds a new fill request back until
every read that the DMA has taken from the window has returned its last
beat, and presents none while it copies. It never flushes the client, so
every fill request that the DMA takes returns all of its beats (source, row
and reconstruction buffers document, section Reference copy).

At a read latency of 150 cycles a group in the middle of a picture (576 beats,
144 bursts) takes about 1,100 cycles, and the window sustains about 270 cycles
per MB with fast stages. S1 starts MB ``m`` as soon as column ``m + 4`` is
resident.

Read errors
-----------

A beat with ``data_bad`` marks its slot bad until the slot is refilled. When a
stage advances, its ``bad`` output is the OR of the bad marks of the slots in
the new MB's window. The marks are sampled in the same cycle as the residency
check, so a bad last beat is never missed. The issue unit codes such MBs as
fillers, or in an IDR picture leaves them out of pre-analysis. The read DMA
marks the failing beat and every later beat of its burst, which covers up
to four columns of one row, so the columns to the right of the failed one
in its burst are marked too.

Restart and reset
-----------------

``start`` clears the slot tags, the descriptor queue, the request builder and
both stage positions. The fill then raises ``rd.flush`` and keeps it high
until ``rd.flush_done``, which discards every beat of the previous run, and
then fetches from the first column of the new run. Beats that arrive in the
cycle of ``start`` are dropped. Reads accepted before ``start`` are still
answered, with undefined data.

While ``rst_n`` is low the unit presents no request and accepts no read or
advance. After reset the unit stays idle, with every ``ready`` low, until the
first ``start``, which flushes the read DMA client like any other.

Checks
------

The bound checker ``gv_refwin_chk`` asserts that:

* every read is served from resident slots whose tags match the MB row and
  the columns of the read,
* no slot is refilled while an unreleased MB's window holds it,
* the number of columns issued and not yet released never exceeds 16, and the
  descriptor queue never overflows,
* the window's own fill requests and the advances hold their payload stable
  while they wait, and the chroma read and the S2 read do as well,
* every read is answered exactly ``WinReadLatency`` cycles after it was
  accepted.

Verification
------------

The testbench ``tb_refwin`` runs the unit behind the read DMA and the
behavioral AXI memory, with read latencies of 1 to 150 cycles, read gaps and
address backpressure. It walks S1 and S2 through each picture in raster order,
with S2 lagging S1 by zero to three MBs, and issues reads at random offsets
over the whole range in the table above, with extra weight on the extremes.
Every block is compared with a block that the testbench computes from the
picture with edge replication. The runs are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Content
   * - 4x4 MBs
     - a whole 64x64 picture
   * - 20x3 MBs
     - a persistent SLVERR on one luma or chroma beat. MBs whose window
       holds the beat must be reported bad, and MBs not reported bad must
       read exact data
   * - 6x3 MBs
     - a replay from up to three MBs back, started in mid-row
   * - 8x3 then 4x3 MBs
     - a reset in mid-fill, then a new picture of another size
   * - 6x3 then 5x3 MBs, twice
     - a reset while reads of both stages are in flight, then ``start`` of a
       new picture in the first cycle out of reset
   * - 160x2 MBs
     - a 2560-pixel-wide picture
   * - 160x5 MBs
     - throughput at a fixed 150-cycle latency without gaps

The 4x4 and 160x2 runs hold each MB in both stages for over 1,000 cycles, so
the fill reaches the slot limit and the refill rule is exercised. In every
cycle with ``rst_n`` low, the first one included, the testbench checks that
both advance readies, the three read readies and response valids, the fill
request and flush, and the read DMA's ready, data valid, ARVALID and RREADY
are low. The test
list also runs the testbench once from a random initial state of
``gv_refwin``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measurement
     - Result
   * - cycles per MB, 2560x80 picture, 150-cycle read latency
     - 272
