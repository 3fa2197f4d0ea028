Interface
=========

Geranium-VENC encodes NV12 pictures held in memory into H.264 Constrained
Baseline Annex B byte streams, one stream for the main picture and one for
the preview. The host programs two stream contexts over APB4 and submits
pictures as jobs. Each job is checked when it is submitted, waits in a
four-entry queue and runs to completion on the encoder, which reads and
writes memory through one 128-bit AXI4 manager. Every job that was accepted
ends with exactly one entry in an eight-entry completion FIFO, and one level
interrupt reports completions, rejections, wake events and bus errors. The
block has one clock (``clk``) and one synchronous active-low reset
(``rst_n``).

Ports
-----

The top level ``gv_venc_top`` has the ports below. Every port is sampled or
driven on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Width
     - Dir
     - Description
   * - ``clk``
     - 1
     - in
     - Clock, 600 MHz target
   * - ``rst_n``
     - 1
     - in
     - Synchronous reset, active low
   * - ``psel``
     - 1
     - in
     - APB select
   * - ``penable``
     - 1
     - in
     - APB enable (access phase)
   * - ``pwrite``
     - 1
     - in
     - APB write
   * - ``paddr``
     - 12
     - in
     - APB byte address; bits 1:0 are ignored
   * - ``pwdata``
     - 32
     - in
     - APB write data
   * - ``pstrb``
     - 4
     - in
     - APB write strobes, one per byte lane
   * - ``pprot``
     - 3
     - in
     - APB protection, ignored
   * - ``prdata``
     - 32
     - out
     - APB read data
   * - ``pready``
     - 1
     - out
     - APB ready
   * - ``pslverr``
     - 1
     - out
     - APB error response
   * - ``m_axi_awid``
     - 4
     - out
     - Write address ID, always 0
   * - ``m_axi_awaddr``
     - 32
     - out
     - Write address
   * - ``m_axi_awlen``
     - 8
     - out
     - Write burst length minus one, at most 15
   * - ``m_axi_awsize``
     - 3
     - out
     - Write beat size, always 4 (16 bytes)
   * - ``m_axi_awburst``
     - 2
     - out
     - Write burst type, always INCR
   * - ``m_axi_awlock``
     - 1
     - out
     - Always 0
   * - ``m_axi_awcache``
     - 4
     - out
     - Always 4'b0011
   * - ``m_axi_awprot``
     - 3
     - out
     - Always 3'b000
   * - ``m_axi_awqos``
     - 4
     - out
     - Always 0
   * - ``m_axi_awvalid``
     - 1
     - out
     - Write address valid
   * - ``m_axi_awready``
     - 1
     - in
     - Write address ready
   * - ``m_axi_wdata``
     - 128
     - out
     - Write data
   * - ``m_axi_wstrb``
     - 16
     - out
     - Write strobes
   * - ``m_axi_wlast``
     - 1
     - out
     - Last beat of a write burst
   * - ``m_axi_wvalid``
     - 1
     - out
     - Write data valid
   * - ``m_axi_wready``
     - 1
     - in
     - Write data ready
   * - ``m_axi_bid``
     - 4
     - in
     - Write response ID
   * - ``m_axi_bresp``
     - 2
     - in
     - Write response
   * - ``m_axi_bvalid``
     - 1
     - in
     - Write response valid
   * - ``m_axi_bready``
     - 1
     - out
     - Write response ready
   * - ``m_axi_arid``
     - 4
     - out
     - Read address ID, always 0
   * - ``m_axi_araddr``
     - 32
     - out
     - Read address
   * - ``m_axi_arlen``
     - 8
     - out
     - Read burst length minus one, at most 3
   * - ``m_axi_arsize``
     - 3
     - out
     - Read beat size, always 4 (16 bytes)
   * - ``m_axi_arburst``
     - 2
     - out
     - Read burst type, always INCR
   * - ``m_axi_arlock``
     - 1
     - out
     - Always 0
   * - ``m_axi_arcache``
     - 4
     - out
     - Always 4'b0011
   * - ``m_axi_arprot``
     - 3
     - out
     - Always 3'b000
   * - ``m_axi_arqos``
     - 4
     - out
     - Always 0
   * - ``m_axi_arvalid``
     - 1
     - out
     - Read address valid
   * - ``m_axi_arready``
     - 1
     - in
     - Read address ready
   * - ``m_axi_rid``
     - 4
     - in
     - Read data ID
   * - ``m_axi_rdata``
     - 128
     - in
     - Read data
   * - ``m_axi_rresp``
     - 2
     - in
     - Read response
   * - ``m_axi_rlast``
     - 1
     - in
     - Last beat of a read burst
   * - ``m_axi_rvalid``
     - 1
     - in
     - Read data valid
   * - ``m_axi_rready``
     - 1
     - out
     - Read data ready, high from the third cycle after ``rst_n`` rises
   * - ``irq``
     - 1
     - out
     - Interrupt, level, active high

APB4
~~~~

Registers are 32 bits wide at word-aligned addresses. A transfer to an
unmapped address completes with PSLVERR asserted, and a read of it returns 0.
Writes to read-only registers are ignored without an error, and reads of
write-only registers return 0. A write updates only the byte lanes whose
strobe is set. A command bit takes effect only when the byte lane that holds
it is strobed. PSTRB must be 0 for reads.

