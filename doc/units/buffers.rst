Source, row and reconstruction buffers
======================================

Three buffers sit between the pipeline stages and memory. The source buffer
(``gv_srcbuf``) fetches the source of each MB ahead of S1 and holds it until
S3 is done with it. The intra row buffer (``gv_rowbuf``) keeps the
unfiltered bottom rows of the committed MB row above for intra prediction.
The reconstruction queue (``gv_recq``) collects the reconstructed MBs of S3,
keeps them until the writer commits them, then writes their bottom rows to
the row buffer and hands them to the deblocking filter in order.

Source buffer
-------------

The buffer is a ring of ``Slots`` (16) MB slots, reused in order. A slot
holds 24 rows of 16 bytes: rows 0 to 15 are luma and rows 16 to 23 the
interleaved CbCr rows of the MB. An MB takes a slot when its fetch is
requested and gives it back when S3 releases it. In between it passes
through these states, each boundary being a pointer into the ring:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - requested
     - slot reserved, data on its way from the read DMA
   * - complete
     - every row written, the MB can be taken by S1
   * - S1
     - taken by S1 (``ime_take``), and the newest such MB is the S1 MB
   * - S2
     - taken by S2 (``fme_take``), and the newest such MB is the S2 MB
   * - released
     - released by S3 (``s3_release``), slot free

``src_next_ready`` is high when the next MB in order for S1 is complete and
no MB taken by S1 and not released has its address. S1 takes the MBs in
raster order from the start of the run, S2 takes them in the same order, and
S3 releases them in that order.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - clock, synchronous reset active low
   * - ``run_start``
     - input
     - one-cycle pulse, a run starts at ``run_mb_addr``
   * - ``run_pic``
     - input ``gv_pic_t``
     - picture of the run, valid with ``run_start``. ``src_luma``,
       ``src_chroma``, ``src_stride``, ``mb_cols``, ``mb_rows``,
       ``crop_right`` and ``crop_bottom`` are used
   * - ``run_mb_addr``
     - input
     - first MB of the run
   * - ``flush``
     - ``gv_flush_if.dst``
     - drops every MB and every read in flight
   * - ``rd``
     - ``gv_rd_if.client``
     - read DMA source client
   * - ``src_next_ready``
     - output
     - the next MB in order for S1 is complete
   * - ``bad``
     - output
     - valid with ``src_next_ready``: a beat of that MB came back with
       ``data_bad``
   * - ``ime_take``
     - input
     - the next MB becomes the S1 MB
   * - ``ime_src``
     - ``gv_src_rd_if.buffer``
     - four luma rows of the S1 MB
   * - ``fme_take``
     - input
     - the next MB becomes the S2 MB
   * - ``fme_src``
     - ``gv_src_rd_if.buffer``
     - four luma rows of the S2 MB
   * - ``intra_rd``, ``s3_rd``
     - ``gv_srcbuf_rd_if.buffer``
     - one row of any MB taken by S1 and not released, by address
   * - ``s3_release``, ``s3_release_mb_addr``
     - input
     - S3 is done with the oldest held MB, which has this address
   * - ``idle``
     - output
     - no flush, fetch, request or write in progress and no MB held that S1
       has taken

Fetch
~~~~~

At ``run_start`` the buffer latches the picture, drops every MB that S1 has
not taken, and flushes its read DMA client, which also drops every read in
flight. A flush pulse does the same for every MB. Once the DMA reports
``flush_done``, the buffer finds the row of the first MB by subtracting
``mb_cols`` once a cycle (at most 128 cycles, because the buffer has no
divider), and then requests the MBs in raster order in groups of up to four
MB columns of one MB row. A group never spans two MB rows, and the first
group of a run starts at the run's first MB.

A group of ``n`` columns is requested only when ``n`` slots are free, and its
slots are reserved in the cycle of its first request. Each request reads
``n`` beats per row, so the read DMA issues one burst per row.

