Bitstream writer
================

The bitstream writer (``gv_bsw``) turns the macroblock (MB) chunks of the CAVLC
coder into an Annex B byte stream in the stream's output ring. It writes the
parameter sets, slice headers, ``mb_skip_run`` and the RBSP trailing bits, applies
emulation prevention, decides for every MB whether it joins the current slice,
and publishes the ring write pointer once every write of a picture has its
response. One picture is processed at a time.

The data path has five parts, each in its own module, and ``gv_bsw_bytes``
holds the packer, the staging buffer and the ring together as the byte path.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``gv_bsw_hdr``
     - Syntax tables of the SPS, PPS, slice header, ``mb_skip_run`` and trailing
       bits, encoded as u(n), ue(v) and se(v) chunks
   * - ``gv_bsw_pack``
     - 64-bit bit accumulator, byte alignment, emulation prevention and the
       byte and bit counts since the last commit point
   * - ``gv_bsw_stage``
     - 1,024-byte staging buffer in one register file macro, with a commit
       mark and rollback
   * - ``gv_bsw_ring``
     - Beat assembly, bursts, responses, retry and the write pointer
   * - ``gv_bsw_check``
     - Slice cap and ring space arithmetic, pipelined over six cycles

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset
   * - ``pic_in``
     - ``gv_pic_if.dst``
     - Picture setup. Taken only in the idle state, never in the first cycle
       after reset
   * - ``bits_in``
     - ``gv_bits_if.dst``
     - MB chunks from the CAVLC coder
   * - ``commit_out``
     - ``gv_commit_if.src``
     - One report per MB that the writer decided on
   * - ``ring_wr``
     - ``gv_wr_if.client``
     - Ring writes towards the write arbiter
   * - ``ring``
     - ``gv_ring_if.writer``
     - Ring pointers of both streams, and the publish port
   * - ``acct``
     - ``gv_acct_if.src``
     - Bit accounting, one event per commit point
   * - ``done``
     - ``gv_picdone_if.src``
     - Picture end report, valid until ``ready``
   * - ``flush``
     - ``gv_flush_if.dst``
     - The sequencer's current epoch. Chunks of another epoch are dropped
   * - ``close_req``
     - input
     - Early close of the running picture (abort). Sampled while a picture
       runs and acted on at the next MB boundary

The accounting interface ``gv_acct_if`` carries no backpressure.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A commit point: an MB, the parameter sets, or a slice close
   * - ``stream``
     - 1
     - Stream of the picture
   * - ``mb_valid``
     - 1
     - The event commits the MB ``mb_addr``
   * - ``mb_addr``, ``mb_y``
     - 15, 7
     - MB address and row
   * - ``row_end``
     - 1
     - The MB is the last of its row
   * - ``pic_end``
     - 1
     - The event closes the picture
   * - ``bytes``
     - 16
     - Bytes written since the previous event, emulation prevention included
   * - ``bits``
     - 19
     - Bits written since the previous event, which is 8 times ``bytes`` plus the
       change in bits left in the accumulator

Over a picture the sum of ``bits`` equals 8 times the picture's byte count.
Header, skip run and trailer bits are counted in the event that commits them, so
a skipped MB usually reports zero bits and the coded MB after it carries the
skip run.

The picture end interface ``gv_picdone_if`` has ``valid`` and ``ready`` and these
fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``job_id``, ``stream``, ``pic_type``
     - Copied from the picture setup
   * - ``status``
     - ``STATUS_OK``, ``STATUS_ABORTED``, ``STATUS_RING_FULL``,
       ``STATUS_RING_ERROR`` or ``STATUS_RING_NO_ROOM``
   * - ``bytes``
     - Bytes published for the picture (0 for a ring error or no room)
   * - ``ring_start``
     - Write pointer at picture start, wrap bit included. The register file
       shows the offset alone in CPL_RING_START
   * - ``slices``
     - Slice NAL units written
   * - ``fillers``
     - MBs coded by the closing skip run or as I16x16 fillers of an early close
   * - ``committed_mbs``
     - MBs committed before the close
   * - ``idr_next``
     - The next picture of the stream must be IDR (abort, ring full, ring error)