Every transfer completes without a wait state except a write to JOB_SUBMIT
with bit 0 set, for which PREADY is held low while the job is checked. The
check takes 7 wait states, and PREADY is never low for more than 16 cycles.
A transfer that starts in the first cycle after reset takes one more wait
state (see Reset).
Read data is taken from the register in the setup phase, and a write takes
effect at the clock edge that ends the access phase. The next transfer
therefore reads the written value.

AXI4
~~~~

Every burst is INCR with 16-byte beats and never crosses a 4 KB boundary.
Reads are split into bursts of at most 4 beats and writes into bursts of at
most 16 beats. At most 16 read bursts and 16 write bursts are outstanding.
Both IDs are always 0, so responses are expected in order. RREADY is high
from the third cycle after ``rst_n`` rises.

Register map
------------

Fields not listed read as 0 and ignore writes. Every RW field resets to 0,
except the pre-analysis settings and IDR_RATIO of the stream contexts
(section Stream contexts).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4756_0100
   * - 0x004
     - CTRL
     - RW
     - [0] ENABLE: jobs are handed to the encoder only while it is set
   * - 0x008
     - STATUS
     - RO
     - [0] BUSY (a job is running), [3:1] QUEUE_COUNT (0 to 4 queued jobs),
       [7:4] CPL_COUNT (0 to 8 completion entries), [8] QUEUE_FULL,
       [9] CPL_VALID
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [0] DONE (a completion entry was pushed), [1] ERROR (a completion with
       a status other than OK was pushed), [2] WAKE_MAIN, [3] WAKE_PREVIEW,
       [4] REJECT (a submission was rejected), [5] BUS_ERROR (an AXI error
       response was reported)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS
   * - 0x018
     - BUS_ERR_ADDR
     - RO
     - Address of the first AXI error captured since IRQ_STATUS.BUS_ERROR was
       last cleared
   * - 0x01C
     - BUS_ERR_INFO
     - RO
     - [1:0] RESP, [3:2] CLIENT, [4] IS_WRITE, [31] VALID

``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE, bit by bit, with no delay
after either register changes. A bit that is set by an event in the same
cycle as a write clears it stays set, so no event is lost.

BUS_ERR_ADDR and BUS_ERR_INFO hold the first error reported while VALID is
clear. Clearing IRQ_STATUS.BUS_ERROR clears both registers, and an error
reported in the cycle of that clear is captured. When a read error and a
write error are reported in the same cycle, the read error is captured.
CLIENT names the read client (0 source, 1 reference, 2 ROI mask, 3 motion
map) or, when
IS_WRITE is set, the write client (0 reconstruction, 1 ring, 2 motion map).

Stream contexts
~~~~~~~~~~~~~~~

The main context is at 0x100 and the preview context at 0x200 (stream 0 and
stream 1). Both have this layout.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - SIZE
     - RW
     - [11:0] WIDTH, [27:16] HEIGHT (displayed size in pixels; the coded size
       is rounded up to 16 and cropped in the SPS)
   * - +0x04
     - SRC_STRIDE
     - RW
     - [15:0] bytes, for both NV12 planes
   * - +0x08
     - RECON_STRIDE
     - RW
     - [15:0] bytes
   * - +0x0C
     - RECON_BASE0
     - RW
     - Reconstruction buffer 0
   * - +0x10
     - RECON_BASE1
     - RW
     - Reconstruction buffer 1
   * - +0x14
     - MMAP_BASE
     - RW
     - Motion map base
   * - +0x18
     - ROI_BASE
     - RW
     - ROI mask base
   * - +0x1C
     - RING_BASE
     - RW
     - Output ring base
   * - +0x20
     - RING_SIZE
     - RW
     - Output ring size in bytes
   * - +0x24
     - SLICE_CAP
     - RW
     - [15:0] slice byte cap for the whole NAL unit, 0 for no cap
   * - +0x28
     - IDR_PERIOD
     - RW
     - [15:0] pictures between IDR pictures, 0 for the first picture and
       forced ones only
   * - +0x2C
     - MODE
     - RW
     - [0] MMAP_EN, [1] ROI_EN, [2] RC_EN
   * - +0x30
     - QP_LIMITS
     - RW
     - [5:0] QP_MIN, [13:8] QP_MAX, [18:16] ROW_STEP
   * - +0x34
     - RC_TARGET
     - RW
     - [23:0] target bytes per picture
   * - +0x38
     - RC_BUCKET
     - RW
     - [27:0] leaky bucket size in bytes
   * - +0x3C
     - RC_CTRL
     - RW
     - [6:0] BUCKET_HIGH (percent of the bucket), [31:16] SCENE_THRESHOLD
   * - +0x40
     - PRE_GAIN
     - RW
     - [7:0] STILL_GAIN, [15:8] MOTION_GAIN (unsigned 4.4 fixed point)
   * - +0x44
     - PRE_STILL_OFFSET
     - RW
     - [15:0]
   * - +0x48
     - PRE_MOTION_OFFSET
     - RW
     - [15:0]
   * - +0x4C
     - PRE_FLOOR
     - RW
     - [5:0] PERCENTILE (bin rank out of 64), [31:16] FLOOR_MAX (noise floor
       clamp)
   * - +0x50
     - WAKE_THRESHOLD
     - RW
     - [14:0] moving MBs inside the ROI that fire the wake event
   * - +0x54
     - PRE_HIST
     - RW
     - [7:0] LEVEL_GAIN (unsigned 4.4), [11:8] LEVEL_STEP (levels per
       picture), [15:12] EXPLAIN (sixteenths), [31:16] LEVEL_OFFSET
   * - +0x58
     - PRE_COLD
     - RW
     - [7:0] COLD_GAIN (unsigned 4.4), [31:16] COLD_OFFSET
   * - +0x5C
     - RC_IDR
     - RW
     - [5:0] IDR_RATIO (target of an IDR picture in quarters of RC_TARGET)
   * - +0x60
     - RING_RDPTR
     - RW
     - Host read pointer: [30:0] byte offset in the ring, [31] wrap bit
   * - +0x64
     - RING_WRPTR
     - RO
     - Published write pointer, same format
   * - +0x68
     - STATE
     - RO
     - [0] REF_VALID, [1] REF_BUF, [2] REF_DAMAGED, [3] SKIP_NEXT,
       [4] MMAP_HIST (the last picture left a motion map that the next one
       can take as history), [5] PREV_STILL (the reference picture of rate
       control was mostly still), [14:6] QP6 (picture QP of the stream in
       sixths of a QP), [31:16] FRAME_NUM
   * - +0x6C
     - NOISE_FLOOR
     - RO
     - [15:0] current noise floor
   * - +0x70
     - BUCKET_LEVEL
     - RO
     - Leaky bucket level in bytes
   * - +0x74
     - STREAM_CMD
     - WO
     - [0] RESET_STATE: clears the stream state (so the next picture is IDR)
       and both ring pointers
   * - +0x78
     - MMAP_PREV
     - RO
     - Base of the motion map that the last picture wrote

