Read DMA
========

The read DMA (``gv_rdma``) carries every AXI read of the encoder. Four
clients hand it two-dimensional requests: the source fetch reads source
pixels, the reference window fill reads the reference picture, and
pre-analysis reads the region-of-interest mask and the previous motion map.
Each client has a two-entry
request queue and a splitter that cuts the request into row bursts of at most
four beats that never cross a 4 KB boundary. A round-robin arbiter issues one
burst per cycle onto the AXI read address channel. Every read uses ARID 0, so
data returns in issue order, and a tag queue that holds one entry per burst
routes each returning beat to its client.

Up to 16 bursts are in flight. A burst is issued as soon as a tag entry is
free and never waits for an earlier response, so at a read latency of 150
cycles the DMA keeps 16 bursts outstanding. A macroblock needs about 42 bursts
(168 beats), which this rate covers in about 390 cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``src_rd``
     - ``gv_rd_if.dma``
     - client 0, source pixels
   * - ``ref_rd``
     - ``gv_rd_if.dma``
     - client 1, reference window, and the reference copy of the
       reconstruction queue after an early close
   * - ``roi_rd``
     - ``gv_rd_if.dma``
     - client 2, ROI mask
   * - ``hist_rd``
     - ``gv_rd_if.dma``
     - client 3, motion map history
   * - ``axi``
     - ``gv_axi_rd_if.mgr``
     - AXI4 read channels (AR, R)
   * - ``err``
     - ``gv_err_if.src``
     - one-cycle report per failing burst
   * - ``idle``
     - output
     - no request queued, no burst in flight and no beat waiting for a client

Two parameters set the size. ``Outstanding`` (16) is the depth of the tag
queue and so the number of bursts in flight, and ``RequestDepth`` (2) is the
depth of each client's request queue. Both keep their defaults in the encoder
and are reduced only for the formal proof.

Requests
--------

A client presents a request with ``req_valid`` and ``req`` (``gv_rd_req_t``)
and holds both stable until ``req_ready``. The request covers ``rows`` rows of
``row_beats`` 16-byte beats each. The first row starts at ``addr`` and each
further row starts ``stride`` bytes after the previous one.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Rule
   * - ``addr``
     - 16-byte aligned
   * - ``stride``
     - multiple of 16 bytes, any value including 0
   * - ``row_beats``
     - 1 to 16
   * - ``rows``
     - 1 to 255
   * - ``tag``
     - returned unchanged with every beat of the request

There is no ready on the data side. A client must reserve room for every beat
of a request before it presents the request, and it takes one beat in any
cycle in which ``data_valid`` is high.

Data returns on ``data_valid``, ``data``, ``data_tag`` and ``data_bad``. The
beats of one request come in address order, row by row, and the requests of
one client complete in the order in which they were accepted. ``data_last``
marks the last beat of a request. The data, tag, last and bad signals are
shared by the four clients, and only ``data_valid`` is per client. A beat
reaches the client one cycle after its R handshake.

``req_ready`` is low while ``rst_n`` is low and in the first cycle after reset,
and otherwise high whenever the client's request queue has room. A request
reaches the address channel two cycles after its handshake at the earliest.

Splitting and arbitration
-------------------------

The splitter of a client works on one request at a time and produces one
burst per grant. A burst holds the smaller of four beats, the beats left in
the row, and the beats left before the next 4 KB boundary. The start of the
next row is added to the start of the current row in the cycle of the row's
last burst, so moving to a new row costs no cycle. The splitter keeps each
address as two 16-bit halves with the carry out of the low half not yet taken
by the high half, so that add is 16 bits wide, and the carry is taken when the
burst address is formed.

The arbiter grants one burst per cycle among the clients that have a burst
ready, starting with the client after the one granted last (source, reference,
ROI, motion map, then source again). The turn passes after every burst, so the
bursts of different clients interleave on the bus, and a client with a burst
ready waits for at most three bursts of the other clients. Reset makes the
motion map client the last one granted, so the source client is served
first. A client that is flushing takes
no grant.

A granted burst enters a two-entry address queue, which drives the AR channel
from registers, and the tag queue at the same time. From that moment it counts
as issued, and its data is either delivered or, for a flushed client,
discarded.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - AR field
     - Value
     - Note
   * - ``arid``
     - 0
     - one ID, data in order
   * - ``arlen``
     - 0 to 3
     - one to four beats
   * - ``arsize``
     - 4
     - 16 bytes
   * - ``arburst``
     - INCR
     -
   * - ``arlock``, ``arprot``, ``arqos``
     - 0
     -
   * - ``arcache``
     - ``4'b0011``
     - bufferable, modifiable

``rready`` is high in every cycle after the first cycle out of reset. The DMA
counts the beats of each burst from its own tag entry and does not use
``rlast`` or ``rid`` to route data.

Read errors
-----------

A SLVERR or DECERR response does not change the flow of data. Every beat of
the failing burst is delivered to its client, so the client receives
exactly the number of beats it requested. The beat that carries the first
error response of a burst and every later beat of that burst have
``data_bad`` set, and the content of a bad beat is undefined. The beats
before it are not marked. Later bursts continue normally.