Parameter sets
--------------

An IDR picture, or any picture with ``new_sps``, starts with an SPS and a PPS.
Both streams use id 0 because each has its own ring and byte stream. Every NAL
unit starts with the start code ``00 00 00 01``, has ``nal_ref_idc`` 3 and ends
with ``rbsp_trailing_bits``.

.. list-table:: SPS (NAL unit type 7)
   :header-rows: 1

   * - Syntax element
     - Value
   * - ``profile_idc``
     - 66
   * - ``constraint_set0_flag``, ``constraint_set1_flag``
     - 1, 1 (other constraint flags and reserved bits 0)
   * - ``level_idc``
     - From the coded size, see below
   * - ``seq_parameter_set_id``
     - 0
   * - ``log2_max_frame_num_minus4``
     - 12
   * - ``pic_order_cnt_type``
     - 2
   * - ``max_num_ref_frames``
     - 1
   * - ``gaps_in_frame_num_value_allowed_flag``
     - 0
   * - ``pic_width_in_mbs_minus1``, ``pic_height_in_map_units_minus1``
     - ``mb_cols - 1``, ``mb_rows - 1``
   * - ``frame_mbs_only_flag``, ``direct_8x8_inference_flag``
     - 1, 1
   * - ``frame_cropping_flag``
     - 1 when ``crop_right`` or ``crop_bottom`` is nonzero
   * - ``frame_crop_left/right/top/bottom_offset``
     - 0, ``crop_right / 2``, 0, ``crop_bottom / 2`` (crop unit 2 for 4:2:0)
   * - ``vui_parameters_present_flag``
     - 0

The level is the first entry of this table for which the frame size in MBs is at
most the size limit and both the width and the height in MBs are at most the
side limit. The size limit is the smaller of MaxFS and MaxMBPS / 30, and the side
limit is the square root of 8 times MaxFS (H.264 Table A-1 and clause A.3.1), so
2560x1920 gives level 5.0, 640x480 gives level 3.0 and 64x2048 (4 by 128 MBs)
gives level 3.1 by its height.

.. list-table::
   :header-rows: 1

   * - ``level_idc``
     - Size limit (MBs)
     - Side limit (MBs)
   * - 10
     - 49
     - 28
   * - 11
     - 100
     - 56
   * - 12
     - 200
     - 56
   * - 13
     - 396
     - 56
   * - 21
     - 660
     - 79
   * - 22
     - 675
     - 113
   * - 30
     - 1,350
     - 113
   * - 31
     - 3,600
     - 169
   * - 32
     - 5,120
     - 202
   * - 40
     - 8,192
     - 256
   * - 42
     - 8,704
     - 263
   * - 50
     - 19,660
     - 420
   * - 51
     - any
     - any

.. list-table:: PPS (NAL unit type 8)
   :header-rows: 1

   * - Syntax element
     - Value
   * - ``pic_parameter_set_id``, ``seq_parameter_set_id``
     - 0, 0
   * - ``entropy_coding_mode_flag``, ``bottom_field_pic_order_in_frame_present_flag``
     - 0, 0
   * - ``num_slice_groups_minus1``
     - 0
   * - ``num_ref_idx_l0/l1_default_active_minus1``
     - 0, 0
   * - ``weighted_pred_flag``, ``weighted_bipred_idc``
     - 0, 0
   * - ``pic_init_qp_minus26``, ``pic_init_qs_minus26``, ``chroma_qp_index_offset``
     - 0, 0, 0
   * - ``deblocking_filter_control_present_flag``
     - 0, so ``disable_deblocking_filter_idc`` is 0 with zero offsets
   * - ``constrained_intra_pred_flag``, ``redundant_pic_cnt_present_flag``
     - 0, 0

Slice header
------------

IDR slices are NAL unit type 5 and P slices type 1.