Offsets from +0x7C up are unmapped. STATE, NOISE_FLOOR,
BUCKET_LEVEL and MMAP_PREV show the stream state that the encoder keeps
between pictures.
It resets to 0 and is written by the encoder at the end of every job of the
stream that was not aborted in the queue.

RESET_STATE is refused with PSLVERR, and has no effect, while a job of the
stream is queued or running. A job counts as running from its hand-over to
the encoder until its completion entry is pushed.

Rate control also keeps a row table for each stream, which predicts the
bits of the rows of a picture from the stream's last P picture coded
normally (section Rate rules of the Rate control document). It is not part
of STATE. A reset of the block clears it, and so does the setup of an IDR
picture that is not analysed, such as the first picture after RESET_STATE,
which therefore steers by a flat table.

Under rate control an IDR picture has a target of RC_TARGET x IDR_RATIO / 4
bytes. IDR_RATIO resets to 6 (one and a half times the P target), and
RESET_STATE leaves it unchanged. After a picture coded without rate control, QP6 is six times
JOB_CTRL.QP.

The pre-analysis fields reset to the default settings below, with which the
static scene and moving figure figures of the requirements are measured.
RESET_STATE leaves them unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Default
     - Effect
   * - PRE_GAIN.STILL_GAIN
     - 0x20
     - still below twice the floor plus the offset
   * - PRE_GAIN.MOTION_GAIN
     - 0x20
     - moving above twice the floor plus the offset, by the MB's SAD or its
       scaled largest 8x8 quadrant SAD, and above the MB's level threshold
       when it has history
   * - PRE_STILL_OFFSET
     - 256
     -
   * - PRE_MOTION_OFFSET
     - 512
     -
   * - PRE_FLOOR.PERCENTILE
     - 32
     - the floor is the median MB SAD of the previous picture
   * - PRE_FLOOR.FLOOR_MAX
     - 2048
     - also the floor of the P picture after an IDR picture that is not
       analysed, such as the first P picture of a stream
   * - PRE_HIST.LEVEL_GAIN
     - 0x18
     - moving only above 1.5 times the MB's background level plus the offset
   * - PRE_HIST.LEVEL_STEP
     - 1
     - the level rises by at most 1 (256 SAD) a picture
   * - PRE_HIST.EXPLAIN
     - 15
     - a change is explained by motion when the best integer SAD is below
       15/16 of the zero-vector SAD
   * - PRE_HIST.LEVEL_OFFSET
     - 768
     -
   * - PRE_COLD.COLD_GAIN
     - 0x30
     - an MB without history is moving above three times the floor plus the
       cold offset
   * - PRE_COLD.COLD_OFFSET
     - 2048
     -

Job submission window
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x300
     - JOB_SRC_LUMA
     - RW
     - Source luma plane address
   * - 0x304
     - JOB_SRC_CHROMA
     - RW
     - Source interleaved CbCr plane address
   * - 0x308
     - JOB_CTRL
     - RW
     - [0] STREAM, [1] FORCE_IDR, [13:8] QP (picture QP when RC_EN is clear,
       and the QP of the first picture)
   * - 0x30C
     - JOB_SUBMIT
     - WO
     - Writing 1 to bit 0 checks the job and submits it. PREADY stays low
       until the check ends
   * - 0x310
     - SUBMIT_STATUS
     - RO
     - [3:0] STATUS of the last submission (0 accepted, else the rejection
       code), [15:8] JOB_ID assigned (valid when accepted), [16] ACCEPTED
   * - 0x314
     - JOB_ABORT
     - WO
     - [7:0] JOB_ID to abort
   * - 0x318
     - ABORT_STATUS
     - RO
     - [1:0] result of the last abort: 0 no such job queued or running,
       1 queued job marked, 2 running job aborted

