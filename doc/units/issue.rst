MB issue and neighbour store
============================

The issue unit (``gv_issue``) feeds the MBs of a run to stage S1 in raster
order and passes them from S1 to S2. For each MB it builds the record, waits
for the commit interlock, fetches the row QP and the above neighbours,
advances the reference window and hands the MB to the integer search. Between
the stages it holds the neighbour context of every MB in flight, advances the
window for S2 and passes the search result to the sub-pel unit. The
neighbour store (``gv_nbr``) keeps one committed entry per MB column for the
issue unit and for S3.

The unit prepares one MB at a time. The preparation of MB j + 1 starts at the
S1 handshake of MB j and overlaps its search, so an MB is normally ready when
the search unit becomes idle.

Ports of gv_issue
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - clock and synchronous reset, active low
   * - ``run_start``
     - input
     - one-cycle pulse, a run begins with the fields below
   * - ``run_pic``
     - input ``gv_pic_t``
     - picture of the run. Only ``pic_type``, ``stream``, ``mb_cols`` and
       ``mb_rows`` are used
   * - ``run_mb_addr``, ``run_mb_x``, ``run_mb_y``
     - input
     - first MB of the run
   * - ``run_first_in_slice``
     - input
     - the first MB of the run opens a slice
   * - ``run_force_pcm``
     - input
     - the first MB of the run is forced to I_PCM
   * - ``run_window``
     - input
     - the run uses the reference window
   * - ``run_stop``
     - input
     - one-cycle pulse, no further MB is issued
   * - ``flush``
     - ``gv_flush_if.dst``
     - flush pulse and current epoch
   * - ``commit``
     - ``gv_commit_if.dst``
     - commit reports of the writer
   * - ``row_qp``
     - ``gv_rowqp_if.stage``
     - row QP requests to rate control
   * - ``nbr_rd``
     - ``gv_nbr_rd_if.client``
     - neighbour store reads
   * - ``s1_adv_valid``, ``s1_adv_ready``
     - output, input
     - S1 advance of the reference window
   * - ``src_next_ready``
     - input
     - the source buffer holds the next MB
   * - ``src_bad``
     - input
     - valid with ``src_next_ready``, the next MB's source came from a failed
       read
   * - ``s1_bad``
     - input
     - valid after an S1 advance, the current S1 window holds failed data
   * - ``s1_mb``
     - ``gv_mb_if.src``
     - MB record to the integer search
   * - ``s1_ctx``
     - output ``gv_ime_ctx_t``
     - search mode and neighbours B, C and D, valid with ``s1_mb.valid``
   * - ``ime_out``, ``ime_res``
     - ``gv_mb_if.dst``, input ``gv_ime_res_t``
     - record and result of the integer search
   * - ``s2_adv_valid``, ``s2_adv_ready``
     - output, input
     - S2 advance of the reference window
   * - ``s2_bad``
     - input
     - valid after an S2 advance, the current S2 window holds failed data
   * - ``s2_release``
     - output
     - S2 release of the reference window, always 0
   * - ``s2_mb``
     - ``gv_mb_if.src``
     - MB record to the sub-pel unit
   * - ``s2_ime_res``
     - output ``gv_ime_res_t``
     - search result, valid with ``s2_mb.valid``
   * - ``s2_ctx``
     - output ``gv_fme_ctx_t``
     - neighbours B, C and D of the MB, valid with ``s2_mb.valid``
   * - ``idle``
     - output
     - no MB is being prepared or waits between the stages, and no advance
       or row QP request is pending

Runs and records
----------------

``run_start`` latches the run fields and sets the next MB to
``run_mb_addr``. The unit then issues every MB from there to the last MB of
the picture, unless ``run_stop`` or a flush ends the run first. The record of
each MB is:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``mb_addr``, ``mb_x``, ``mb_y``
     - position of the MB
   * - ``slice_first_mb``
     - ``run_mb_addr`` of the last run started with ``run_first_in_slice``.
       A run without it keeps the value
   * - ``first_in_slice``
     - set on the first MB of a run started with ``run_first_in_slice``
   * - ``force_pcm``
     - set on the first MB of a run started with ``run_force_pcm``
   * - ``filler``, ``unanalysed``
     - set as the section Fillers gives, at S1 and again at S2
   * - ``qp``
     - QP of the MB row from rate control
   * - ``pic_type``, ``stream``
     - from ``run_pic``
   * - ``epoch``
     - ``flush.epoch``
   * - every other field
     - 0

The search mode in ``s1_ctx`` is ``IME_SEARCH`` in a ``PIC_P`` picture,
except ``IME_ZERO_ONLY`` for a forced I_PCM MB there. It is also
``IME_ZERO_ONLY`` in a ``PIC_IDR`` picture with ``run_window`` set, forced or
not, and ``IME_BYPASS`` otherwise.