.. list-table::
   :header-rows: 1

   * - Syntax element
     - Value
   * - ``first_mb_in_slice``
     - Address of the slice's first MB. A slice opened by an early close
       starts at the first MB not committed
   * - ``slice_type``
     - 2 in an IDR picture, 0 in a P picture (also a skip-only picture)
   * - ``pic_parameter_set_id``
     - 0
   * - ``frame_num``
     - u(16), from the picture setup
   * - ``idr_pic_id``
     - IDR only, from the picture setup
   * - ``num_ref_idx_active_override_flag``, ``ref_pic_list_modification_flag_l0``
     - P only, 0 and 0
   * - ``dec_ref_pic_marking()``
     - IDR: ``no_output_of_prior_pics_flag`` 0 and ``long_term_reference_flag`` 0.
       P: ``adaptive_ref_pic_marking_mode_flag`` 0
   * - ``slice_qp_delta``
     - QP of the slice's first MB record minus 26. A slice opened by an early
       close uses the picture QP

The slice QP is therefore the QP of the first MB, and that MB codes an
``mb_qp_delta`` relative to it.

Emulation prevention
--------------------

Every byte of a NAL unit after its header byte passes emulation prevention
(H.264 clause 7.4.1). When the two bytes before it are ``00 00`` and the byte is
``00`` to ``03``, an ``03`` byte is written first. The start code and the NAL
header byte bypass it and reset the zero count. Inside a NAL unit the output
therefore never contains ``00 00 00``, ``00 00 01`` or ``00 00 02``, and ``00 00 03``
is always followed by a byte of at most ``03``. Byte counts include the inserted
bytes.

The accumulator takes one chunk per cycle while it holds at most 32 bits, and
emulation prevention sends one byte per cycle, stalling one cycle for each
inserted byte. An ``align`` chunk pads the accumulator with zero bits to the next
byte boundary before its own bits.

MB commit
---------

Each MB is written tentatively. In a P slice every coded MB is preceded by
``ue(mb_skip_run)`` with the number of skipped MBs pending before it (H.264 clause
7.3.4). With none pending this is ``ue(0)``, the single bit 1, which also precedes
the first coded MB of every P slice. A skipped MB writes nothing and increments the
pending run. These bits belong to the MB that follows them, so the commit check and
the closing cost count them with the bits of that MB. A slice header is written
before the first MB of a slice. When the MB's last chunk has left the accumulator,
the writer knows the bytes of the NAL unit so far (start code, header byte and
emulation prevention bytes included) and the bits left over, and it decides in this
order.

#. The MB layer exceeds 3,200 bits (H.264 Annex A.3.1). The MB is not written and
   is reported ``COMMIT_REPLAY_PCM``. Bytes past that limit are not staged.
#. The ring would fall below its reserve (see below). The MB is reported
   ``COMMIT_CLOSED`` and the picture closes early with ``STATUS_RING_FULL``.
#. The slice already holds an MB, a cap is set, and the NAL unit with this MB
   plus the closing cost would exceed the cap. The slice closes before the MB,
   which is reported ``COMMIT_REPLAY_CAP``.
#. Otherwise the MB commits and is reported ``COMMIT_OK``.

The closing cost is computed from ``n``, the number of bytes that the closing
bits fill: the bits left in the accumulator, plus ``ue(r)`` when ``r`` is nonzero,
plus the stop bit, rounded up to bytes. In a P slice ``r`` is the skip run to the
end of the picture (the pending run after this MB plus every MB after it), so the
close of the slice by an abort always fits. In an IDR slice ``r`` is 0. The cost is
``n + 1 + floor((n - 1) / 3)``, which covers the worst-case emulation prevention
of those bytes after two zero bytes. The first MB of a slice always commits,
because the cap minimum makes the largest MB fit in an empty slice. A skipped MB
is checked in the same way, because it lengthens the run.