Job IDs are assigned by the hardware. The first job accepted after reset
gets 0, and every accepted job gets the next value, wrapping after 255.
SUBMIT_STATUS.JOB_ID keeps its previous value after a rejection.

Completion FIFO
~~~~~~~~~~~~~~~

The registers show the oldest entry. They read as 0 when the FIFO is empty.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x380
     - CPL_INFO
     - RO
     - [7:0] JOB_ID, [8] STREAM, [15:12] STATUS, [17:16] PIC_TYPE,
       [18] REF_BUF, [19] WAKE, [31] VALID
   * - 0x384
     - CPL_BYTES
     - RO
     - Bytes written to the ring for the picture
   * - 0x388
     - CPL_RING_START
     - RO
     - [30:0] ring offset of the picture's first byte, without the wrap bit
   * - 0x38C
     - CPL_SLICES
     - RO
     - [15:0] slices
   * - 0x390
     - CPL_FILLERS
     - RO
     - [14:0] filler MBs
   * - 0x394
     - CPL_MBS
     - RO
     - [14:0] committed MBs (of interest after an abort or ring exhaustion)
   * - 0x398
     - CPL_POP
     - WO
     - Writing 1 to bit 0 removes the oldest entry, with no effect when the
       FIFO is empty

PIC_TYPE is 0 for IDR, 1 for P, 2 for a skip-only P picture and 3 when no
picture was coded. REF_BUF names the reconstruction buffer that holds the
stream's reference after the job.

Memory formats
--------------

Every address and stride below is a byte value and must be a multiple of 16.

Source
   NV12. The luma plane is at JOB_SRC_LUMA, width by height bytes with rows
   SRC_STRIDE apart. The chroma plane is at JOB_SRC_CHROMA and holds
   interleaved Cb,Cr byte pairs, width bytes by height/2 rows, also
   SRC_STRIDE apart. When the size is not a multiple of 16, the encoder
   extends the picture by repeating its last column and last row. It never
   reads a row below the picture, nor a 16-byte beat that starts at or right
   of the width. A beat that straddles the width lies inside SRC_STRIDE and
   is read whole.

Reconstruction buffers
   Each buffer holds the coded (MB-aligned) picture after deblocking. Luma is
   at RECON_BASEn with rows RECON_STRIDE apart, and interleaved CbCr follows
   at RECON_BASEn + RECON_STRIDE x coded height, coded height/2 rows. Every
   coded picture, a skip-only picture included, writes its reconstruction
   into the buffer that does not hold the reference (for a skip-only picture
   a copy of the reference), and REF_BUF then names that buffer. STATE.REF_BUF
   and the completion's REF_BUF name the buffer that holds the reference.

ROI mask
   One bit per MB, read only when ROI_EN is set. MB row r starts at
   ROI_BASE + r x 16 x ceil(mb_cols/128) bytes, and MB x is bit (x mod 8) of
   byte x/8 of its row, least significant bit first. With ROI_EN clear every
   MB is inside the ROI.

Motion map
   One byte per MB, written row by row when MMAP_EN is set. MB row r starts
   at MMAP_BASE + r x (mb_cols rounded up to 16). Bit 0 is set for a moving
   MB, bit 1 for an MB inside the ROI and bit 2 for an MB coded as P_Skip.
   Bits 7:3 hold the MB's background level, in units of 256 of zero-vector
   SAD (section Motion-map history). The padding bytes of a row are never
   written.

Output ring
   The stream's Annex B byte stream is written at RING_BASE + write offset
   and wraps at RING_SIZE. Every NAL unit starts with the 4-byte start code
   00 00 00 01. The pointers hold a byte offset in bits 30:0 and a wrap bit
   in bit 31, which toggles each time the offset wraps. The free space is
   RING_SIZE minus (WRPTR - RDPTR), taking the wrap bit into account.
   RING_WRPTR only ever points at the end of a complete picture. The host
   consumes bytes up to RING_WRPTR and then writes RING_RDPTR.

Job life cycle
--------------

The host writes the stream context and the job window, then writes
JOB_SUBMIT. The checks below run in the order given, and the first one that
fails gives the rejection code. A rejected job is never queued, raises
IRQ_STATUS.REJECT and consumes no job ID, and its JOB_SUBMIT write completes
without PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Check
     - Code
   * - The queue holds 4 jobs
     - REJ_QUEUE_FULL (8)
   * - Width or height odd, or outside 64 to 2560 by 32 to 2048
     - REJ_SIZE (9)
   * - JOB_CTRL.QP, QP_MIN or QP_MAX above 51, or QP_MIN above QP_MAX
     - REJ_QP (10)
   * - JOB_SRC_LUMA, JOB_SRC_CHROMA, RECON_BASE0, RECON_BASE1, MMAP_BASE
       (when MMAP_EN), ROI_BASE (when ROI_EN), RING_BASE, SRC_STRIDE,
       RECON_STRIDE or RING_SIZE not a multiple of 16
     - REJ_ALIGN (11)
   * - SRC_STRIDE below the width, or RECON_STRIDE below the coded width
     - REJ_STRIDE (12)
   * - Two written buffers overlap, or a written buffer overlaps a source
     - REJ_OVERLAP (13)
   * - RING_SIZE below 4 x coded MBs + 1024 + the effective cap (SLICE_CAP,
       or 65536 when it is 0), or SLICE_CAP not 0 and below 800
     - REJ_RING (14)
   * - BUCKET_HIGH above 100, or IDR_RATIO below 4
     - REJ_PARAM (15)