Commit interlock
----------------

The unit keeps the address of the next MB to commit. ``run_start`` sets it to
``run_mb_addr``. A ``COMMIT_OK`` report of that MB moves it on by one, and a
``COMMIT_REPLAY_CAP`` or ``COMMIT_REPLAY_PCM`` report sets it to the
replayed MB. ``COMMIT_OK`` reports of any other MB are ignored, which drops
the reports of a previous picture that drains after the next picture's run
has started. MB j is prepared only when ``j - mb_cols + 1`` is below this
address. The comparison is registered, so a report lets the next MB be
prepared two cycles after it arrives. The pointer moves back only at a replay
report, which names the MB it already holds, so the late result is never too
permissive.

Row QP
------

The unit asks for the QP of each row of the run once, and holds two rows at a
time. Rate control decides row ``n`` at the commit of MB ``n * mb_cols - 7``
(Rate control, section Row decisions), so row ``n`` is asked for only once
the next MB to commit is at or past ``n * mb_cols - 6``. The row of the next
MB is asked for when it is not held, and the row after it once the current
row is held and its decision MB has committed. S1 waits at the first MB of a
row until that row's QP is held.

A request is held until it is answered, as the interface requires. When a
flush or a run start finds a request pending, its answer is dropped and the
next request waits for it. A request made before its decision MB committed
could wait for an MB that a replay must issue again, and it would then block
the request of the replayed row, so the interlock of the request is what
keeps a replay from hanging. The comparison with the commit pointer is
registered, and it is cleared in the cycle of a run start, a flush, a replay
report, a row change of S1 and while the first row address of a run is
formed, so a late result is never too permissive. At four MBs wide the
decision MB of row ``n`` lies in column 1 of row ``n - 2``, behind the MB
that the neighbour interlock already waits for, so the row QP adds no wait
there.

Neighbours
----------

B, C and D of MB (x, y) are the MBs at addresses ``j - mb_cols``,
``j - mb_cols + 1`` and ``j - mb_cols - 1``. Each is available when it lies
inside the picture and its address is at least ``slice_first_mb``. An
unavailable neighbour is sent with ``inter`` 0 and a zero vector.

Inside a row, B is the C of the previous MB and D is its B, and only C is
read from the store. The first MB of a row or of a run reads B and C, and D
when it is available. The column of D is overwritten when the MB to the left
commits, so D is only read at a run start, where that MB has already
committed. A cap replay opens a slice, which leaves D unavailable. A PCM
replay inside a row can find D available, and the store then returns the
MB to the left of the replayed one instead. The MB is forced to I_PCM, so
the vector predictor it feeds is never used. Reads are made only for
available neighbours, after the interlock has passed, one per cycle.

S1 entry
--------

When the record is ready, the unit waits for ``s1_mb.ready`` (the search
unit is idle) and for room in the context queue. In a run with
``run_window`` it then raises ``s1_adv_valid`` and holds it until
``s1_adv_ready``. It then waits for ``src_next_ready`` and offers the MB on
``s1_mb`` with ``s1_ctx`` until the handshake. The window is never advanced
while the search unit holds an MB, because nothing is offered to it between
the check of ``s1_mb.ready`` and the S1 handshake.

S2 entry
--------

The neighbours of every MB handed to S1 are pushed into a four-entry queue
at the S1 handshake. The search unit holds at most three MBs (one in the
search and two in its output buffer), so the queue never fills. When
``ime_out.valid`` is high and the sub-pel unit is idle (``s2_mb.ready``), the
unit advances the S2 window in a run with ``run_window`` and then passes
``ime_out`` and ``ime_res`` to ``s2_mb`` and ``s2_ime_res``, with the queue
head on ``s2_ctx``. ``ime_out.ready`` follows ``s2_mb.ready`` in the same
cycle, and the queue is popped at the S2 handshake.

``s2_release`` stays 0. Every MB of S2 but the last of a run is released by
the advance of the next one. The last MB of a run stays current in the
window, which needs no further slot for that run, and the next run's start
clears the window.

Fillers
-------

The rules are those of the section Filler MBs of the document Picture and
macroblock rules. An MB needs failed data at S1 when ``src_bad`` is set, or
``s1_bad`` in a run with a window of a picture other than ``PIC_IDR``, while
it is offered. It needs failed data at S2 when ``s2_bad`` is set in a run
with a window of a picture other than ``PIC_IDR`` while it is offered, or
when it already arrives from S1 as a filler. Each stage keeps the position of
the first such MB of a row, and every later MB of that row is a filler at that
stage. ``filler`` is set on the record offered at S1 and passed on at S2,
unless ``force_pcm`` is set. Only the source and window reads mark fillers.