After a replay the writer drops every chunk until the sequencer's epoch
changes, because the chunks that follow the replayed MB in the coder carry the
same epoch. The drop is armed only when the replayed MB carries the current
epoch, and it ends in the cycle after the epoch changes, so it never outlives a
flush. The 4-bit epoch can therefore wrap any number of times while no MB
arrives without a record of the current epoch being dropped. The sequencer
replays the MB with a new epoch and, after a cap replay, with
``first_in_slice`` set. A new slice starts with the first MB that arrives while
no slice is open. Chunks whose record epoch differs from the sequencer's
current epoch are dropped too, also between pictures, so MBs that were still
in the CAVLC coder when a picture closed early never reach the next picture.

The last MB of the picture closes the slice: the pending ``mb_skip_run`` if
nonzero, then the trailing bits.

Staging buffer
--------------

The staging buffer holds the packer's bytes until the commit point that
decides their MB and then hands them to the ring in order. It keeps its 1,024
bytes as 128 words of 64 bits in one ``fakeregfile_128x64`` macro, with byte
0 of a word in the low bits. Three byte pointers of 11 bits, the wrap bit
included, and two word registers describe its contents.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - ``tail``
     - Next byte to be written
   * - ``mark``
     - Commit mark, the first byte not committed
   * - ``head``
     - Next byte to be read towards the ring
   * - ``gather``
     - The word at ``tail``, valid below the lane of ``tail``
   * - ``mark_word``
     - The 7 low bytes of the word at ``mark``, valid below the lane of ``mark``

A byte from the packer is written into ``gather`` at the lane of ``tail``.
When the last lane is written, the whole word goes to the macro in the next
cycle, from ``gather``. A commit sets ``mark`` to ``tail`` and copies
``gather`` into ``mark_word``, so it takes the bytes written before its own
cycle. A rollback sets ``tail`` back to ``mark`` and ``gather`` back to
``mark_word`` and drops a byte offered in the same cycle. A rollback that
lands inside a word therefore has the committed bytes of that word again
without a read of the macro, and the word is written to the macro once more
when it fills up. Commit and rollback never come in the same cycle.

Reads stop at ``mark``. A byte of a word below the mark word is read from the
macro, which is read once for each word and holds the word at its output
while the remaining bytes leave. A byte of the mark word comes from
``mark_word``, because that word may not be in the macro yet. A word reaches
the macro in the cycle after its last byte, and the commit that moves the
mark past it samples ``tail`` no earlier than that cycle, so the first read
of the word always finds it written.

The buffer is full when 1,024 bytes lie between ``head`` and ``tail``, and the
full flag is a register because the packer's pop depends on ``in_ready``.
Reads go one byte a cycle into a skid buffer of two bytes, on credit, so it
never overflows and holds the two bytes beyond the 1,024. The first byte of a
commit is offered to the ring in the third cycle after the commit, and with
the ring always ready the buffer sends two bytes every three cycles.

Output ring
-----------

Committed bytes are written at ``ring_base`` plus the byte offset, wrapping at
``ring_size``, which must be a multiple of 16. Beats are assembled at their byte
lanes, so a picture that starts or ends inside a beat writes a partial beat with
strobes. Bursts have up to 16 beats and cross neither a 4 KB boundary nor the
ring end. Eight bursts of up to 16 beats are kept in a beat buffer until their
responses return.

A failed burst is sent again once. After an error the writer stops issuing,
waits for the outstanding responses, and re-sends every unacknowledged burst in
order. A second failure of the same burst ends the picture with
``STATUS_RING_ERROR``. Nothing of the picture is then published, the write
pointer stays at its value before the picture, and ``idr_next`` is set.

The write pointer is published at the end of a picture, once every burst of the
picture has its response.

At picture start the free space (``ring_size`` less the unread bytes between
``rd_ptr`` and ``wr_ptr``, wrap bits included) must hold the picture's closing
cost plus one cap (640 bytes when no cap is set). The closing cost is 64 bytes
for a P picture and 96 bytes plus 4 bytes per MB for an IDR picture. Otherwise
the picture ends at once with ``STATUS_RING_NO_ROOM`` and no bytes. During the
picture the read pointer is followed live, and the reserve after each MB is the
closing cost of the slice plus 96 bytes for the slice of an early close in a P
picture, or 96 bytes plus 4 bytes per remaining MB in an IDR picture.