The written buffers are both reconstruction buffers, the motion map when
MMAP_EN is set, and the ring. The two source planes may overlap each other.
Buffers are byte ranges of these sizes, and a range of size 0 overlaps
nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Buffer
     - Size in bytes
   * - Source luma
     - SRC_STRIDE x height
   * - Source chroma
     - SRC_STRIDE x height / 2
   * - Each reconstruction buffer
     - RECON_STRIDE x coded height x 3 / 2
   * - Motion map
     - (MB columns rounded up to 16) x MB rows
   * - Ring
     - RING_SIZE

Ranges are compared with 33-bit ends, so a buffer that runs past the top of
the 32-bit address space does not wrap onto low addresses. PERCENTILE is six
bits wide and can never exceed 63.

An accepted job is queued with a copy of its job window and of the whole
stream context. Register writes made after the submission never change a
queued or running job. Jobs leave the queue in submission order, whichever
stream they belong to, and only while CTRL.ENABLE is set. Clearing ENABLE
does not stop a running job.

A job ends with exactly one completion entry, pushed in job order. The
entry is pushed only once every AXI transfer of the job has ended, the reads
of the reconstruction after an early close included, and the block issues no
AXI request while no job is running. The
completion FIFO holds 8 entries. When it is full the encoder waits before it
retires the next job, so an entry is never lost. Every push sets
IRQ_STATUS.DONE, and a push with a status other than OK also sets
IRQ_STATUS.ERROR.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Picture coded and published
   * - 1
     - ABORTED_QUEUED
     - Aborted while queued, never started, no bytes
   * - 2
     - ABORTED
     - Aborted while running, picture closed with filler MBs
   * - 3
     - READ_ERROR
     - An AXI read error hit the picture
   * - 4
     - WRITE_ERROR
     - An AXI write error hit the reconstruction or the motion map
   * - 5
     - RING_ERROR
     - A ring write failed twice and the picture was dropped
   * - 6
     - RING_FULL
     - The ring ran out of room during the picture, which was closed early
   * - 7
     - RING_NO_ROOM
     - The ring lacked room at job start, no bytes written
   * - 8 to 15
     - REJ_QUEUE_FULL to REJ_PARAM
     - Submission rejections, reported in SUBMIT_STATUS only

Errors and aborts
~~~~~~~~~~~~~~~~~

Every job that meets one of these events still completes with a status code,
and the stream stays decodable.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Event
     - Behaviour
     - Next picture of the stream
   * - AXI read error (SLVERR or DECERR)
     - The error is captured in BUS_ERR_ADDR and BUS_ERR_INFO and every
       outstanding beat is drained. The first MB that needs the failed data
       and the rest of its MB row are filler MBs, except after a failed
       reference read in an IDR picture, where the MBs that need the failed
       data are coded normally and not analysed (section Bus errors).
       Status READ_ERROR
     - IDR after a failed reference read in a P or skip-only picture,
       otherwise unchanged
   * - AXI write error on the reconstruction or the motion map
     - The error is captured and the picture finishes. Status WRITE_ERROR
     - IDR
   * - AXI write error on the ring
     - The burst is retried once. A second failure drops the whole picture,
       RING_WRPTR stays where it was before the picture. Status RING_ERROR
     - IDR
   * - Abort of a queued job
     - The job retires in order without running, once it reaches the head
       of the queue while CTRL.ENABLE is set. Status ABORTED_QUEUED, no
       bytes
     - Unchanged
   * - Abort of the running job
     - No new MBs start, MBs after the last commit are flushed and the
       picture is closed with filler MBs. All AXI traffic drains. Status
       ABORTED, CPL_MBS gives the committed MBs
     - IDR
   * - Ring exhaustion during the picture
     - The picture is closed as for an abort when the free space falls below
       the closing reserve. Status RING_FULL
     - IDR
   * - Too little ring space at job start
     - The job completes with no bytes and the stream state unchanged,
       after the deblocking filter has passed over the picture. Status
       RING_NO_ROOM
     - Unchanged
   * - Illegal job parameters
     - Rejected at submission
     - Unchanged
   * - AXI read error on the motion map
     - The error is captured and drained like any read error. The MB rows
       whose map read carried an error are decided without history, and no
       MB becomes a filler. Status READ_ERROR
     - Unchanged, and the map it wrote is history for the next picture

Bus errors
~~~~~~~~~~

An error counts for the job that is running when its response arrives, and
the status follows the first rule that applies: the writer's own status
(ABORTED, RING_FULL or RING_ERROR), then READ_ERROR, then WRITE_ERROR.