In a ``PIC_IDR`` picture with a window, ``s1_bad`` while the MB is offered to
S1 and ``s2_bad`` while it is offered to S2 set ``unanalysed`` on the record
instead, forced I_PCM MBs included. S2 keeps the flag that S1 set, and the
flag marks no other MB of the row. The stage takes the picture type from the
record (``rec.pic_type``).
A failed read of the ROI mask or of the motion map reaches pre-analysis
alone and makes no filler. The bad inputs reach ``s1_mb.rec`` and
``s2_mb.rec`` without a register, and both are stable while the MB is offered.

A stage keeps one position for each row parity. The interlock holds every MB
between the next one to commit and S1 within two rows, so a replay never
returns to a row whose position was overwritten. The positions survive
flushes and run starts, and a run start at MB 0 without ``run_force_pcm``
(a new picture) clears them. A cap replay never starts at MB 0, because the
first MB of a slice always commits.

Timing
------

With the window and the source buffer ready, an MB is offered two cycles
after ``s1_mb.ready`` rises: the advance is raised in the first cycle and
the MB in the next. The preparation (interlock, QP, up to three reads) takes
two to six cycles and overlaps the previous search. The S2 advance adds one
cycle before the S2 handshake.

Flush, stop and reset
---------------------

A flush pulse ends the run, drops the MB being prepared or offered, empties
the context queue and forgets an S2 advance made for an MB that is gone.
``run_stop`` ends the run the same way but keeps the queue, so the MBs
already in S1 still pass to S2. An MB offered to S1 is withdrawn in the cycle
of ``flush``, ``run_stop`` or ``run_start``.