For each failing burst the DMA raises ``err.valid`` for one cycle, one cycle
after the first erroring beat, with ``err.err`` holding ``is_write`` 0, the
client, the response and the start address of the burst. The error policy
(filler macroblocks, IDR on the next picture) belongs to the sequencer.

Flush
-----

A client flushes by raising ``flush`` and holding it until ``flush_done`` is
high. While ``flush`` is high the DMA:

* clears the client's request queue and drops the request in progress,
* drops any request accepted in a cycle in which ``flush`` is high, including
  the cycle in which it rises,
* issues no new burst for the client,
* discards the beats of the client's bursts still in flight, with
  ``data_valid`` held low from the cycle in which ``flush`` rises.

``flush_done`` is high while ``flush`` is high and none of the client's bursts
is in flight, at the latest two cycles after the last beat of the client's
last burst. Beats of the other clients are neither lost nor added, and their
order is unchanged. A request presented after ``flush`` falls is handled
normally.

Reset
-----

While ``rst_n`` is low the DMA issues no AR, accepts no request and drives
``rready``, ``data_valid`` and ``err.valid`` low. Reset clears the request
queues, the splitters, the tag queue and the address queue, so bursts in
flight are forgotten. The AXI subordinate must forget them too, because no R
beat may arrive for a burst issued before the reset. The first request can be
presented in the first cycle out of reset, and it is accepted in the next
cycle.

Storage
-------

All state is in flip-flops. The tag queue holds 16 entries of 45 bits
(client, tag, beat count, last-of-request flag and burst address), the
request queues hold 2 entries of 69 bits for each of the four clients, and the address queue
holds 2 entries of 34 bits. The data register is 128 bits wide.

Synthesis
---------

The figures below are for the slow corner of the ASAP7 library (RVT cells) at
a clock period of 1,667 ps, with 500 ps input and output delays on every port,
from ``make synth SYNTH_TOP=gv_rdma`` with the four clients.
The slack is taken from ideal clocks and fan-out wire loads, before any buffer
is inserted.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Result
   * - cells
     - 8,165
   * - registers
     - 2,001
   * - area
     - 1,158 um\ :sup:`2`
   * - worst setup slack
     - +85 ps

The arbiter forms its grants one-hot, so a flush input passes only a few
gates before the splitters, and each splitter field chooses between two
successors that are formed from registers alone. The data register loads in
every cycle, so its 128 enables are not driven by the beat strobe.

Verification
------------

Checkers
~~~~~~~~

Two checker modules are bound into every instance of ``gv_rdma``.
``gv_axi_rd_chk`` holds the AXI4 read rules seen from the manager side and
can be bound to any read manager. ``gv_rdma_chk`` holds the rules of the
client interface and the internal invariants. It keeps its own count of
bursts per client and of the beats each request still owes, independent of
the tag queue.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Rule
   * - ``ar_stable``
     - ARVALID and the AR payload stay stable until ARREADY
   * - ``ar_shape``
     - at most four beats, 16-byte aligned, no 4 KB crossing
   * - ``ar_limit``
     - at most 16 bursts between AR handshake and last R beat
   * - ``r_requested``
     - no RVALID without an outstanding burst
   * - ``r_last``
     - RLAST exactly on the last beat of the oldest burst
   * - ``reset_quiet``
     - ARVALID and RREADY low from the first reset edge
   * - ``rready_high``
     - RREADY high out of reset
   * - ``quiet_in_reset``
     - no ready, ``data_valid``, ``flush_done``, error report, ARVALID or RREADY
       while ``rst_n`` is low
   * - ``r_tagged``
     - every R beat finds a tag entry
   * - ``r_last_aligned``
     - RLAST agrees with the end of the burst in the tag entry
   * - ``r_retire``
     - the last beat of a burst retires its tag entry
   * - ``tags_match_bursts``
     - tag entries equal bursts in the address queue plus bursts outstanding
   * - ``req_stable``, ``req_legal``
     - request held until ready and within the field rules
   * - ``data_requested``
     - no beat for a client that is owed none
   * - ``data_last_exact``, ``data_tag_echo``
     - ``data_last`` exactly on the last beat of a request, tag echoed
   * - ``fair_grant``
     - a waiting client is passed over by at most three grants
   * - ``flush_held``, ``flush_no_issue``
     - flush held until ``flush_done``, no grant to a flushing client
   * - ``flush_done_clean``
     - ``flush_done`` only with ``flush`` high and none of the client's bursts
       in flight
   * - ``err_pulse``
     - an error report follows an error response
   * - ``progress``
     - an R beat at least every 5 cycles while work is left, no request
       arrives and the subordinate answers at once
   * - ``drain_bounded``, ``drain_delivered``
     - idle and every expected beat delivered within a bound under the same
       conditions

Testbench
~~~~~~~~~

