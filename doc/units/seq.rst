Picture sequencer
=================

The picture sequencer (``gv_seq``) runs the jobs that the register file hands
over, one at a time and in order. For each job it sets up the picture from the
job and the state of its stream, offers the setup to pre-analysis, the
bitstream writer and the deblocking filter, and starts the MB pipeline at
MB 0. While the picture runs it restarts the pipeline after every replay that
the writer reports, stops it when the picture is closed early, and manages the
flush epoch that every MB record carries. When the writer reports the end of
the picture, the sequencer takes the results of pre-analysis and the report of
rate control, waits until every unit has left the picture, writes the stream
state back and pushes the completion entry.

The rules for the picture setup and the state write-back are those of the
section Picture setup of the document Picture and macroblock rules. This
document gives the port behaviour and the choices that those rules leave
open.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset
   * - ``job``
     - ``gv_job_if.dst``
     - Jobs from the register file, in order
   * - ``cpl``
     - ``gv_cpl_if.src``
     - Completion entries, one per job taken
   * - ``ctl``
     - ``gv_ctl_if.seq``
     - ``enable`` and running aborts in, ``busy``, ``running``,
       ``running_job_id``, ``running_stream``, ``wake`` and ``wake_stream``
       out
   * - ``state``
     - ``gv_state_if.seq``
     - Stream states in, write-back out
   * - ``pic_pre``, ``pic_bsw``, ``pic_dbf``
     - ``gv_pic_if.src``
     - Picture setup for pre-analysis, the writer (and rate control, which
       watches this port) and the deblocking filter. Each is held until its
       own ``ready``
   * - ``pre_state_in``, ``rc_state_in``
     - output ``gv_stream_state_t``
     - State of the picture's stream, stable from the job hand-over to its
       completion
   * - ``run_start``
     - output
     - One-cycle pulse that starts the pipeline at ``run_mb_addr``
   * - ``run_pic``
     - output ``gv_pic_t``
     - The picture setup, held until the next job's setup
   * - ``run_mb_addr``, ``run_mb_x``, ``run_mb_y``
     - output
     - First MB of the run, held until the next ``run_start``
   * - ``run_first_in_slice``, ``run_force_pcm``
     - output
     - Flags of the first MB of the run, held with the address
   * - ``run_window``
     - output
     - The picture reads a reference window
   * - ``run_stop``
     - output
     - One-cycle pulse, no further MB is issued in this picture
   * - ``flush``
     - ``gv_flush_if.src``
     - Flush pulse and the current epoch
   * - ``commit``
     - ``gv_commit_if.dst``
     - Commit reports of the writer
   * - ``done``
     - ``gv_picdone_if.dst``
     - Picture end report of the writer
   * - ``close_req``
     - output
     - Early close request to the writer, held until the report
   * - ``recq_close_fill``
     - output
     - One-cycle pulse, the rest of a picture closed early goes to the
       deblocking filter as filler records
   * - ``pre_pic_end``
     - output
     - One-cycle pulse, the picture has no further commit. Rate control
       takes it as the end of the picture (``pic_over``)
   * - ``pre_pic_empty``
     - output
     - Valid with ``pre_pic_end``, the writer reported
       ``STATUS_RING_NO_ROOM``, so pre-analysis writes no motion map
   * - ``pre_state_valid``, ``pre_state_ready``, ``pre_state_out``
     - handshake
     - End-of-picture results of pre-analysis
   * - ``pre_moving_count``
     - input
     - Not used
   * - ``pre_pic_wake``
     - input
     - The picture raised the wake event, valid with ``pre_state_valid``
   * - ``pre_wake``, ``pre_wake_stream``
     - input
     - Wake event of pre-analysis
   * - ``rc_state_valid``, ``rc_state_ready``, ``rc_state_stream``,
       ``rc_state_none``, ``rc_state_out``
     - handshake
     - Report of rate control at the picture end. ``rc_state_none`` is set
       when the report carries no rate state
   * - ``dbf_pic_done``, ``dbf_pic_err``
     - input
     - The deblocking filter finished the picture, with a write error
   * - ``rd_err_valid``, ``rd_err``
     - input
     - Read error report of the read DMA
   * - ``wr_err_valid``, ``wr_err``
     - input
     - Write error report of the write DMA
   * - ``pipe_idle``, ``rdma_idle``, ``wdma_idle``
     - input
     - The pipeline units, the read DMA and the write DMA are idle