An advance request cannot be withdrawn, because the window's checker
requires it to stay up until ``adv_ready``. A flush therefore leaves a
pending advance in place. When it completes after the next ``run_start`` of
a run with ``run_window``, it is counted as the first advance of that run
(the window's start cleared its position, so the advance moves it to the
run's first MB). In a run without a window the unit waits for a pending
advance to complete before it offers the first MB to that stage, so the
window never moves under a busy stage.

``run_start`` must find the unit idle (``idle`` high) or follow a flush,
because the window and the source buffer restart at the same pulse and would
lose an MB still between S1 and S2. A ``run_start`` in the cycle of a flush
pulse starts the run.

While ``rst_n`` is low, ``s1_adv_valid``, ``s1_mb.valid``,
``ime_out.ready``, ``s2_adv_valid``, ``s2_mb.valid``, ``row_qp.req_valid``
and ``nbr_rd.req_valid`` are low. Reset clears every control register of the unit,
including ``slice_first_mb``.

Neighbour store
---------------

``gv_nbr`` holds one ``gv_nbr_t`` for each of the 160 MB columns.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - clock and synchronous reset, active low
   * - ``commit``
     - ``gv_commit_if.dst``
     - commit reports of the writer
   * - ``rd_issue``
     - ``gv_nbr_rd_if.store``
     - read port of the issue unit
   * - ``rd_s3``
     - ``gv_nbr_rd_if.store``
     - read port of S3

A ``COMMIT_OK`` report writes column ``rec.mb_x`` in the cycle it arrives:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``inter``
     - ``mb_kind`` is ``MB_P_L0`` or ``MB_P_SKIP``
   * - ``intra``
     - ``mb_kind`` is ``MB_I16``, ``MB_I4`` or ``MB_I_PCM``
   * - ``pcm``, ``i4``
     - ``mb_kind`` is ``MB_I_PCM``, ``MB_I4``
   * - ``mv_x``, ``mv_y``, ``qp``
     - from ``rec``
   * - ``luma_bottom``, ``cb_bottom``, ``cr_bottom``
     - from ``tc``
   * - ``i4_bottom``
     - from ``i4_bottom`` of the report

Each read port (``rd_issue``, ``rd_s3``) returns the entry of ``req_mb_x``
one cycle after the request and holds it until the next request. A read in
the cycle of a write to the same column returns the entry before the write.
The store is 14,400 bits, so it is built from two ``gv_ram_1r1w`` instances
of 160 words of 90 bits, one for each read port, written alike. Each is four
``fakeregfile_128x64`` macros in layout. Its contents
are not reset, and a column is read only after an MB of the picture has
committed in it.

Synthesis
---------

Synthesis of ``gv_issue`` alone for ASAP7 at the slow corner and 1667 ps,
with the project's port budgets, gives 3,260 cells, 683 of them registers,
and a worst setup slack of 199 ps (170 ps by the layout estimate), from
``make synth SYNTH_TOP=gv_issue``. The worst path runs from ``rst_n`` into
the first address of a run. The layout (``make pnr UNIT=gv_issue``) has
4,289 standard cells, a worst setup slack of +256.5 ps at the slow corner and
a worst hold slack of +12.6 ps at the fast corner, and the routed netlist is
equal to the RTL (``make equiv UNIT=gv_issue``). The interlock and availability comparisons are
registered, and the first subtraction of a run is made from the latched
fields one cycle after ``run_start``, because a 17-bit comparison followed by
the record enables did not fit the cycle.

Verification
------------

``gv_issue_chk`` is bound to ``gv_issue`` and checks these properties from
the ports, with its own run position and commit pointer:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Rule
   * - reset
     - no valid or ready output is high while ``rst_n`` is low
   * - handshakes
     - advances and row requests are held until accepted, ``s1_mb`` and
       ``s2_mb`` are stable while waiting unless a flush, stop or start
       withdraws them, and ``ime_out`` is taken exactly at the S2 handshake
   * - order
     - every MB issued inside a run, in raster order from ``run_mb_addr``,
       with the record fields of the table above
   * - availability
     - the ``avail`` bits of B, C and D follow the rule, and an unavailable
       neighbour carries zeros
   * - interlock
     - MB j is issued only when ``j - mb_cols + 1`` is below the next MB to
       commit
   * - row QP lag
     - row ``n`` is asked for only when ``n * mb_cols - 7`` is below the next
       MB to commit
   * - advances
     - an advance completes only while its stage is idle, never while an MB
       is offered to that stage, and once per MB in a run with a window
   * - context queue
     - no push into a full queue, no pop from an empty one, every S1 result
       has a context, ``s2_ctx`` is the context given to S1 for that MB, and
       the queue is empty at ``run_start``
   * - fillers
     - ``filler`` at S1 and at S2 follows the section Fillers, checked
       against a table of the first marked MB of every row of the picture,
       ``unanalysed`` is set exactly for a bad window of an IDR picture at
       either stage (``a_s1_unanalysed``, ``a_s2_unanalysed``), and S2
       changes no other field of the record

``gv_nbr_chk`` keeps a shadow of the store written by the rules above and
checks every answer of both ports against the entry as it was at the
request.

The testbench ``tb_issue`` runs ``gv_issue`` and ``gv_nbr`` with stubs of the
stages around them:

* a search unit and a sub-pel unit with random busy times, the search unit
  with a two-entry output buffer,
* a window whose ``adv_ready`` is random, low at a start and for two cycles
  after each advance, never ahead of S1 for S2, stalled now and then for 10
  to 80 cycles, and now and then held low from a flush until a few cycles
  after the next start, so that a pending advance completes in the new run,
* a source buffer with random delays,
* read errors in a third of the pictures and in four fifths of the IDR
  pictures with a window, each MB marked bad at random in
  its source, its S1 window and its S2 window, the same marks at every
  refetch, with random values on the bad inputs where they have no meaning,
* a writer that commits in order after a random latency, with random MB
  types, vectors and coefficient counts, and now and then a cap or PCM replay,
* rate control that answers a row up to 120 cycles after the commit of its
  decision MB, and every row of an aborted picture before the next picture
  starts,
* a sequencer that flushes and restarts after each replay, aborts some
  pictures with ``run_stop`` and a flush, and starts some pictures while the
  previous one still commits.

A model written from the picture and macroblock rules checks every record
(with ``filler`` at S1 and at S2 worked out from the marks of the MBs to the
left in the row, and ``unanalysed`` from the MB's own window marks in IDR
pictures), search mode and neighbour (from the committed MBs by address, not from a
column store), the interlock, the window and source positions at each
handshake, the S2 context and every S3 read. A row QP asked for twice in one
run is an error, and so are 5,000 cycles of a run without an issue or a
commit. A seed fails unless an MB of an IDR picture was left unanalysed at S1
and another only at S2.

Each seed runs 100 pictures of 4 to 160 MBs by 2 to 5 rows of every picture
type, with and without a window, and one reset in mid-traffic followed by a
picture started in the first cycle after it. The first picture (20 by 4 MBs)
runs with fixed stage times and a ready window and source buffer, and the
testbench measures the cycles from the search unit turning idle to the next
S1 handshake. ``make test-issue`` runs seeds 1 to 4 in the simulator, seed 1
in Verilator and seed 1 from a random initial state of ``gv_issue``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Result
   * - issue overhead per MB, 20 by 4 MBs, window and source ready
     - 2.0 cycles (limit 8)
