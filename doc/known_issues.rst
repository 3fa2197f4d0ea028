Known issues
============

This list holds every feature not yet built, every test that fails, every
target not met or not yet measured, and every weakness found by a test, a
probe or by reading the design. Each line gives its reason. A release needs
all features and no known data corruption or hang, so this state is not a
release.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and state
   * - Picture sequencer (``gv_seq``)
     - Not built. Without it no job leaves the queue, so the block does not
       encode a picture yet, and the units of the pipeline are not
       connected in ``gv_venc_top``.
   * - Intra prediction and mode decision (``gv_intra``)
     - Not built.
   * - Neighbor context (``gv_nbr``)
     - Not built. The commit interlock (DR-1) depends on it and on the
       sequencer.
   * - Units outside the top
     - ``gv_pre``, ``gv_refwin``, ``gv_ime``, ``gv_fme``, ``gv_tq``,
       ``gv_cavlc``, ``gv_bsw``, ``gv_rc`` and ``gv_dbf`` are built and
       tested as units but are not instantiated in ``gv_venc_top``, because
       the sequencer and the S2 and S3 controllers that connect them are not
       built.
   * - Full rate control
     - ``gv_rc`` has its first form only: the picture QP comes from the job
       and every row QP equals it. The leaky bucket, row QP steps, scene
       change and skip-only pictures are not built.
   * - Closing an IDR picture early
     - The writer does not yet code I16x16 filler MBs, so an abort or ring
       exhaustion in an IDR picture only ends the open slice. Its rest is not
       coded.
   * - RAM macros
     - The RAM wrappers are behavioural. The layout configuration lists no
       macro yet, so layout figures cover only the units in the top.

Tests and checks not yet in place
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - End-to-end encoding against the reference model and ffmpeg
     - Needs the sequencer and the S2 and S3 units. The C model covers
       CAVLC, transform and quantization, emulation prevention, the integer
       search, sub-pel refinement and deblocking, but not a whole picture.
       ffmpeg decodes the output of the CAVLC coder and the writer together
       (``make test-s4``), with random legal MB content.
   * - Writer C model
     - The parameter sets, slice headers and commit decisions of the writer
       are checked by parsing them back in ``make test-bsw`` and
       ``make test-s4`` and by ffmpeg, not against a C model of the writer.
   * - Open cases of the design review
     - DR-1, DR-7, DR-11, R-2, R-4 and R-5 have no test yet, and DR-2,
       DR-3, DR-4, DR-5, DR-6, DR-8, DR-10, R-1, R-3 and R-6 are covered at
       unit level only (see :doc:`design_review`).
   * - Coverage target
     - Line and branch coverage is not measured yet. It joins CI once every
       unit runs at the top level.
   * - Bounded proofs
     - The writer's two proofs (emulation prevention and bit accounting)
       are bounded at depth 32 on the packer, not unbounded, because
       induction fails on unreachable start states without strengthening
       invariants.
   * - Mutants
     - Rows M006 and M012 survive and are waived: each changes the reset
       value of a register whose value is never observed before it is
       loaded. Rows M002, M013, M023 and M027 survive and are proved
       equivalent by eqy under ``make mutants-equiv``, which runs outside CI
       because each proof takes minutes. The table has 24 rows, and the
       units still to be built bring it to 30.
   * - Timing of the units outside the top
     - Each was synthesized alone, at the slow corner with ideal clocks, and
       meets 1667 ps with between 11 and 144 ps to spare. These runs are not
       a make target yet, so their figures are not in the README.
   * - Release checks
     - Layout of the whole design at full size, equivalence of the routed
       netlist, and the gate-level test from unknown state have not been
       run.

Targets not yet measured
------------------------

The use cases of the requirements (conforming streams, the static porch,
fault recovery, rate following and throughput of at most 900 cycles per MB
on P pictures) need the whole pipeline and are not measured.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Weakness
   * - ``gv_cavlc``
     - Levels outside plus or minus 2063 are coded wrongly and no assertion
       catches them. The coder falls below one coefficient per cycle on
       blocks with more than about ten levels (595 cycles for the slowest
       MB measured).
   * - ``gv_wdma``
     - A client that is slow to supply W data stalls the write data channel
       for every client behind it, because AXI keeps W in AW order on one
       ID.
   * - ``gv_pre``
     - The commit broadcast has no ready, so the motion map queue relies on
       the pipeline's commit rate not to overflow (asserted, not proved).
   * - ``gv_ime``
     - The window request offsets are driven combinationally from state
       registers, so the window's decode adds to that path at integration.
   * - ``gv_refwin``
     - A bad read beat marks a whole slot, so MBs up to four columns from
       the failed beat can be reported bad.
   * - ``gv_bsw``
     - A close request takes effect at the next MB boundary. The slice
       header of an early close takes its first MB and QP from the current
       record rather than from the next MB and the picture QP, which the
       close logic appears to intend. It is untested, because the IDR filler
       path is not built and no test closes a P picture in mid-slice.
       Synthesis meets 1667 ps by 11.5 ps.
   * - ``gv_tq``
     - The inverse path's widths rely on levels from its own quantizer. The
       unit has about 46,000 cells and 11,800 registers, because the
       quantizer registers seven partial products per lane.
   * - ``gv_dbf``
     - The next MB row's addresses are summed over two cycles and are
       correct only two cycles after their inputs change, which holds
       because a new MB row is at least one MB away. No assertion checks
       it. ``gv_dbf.sv`` is over the 600-line guideline. The slack in
       synthesis is 16 ps.
   * - ``gv_fme``
     - Flush and the dropping of old-epoch MBs are exercised only a few
       times per seed. The window read order is checked only through the
       range property. Synthesis meets 1667 ps by 21.7 ps, but its own layout
       estimate leaves 3 ps.
   * - ``gv_regs``
     - The overlap check's 29-bit address add is the top's worst path. A
       reset drops queued and running jobs without a completion entry, as
       the interface document states.
   * - ``gv_rdma``, ``gv_refwin``
     - The unit testbenches passed before the ready and valid outputs were
       gated with the reset itself, so for these two units that gating in
       the first reset cycle rests on review and on the checkers' reset
       properties. The deblocking filter and rate control testbenches do
       check the first reset cycle.