Job intake
----------

``job.ready`` is high while no job is held and ``ctl.enable`` is set. The
handshake captures the job and the state of its stream from ``state.state``.
A job handed over with its ``abort`` mark set completes two cycles later with
``STATUS_ABORTED_QUEUED``, ``PIC_NONE``, the stream's current ``ref_buf`` and
zero counts. No picture is set up for it and the stream state is not written.

``ctl.busy`` and ``ctl.running`` are high from the cycle after the hand-over
up to the cycle of the completion handshake, and ``running_job_id`` and
``running_stream`` name the job held. The next job is taken only after the
completion handshake.

Picture setup
-------------

The setup takes two cycles after the hand-over, so all three picture ports
raise ``valid`` three cycles after the job handshake, with the same
``gv_pic_t``. Every field is set as the picture setup rules give it, and
``cfg`` is the job's copy of the stream configuration. The reconstruction
buffer chosen is kept for the write-back and the completion.

``run_window`` is set for a picture that is not IDR (``PIC_P`` and
``PIC_P_SKIP``) and for an IDR picture whose stream has a valid reference of
the same geometry (width, height, ``recon_stride`` and both buffer addresses
equal to those stored with the reference).

``analysed`` is set for a ``PIC_P`` picture and for a ``PIC_IDR`` picture
with ``run_window`` set. It is the only definition of an analysed picture in
the design. Pre-analysis and rate control take it from the record, and the
integer search of such an IDR picture runs in ``IME_ZERO_ONLY``, so no unit
can count a picture whose SADs were not measured. Both flags are registered
in the second setup cycle.

``mmap_hist`` follows the three conditions of section Motion-map history of
the interface document. The picture is analysed and ``cfg`` has
``mmap_enable`` set. The state has ``mmap_hist_valid`` set.
``cfg.mmap_base`` equals the state's ``mmap_prev_base``, or the two maps,
each ``mb_rows`` rows of ``mb_cols`` rounded up to 16 bytes, do not overlap
when their ends are compared as 33-bit sums. An analysed picture has the
reference's width and height, so the sizes are not compared. The first setup
cycle registers the map size, the product of ``mb_rows`` and the number of
16-byte units in a row, together with the base comparison. The second cycle
compares the ends and registers ``mmap_hist`` with the picture type, so the
flag is valid with the first ``valid`` of the picture ports and held, like
the rest of the record, until the next job's setup. ``mmap_prev_base`` is the
state's ``mmap_prev_base``.

Running a picture
-----------------

``run_start`` is pulsed in the cycle after the last of the three picture
ports completes its handshake, with MB 0, ``run_first_in_slice`` set and
``run_force_pcm`` clear. The picture then runs until the writer's report.

Every flush pulse increments the 4-bit epoch, and ``flush.epoch`` shows the
new value in the pulse cycle and after it. Reset sets the epoch to 0.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Event
     - Action
   * - ``COMMIT_REPLAY_CAP`` at MB m
     - Flush in the next cycle, ``run_start`` at m in the cycle after that,
       with ``run_first_in_slice`` set
   * - ``COMMIT_REPLAY_PCM`` at MB m
     - Flush in the next cycle, ``run_start`` at m in the cycle after that,
       with ``run_force_pcm`` set and ``run_first_in_slice`` copied from the
       record of m, so an MB that opened its slice still opens it
   * - ``COMMIT_CLOSED``
     - ``run_stop`` in the next cycle and a flush in the cycle after that.
       The writer closes the picture by itself
   * - ``ctl.abort`` naming the job held
     - ``close_req`` and ``run_stop`` rise two cycles later, once the
       picture has started. The flush follows the writer's report
   * - ``COMMIT_OK``
     - None

Replays are acted on only until the run is stopped. The abort is not flushed
at once because the writer may be taking the chunks of an MB, and a flush
would drop the rest of that MB. ``close_req`` is held until the handshake of
the writer's report. An abort that arrives before the picture has started is
kept and acted on at the start. An abort that arrives in or after the cycle
of the report handshake has no effect, and the completion keeps the status of
the report.

A commit report other than ``COMMIT_OK`` must not arrive in the cycle after a
replay report or a ``COMMIT_CLOSED``. The writer never sends one there,
because it decides one MB at a time.

Picture end
-----------