Early close
-----------

``close_req`` and ring exhaustion close the picture at an MB boundary. The
status is ``STATUS_ABORTED`` or ``STATUS_RING_FULL``, ``fillers`` counts the
MBs coded by the close and ``committed_mbs`` the MBs before them, so the
picture can be reproduced from the committed count. The open slice, if any,
is closed after the last committed MB, and the rest of the picture is coded
in new slices. A slice that the close opens has ``first_mb_in_slice`` set to
the first MB not committed and the picture QP as its slice QP, and it counts
in ``slices``. The header unit registers both fields while the header is
sent, so they are held for the whole header.

In a P picture the open slice ends with the pending ``mb_skip_run`` of its own
skipped MBs, if any, and its trailing bits. One new slice then holds a single
``mb_skip_run`` over every remaining MB and its trailing bits, so no MB of the
close takes a P_Skip vector from a committed neighbour. The commit check has
reserved room in the open slice for a run to the end of the picture, which is
at least as long as the run it closes with, so the open slice never exceeds
the cap. The ring reserve holds that closing cost plus 96 bytes for the new
slice. With no slice open, only the new slice is written.

In an IDR picture the open slice is closed with its trailing bits, and each
remaining MB is coded as an I16x16 filler in new slices. A filler has
``mb_type`` 3 (I16x16, DC prediction, no coded residual), DC chroma
prediction, ``mb_qp_delta`` 0 and the coefficient token of an empty DC block.
Its neighbours are either in an earlier slice or fillers themselves, whose
blocks hold no coefficients, so nC is always 0 and every filler is the eight
bits ``00100111``. The fillers are written one at a time through the same
packer, check and commit point as coded MBs. A filler that would take its
slice over the cap with the closing trailing bits is rolled back, the slice is
closed and a new slice starts with it. The ring reserve is not checked for
fillers, because the IDR reserve of 96 bytes plus 4 bytes per remaining MB
already holds them and their slice headers. A filler takes about 14 cycles, so
closing a 2560x1920 picture near its start takes about 270,000 cycles.

A close request that arrives after an MB was rejected as over 3,200 bits is
taken before the MB's replay. The over-limit state is cleared when the writer
decides on the replay, so the closing bytes are staged like any others.

Reset
-----

Reset clears every state machine, counter and queue. No ring request is issued,
nothing is published and no picture is taken while ``rst_n`` is low and in the
first cycle after it. The staging buffer and beat buffer contents are not reset
because they are read only after a write.

Verification
------------