.. list-table::
   :header-rows: 1
   :widths: 18 34 12 36

   * - Request
     - Address
     - Stride
     - Rows
   * - luma
     - ``src_luma + 16 y S + 16 x``
     - ``S``
     - 16, or ``16 - crop_bottom`` in the last MB row
   * - luma repeat
     - row ``16 y + 15 - crop_bottom`` of the luma request
     - 0
     - ``crop_bottom``, last MB row only
   * - chroma
     - ``src_chroma + 8 y S + 16 x``
     - ``S``
     - 8, or ``8 - crop_bottom / 2`` in the last MB row
   * - chroma repeat
     - row ``8 y + 7 - crop_bottom / 2`` of the chroma request
     - 0
     - ``crop_bottom / 2``, last MB row only

Here ``S`` is ``src_stride`` and (x, y) the first MB of the group. The
repeat requests read the last row of the picture again for the rows below
it, so the buffer never reads a row at or below the picture height. Every
MB column starts inside the width, because ``mb_cols`` is the width divided
by 16 rounded up. The beat of the last MB column straddles the width when
``crop_right`` is not 0, and its bytes from ``16 - crop_right`` on are
replaced before they are stored: luma by the last sample of the row, and
chroma by the last Cb,Cr pair of the row.

Every request carries a tag (``gv_src_tag_t``): ``n - 1``, a flag for a
group that ends its MB row, and ``crop_right / 2``. Beats arrive in request
order, so a cursor of column and row within the group places each beat in
its slot without any other state. A beat is registered, padded and written
in the cycles after it arrives, and an MB is reported complete three cycles
after its last beat, once that beat is in the RAM.

Requests pass through a two-entry queue to the read DMA, so the fetch does
not depend on ``req_ready`` within a cycle. A request still in the queue at
a flush is presented until the DMA takes it, and the DMA drops it because
its flush is high. The buffer ends its flush only with the queue empty.

Read ports
~~~~~~~~~~

The storage is two copies, each in four banks by row modulo 4, so that four
rows are read in one cycle:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Copy
     - Size
     - Reader
   * - search
     - 4 x ``gv_ram_1r1w`` of 64 words of 128 bits, luma only
     - ``ime_src``, never blocked
   * - main
     - 4 x ``gv_ram_1r1w`` of 96 words of 128 bits
     - ``fme_src`` first, then ``intra_rd`` and ``s3_rd`` in turn

A word holds one row of one slot. ``ime_src`` and ``fme_src`` return rows
``4 g`` to ``4 g + 3`` of the S1 or S2 MB one cycle after a request of group
``g``, in ``rsp_pixels[0]`` to ``rsp_pixels[3]``. The S1 MB changes at the
``ime_take`` handshake and the S2 MB at ``fme_take``, so a request in the
cycle of a take still reads the previous MB.

``intra_rd`` and ``s3_rd`` name an MB by address. Each port keeps the slot of
the last MB it named. The first request for another MB costs two cycles
without ``req_ready``: the address is registered, then compared with every
slot taken by S1 and not released, of which at most one matches (see below).
``req_ready`` is low while ``fme_src`` reads and otherwise alternates between
the two ports when both wait. The row comes back on ``rsp_row`` one cycle after
the handshake, with ``rsp_valid``.

Two pictures can be in flight at once, because a run may start as soon as S1
has taken the last MB of the previous one. The next MB for S1 is therefore
held back while an MB of the same address is taken and not released, and
``src_next_ready`` stays low until S3 releases that MB. The address comparison
is registered twice, so ``src_next_ready`` is low for the first three cycles
after each take. Address alone then always names exactly one MB, so the
clients need no picture tag. The wait occurs only when S1 to S3 hold as many
MBs as the picture has. The smallest picture of the specification (64x32) has
8 MBs, as many as S1 to S3 can hold.

Rules for the clients
~~~~~~~~~~~~~~~~~~~~~

* ``ime_take`` only while ``src_next_ready`` is high.
* ``fme_take`` only for an MB that S1 has taken and S2 has not.
* ``s3_release`` only for the oldest held MB, after S2 has taken it.
* ``ime_src`` and ``fme_src`` read only between a take and the release of
  that MB, ``intra_rd`` and ``s3_rd`` only MBs taken by S1 and not released.