``done.ready`` is high while the picture runs, so the report is taken in its
first cycle. The picture closed early when ``done.committed_mbs`` is below
``mb_cols * mb_rows``, which covers an abort, a full ring, a ring error in
mid-picture and ``STATUS_RING_NO_ROOM``. The sequencer then drives, in
consecutive cycles starting two cycles after the report handshake:

#. ``run_stop``, unless the run was stopped already,
#. a flush, unless one followed the stop already,
#. ``recq_close_fill``,
#. ``pre_pic_end``.

For a complete picture only ``pre_pic_end`` is pulsed, in the same cycle as
step 4. ``pre_state_ready`` is then high until the handshake with
pre-analysis.

Rate control reports once for every picture that the writer took.
``rc_state_ready`` is high from the cycle after the writer's setup handshake
until the report is taken, so a report that arrives while the picture still
runs is taken at once, and one that arrives after every other unit has
finished is waited for. There is no time-out.

The sequencer waits until it has taken the pre-analysis results and the rate
report, has seen ``dbf_pic_done`` since the picture setup, and finds
``pipe_idle``, ``rdma_idle`` and ``wdma_idle`` high in the same cycle. It writes the stream
state in the next cycle (unless the report has ``STATUS_RING_NO_ROOM``) and
raises ``cpl.valid`` in the cycle after that.

Stream state write-back
~~~~~~~~~~~~~~~~~~~~~~~

The state written is the state captured at the hand-over with these fields
replaced.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Field
     - Value
   * - ``ref_valid``, ``ref_buf``
     - 1, the reconstruction buffer of the picture
   * - ``ref_damaged``
     - ``done.idr_next``, a write error on the reconstruction or the
       motion map during the picture, or a read error of the reference
       window client (``RD_CLIENT_REF``) in a picture other than IDR
   * - ``ref_width``, ``ref_height``, ``ref_recon_stride``,
       ``ref_recon_base0``, ``ref_recon_base1``
     - From the job
   * - ``frame_num``
     - ``frame_num`` of the picture
   * - ``idr_pic_id``, ``pics_since_idr``
     - Plus 1 and 0 after an IDR picture, unchanged and plus 1 otherwise
   * - ``noise_floor``, ``prev_sad_sum``
     - From ``pre_state_out``
   * - ``qp6``, ``bucket_level``, ``scene_change``, ``skip_next``,
       ``prev_still``
     - From ``rc_state_out``. When the report has ``rc_state_none`` set
       (the writer ended the picture without a ``pic_end`` event, after a
       ring error in mid-picture), ``qp6`` is six times the job's QP and the
       other four are unchanged
   * - ``mmap_hist_valid``
     - Set when the picture was analysed (``analysed`` of the record),
       ``cfg`` has ``mmap_enable`` set and no write error of the motion map
       client (``WR_CLIENT_MMAP``) was reported while the job was held. Unchanged
       after a ``PIC_P_SKIP`` picture
   * - ``mmap_prev_base``
     - ``cfg.mmap_base``, unchanged after a ``PIC_P_SKIP`` picture

A write error counts when ``wr_err_valid`` reports a client other than the
ring, or ``dbf_pic_done`` comes with ``dbf_pic_err``, while the job is held.
Ring write errors are handled by the writer. Every read error reported while
the job is held counts for the status, and one of ``RD_CLIENT_REF`` also for
``ref_damaged``, because a P_Skip filler predicted from a failed window read
differs from the decoder's picture. A failed source, ROI or motion map read
loses no reference data. A failed motion map read (``RD_CLIENT_MMAP``) reaches
the status as ``STATUS_READ_ERROR`` behind the writer's own status, forces no
IDR picture and leaves ``mmap_hist_valid`` as the picture sets it, because the
map that the picture writes is complete. The fillers themselves are made by
the issue unit, from the source and window reads alone.

Completion
~~~~~~~~~~

``job_id`` and ``stream`` are those of the job. ``bytes``, ``ring_start``,
``slices`` and ``committed_mbs`` are copied from the report and ``wake`` is
``pre_pic_wake``. ``fillers`` is the report's count, which covers the MBs
coded by an early close, plus the ``COMMIT_OK`` reports of records with
``filler`` set while the job is held, which are the fillers of a read error. ``pic_type`` is the picture's type, or
``PIC_NONE`` with ``STATUS_RING_NO_ROOM``. ``ref_buf`` is the buffer of the
reference after the job, which is the picture's buffer whenever the state was
written and the stream's previous ``ref_buf`` otherwise. The status is the
first that applies:

#. the report's status when it is not ``STATUS_OK``,
#. ``STATUS_READ_ERROR`` when ``rd_err_valid`` was seen while the job was
   held,
#. ``STATUS_WRITE_ERROR`` when a write error counted as above,
#. ``STATUS_OK``.

Wake events
-----------

``ctl.wake`` and ``ctl.wake_stream`` repeat ``pre_wake`` and
``pre_wake_stream`` one cycle later.

Reset
-----

Reset drops the job held without a completion and clears the state machine,
the epoch and every pulse. Every valid and ready output (``job.ready``,
``cpl.valid``, the three picture ``valid`` outputs, ``done.ready``,
``pre_state_ready``, ``state.wr_valid``) and every pulse (``run_start``,
``run_stop``, ``flush.flush``, ``close_req``, ``recq_close_fill``,
``pre_pic_end``, ``rc_state_ready``, ``ctl.wake``) is gated with ``rst_n``, so it is low from the
first cycle of reset. ``ctl.busy`` and ``ctl.running`` are gated the same way.
A job offered in the first cycle after reset is taken in that cycle when
``ctl.enable`` is set. The job, state and picture registers are not reset,
because they are read only after the hand-over that writes them.

Synthesis
---------

Synthesis of the unit alone for ASAP7 (RVT cells) at the slow corner and a
1,667 ps clock, with 500 ps input and output delays on every port, gives
8,392 cells, 1,451 of them registers, an area of 1,008 um\ :sup:`2` and a worst
setup slack of 104 ps (``make synth SYNTH_TOP=gv_seq``). The worst paths end
at the motion map size, whose rounding adders feed the multiplier in the
first setup cycle. The picture record
and the state written back are not registered again. They are formed from
the job, the captured state and the setup registers, which hold still for the
whole job. The job registers load
without the reset term, which arrives late at the port. The completion's
filler sum is registered every cycle on its own, because synthesis otherwise
shares its adder with the filler count, whose enable arrives late through the
idle inputs.

Not built
---------

* The setup of the next job does not overlap the drain of the previous one.
  A job is taken only after the completion of the one before it, so every
  picture pays its drain and setup time in full.
* The MB issue itself, with the commit interlock, is the job of ``gv_issue``.
  The sequencer only gives the run start, the stop and the flushes.

Verification
------------

The bound checker ``gv_seq_chk`` holds these properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - Reset
     - Every valid, ready and pulse output is low while ``rst_n`` is low
   * - Handshakes
     - The three picture ports, with ``pre_state_in`` and ``rc_state_in``,
       and the completion are held stable until ``ready``. The job offer,
       the writer's report, the pre-analysis results and the rate report are
       checked the same way on the input side
   * - One job at a time
     - A job is taken only with none held, ``ctl.running`` equals the job
       held, and every completion names the job held
   * - Queued abort
     - A marked job completes with ``STATUS_ABORTED_QUEUED`` and
       ``PIC_NONE``, with no picture offered, no run and no state write
   * - Picture end
     - A completion of a picture follows the report, one ``pre_pic_end``, at
       most one fill and at most one state write, which come only after the
       report
   * - Rate report
     - ``rc_state_ready`` is high only after the writer took the picture and
       until the report is taken, the report names the job's stream, and the
       state is written only after it
   * - Setup
     - Pictures are offered only before the run and taken once per port
   * - History
     - A picture offered with ``mmap_hist`` set has ``mmap_enable``, a state
       with ``mmap_hist_valid``, the reference's width and height, is not
       ``PIC_P_SKIP``, and carries the state's ``mmap_prev_base``
       (``a_pic_history``). A state written after a ``PIC_P_SKIP`` picture
       keeps ``mmap_hist_valid`` and ``mmap_prev_base``, and one written
       after any other picture has the job's ``mmap_base`` and sets
       ``mmap_hist_valid`` only for an analysed picture with
       ``mmap_enable`` (``a_state_history``). ``analysed`` is set exactly
       for ``PIC_P`` and for ``PIC_IDR`` with ``run_window``
       (``a_pic_analysed``)
   * - Run start
     - The first ``run_start`` follows all three setup handshakes at MB 0
       with ``run_first_in_slice``, a later one follows a flush in the
       previous cycle and comes before the report. ``run_pic`` is held
   * - Stop
     - ``run_stop`` only after the start, never with ``run_start``
   * - Close
     - ``close_req`` only while the picture runs, held until the report
       handshake and dropped after it
   * - Epoch
     - The epoch increments exactly with each flush