The unit testbench ``tb_bsw`` drives the writer as the sequencer would, with up
to two MBs in flight, and answers ring writes with a memory model that has
random ready, response latency and error injection. A model in the testbench
builds the expected bytes and the expected commit reports of each picture from
the rules above, and the testbench compares them with the ring contents and the
reports. It parses the SPS, PPS and slice headers back from the ring and checks
every slice NAL unit against the cap. After an early close the model rebuilds
the picture from ``committed_mbs``, and from the slice count it learns whether
the writer had already closed the open slice for a cap replay of the next MB.
Where the testbench sets the free ring space, the model also gives the MB at
which the ring reserve closes the picture. After every early close of a P
picture the testbench counts one slice per slice that the committed MBs opened
and one for the close, and parses the last slice back: first MB, picture QP,
one ``mb_skip_run`` over the rest and the trailing bits. It fails when no
close has been seen with a slice open or with none open.
``make test-s4`` has ffmpeg decode a P picture whose close skips the rest in a
slice of its own, and an IDR picture whose close codes fillers in several
capped slices.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Check
   * - Payloads with long zero runs, ``00 00 0x`` bytes, and zero bytes at the
       end of an MB, on IDR and P pictures of both streams
     - Bytes equal to the model, headers parsed back
   * - IDR and mostly skipped P pictures of 128 MB rows (4 and 30 MBs wide)
     - MB count and ``level_idc`` (3.1 and 3.2) at setup, picture closed at
       its last MB, SPS parsed back, bytes equal to the model
   * - Slice cap swept from 3 bytes below to 2 above the fitting point, 8 coded
       then 40 skipped MBs
     - Every slice NAL unit within the cap, bytes equal to the model
   * - Random caps with replays
     - Commit reports and bytes equal to the model
   * - MBs over 3,200 bits, one of them first in the picture
     - PCM replay reported, I_PCM MB written
   * - A PCM replay in an IDR and a P picture followed by 16 flushes without a
       chunk, so that the replayed MB returns with the dropped MB's epoch
     - The replayed MB is taken and written as I_PCM
   * - Eight pictures on a 1 KB ring
     - Wrap bit and pointer, bytes across the wrap
   * - One failed burst
     - Picture complete and correct
   * - Repeated failure
     - ``STATUS_RING_ERROR``, pointer unchanged, ``idr_next``, next IDR correct
   * - Abort after 7 and after 13 MBs (with a cap)
     - Bytes equal to the model from ``committed_mbs``
   * - Abort of a P picture after at least 7 MBs, of which MBs 4 on are
       skipped
     - Two slices, the first closed with its own skip run, the second at
       the first MB not committed
   * - Aborts of P and IDR pictures with random caps in mid-slice, and right
       after a cap replay
     - A slice of its own for the close, with the next MB and the picture QP,
       bytes equal to the model
   * - An abort right after a PCM replay decision, in a P and an IDR picture
     - Closing bytes staged and published
   * - P and IDR pictures whose open slice is 0 to 3 bytes above what it needs
       to close after its fifth MB, aborted after that MB or at the cap replay
       of the next
     - Every slice within the cap, bytes equal to the model
   * - IDR picture of 160 MBs aborted after 3, with a 48-byte cap
     - Fillers over many slices, each within the cap
   * - Ring without room, ring exhausted mid-picture
     - ``STATUS_RING_NO_ROOM`` without bytes, ``STATUS_RING_FULL`` with a
       decodable prefix
   * - Ring exhaustion in 12 P and 12 IDR pictures with a cap, the free space
       swept in 5-byte steps
     - The close lands on the first MB of a slice as well as inside one, at
       the MB that the model's ring reserve gives, every slice within the
       cap, bytes equal to the model
   * - Reset in mid-picture, next picture offered during reset
     - No output in reset, next pictures correct

The bound checker ``gv_bsw_chk`` holds the same properties as concurrent
assertions in simulation: no forbidden three-byte pattern, accounted bits equal
to emitted bits at every commit point, slice NAL units within the cap, chunk,
burst and response handshakes, publication only with no write outstanding,
marks below 32,768 bytes, a commit point and a restore never in one cycle,
a start pointer and ring base that hold still over the two cycles before the
ring starts, and a drop after a replay that holds only while the epoch of the
replayed MB is current (``a_drop_epoch``).

The staging buffer has a testbench of its own, ``tb_bsw_stage``, because the
writer commits and rolls back only while the packer is quiet, so the unit
testbench never places a commit or a rollback on a word write. It drives the
buffer's ports with random bytes, discards, commits, rollbacks and output
backpressure. A model in the testbench keeps the bytes since the mark and the
committed bytes not yet sent as two queues, and from them checks every output
byte, ``empty`` in every cycle and ``in_ready`` against the bytes held (ready
below 1,024, not ready from 1,024 to 1,026 with the skid buffer). A committed
byte that waits three cycles without ``out_valid`` is an error.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Check
   * - Rollbacks to a mark inside a word, with the tail in the same word,
       one word on and several words on, at full, stalled and random output
     - Bytes equal to the model
   * - The last byte of a word offered with a commit and with a rollback, and
       a commit and a rollback in the cycle after that byte
     - Bytes equal to the model
   * - The buffer filled with nothing committed, from three read positions,
       then a rollback, a commit when full and a rollback to a mark inside a
       word when full
     - ``in_ready`` falls at exactly 1,024 bytes, and two more bytes enter
       after the commit
   * - The output empties the buffer with the mark on a word boundary, also
       with the commit in the cycle of the word write
     - ``empty``, and the bytes after it
   * - Committed bytes sent with the output always ready
     - Two bytes every three cycles
   * - 50,000 cycles of random traffic with a reset in mid-traffic and a byte
       in the first cycle after it
     - Bytes equal to the model, no output in reset

