Write DMA
=========

The write DMA (``gv_wdma``) carries every AXI write of the encoder. Three
clients hand it bursts: the deblocking filter writes the reconstruction, the
bitstream writer writes the byte stream ring, and pre-analysis writes the
motion map. The DMA queues each client's requests and takes each client's
data into a beat buffer of its own. A burst becomes eligible once all of its
data is held in the buffer. The DMA picks one eligible burst at a time in
round-robin order, issues it on the AXI write address channel and sends its
data from the buffer on the write data channel in the same order. Write
responses return in order on one AXI ID, and each is handed back to the client
that issued the burst. Up to 16 bursts are in flight, and no burst waits for an
earlier response before it is issued, so the data channel can carry one beat
per cycle for as long as the interconnect accepts it.

Because an address is issued only for data already held, the data channel
never waits for a client. A client that is slow to supply its data delays only
its own bursts, and its data can wait on any event, including writes of the
other clients.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low
   * - ``recon_wr``
     - ``gv_wr_if.dma``
     - client 0, reconstruction
   * - ``ring_wr``
     - ``gv_wr_if.dma``
     - client 1, byte stream ring
   * - ``mmap_wr``
     - ``gv_wr_if.dma``
     - client 2, motion map
   * - ``axi``
     - ``gv_axi_wr_if.mgr``
     - AXI4 write channels (AW, W, B)
   * - ``err``
     - ``gv_err_if.src``
     - one-cycle report per write error response
   * - ``idle``
     - output
     - every client idle

Client interface
----------------

A client requests a burst with ``req_valid`` and ``req`` (``gv_wr_req_t``),
then supplies exactly ``req.beats`` data beats on ``wvalid``, ``wdata`` and
``wstrb``, with ``wlast`` on the last one. Bursts of one client carry their data
in request order. A client can issue requests ahead of their data, and the
data can follow at any later time. ``req`` and the data beat are held stable
while their valid is high and the ready is low.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Rule
   * - ``req.addr``
     - 16-byte aligned
   * - ``req.beats``
     - 1 to 16, and the burst does not cross a 4 KB boundary
   * - ``req_ready``
     - high when the client's request queue (two entries) has room
   * - ``wready``
     - high when an accepted request of the client still owes data and the
       client's beat buffer (16 beats) has room, whether or not the burst
       has been granted
   * - ``bvalid``
     - one-cycle pulse per burst, in the client's request order
   * - ``berr``
     - valid with ``bvalid``, set for a SLVERR or DECERR response
   * - ``idle``
     - high when the client has no burst accepted and not yet answered

The client's ``wlast`` is checked by the bound checker, but the DMA does not
use it. The AXI ``WLAST`` is generated from the burst length, so a client fault
cannot break the AXI protocol.

Beat buffers
------------

Each client has a 16-beat buffer of data and strobes. The buffers of the three
clients share one ``gv_ram_1r1w`` of 48 words of 144 bits, in which client
``c`` owns words ``16 c`` to ``16 c + 15`` and keeps a write and a read pointer
into them. A beat is taken from the client whenever ``wready`` is high and
enters a two-entry skid buffer of its own client. In every cycle one skid
buffer writes its oldest beat into the RAM, the clients taking turns in
round-robin order among those that wait, so ``wready`` never depends on another
client. A client's room is 16 beats less the beats in its skid buffer and in
its part of the RAM. With one client writing, its beats pass the skid buffer
at one per cycle.

The lengths of the client's accepted requests whose data is still arriving
wait in a two-entry fill queue. ``wready`` is high while the fill queue is not
empty and the client has room. The beat that completes the request at the
head of the fill queue is marked in the skid buffer, and that length leaves
the fill queue. When the marked beat is written into the RAM, the client's
count of complete requests rises by one. The count falls by one at each grant
of the client. Requests complete in request order, so a complete request is
always the head of the client's request queue, and the client is eligible for
a grant while its count is not zero. A granted burst therefore has every beat
in the RAM before its address is issued.

A burst of 16 beats needs the whole buffer, so the client's next burst can
only complete as the previous one drains onto the bus. With three clients
writing full bursts the data channel still carries one beat per cycle.

Arbitration
-----------

Arbitration is per burst. In every cycle where a burst can be issued, the DMA
grants the first client with an eligible request, starting at the client after
the previous winner and wrapping around. A burst can be issued when the
two-entry address queue has room and fewer than 16 bursts are in flight,
counting a burst granted in the previous cycle. Both are judged from
registered counts, so ``AWREADY`` does not reach the grant. A burst is in
flight from its grant until its write response. The granted request leaves the
client's queue at the grant, and the burst is written into the address queue
and both order FIFOs in the next cycle, so ``AWVALID`` can rise two cycles
after the grant. A request whose last beat is taken in cycle t is granted in
cycle t+1 at the earliest and appears on AW in cycle t+3.

Ordering
--------