The checker ``gv_venc_chk``, bound to ``gv_venc_top`` in the top-level
testbench, asserts the same order in the whole design: every state write of a
picture that reached the writer finds rate control's report taken
(``a_rc_state_in_time``). The cover ``c_rc_after_pre`` is reached when a rate
report is taken after the pre-analysis results.

The testbench ``tb_seq`` surrounds the unit with models of the register file,
the writer and pipeline, pre-analysis, rate control, the deblocking filter and
the DMA idles and errors, with random latencies on every handshake. The rate
control model reports with state after a picture end with a ``pic_end`` event
and without state at ``pre_pic_end`` otherwise, and delays 15% of its reports
by 60 to 250 cycles, past the pre-analysis results and the deblocking filter. The
pipeline model commits MBs in order from each ``run_start`` and replays random
MBs for the cap and the I_PCM fallback. Expected pictures, stream states and
completions come from a model of the picture setup rules and of this
document, written into the testbench. Each seed runs 90 jobs of both streams,
with geometry and buffer changes, forced and periodic IDR pictures, skip-only
pictures and random stream histories (frame number and IDR id at their wrap,
damaged references, motion-map history flags and bases), and one picture of
the largest size. Before most jobs the testbench sets the stream's previous
map base to the job's own, to a base one map size away on either side, to one
16 bytes closer (overlapping), or to a random one, with the reference
geometry of the job. Each seed must see history taken at the same base and
at a separate one, history refused for overlapping maps, a skip-only
picture whose stream had ``mmap_hist_valid`` set, and an IDR picture whose
stream had ``mmap_hist_valid`` set and a reference of another geometry.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Scenario
     - Check
   * - Ordinary pictures with cap and PCM replays
     - Picture on every port, run start and replay positions and flags,
       flush before each replay, epoch, state write-back and completion
       equal to the model
   * - Abort mark at hand-over, and set while the job waits
     - ``STATUS_ABORTED_QUEUED`` without any picture traffic
   * - Abort before the start, in mid-picture and around the last MB
     - ``close_req`` within four cycles with ``run_stop``, no flush until
       the report, fill, state with ``ref_damaged``
   * - Aborts naming another job, and aborts with no job held
     - No effect
   * - Ring full (``COMMIT_CLOSED``)
     - Stop and one flush at once, fill after the report
   * - Ring error in mid-picture and at the end, no room at start
     - Fill, no rate state, state unchanged for no room
   * - Write errors on the reconstruction, the motion map and the ring, an
       error from deblocking, a read error of the source, ROI or motion map
       client
     - Status and ``ref_damaged`` as above, ring errors ignored, and
       ``mmap_hist_valid`` cleared by a motion map write error only
   * - A read error of the reference window client, in P and IDR pictures
       (the stream is given a reference of the job's geometry first)
     - ``STATUS_READ_ERROR``, ``ref_damaged`` only after a P picture, so
       the next picture of the stream is IDR
   * - A read error of the motion map client
     - ``STATUS_READ_ERROR``, no ``ref_damaged``, ``mmap_hist_valid`` as
       without the error
   * - Map bases equal, one map size apart, 16 bytes into each other and
       random, with ``mmap_enable``, ``mmap_hist_valid`` and the geometry
       varied
     - ``mmap_hist`` and ``mmap_prev_base`` in every picture, and
       ``mmap_hist_valid``, ``mmap_prev_base`` and ``prev_still`` in every
       state written, equal to the model
   * - Commit reports with ``filler`` set, most in the read error pictures
       and a few in any picture, some of them replays
     - ``fillers`` counts the committed ones on top of the report's count
   * - Reset during setup, during the run, during the drain and with the
       completion waiting for room
     - No output while in reset, the job dropped, a job taken in the first
       cycle after reset
   * - Idles, deblocking and pre-analysis late
     - State write and completion only after all of them
   * - Rate report late, and reports without state after a ring error in
       mid-picture or with no room
     - ``rc_state_ready`` exactly in its window, state write and completion
       only after the report is taken, the job's QP and the writer's byte
       count in the state after a report without state. Each seed must take at
       least one report after every other unit was done, and one without
       state
