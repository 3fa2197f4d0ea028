Deblocking filter
=================

The deblocking filter (``gv_dbf``) runs after commit. It receives the
committed MBs of a picture in raster order, each as a record and a buffer of
unfiltered reconstructed samples, applies the loop filter of H.264 clause 8.7
for 4:2:0 frames, and writes every final sample once to the reconstruction
buffer through a write DMA client. The filter keeps its own edge row (intra
flag, motion vector, nonzero flags of the bottom 4x4 blocks and QP of the MB
above, per MB column), because the shared neighbor store already describes
the current MB by the time the filter reaches its top edge.

The unit works on one MB at a time. It loads the MB into a tile of registers
that also holds the filtered left MB and the four luma rows and two chroma
rows above the MB, filters every edge of the MB at one line of samples per
cycle, and then writes the samples that have become final. A sample is final
once no later MB of the picture can modify it. The filtered rows of an MB row
that the next MB row still reads or modifies are kept in line buffers.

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
   * - ``pic``
     - ``gv_pic_if.dst``
     - picture setup, accepted while no picture is open
   * - ``mb``
     - ``gv_dbf_in_if.dst``
     - MB records and the sample read port
   * - ``wr``
     - ``gv_wr_if.client``
     - reconstruction writes
   * - ``pic_done``
     - output
     - one-cycle pulse when the picture is complete
   * - ``pic_err``
     - output
     - valid with ``pic_done``, set when any write of the picture returned an
       error
   * - ``idle``
     - output
     - no picture open and no write outstanding

Picture setup
-------------

``pic.ready`` is high when no picture is open. The handshake opens a picture
and captures these fields of ``gv_pic_t``. Every other field is ignored.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Use
   * - ``recon_base``
     - luma base address L, 16-byte aligned
   * - ``recon_stride``
     - row pitch S in bytes, a multiple of 16, at least 16 times
       ``mb_cols``
   * - ``mb_cols``
     - picture width W in MBs, 4 to 160
   * - ``mb_rows``
     - picture height H in MBs, 2 to 128

The unit takes H as one more than the low seven bits of ``mb_rows`` - 1, the
same bits from which it derives the last MB row. The chroma base is
C = L + S x 16H. Luma sample (x, y) of the coded picture is
at L + y S + x. Chroma is interleaved, so Cb sample (x, y) is at
C + y S + 2x and Cr sample (x, y) at C + y S + 2x + 1. The unit computes C
with shifts and adds in the first cycles after setup, and it accepts no MB
before C is ready.

MB input
--------

``gv_dbf_in_if`` carries one record per MB (``gv_dbf_mb_t`` in ``gv_dbf_pkg``)
and a read port into the producer's buffer of the MB's unfiltered samples.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Signal
     - Width
     - Description
   * - ``valid``
     - 1
     - record valid, and the sample buffer holds this MB
   * - ``ready``
     - 1
     - record consumed and sample buffer released
   * - ``rec``
     - ``gv_dbf_mb_t``
     - record
   * - ``pix_re``
     - 1
     - sample read enable, from the unit
   * - ``pix_row``
     - 5
     - row to read, from the unit
   * - ``pix_data``
     - 128
     - row read, to the unit, one cycle after ``pix_re``

.. list-table:: Record ``gv_dbf_mb_t``
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Width
     - Description
   * - ``mb_x``
     - 8
     - MB column
   * - ``mb_y``
     - 7
     - MB row
   * - ``left_avail``
     - 1
     - the left MB edge is filtered (``mb_x`` is not 0)
   * - ``top_avail``
     - 1
     - the top MB edge is filtered (``mb_y`` is not 0)
   * - ``intra``
     - 1
     - I16x16, I4x4 or I_PCM
   * - ``pcm``
     - 1
     - I_PCM (``qp`` must then be 0)
   * - ``qp``
     - 6
     - QPY used for deblocking (qPp of clause 8.7.2.2)
   * - ``nz``
     - 16
     - bit 4 by + bx is set when the 4x4 luma block in block row by and
       block column bx contains nonzero transform coefficients
   * - ``mv_x``
     - 12
     - horizontal motion vector, quarter samples, two's complement
   * - ``mv_y``
     - 12
     - vertical motion vector, quarter samples, two's complement

The producer folds into ``qp`` the rules that do not belong to the filter:
I_PCM uses 0, and an MB without coded residual other than I16x16 uses the
predicted QP. The ``nz`` flags include the Intra16x16 DC contribution as the
producer computes it. The motion vector of an intra MB is ignored.
``left_avail`` and ``top_avail`` are set exactly when the neighbour is inside
the picture, because every stream uses ``disable_deblocking_filter_idc`` 0.