* ``run_start`` comes at a picture start after every MB of the previous run
  has been taken by S1, or after a flush. A ``run_start`` in mid-run drops
  the MBs that S1 has not taken.

Read errors
~~~~~~~~~~~

Each slot has a flag that is cleared when the slot is reserved and set by any
beat written to it with ``data_bad``. ``bad`` shows the flag of the next MB
for S1 while ``src_next_ready`` is high. A burst holds up to four MB columns
and the DMA marks the failing beat and every later beat of the burst, so
the MBs to the right of the failing one in its group can be marked too. The
issue unit codes a marked MB and the rest of its row as fillers, whose
reconstruction never uses the source.

Throughput
~~~~~~~~~~

At a read latency of 150 cycles, with S1, S2 and S3 at 400 cycles per MB, at
least 7 MBs are complete at every take of S1 before the last 8 MBs of the
picture (the MB taken included), every remaining MB is complete by the time
S1 takes it near the end of the picture, and S1 never waits for its source
after the first MB (``tb_srcbuf``, 176x144). The slots limit the fetch,
because S1 to S3 hold up to 8 MBs and a group needs 4 free slots.

Intra row buffer
----------------

``gv_rowbuf`` keeps, for each of the 160 MB columns, the unfiltered bottom luma
row and the bottom interleaved CbCr row of a committed MB. A read for MB
(``x``, ``y``) returns the rows of MB (``x``, ``y - 1``).

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Port
     - Type
     - Description
   * - ``wr_valid``, ``wr_mb_x``, ``wr_mb_y``
     - input
     - write of MB (``wr_mb_x``, ``wr_mb_y``)
   * - ``wr_luma``, ``wr_chroma``
     - input
     - luma row 15 and chroma row 7 (Cb, Cr interleaved), byte k is sample k
   * - ``rd_intra``, ``rd_s3``
     - ``gv_rowbuf_rd_if.buffer``
     - row of the MB above (``req_mb_x``, ``req_mb_y - 1``), luma for
       ``req_word`` 0 and chroma for 1, one cycle after the request

The rows are kept for one MB row only. The newest MB written waits in a
register, and it is written to word ``x`` of the RAM together with the next
write. Until then word ``x`` still holds MB (``x``, ``y - 1``), which the MB
after (``x``, ``y``) reads as its neighbour D. A read is answered from the
register when it names the MB below the one held there, and from the RAM
otherwise. Each read port has its own ``gv_ram_1r1w`` of 160 words of 256 bits,
both written together, because neither client can wait.

A read of MB (``x``, ``y``) returns MB (``x``, ``y - 1``) from the write of
that MB until the write of the MB that follows (``x``, ``y``) in raster
order. The clients meet this rule, because the issue unit starts an MB only
after the commit of the MB above and to the right (MB ``j - W + 1``), and the
MBs that read (``x``, ``y - 1``) as B, C or D read it before their own commit,
and none of them comes after the MB that follows (``x``, ``y``). A read in the cycle of a
write sees the state before that write. The register is cleared by reset, the RAM contents are not.

Reconstruction queue
--------------------