One cycle after the grant, the burst's client and length are written into a
data order FIFO, and its client and address into a response order FIFO. Both
are 16 entries deep. The data channel serves the bursts in grant order: it takes the
beats of the client at the head of the data order FIFO from that client's
beat buffer, passes them through a three-entry buffer to AXI ``W``, and moves
to the next burst after the last beat. A beat is read from the RAM at the read
pointer of the current client in the cycle in which it is taken for the bus,
and reaches the W buffer in the next cycle, so its entry is reserved at the
read. The third entry covers that cycle, and
the data channel still carries one beat per cycle while ``WREADY`` is high. The next burst's first beat can follow the
previous burst's last beat in the next cycle. Data of a granted burst can
reach the bus before its address is accepted, which AXI allows, but never
before the grant. Since every granted burst is complete in its buffer, the
data channel stalls only on ``WREADY``.

Writes of different clients are not ordered against each other except through
the grant order. Two clients that write the same address see the result of
whichever burst is granted last, so clients must not share an address range.

Response routing
----------------

``BREADY`` is high whenever ``rst_n`` is high. Every write response is matched
to the head of the response order FIFO, which gives the client, and the head is
removed. The client's ``bvalid`` is asserted in the cycle after the AXI B
handshake, with ``berr`` set when ``BRESP`` is SLVERR or DECERR. At most one
client sees ``bvalid`` in a cycle. A response that arrives with no burst in
flight is a subordinate fault. It is ignored by the DMA and flagged by the
bound checker.

Idle
----

Each client has a count of its queued requests and of its bursts in flight.
The client's ``idle`` is high when both are zero. It falls in the cycle after
the request handshake and rises in the cycle in which ``bvalid`` of the
client's last burst is asserted. The sequencer uses the reconstruction and
motion map clients' ``idle`` to complete a picture, and the bitstream writer
publishes a NAL unit only when the ring client is idle. The ``idle`` output is
the AND of the three.

Errors
------

A write error response does not change the DMA's behaviour. The burst is
answered with ``berr`` set, and ``err`` carries a one-cycle report in the same
cycle as the client's ``bvalid``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field of ``err.err``
     - Value
   * - ``is_write``
     - 1
   * - ``client``
     - client of the burst (``wr_client_e``)
   * - ``resp``
     - SLVERR (2) or DECERR (3)
   * - ``addr``
     - start address of the burst

The response to an error is left to the client. The bitstream writer
retries a failed ring burst once, and the sequencer records errors of the
other two clients in the picture's status.

Reset
-----

While ``rst_n`` is low, ``AWVALID``, ``WVALID``, ``BREADY``, every
``req_ready``, ``wready`` and ``bvalid``, and ``err.valid`` are held low, from
the first cycle of reset, so no transfer is offered or accepted. The first
clock edge in reset clears the request queues, the skid buffers, the pointers
and counts of the beat buffers, the order FIFOs, the address queue, the data buffer, the
arbitration pointer and the counts. The RAM contents are not reset, because a
word is read only after it has been written. Beats buffered for bursts not yet
granted are dropped. Bursts in
flight are forgotten and their responses are never delivered, so the AXI
subordinate must be reset with the DMA. A request presented in the first cycle
after reset is accepted in that cycle.

AXI fields
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``AWID``
     - 0
   * - ``AWLEN``
     - beats minus 1 (0 to 15)
   * - ``AWSIZE``
     - 4 (16 bytes)
   * - ``AWBURST``
     - INCR
   * - ``AWLOCK``
     - 0
   * - ``AWCACHE``
     - 0011 (bufferable, modifiable)
   * - ``AWPROT``
     - 0
   * - ``AWQOS``
     - 0

Verification
------------

``gv_wdma_chk`` checks the client side: request and data stable until
accepted, legal requests, the beat count of every burst against its request,
a grant only when the beats taken from the client and not yet granted cover
the whole burst, the current burst's buffer never empty while the data channel
serves it, at most 16 bursts in flight, ``bvalid`` only for a client with an
accepted burst, one ``bvalid`` at a time, and ``idle`` against both the
client's count of accepted bursts and the DMA's own counts. ``gv_axi_wr_chk``
checks the AXI side: nothing offered in reset, AW and W stable until accepted,
the burst shape, no 4 KB crossing, ``WLAST`` on the last beat of every burst,
``BREADY`` high and at most 16 bursts outstanding. The testbench ``tb_wdma``
compares the memory model's contents with a scoreboard built from the client
traffic, and it measures at least 0.95 beat per cycle with the bus always
ready, a share of at least one quarter of the beats for each of three busy
clients, and 16 bursts outstanding under long response latency with bursts of
one to four beats. With long bursts the data channel, not the limit of 16,
bounds the bursts in flight, because no address leaves before its data. In one
phase the reconstruction client withholds the data of its accepted bursts until
the other two clients have had 150 bursts each answered, under 10% write
backpressure. The phase fails when the other clients have not finished within
60,000 cycles.

Synthesis
---------

``make synth SYNTH_TOP=gv_wdma`` synthesizes the unit alone for ASAP7 at the
slow corner and 1667 ps, with the beat RAM (6,912 bits) mapped to three
64x64 register file macros, and the constraints of the whole design.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Result
   * - cells
     - 9,342
   * - registers
     - 2,535
   * - area
     - 2,044 um\ :sup:`2`
   * - worst setup slack
     - +250 ps

The same run on the earlier design, which held the three beat buffers in
flip-flops, gave 30,182 cells, 8,416 registers and 4,450 um\ :sup:`2`.