A beat that carries an error response is failed, and so is every later beat
of the same burst. The beats before it in the burst are not failed. An MB
needs failed data when its source or its reference window holds a failed
beat. The source of MB (x, r) is luma rows 16r to 16r + 15 and chroma rows
8r to 8r + 7, each at byte columns 16x to 16x + 15, and rows below the
picture are not read. The reference window of MB (x, r) holds reference
luma rows 16r - 40 to 16r + 55 and chroma rows 8r - 20 to 8r + 27, each at
byte columns 16x - 64 to 16x + 79, cut to the coded picture. It is read in
P and skip-only pictures, and in IDR pictures whose stream has a valid
reference of the same geometry. A failed reference beat at byte columns 16c
to 16c + 15 is therefore needed by MBs c - 4 to c + 4 of the MB row whose
window it was read for. In a P or skip-only picture that MB row is a filler
row from MB c - 4 (or MB 0), with c the lowest column of its failed beats,
and a reference row whose every read fails makes each MB row that needs it
a filler row from its first MB. In an IDR picture only a failed source beat
makes fillers (see below for a failed reference beat there).

Filler MBs are coded as follows, and they commit like other MBs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Picture
     - Filler MB
   * - P or skip-only
     - P_Skip with the P_Skip vector, predicted from the reference window
       as it was read
   * - IDR
     - I16x16 with DC luma and chroma prediction, no residual and the row
       QP, or JOB_CTRL.QP for the MBs of an early close, which lie in slices
       of that slice QP and carry an ``mb_qp_delta`` of 0

The samples of a failed reference beat are used as the bus returned them, so
a P_Skip filler whose prediction reads them reconstructs from that data and
differs from the decoder's picture. CPL_FILLERS counts the committed fillers
together with the MBs of an early close. Fillers are left out of the noise
floor histogram and of rate control's SAD sum, and they write the motion map
byte that section Motion-map history gives them. An MB forced to I_PCM is
never a filler.

In an IDR picture the reference window feeds pre-analysis alone, so a failed
reference beat makes no filler there. Every MB that needs the failed
reference data is coded exactly as it would be without the error and is not
analysed, and the other MBs of its row are not affected. An MB that is not
analysed is left out of the noise floor histogram and its MB count, the
picture SAD sum, rate control's scene change and still statistics and the
moving count that is compared with WAKE_THRESHOLD, like a filler. It is not
a filler and is not counted in CPL_FILLERS. It writes the motion map byte of
a filler (section Motion-map history), so its moving bit is clear.
Pre-analysis still decides it from the window as the bus returned it, and
when that decision is moving, the MB to its right is still decided with the
lower margin of an MB next to a moving MB (section Decision of the
Pre-analysis document). All of this holds for an MB forced to I_PCM as well.
The job ends with READ_ERROR, but the error does not set REF_DAMAGED and the
next picture is not forced to IDR for it, because the reconstruction of an
IDR picture, the next reference, does not depend on the reference that it
read. A failed source beat in the same picture still makes fillers as above.

After a write error on the reconstruction or the motion map, the picture's
bytes, completion and stream state are those of the picture without the
error, apart from the status and REF_DAMAGED. The bytes of the failed burst
hold whatever the memory system left there. The next picture is IDR, and
when it reads its reference for pre-analysis it reads it as memory holds it.

An early close (an abort of the running job or ring exhaustion) ends the
picture after its last committed MB. The open slice is closed after that MB,
with the pending ``mb_skip_run`` of its skipped MBs, and the rest of the
picture is coded in new slices whose slice QP is JOB_CTRL.QP, also under
rate control. In a P or skip-only picture one new slice holds a single
``mb_skip_run`` over every remaining MB. Each of these MBs has unavailable
neighbours or P_Skip neighbours with a zero vector, so its P_Skip vector is
zero. In an IDR picture the remaining MBs are I16x16 fillers, and a filler
that would take its slice over the cap starts the next slice. Their
neighbours are fillers or lie in an earlier slice, so every filler predicts
128 in every sample. A close after the last MB has committed codes no new
slice.

The reconstruction of an early-closed picture holds every MB as the stream
codes it, apart from the samples of a failed copy read. The MBs of an early
close in a P or skip-only picture are the co-located MBs of the reference,
deblocked as P_Skip MBs with a zero vector and QP JOB_CTRL.QP. To build them
the encoder reads the reference in memory after the close, 16 luma and 8
chroma beats per MB in raster order, with the client code of the reference
window. An error on these reads is captured and drained like any read error,
and its samples are used as the bus returned them. The MBs of an early close
in an IDR picture are 128 in every sample before deblocking and are
deblocked as intra MBs of QP JOB_CTRL.QP. The stream's reference is still
marked damaged, so the next picture is IDR. A job that completes with
RING_NO_ROOM issues no read, and the buffer that is not the reference
receives 128 in every sample. A job closed early completes once the
deblocking filter has passed over every MB of the close, at most 400 cycles
per MB after the reads outstanding at the close have returned.