The records of a picture must arrive in raster order, exactly W x H of them.
``valid`` and ``rec`` are held while ``ready`` is low. While ``valid`` is high
the unit reads the 24 rows of the sample buffer, one row per cycle in
ascending order, and it samples ``pix_data`` in the cycle after each
``pix_re``. The producer must return the row addressed in the previous cycle
(a read latency of exactly one cycle). ``ready`` is high in the cycle in which
row 23 is sampled, and the buffer can be reused after that cycle.

.. list-table:: Sample buffer rows
   :header-rows: 1
   :widths: 18 82

   * - ``pix_row``
     - ``pix_data`` byte k (k = 0 to 15)
   * - 0 to 15
     - luma sample x = k of MB row ``pix_row``
   * - 16 to 23
     - chroma row ``pix_row`` - 16, Cb sample k/2 for even k and Cr sample
       (k-1)/2 for odd k

Filtering
---------

The output equals the deblocked picture of H.264 clause 8.7 with
``disable_deblocking_filter_idc`` 0, FilterOffsetA and FilterOffsetB 0,
``chroma_qp_index_offset`` 0, a bit depth of 8 and ChromaArrayType 1. Picture
edges are not filtered. Each MB is filtered in the standard's order: luma
vertical edges left to right, luma horizontal edges top to bottom, then the
same for Cb and for Cr.

The boundary strength of an edge segment between the 4x4 blocks that contain
p0 and q0 is:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - bS
     - Condition, first match
   * - 4
     - MB edge, and either MB is intra
   * - 3
     - internal edge of an intra MB
   * - 2
     - either block has its ``nz`` flag set
   * - 1
     - MB edge, and the motion vectors of the two MBs differ by 4 or more in
       either component
   * - 0
     - otherwise

Every MB has one motion vector and every inter MB uses the same reference
picture, so internal edges of an inter MB never get bS 1. A chroma edge
segment takes the bS of the luma segment at twice its coordinates, so chroma
edge 0 uses luma edge 0, chroma edge 4 uses luma edge 8, and chroma line i of
an edge uses the luma 4x4 block at line 2i. The QP of the MB above is read
from the edge row, and that of the MB to the left from a register, so an MB
edge averages the QPs of the two MBs as clause 8.7.2.2 requires.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Phase
     - Work
   * - setup
     - boundary strengths and the six average QPs of the MB, edge row read
   * - load
     - 24 sample rows, 4 luma and 2 chroma line buffer words, one per cycle
   * - filter
     - 192 lines (128 luma, 32 Cb, 32 Cr), one per cycle, through five
       registered stages: line select, sample differences and table lookup,
       filter decisions and sums, clipping and selection, write back
   * - output
     - the final rows (one write burst per row), line buffer and edge row
       updates, each row through a one-row output stage

A line is written back five cycles after it is selected. Lines of a later
edge never read samples that an earlier line still holds in the pipeline,
because the shortest distance between dependent lines in the schedule is 13
cycles. The luma lines run edge by edge (vertical edges 0, 4, 8 and 12, then
horizontal edges 0, 4, 8 and 12), 16 lines per edge from top to bottom or left
to right. Cb and then Cr follow with 8 lines per edge. An MB takes 256 cycles
on average, and at most 291 cycles without write backpressure, against a
budget of 400.

The output stage registers each row taken from the tile, with its write
address or line buffer word, and offers it to the write queue or writes it to
the line buffer in the next cycle. The stage keeps the tile's row multiplexer
out of the paths into the line buffer RAMs and the queues. The next row is
taken in the cycle in which the stage empties, so the stage costs no cycles
beyond the final one of the picture. A line buffer row is only taken while the
stage holds no write. The write queue reports its room from its counts rather
than from the ready outputs of its FIFOs, which carry the reset input, so the
reset stays off the stage's 128 enables.

Addresses are added in 16-bit halves, to keep every add inside one cycle. The
carry out of the low half of a row address enters the high half one row later,
and the address is completed as it enters the output stage. The addresses of
the next MB row are summed in two cycles while the current row runs, and the
chroma base carries between setup steps in the same way. The sums are correct
only two cycles after the row addresses change, which holds because a new MB
row starts at least one MB after the previous one. The bound checker asserts
that the sums equal the row addresses plus 13, 16, 7 and 8 strides whenever a
new MB row starts.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``gv_dbf``
     - MB sequencing, the output segment order, the line schedule and the
       left neighbour registers
   * - ``gv_dbf_geom``
     - picture geometry, chroma base and the row addresses, with
       ``gv_dbf_addr_add`` for the next MB row
   * - ``gv_dbf_bs``
     - boundary strengths and average QPs
   * - ``gv_dbf_tile``
     - the sample tile with its line and row multiplexers
   * - ``gv_dbf_edge``
     - the five-stage edge filter
   * - ``gv_dbf_lines``
     - the luma and chroma line buffers and the edge row, with their read
       and write ports
   * - ``gv_dbf_out``
     - output segment addresses, the output stage and the write queue
       (``gv_dbf_wrq``)