``tb_rdma`` drives the four clients with random requests and reads through
the behavioral AXI memory (``gv_axi_mem``), which holds random data. The
expected beats of a request are computed by the testbench when the request is
accepted, from the request fields and the memory contents, with its own burst
split, so every data, tag, last and bad flag is checked against a model that
shares nothing with the design. The run goes through these steps:

#. A request presented while ``rst_n`` is low and held, which must be refused
   in reset and in the first cycle out of it, accepted in the next cycle and
   completed.
#. Random requests at a read latency of 1 to 8 cycles, and then of 20 to 150
   cycles with gaps between R beats, AR backpressure and gaps between
   requests. Random strides, zero strides and start addresses just below a
   4 KB boundary are included.
#. The throughput measurement at a fixed latency of 150 cycles.
#. Error injection: persistent and one-time SLVERR and DECERR ranges that
   start inside a burst. Every beat must arrive with the right bad flag, the
   number of error reports must equal the number of failing bursts, and each
   report must name a client that read a failing burst at the reported
   address.
#. Two flushes of each client in mid-traffic at a latency of 40 to 150 cycles.
#. Three resets in mid-traffic, each followed by traffic. Then one reset in
   mid-traffic for each client, with a request of that client presented
   during the reset and checked as in the first step.

Every client must carry traffic and receive at least one error report in
each seed. In every cycle with ``rst_n`` low, the first one included, the
testbench
checks that ``req_ready``, ``data_valid`` and ``flush_done`` of every client,
``err.valid``, ARVALID and RREADY are low. After every step the testbench
waits until the DMA is idle, every expected beat has arrived and the memory has
no burst outstanding. The short-latency step
drains against a memory that answers in one cycle, which puts the
``progress`` and drain assertions to work. A run from random
initial state uses the same testbench.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measurement (read latency 150 cycles, no backpressure)
     - Result
   * - outstanding bursts, maximum
     - 16 (required 16)
   * - outstanding bursts, mean over 3,000 cycles
     - 15.8
   * - R beats per cycle
     - 0.37 to 0.39

Proof
~~~~~

The formal wrapper ``gv_rdma_formal`` places the DMA with 2 tag entries and
one-entry request queues next to an unconstrained subordinate. The
subordinate may stall ARREADY and RVALID at will and answer any beat with any
response, and its only obligations are that no R beat arrives without an
outstanding burst and that RLAST falls on the last beat of the burst. The
clients send legal one-row requests of one or two beats at any address, hold
them until ready, and may flush at any time. Once the free input ``calm``
rises it stays high, the subordinate stops stalling (ARREADY high, RVALID high
whenever a burst is outstanding) and no further request arrives.

The wrapper counts the beats each client is owed: it adds the beats of every
request accepted while ``flush`` is low, subtracts every delivered beat, and
clears the count while ``flush`` is high.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``tags_match_bursts``
     - tag entries equal bursts in the address queue plus outstanding bursts,
       so every accepted AR keeps its entry until its last beat
   * - ``ar_limit``
     - outstanding bursts never exceed the tag queue depth
   * - ``r_tagged``, ``r_last_aligned``
     - every R beat, with any response, is taken by the oldest tag entry, and
       the entry retires with the subordinate's last beat
   * - ``data_requested``
     - no beat is delivered to a client that is owed none
   * - ``flush_done_clean``
     - ``flush_done`` only with none of the client's bursts in flight
   * - ``progress``
     - after ``calm``, while the DMA is not idle, an R beat is taken at least
       every 5 cycles

Helper invariants are proved with them. They name internal registers at the
proof size and so have no counterpart in simulation:

* the beats each client is owed equal the beats the DMA holds for it in its
  request queue, its splitter, its tag entries and its data register,
* the oldest tag entries match the outstanding bursts in length, the younger
  ones match the address queue, and the beat counter matches the
  subordinate's,
* the per-client burst counters match the tag entries of each client,
* the queue pointers are consistent, and the splitter and request queue hold
  only legal values.

All properties and helpers are proved together as one assertion by
k-induction with a depth of 6 cycles (the task ``prove``), so the proof is
unbounded. Because no request arrives after ``calm``, the work left in the
DMA is finite (at most 20 beats at the proof size, four for each client and
four in the tag queue), and ``progress`` bounds the time to drain it. Every
outstanding burst of every client is therefore retired, with its beats
delivered or discarded by a flush, within 105 cycles after the
subordinate stops stalling, whatever responses it returned. The task
``cover`` shows in at most 7 cycles that an error report of each of the four
clients, a full tag queue, a discarded beat, a finished flush on every client
and a calm stall of 3 cycles are reachable, so the assumptions leave these
cases open.

The proof runs from the repository root with
``sby --prefix build/rdma/formal -f dv/formal/rdma/rdma.sby`` and takes about
30 seconds. Every property except the helpers is also a
concurrent assertion in ``gv_rdma_chk`` and runs in every simulation, where
``drain_bounded`` and ``drain_delivered`` add the end-to-end drain rule at the
full size.