``gv_recq`` is a ring of ``Slots`` (8) MB slots. S3 writes one MB at a time
into the slot after the newest. The MB stays in its slot until the writer
commits it with ``COMMIT_OK``, then its bottom rows go to the row buffer and
the MB goes to the deblocking filter in order, which frees the slot once it
has read the MB. The slots cover the MBs that the CAVLC coder and the writer
hold between the end of S3 and the commit, and the MB that the filter reads.
After an early close the queue also hands the filter the rest of the picture,
and in a P or skip-only picture it reads those MBs from the reference through
the reference window's read DMA client, which it passes through at all other
times.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - clock, synchronous reset active low
   * - ``run_start``, ``run_pic``
     - input
     - ``job_id``, ``pic_type``, ``qp``, ``mb_cols``, ``mb_rows``,
       ``ref_base`` and ``recon_stride`` are latched
   * - ``flush``
     - ``gv_flush_if.dst``
     - drops every MB not committed
   * - ``commit``
     - ``gv_commit_if.dst``
     - commit reports of the writer
   * - ``mb_ready``
     - output
     - no MB is being written, a slot is free and no reference copy is
       pending or running
   * - ``mb_begin``, ``mb_begin_addr``, ``mb_begin_epoch``
     - input
     - S3 starts an MB
   * - ``blk_valid``, ``blk_plane``, ``blk_pos``, ``blk_pix``
     - input
     - one reconstructed 4x4 block, samples in raster order
   * - ``mb_end``, ``mb_dbf``
     - input
     - the MB is complete, with its deblocking record
   * - ``row_wr_*``
     - output
     - bottom rows of a committed MB, to ``gv_rowbuf``
   * - ``close_fill``
     - input
     - one-cycle pulse, hand the filter the rest of a picture closed early
   * - ``fill_blank``
     - input
     - with ``close_fill``, the picture never started for want of ring room
   * - ``win_rd``
     - ``gv_rd_if.dma``
     - read client of the reference window
   * - ``ref_rd``
     - ``gv_rd_if.client``
     - reference client of the read DMA
   * - ``dbf``
     - ``gv_dbf_in_if.src``
     - records and samples to ``gv_dbf``
   * - ``idle``
     - output
     - no MB held or being written, no row write, no fill pending and no
       reference copy pending or running

Writing an MB
~~~~~~~~~~~~~

``mb_begin`` is taken while ``mb_ready`` is high and ``mb_begin_epoch``
equals ``flush.epoch``. Blocks and ``mb_end`` may come in the cycle of
``mb_begin`` and after it, and ``mb_end`` may come with the last block. Every
one of the 24 blocks is written once, in any order. Blocks and ``mb_end``
outside an MB, and everything from S3 in a flush cycle, are ignored.

The samples are held in four ``gv_ram_1r1w`` banks of 60 words of 128 bits,
one block per word at word ``8 r + slot``. Words 48 to 59 hold the two copy
slots of the fill, block row ``r`` of copy slot ``c`` at word ``48 + 6 c + r``:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Plane
     - Bank
     - Block row ``r``
   * - luma, ``pos`` 0 to 15
     - block column (``pos % 4``)
     - ``pos / 4``
   * - Cb, ``pos`` 0 to 3
     - ``pos % 2``
     - ``4 + pos / 2``
   * - Cr, ``pos`` 0 to 3
     - ``2 + pos % 2``
     - ``4 + pos / 2``

A filter read of row ``k`` reads block row ``k / 4`` (luma) or
``4 + (k - 16) / 4`` (chroma) of all four banks and takes line ``k % 4`` of
each block, interleaving Cb and Cr for the chroma rows. Block writes are
registered once before they reach the banks. The bottom lines of the bottom
blocks are also kept in flip-flops per slot (256 bits), so the row buffer
write never competes with the filter for the banks.

Commits
~~~~~~~

Commits arrive in coding order, so a ``COMMIT_OK`` can only be for the oldest
MB that is not committed. It commits that MB when its address and epoch
equal ``commit.rec.mb_addr`` and ``commit.rec.epoch``, which may happen before
the MB's ``mb_end``. Every other report is ignored, in particular the
replay kinds and the commits of MBs that the writer coded as fillers.
Every report must carry the current epoch (``flush.epoch``). A report of an
older epoch is ignored here, so the queue and the writer would no longer
agree on the MBs of the picture.

Each committed MB, once it has ended, is written to the row buffer, one MB
per cycle in commit order: ``row_wr_valid`` comes one cycle after the commit,
or one cycle after ``mb_end`` for an MB committed before its end. The MB is
then offered to the filter. ``dbf.valid`` and ``dbf.rec`` hold until
``dbf.ready``, and a sample read returns its row one cycle after ``pix_re``.

A flush drops every MB that is not committed, the one being written
included. An MB committed before its ``mb_end`` and still being written at a
flush is dropped as well, and its commit is undone, because S3 never ends an
MB after a flush. This happens only when a picture is closed early, and the
fill then covers that MB.