A ring burst that fails twice ends the picture, and no MB is coded after
that. CPL_BYTES is 0, CPL_MBS counts the MBs committed before the end,
CPL_SLICES the slices started by then, and CPL_FILLERS only the read error
fillers among the committed MBs. The reconstruction holds the committed MBs
and, after them, the MBs that an early close at that point would code, built
as described above. When the picture ends before its last MB, rate control
has no rate state for it. QP6 is then six times the job's QP (JOB_CTRL.QP,
also under rate control), the stored picture size is 0, and BUCKET_LEVEL,
the scene flag and SKIP_NEXT keep their values. When the failure follows the
last MB, rate control counts the picture as complete with the bytes it
coded. NOISE_FLOOR is updated from the committed MBs in both cases.

Motion-map history
~~~~~~~~~~~~~~~~~~

The motion map is also the per-MB history of the stream. Bits 7:3 of each
MB's byte hold a background level, a slow estimate of that MB's zero-vector
SAD while nothing moves in it, and the next picture of the stream decides
each MB against its own level as well as against the picture's noise floor.
The encoder reads the map that the stream's last picture wrote, at the base
that picture used (MMAP_PREV), so a stream can update one map in place or
alternate between buffers.

A picture is analysed by pre-analysis when it is a P picture, or an IDR
picture whose stream has a valid reference of the same geometry (WIDTH,
HEIGHT, RECON_STRIDE, RECON_BASE0 and RECON_BASE1 equal to those stored with
the reference), which is exactly an IDR picture whose reference window is
read. A skip-only picture is not analysed. An analysed picture has the size
of the stream's reference, so the map that it takes as history has the job's
size.

A picture has history when all of these hold at its start:

* it is analysed by pre-analysis and MMAP_EN is set,
* STATE.MMAP_HIST is set, and
* MMAP_BASE equals MMAP_PREV, or the two maps (each ``mb_rows`` rows of the
  row pitch) do not overlap.

At the end of a job, STATE.MMAP_HIST is set when the picture was analysed,
MMAP_EN was set and no write of the motion map failed, and cleared
otherwise, and MMAP_PREV takes the job's MMAP_BASE. A skip-only picture
leaves both unchanged, because it is not analysed and writes no map, and so
does a job completed with RING_NO_ROOM or aborted in the queue. RESET_STATE
clears MMAP_HIST. Note that an IDR picture that is not analysed and a
picture with MMAP_EN clear therefore leave no history.

In a picture with history, the map row of MB row r is read once, before the
MB row is searched. An MB has history when its picture has history and the
read of its map row returned no error. Its old level ``Lo`` is bits 7:3 of
the byte read. With the zero-vector SAD ``S``, the scaled quadrant SAD
``Qs`` and the motion threshold of section Decision of the Pre-analysis
document, and the unsigned 4.4 gains:

.. code-block:: none

   level_threshold = (((256 * Lo + 128) * LEVEL_GAIN) >> 4) + LEVEL_OFFSET
   cold_threshold  = ((F * COLD_GAIN) >> 4) + COLD_OFFSET

   with history:     moving = (S  > motion_threshold and S  > level_threshold)
                           or (Qs > motion_threshold and Qs > level_threshold)
   without history:  moving = S > cold_threshold or Qs > cold_threshold

The still decision is unchanged, and a moving MB is never still. Each
counted MB (section Motion map of the Pre-analysis document) writes its new
level ``Ln``, with ``cur = min(31, S >> 8)`` and ``B`` the SAD of the best
integer vector of its search (``S`` when the search stopped at the zero
vector):

.. code-block:: none

   without history, moving:          Ln = 0
   without history, not moving:      Ln = cur
   cur <= Lo:                        Ln = cur
   16 * B < EXPLAIN * S (explained): Ln = Lo
   otherwise:                        Ln = min(cur, Lo + LEVEL_STEP)

The level therefore falls at once, and it rises only by LEVEL_STEP a picture
and only when no vector explains the change. An edge whose reference differs
from the source in every picture rises out of the moving decision within a
few pictures, while an object that moves inside an MB keeps the MB's level
and the MB stays moving. An MB that is moving when it has no history starts
from level 0, because its SAD then measures the object and not the
background, and an object present in the first picture of a history would
otherwise set its own level and be masked while it keeps moving.

A filler MB, an MB of an IDR picture that is not analysed after a failed
reference read (section Bus errors), and every MB that an early close
(abort, full ring or failed ring write) codes after the last committed MB
write their byte too: the old level ``Lo`` when the MB has history and 0
otherwise, bit 0 clear, bit 1 the MB's ROI bit of this picture, and bit 2
set for an MB coded as P_Skip (every MB of an early close in a P picture).
The map of a picture that was analysed and had MMAP_EN set is therefore
complete, however the picture ended.

An IDR picture whose stream has a valid reference of another geometry is
not analysed and writes no map, like an IDR picture of a stream without a
reference.

When the map is updated in place, every MB's byte is read before the
encoder writes its new value. A read error on the map costs the MB rows it
hits their history, and the job ends with READ_ERROR, but no MB becomes a
filler and the next picture is not forced to IDR.

Encoding rules
~~~~~~~~~~~~~~

These rules fix results that a test compares with the reference model.

* The noise floor is the programmed percentile of the previous picture's
  zero-vector SAD histogram, clamped to FLOOR_MAX. An IDR picture that is not
  analysed (its stream has no valid reference, after reset or RESET_STATE, or
  a reference of another geometry) sets it to FLOOR_MAX, so the first P
  picture compared with a reference of its geometry takes its thresholds from
  FLOOR_MAX.