Line buffers
------------

Two line buffers, each a ``gv_ram_sp`` instance, hold the bottom rows of the
MB row above in filtered form. The luma buffer has 640 words of 128 bits
(word 4x + r holds row 12 + r of MB column x), and the chroma buffer 320 words
of 128 bits (word 2x + r holds interleaved chroma row 6 + r of MB column x).
The edge row is a third ``gv_ram_sp`` of 160 words. In layout the luma buffer
is three ``fakeram_256x128`` macros, the chroma buffer two, and the edge row
one ``fakeram_256x64``. A line buffer word must be taken in the cycle after
its read, because the one-port macro gives no defined output after a write.

MB (x, y) reads word x of each buffer in its load phase when y is not 0. Its
output phase writes the rows of MB (x-1, y), which its own left edge was the
last to modify. In the last MB column it also writes the rows of MB (x, y).
The edge row entry x is rewritten with the current MB's data in the output
phase. RAM contents are not reset, because the first MB row reads none of
them.

Writes
------

Every write is a one-beat burst (``req.beats`` 1) with every strobe set, at a
16-byte aligned address, so it never crosses a 4 KB boundary. Each beat holds
16 luma samples, or 8 interleaved Cb and Cr pairs, of one row of one MB. The
data beat is offered together with its request. In the output phase of MB
(x, y) the unit writes these rows, in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Step
     - Condition
     - Rows
   * - 1
     - y > 0
     - luma rows 13, 14 and 15, then chroma row 7, of MB (x, y-1)
   * - 2
     - x > 0
     - luma rows 0 to 12, then chroma rows 0 to 6, of MB (x-1, y). When
       y = H-1, luma rows 0 to 15 and chroma rows 0 to 7
   * - 3
     - x = W-1
     - as step 2, for MB (x, y)

Luma row r of MB (x, y) is at L + (16y + r) S + 16x, and chroma row r at
C + (8y + r) S + 16x. A sample is final, and is written, at these points:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Samples of MB (x, y)
     - Written after
   * - luma rows 0 to 12, chroma rows 0 to 6
     - MB (x+1, y), or MB (x, y) itself when x = W-1
   * - luma rows 13 to 15, chroma row 7
     - MB (x, y+1), or as the rows above when y = H-1

The picture's writes total 384 W H bytes. ``pic_done`` is pulsed once the
last MB's output phase has finished and every write response of the picture
has returned. ``pic_err`` reports a ``berr`` on any of them. The picture is
closed in the same cycle, so ``pic.ready`` is high from the cycle of
``pic_done`` on.

Reset
-----

Reset clears the picture state, the MB sequencer, the filter pipeline, the
write request and data queues, the output stage and the outstanding write
count. ``pic.ready``, ``mb.ready``, ``mb.pix_re``, ``wr.req_valid``,
``wr.wvalid``, ``pic_done`` and ``pic_err`` are gated with ``rst_n``, so they
are low from the first cycle of reset, before the registers clear at the first
clock edge. A reset in
mid-picture abandons the picture without ``pic_done``, and the next picture
setup after reset starts clean. The write DMA must be reset together with the
unit, because a reset drops the data of accepted bursts.

Checks
------

The bound checker ``gv_dbf_chk`` asserts:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - handshakes
     - ``pic``, ``mb`` and ``wr`` request and data are stable while valid is
       high and ready is low. ``pix_re`` is high only while ``mb.valid`` is
       high
   * - record order
     - the record position is the next raster position of the open picture,
       the availability flags match it, and ``pcm`` implies ``qp`` 0
   * - write range
     - every write address A satisfies L <= A and A + 16 <= L + 24 H S
       (the coded height of 16H luma rows and 8H chroma rows)
   * - bursts
     - every burst is one 16-byte aligned beat with all strobes, inside one
       4 KB page
   * - coverage
     - the bytes written in a picture total 384 W H
   * - budget
     - an MB takes at most 400 cycles from its start to the end of its
       output phase, not counting cycles in which the output stage holds a
       row that the write queue cannot take
   * - completion
     - ``pic_done`` comes with no write outstanding
   * - next row
     - when a new MB row starts, the summed addresses of the next row equal
       the current row addresses plus 13 and 16 strides (luma) and 7 and 8
       strides (chroma)