Fill after an early close
~~~~~~~~~~~~~~~~~~~~~~~~~

``close_fill`` comes after the last commit of a picture closed early and
before the ``run_start`` of the next picture. The queue then hands the filter
one filler record for every MB from the one after the picture's last
committed MB to the end of the picture, so that the filter receives exactly
``mb_cols`` x ``mb_rows`` records. The fillers follow every MB committed
before ``close_fill``, and the MBs of the next picture follow the fillers.
Each filler is the MB that the stream codes there (section Bus errors of the
interface document): a P_Skip MB with a zero vector in a P or skip-only
picture, and an I16x16 MB that predicts 128 in every sample in an IDR
picture, both at the picture's setup QP.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Filler field
     - P or skip-only picture
     - IDR picture
   * - ``mb_x``, ``mb_y``
     - the MB position
     - the MB position
   * - ``left_avail``, ``top_avail``
     - ``mb_x`` not 0, ``mb_y`` not 0
     - ``mb_x`` not 0, ``mb_y`` not 0
   * - ``intra``
     - 0
     - 1
   * - ``qp``
     - ``run_pic.qp``
     - ``run_pic.qp``
   * - ``pcm``, ``nz``, ``mv_x``, ``mv_y``
     - 0
     - 0
   * - samples
     - the co-located MB of the reference
     - 128

The queue knows the picture's last committed MB from the commit reports. A
``run_start`` whose ``job_id`` differs from the previous one starts a new
picture, which has no committed MB until its address 0 commits. The fill
therefore starts at MB 0 when the picture closes before its first commit.
The picture type, QP, reference base and stride of the fill are those latched
at the last ``run_start`` before ``close_fill``. A picture that never started
for want of ring room (``fill_blank``) is filled as an IDR picture whatever its
type, so it reads nothing, because its reconstruction buffer is not the
stream's reference after the job.

Reference copy
~~~~~~~~~~~~~~

The reference window's client (``win_rd``) reaches the read DMA (``ref_rd``)
unchanged, except while the queue copies the reference for the fill of a P or
skip-only picture. The copy starts after ``close_fill`` once no MB is being
written, and in such a picture ``mb_ready`` is low from ``close_fill`` until
the copy has ended, so S3 and the copy never write the banks in the same
cycle. The port has three states:

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - State
     - Port
     - Left when
   * - ``PORT_PASS``
     - the window's
     - the copy starts
   * - ``PORT_WAIT``
     - the window's, except that a window request which the DMA has not yet
       seen is held back without ``req_ready``
     - no window request waits at the DMA and no window read is outstanding
   * - ``PORT_COPY``
     - the copy's, and the window sees no ``req_ready``, data or
       ``flush_done`` while its requests and flush wait
     - every copy request has returned its last beat

The queue counts the window's outstanding reads from reset. A request taken
by the DMA adds one, and a beat with ``data_last`` that reaches the window
subtracts one. The DMA marks the last beat of every request, also of one that
it splits at a 4 KB boundary or that fails, so the count returns to 0 when
every read has ended. A ``flush_done`` of the window clears the count, because
the DMA has then dropped every beat of the window's reads. Every window
request is at least 16 bursts long, so the DMA holds at most five of them:
two in its request queue, one in its splitter, one in its tag entries and one
whose last beat is in its data register. The checker bounds the count by
``WindowReadsMax`` (20), the most that the DMA can hold of a client whose
requests are one burst long, and the count is 5 bits wide.

A window request that the DMA has seen stays presented in ``PORT_WAIT`` until
it is taken, because the DMA takes no withdrawn request. Newer requests are
held back, so the wait ends within the read latency of the reads already
taken. The copy never flushes the client, and no beat of the window's reads
is dropped or reaches the copy. A window request raised while the queue
waits or owns the port is presented once the port is back. The window's own
flush passes through in ``PORT_PASS`` and ``PORT_WAIT``, and waits in
``PORT_COPY``.