* Pre-analysis flags an MB as moving from its zero-vector SAD and from its
  largest 8x8 quadrant SAD, with a lower margin next to a moving MB on its
  left, and a moving MB is never still (Pre-analysis, section Decision).
* Pre-analysis decides an MB against its own background level from the
  stream's previous motion map when the picture has history, and with the
  cold gain and offset otherwise (section Motion-map history).
* In a P picture, an MB that pre-analysis does not flag as moving is never
  coded as an intra MB other than an I_PCM replay.
* At job start the free ring space is compared with the closing cost of the
  picture type plus one slice cap. When it is short, the job completes with
  RING_NO_ROOM as described above.
* RING_WRPTR advances only when every ring write of a picture has been
  acknowledged.
* An I_PCM MB is deblocked with a QP of 0, while the QP prediction for the
  next MB keeps the previous QP.
* In P slices, the closing cost checked at every MB includes an
  ``mb_skip_run`` to the end of the picture and its possible emulation
  prevention byte. The ring reserve after an MB of a P slice is that
  closing cost plus 96 bytes for the slice of an early close, and after an
  MB of an I slice 96 bytes plus 4 bytes per remaining MB.
* The reference window replicates the left and right edge columns of the
  reference picture when it is read, so padding takes no window slots.
* A picture whose WIDTH, HEIGHT, RECON_STRIDE, RECON_BASE0 or RECON_BASE1
  differs from the value stored with the stream's reference is coded as IDR
  with new parameter sets. A change of SRC_STRIDE or of the source
  addresses alone does not force an IDR picture.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Requests
     - Outcome
   * - Write to a context or the job window while a job that used it is
       queued or running
     - The job is unaffected, because its parameters were copied at
       submission
   * - JOB_ABORT while the queue hands the same job to the encoder
     - The job is treated as running. ABORT_STATUS is 2 and the abort reaches
       the encoder in the next cycle, so the job is never lost and never runs
       unaborted
   * - JOB_ABORT in the cycle in which the job's completion is pushed
     - ABORT_STATUS is 0 and the completion keeps its own status
   * - JOB_ABORT of a running job after the stream writer has closed its
       picture (the last MB coded while the filter and the writes still
       finish), and in particular while its completion waits for room in
       the FIFO or is pushed in the cycle after the abort
     - ABORT_STATUS is 2 and the completion keeps the status the encoder
       had already decided, OK for a picture coded to its end. The job
       still retires exactly once
   * - JOB_ABORT of a running job while its reconstruction copies the
       reference after an early close
     - ABORT_STATUS is 2, and the job keeps the status of its close
   * - JOB_ABORT while the completion FIFO is full
     - A queued job is marked at once without a wait state. It retires
       through the FIFO in order when there is room, and only while
       CTRL.ENABLE is set
   * - RING_RDPTR write while the encoder publishes RING_WRPTR
     - The two registers are independent and both take effect. The encoder
       reads the latest RING_RDPTR every cycle
   * - STREAM_CMD.RESET_STATE while a job of the stream is queued or running
     - Refused with PSLVERR
   * - Completion push in the cycle of a CPL_POP
     - Both take effect
   * - IRQ_STATUS clear in the cycle of a new event of the same bit
     - The bit stays set
   * - IRQ_STATUS.BUS_ERROR clear in the cycle of a new bus error
     - The new error is captured and BUS_ERROR stays set
   * - Reference read while the reference is written
     - Never happens. A picture reads its reference only after the previous
       picture of the stream has every write acknowledged

Reset
-----

The block registers ``rst_n`` before it reaches the units, so the block is in
reset while ``rst_n`` is low and in the first cycle after it rises. A single
cycle of ``rst_n`` low is a full reset. In every cycle in which the block is
in reset, PREADY, IRQ and every AXI valid and ready output are low, and the
AXI valid and ready inputs are ignored, so no port offers or accepts a
transfer. RREADY is high from the third cycle after ``rst_n`` rises. No
read can be outstanding before then.

Reset clears every register, the job queue, the completion FIFO, both stream
contexts (the pre-analysis settings take their defaults) and both stream
states, and the job ID counter restarts at 0. Jobs
that were queued or running are dropped without a completion entry, and AXI
transactions in flight are abandoned, so the memory system must be reset with
the block.

An APB transfer may start in the first cycle after ``rst_n`` rises. The
register file is still in reset in that setup phase, so it takes the first
cycle of the access phase as the setup phase. The transfer then completes
with one wait state more than the APB4 section gives, which is one wait state
for most registers and eight for a JOB_SUBMIT write that starts a check. A
transfer whose setup phase comes later has the usual wait states.

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Limit
   * - Picture width
     - 64 to 2560 pixels, even
   * - Picture height
     - 32 to 2048 lines, even
   * - QP, QP_MIN, QP_MAX
     - 0 to 51
   * - Slice byte cap
     - 0 (no cap) or 800 to 65535 bytes
   * - Queued jobs
     - 4
   * - Completion entries
     - 8
   * - Jobs held by the encoder
     - At most 15 between hand-over and completion
   * - Job IDs
     - 8 bits, wrapping