The checker ``gv_bsw_stage_chk`` is bound to every staging buffer and holds
its invariants: a commit and a rollback never in one cycle, ``head``, ``mark``
and ``tail`` in that order with at most 1,024 bytes staged, the full flag set
exactly at 1,024 bytes, no write when full, a read only when the skid buffer
has room for it, a word at the macro output only below the mark word, and no
read of the word being written in the same cycle.

Two properties are proved with SymbiYosys on ``gv_bsw_pack`` with free inputs,
commit points only when the packer is quiet, and restores at any commit point.
Both are bounded proofs from reset.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``ep_pattern``
     - No ``00 00 00``, ``00 00 01`` or ``00 00 02`` among non-raw output bytes,
       and a byte of at most ``03`` after each ``00 00 03``
     - Bounded, 32 cycles
   * - ``acct_bits``
     - At every commit point the accounted bits equal 8 times the committed bytes
       plus the bits left in the accumulator, and the packer's byte count equals
       the bytes seen since the commit point
     - Bounded, 32 cycles

A third proof places the whole writer with every input free, the flush epoch
included, which may take any value in any cycle.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``drop_epoch``
     - While the drop after a replay is armed, its epoch equals the flush
       epoch of the previous cycle, so the drop ends in the cycle after the
       epoch changes and a later wrap of the epoch cannot drop a record
     - Unbounded, k-induction with k = 4

Synthesis
---------

Synthesis of the unit for ASAP7 at the slow corner and 1667 ps (``make synth
SYNTH_TOP=gv_bsw``), with the four RAM macros as library cells, gives 11,021
cells, 2,427 of them registers, and meets the clock with a worst setup slack
of +136 ps, on a path from the ring's write pointer input into the byte cap
check.
One macro holds the staging buffer and three the ring's beat buffer.

The picture and slice byte counts are updated in a block of their own at every
commit point, so the filler states add no multiplexer in front of their
adders. Each count adds the mark in its low 16 bits and takes its upper half
plus one from a register when the low half carries. That register lags a
change of the count by one cycle, which is harmless because a mark is below
32,768 bytes, so a count that has just carried or restarted cannot carry again
at once. The slice check takes the new slice count from the same sum. The
picture count takes each mark one cycle late, from registers, so the commit
decision stays off its adder. It is steady during every check window, and the
completion report follows the last mark by at least two cycles.

Synthesis builds adders as ripple chains of about 55 ps per bit at this corner,
so the wide differences of the ring space check are taken in 16-bit halves, the
low half with its borrow one cycle ahead of the high half. The pointers are
taken from the ports straight into the low half. The free space still follows
``rd_ptr`` and ``wr_ptr`` four cycles late, as before the split, while the
picture's byte count now enters it one cycle earlier. No decision changes,
because the byte count is steady during the eight check cycles before each
decision and the twelve setup cycles of a picture.

The other changes keep every port cycle-exact. The staging buffer keeps its full
flag in a register, because its ready signal decides whether the packer pops a
byte. The packer places a chunk from the fill level before the pop and selects
the window 8 bits lower when a byte leaves in the same cycle, so the pop only
drives the last multiplexer. The header builder keeps the code word (value plus
one) of each ``ue(v)`` field in its syntax tables, and registers the coded
``slice_qp_delta`` and ``first_mb_in_slice``, which are steady while a slice
header is sent. The ring sums the start pointer and ``ring_base`` over two
cycles, low half first, and starts in the third cycle of the picture setup,
when the sum is ready. Both inputs are steady from the first setup cycle.

Known limitations
-----------------

* A ring size that is not a multiple of 16 bytes is not supported.