Each filler MB (x, y) takes two requests of one beat per row, issued one
after the other, both with the stride ``S`` (``recon_stride``):

.. list-table::
   :header-rows: 1
   :widths: 16 54 10 20

   * - Request
     - Address
     - Rows
     - Tag (``gv_copy_tag_t``)
   * - luma
     - ``ref_base + 16 y S + 16 x``
     - 16
     - ``chroma`` 0, copy slot
   * - chroma
     - ``ref_base + 16 mb_rows S + 8 y S + 16 x``
     - 8
     - ``chroma`` 1, copy slot

The row addresses of the first filler are formed by shift and add in 11
cycles from the start of the copy, and the first request waits for them and
for the port. Later MBs step by 16 bytes, and by ``16 S`` and ``8 S`` at the
start of an MB row. The requests of an MB are
issued when one of the two copy slots is free, so the reads of the next MB
overlap the filter's work on the current one. Beats arrive in request order
and are taken in the cycle in which they arrive. Four rows of an MB are
gathered in registers and written as one word in every bank, in the block
layout of the ring slots, so the filter reads a filler through
``pix_re``, ``pix_row`` and ``pix_data`` like any MB. A beat with
``data_bad`` is stored as it arrived, and the read DMA reports the error with
the reference client. A filler record is offered once all 24 rows of its
copy slot are written, and the slot is free again when the filter takes the
record. The port goes back to the window once every request has returned its
last beat, and ``idle`` stays low until then.

At a read latency of 150 cycles ``tb_recq`` measures 286 cycles per filler
MB with a filter that works 260 cycles on each MB after taking it, and 228
cycles with a filter that waits for nothing, which is the rate of the copy
alone.

In an IDR picture no copy runs, the banks are not read, and every sample
read returns 128.

Sizes
-----

The three buffers hold 24,320 bytes of RAM, behind ``gv_ram_1r1w``:

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 32

   * - Buffer
     - Arrays
     - Bytes
     - Set by
   * - source, main copy
     - 4 x 96 words of 128 bits
     - 6,144
     - 16 slots of 384 bytes
   * - source, search copy
     - 4 x 64 words of 128 bits
     - 4,096
     - 16 slots of 256 luma bytes
   * - intra row buffer
     - 2 x 160 words of 256 bits
     - 10,240
     - 160 MB columns of 32 bytes, one copy per read port
   * - reconstruction queue
     - 4 x 60 words of 128 bits
     - 3,840
     - 8 ring slots and 2 copy slots of 384 bytes

The source buffer needs 16 slots. S1 to S3 hold up to 8 MBs (the metric
``srcbuf_taken_peak`` of the cases ``throughput`` and ``throughput_cap`` of
``make test-top`` is 8), and a group of 4 MB columns is requested only when 4
slots are free. S1 takes its MB without waiting only when one group is
complete ahead of it while the next group is in flight, which takes 8 + 4 + 4
slots. With 12 slots the next group could be requested only once nothing was
left ahead of S1, so S1 would wait for the read latency every fourth MB. The
``tb_srcbuf`` throughput step (``make test-srcbuf``) finds at least 4 complete
MBs ahead at every take of S1 and no wait. The search copy repeats the luma of
every slot, because S1 reads four rows in every cycle without a ready while
the main copy serves S2, intra and S3.

The intra row buffer holds one MB row of the widest picture (2560 pixels, 160
MB columns), with 16 luma and 16 chroma bytes per column. Both read ports must
answer in the next cycle without a ready, and the wrapper has one read port, so
each port has its own copy. Keeping a second MB row, as an earlier design did,
is avoided by the register that holds the newest MB.

The reconstruction queue holds an MB from the end of S3 until the filter has
read it after its commit. Up to 7 MBs are held at once (the metrics
``recq_held_peak`` and ``recq_held_peak_capped`` of the cases ``throughput``
and ``throughput_cap`` of ``make test-top``),
because MBs wait for their commit in the CAVLC coder and the writer, and the
filter is slowed by write backpressure. The ring pointers
need a power of two, so the queue has 8 slots. The two copy slots take words
that the 64-word macros of each bank leave free after the ring's 48, so they
add no macro.

