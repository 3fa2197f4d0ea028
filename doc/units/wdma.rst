Write DMA
=========

The write DMA (``gv_wdma``) carries every AXI write of the encoder. Three
clients hand it bursts: the deblocking filter writes the reconstruction, the
bitstream writer writes the byte stream ring, and pre-analysis writes the
motion map. The DMA queues each client's requests, picks one burst at a time
in round-robin order, issues it on the AXI write address channel and steers
the client's data onto the write data channel in the same order. Write
responses return in order on one AXI ID, and each is handed back to the client
that issued the burst. Up to 16 bursts are in flight, and no burst waits for an
earlier response before it is issued, so the data channel can carry one beat
per cycle for as long as the interconnect accepts it.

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
data of an accepted burst must follow without waiting for any later event of
the DMA other than ``wready``. ``req`` and the data beat are held stable while
their valid is high and the ready is low.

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
     - high only while the client's burst is the next one on the data channel
   * - ``bvalid``
     - one-cycle pulse per burst, in the client's request order
   * - ``berr``
     - valid with ``bvalid``, set for a SLVERR or DECERR response
   * - ``idle``
     - high when the client has no burst accepted and not yet answered

The client's ``wlast`` is checked by the bound checker, but the DMA does not
use it. The AXI ``WLAST`` is generated from the burst length, so a client fault
cannot break the AXI protocol.

Arbitration
-----------

Arbitration is per burst. In every cycle where a burst can be issued, the DMA
grants the first client with a queued request, starting at the client after
the previous winner and wrapping around. A burst can be issued when the
address register is empty or is being accepted in that cycle, and when fewer
than 16 bursts are in flight. A burst is in flight from its grant until its
write response. The granted request leaves the client's queue, and ``AWVALID``
rises in the next cycle. A request accepted in cycle t can therefore appear on
AW in cycle t+2 at the earliest.

Ordering
--------

At the grant, the burst's client and length are written into a data order
FIFO, and its client and address into a response order FIFO. Both are 16
entries deep. The data channel serves the bursts in grant order: it raises
``wready`` of the client at the head of the data order FIFO, passes that
client's beats through a two-entry buffer to AXI ``W``, and moves to the next
burst after the last beat. The next burst's first beat can follow the previous
burst's last beat in the next cycle. Data of a granted burst can reach the bus
before its address is accepted, which AXI allows, but never before the grant.
A slow client stalls the data channel for every client
behind it, because AXI requires data in address order on one ID.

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
clock edge in reset clears the request queues, the order FIFOs, the data
buffer, the arbitration pointer and the counts. Bursts in flight are forgotten
and their responses are never delivered, so the AXI subordinate must be reset
with the DMA. A request presented in the first cycle after reset is accepted in
that cycle.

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
at most 16 bursts in flight, ``bvalid`` only for a client with an accepted
burst, one ``bvalid`` at a time, and ``idle`` against both the client's count
of accepted bursts and the DMA's own counts. ``gv_axi_wr_chk`` checks the AXI
side: nothing offered in reset, AW and W stable until accepted, the burst
shape, no 4 KB crossing, ``WLAST`` on the last beat of every burst, ``BREADY``
high and at most 16 bursts outstanding. The testbench ``tb_wdma`` compares the
memory model's contents with a scoreboard built from the client traffic, and it
measures at least 0.95 beat per cycle with the bus always ready, a share of at
least one quarter of the beats for each of three busy clients, and 16 bursts
outstanding under long response latency.