Checks
------

The bound checkers ``gv_srcbuf_chk``, ``gv_rowbuf_chk`` and ``gv_recq_chk``
hold these assertions. ``gv_srcbuf_chk`` counts the rows written to each slot
itself, and ``gv_rowbuf_chk`` follows the MB row held in each column.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Rule
   * - ``a_req_stable``, ``a_flush_held``
     - read request held until ``req_ready``, DMA flush held until
       ``flush_done``
   * - ``a_beat_expected``
     - a beat only while a group is in flight
   * - ``a_ptr_order``, ``a_alloc_room``
     - ring pointers in order, never more than ``Slots`` MBs held
   * - ``a_write_allocated``
     - a row is written only to a slot requested and not complete, at most
       24 rows per MB
   * - ``a_next_complete``
     - ``src_next_ready`` only for an MB with all 24 rows written
   * - ``a_addr_unique``
     - no two MBs taken by S1 and not released have the same address
   * - ``a_ime_take_ready``, ``a_fme_take_held``, ``a_release_order``
     - takes only of MBs that are there, releases in order with the right
       address
   * - ``a_ime_read_held``, ``a_fme_read_held``, ``a_intra_read_held``,
       ``a_s3_read_held``
     - every read names a complete MB taken by S1 and not released
   * - ``a_intra_stable``, ``a_s3_stable``, ``a_rsp_timing``,
       ``a_one_main_read``
     - row requests held until ready or withdrawn by a flush, responses one
       cycle after the request, one reader of the main copy a cycle
   * - ``a_intra_row_held``, ``a_s3_row_held``
     - every row buffer read of MB (``x``, ``y``) finds MB (``x``, ``y - 1``)
       still held, in the register or in its column of the RAM
   * - ``a_dbf_stable``, ``a_dbf_order``, ``a_row_order``
     - filter record held until ready, records and row writes in raster
       order with the availability flags of their position
   * - ``a_pix_held``
     - the filter reads only a committed MB whose rows are written, or a
       filler
   * - ``a_ptr_order`` (queue)
     - handed < row written < committed < written, at most ``Slots`` held
   * - ``a_commit_epoch``
     - every commit report carries the current epoch
   * - ``a_begin_ready``, ``a_blocks_in_mb``, ``a_mb_complete``
     - S3 begins only with ``mb_ready``, writes blocks only inside an MB, and
       writes each of the 24 blocks once
   * - ``a_quiet_in_reset``, ``a_idle_*``, ``a_known``
     - no valid or ready output in reset, idle only when empty and the port
       is the window's, no unknown control output
   * - ``a_port_pass``, ``a_port_held``
     - the window's port passes unchanged unless the copy waits for it or
       owns it. While the copy waits only a window request that the DMA has
       seen reaches it, and while the copy owns it the window sees no ready,
       data or flush done
   * - ``a_port_take``, ``a_port_window_done``, ``a_copy_flush``
     - the copy takes the port only when no window request waits there and
       no window read is outstanding, and it never flushes the client
   * - ``a_window_beat``, ``a_window_reads``, ``a_window_reads_step``
     - every window beat belongs to an outstanding window read, with
       ``data_last`` on its last beat, and the queue's count equals the
       outstanding window reads and never steps below 0 or above
       ``WindowReadsMax``
   * - ``a_copy_beat``, ``a_copy_release``
     - every beat while the copy owns the port belongs to its oldest read, in
       tag and count with ``data_last`` on the last beat, and every read has
       returned when the port goes back
   * - ``a_copy_request``, ``a_copy_write_alone``
     - one beat per row, 16 luma or 8 chroma rows at the reference stride,
       and no copy write in a cycle of a block write

Testbenches
-----------

``tb_srcbuf`` runs the buffer with the read DMA and the behavioral AXI
memory. Pictures hold random bytes, and so do the stride padding and 16 rows
below each plane. The testbench plays S1, S2, intra and S3 with random
timing: S1 reads groups in any order, often every cycle, S2 reads its four
groups, intra and S3 read random rows by address and S3 releases in order.
Every row read is compared with a model of the padded picture, and every AXI
burst is checked to lie inside the width and height of its picture. The
steps are:

#. A 100x70 picture started in the first cycle after reset, at a read
   latency of 1 to 8 cycles.
#. 64x32 and 100x70 pictures at a latency of 20 to 150 cycles with R gaps
   and AR backpressure, with flushes and replays from the oldest MB in
   flight or from a random MB.
#. Pictures that follow each other without a drain: 2560x32, 64x32,
   64x1080 and four of random even sizes.
#. Twelve pictures of 1 to 3 MBs, each started once S1 has taken the last
   MB of the previous one, with S3 holding each MB up to 300 cycles. S1 must
   wait at least once for the release of an MB of the same address, and every
   intra and S3 read must return the MB of its own picture.
#. A ``run_start`` in mid-picture without a flush.
#. Three 128x64 pictures with a persistent SLVERR on one luma byte, where
   ``bad`` must be set for the MB that reads it, may be set for the other
   MBs of its burst, and must be clear for every other MB.
#. Two resets in mid-traffic, each followed by a picture started in the
   first cycle after reset.
#. The throughput measurement above.

``tb_recq`` runs the queue with the row buffer, the read DMA and the
behavioral memory. The testbench plays S3 (the
blocks of each MB in random order with gaps), the writer (commits in order
after random delays, some before the MB's end, replays followed by a flush),
a filter that reads the 24 rows with gaps and takes the record with row
23, and a reference window that keeps up to six reads of the running
picture's reference in flight on ``win_rd`` and flushes its client at every
run start. Records, samples and row buffer writes are compared with the MBs
that the writer committed, the fillers with the table above, the samples of
a P filler with the reference in the memory image, and every beat of the
window with the memory. Every window read taken before a close must return
all of its beats, and the copy must never own the port while one is
outstanding. Both row buffer ports read in half of the cycles, each
read of an MB from the newest row write to one MB row after it that the rule
above allows, and every read is compared with the model. The steps are: plain flow from the first cycle after reset with
a 160-column picture, replays with a slow filter, four early closes each
followed by a picture, a close before any commit, early closes with most
commits ahead of the MB end, closes of a P, a skip-only and an IDR picture
before the first commit, in mid-row and after the end of a row at a read
latency of 20 to 150 cycles with R gaps and AR backpressure and with one
failing luma and one failing chroma beat in a filler, eight closes of a P or
skip-only picture with window reads in flight at a read latency of 100 to
150 cycles and four in the window's flush after a run start, each followed
by a check that every window read returns within 20,000 cycles, a reset
while the copy owns the port, the fill timing above, and two resets in
mid-traffic. Pictures are P, skip-only or IDR at random. A record of an old
epoch is sent after some flushes and must be ignored. The run fails unless P
fillers with a failing beat were copied, a copy started with window reads in
flight and one in the window's flush, a window request waited at the DMA
while the copy waited, one waited while the copy owned the port, and window
beats were checked.

Both testbenches pass on seeds 1 and 2 in the simulator and in Verilator,
and once from random initial state.

Synthesis
---------

Each module was synthesized alone by ``make synth SYNTH_TOP=<module>``, for
the slow corner of the ASAP7 library (RVT cells) at 1,667 ps with the
constraints of the whole design, and the RAM wrappers mapped to register file
macros. The area includes the macros.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 20 25

   * - Module
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst setup slack (ps)
   * - ``gv_srcbuf``
     - 7,256
     - 1,298
     - 5,028
     - +151
   * - ``gv_rowbuf``
     - 2,209
     - 534
     - 4,748
     - +343
   * - ``gv_recq``
     - 16,544
     - 4,190
     - 4,197
     - +141

The row buffer of two MB rows took 6,716 um\ :sup:`2` in the same run.

The search for the slot of a new MB address, the slot records of a
reservation, the comparison of the next MB's address with the held MBs, the
repeat-row addresses and the padding of the straddling beat each have a
register stage of their own to meet the clock.
