Known issues
============

This list holds every feature not yet built, every test that fails, every
target not met or not yet measured, and every weakness found by a test, a
probe or by reading the design. Each line gives its reason. Every feature
is built and no data corruption or hang is known, but targets are missed
(section Targets), so this state is not a release.

Features not built
------------------

Every feature of the requirements is built.

Tests and checks not yet in place
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Intra4x4 decision before a replay
     - The model reports the kind of each committed MB but not the kind
       that S2 decided for an MB replayed as I_PCM, so the top case
       ``i4_pcm`` proves that Intra4x4 MBs and I_PCM replays occur in the
       same pictures, not that a replayed MB was an Intra4x4 decision. The
       S3 testbench replays Intra4x4 MBs directly.
   * - Rate control across a change of geometry
     - An IDR picture after a change of geometry leaves the SAD sum of the
       picture before the change for the scene test of the next P picture.
       The model's self-test checks this, and the unit testbenches of
       pre-analysis and rate control check that such an IDR picture counts
       nothing, but no top-level case runs rate control with scene detection
       across a change of geometry.
   * - Read faults in the model
     - The encoder model takes read faults as whole failed rows of a plane,
       so no case fails part of a row, although section Bus errors of
       :doc:`interface` gives the MBs that such a fault makes fillers.
       Failed write bursts are kept with the oldest pending job, which is
       the running job only while jobs run one at a
       time, as the fault cases run them. The model's command-line driver
       has no fault options.
   * - Bounded proofs
     - The writer's two proofs (emulation prevention and bit accounting) are
       bounded at depth 32 on the packer, not unbounded, because induction
       fails on unreachable start states without strengthening invariants.
       The proof that the writer's drop after a replay ends with the flush
       epoch has no cover task, because a cover run had not reached an armed
       drop after 47 steps.
   * - Layout
     - ``make pnr`` lays the design out unit by unit from one configuration
       and constraint file, never whole, and every unit at full size. All
       twenty units pass at both corners with every net routed and no
       router DRC violation, laid out on the current RTL, configuration and
       constraints. The constraints set the port delays against a virtual
       clock with a source latency of 200 ps, which stands for the insertion
       delay of the clock tree. The minimum delays make the hold budgets of
       two units add up: a unit holds its outputs until 175 ps and a unit
       takes a change at its inputs from 150 ps, and the 25 ps between them
       cover the skew between the clock roots of two units whose trees are
       built apart. No top-level layout is made, so the clock distribution of
       the top level is assumed, not shown, to keep that skew within 25 ps,
       and the wires between units are timed only by the synthesis
       estimate. The budget lies mostly on the inputs, because the fast
       corner's tree delay falls by up to 40 ps from the estimates on which
       hold is repaired to the extracted wires, which left outputs short of
       hold after routing in trials that held them until 225 or 250 ps
       (``gv_seq`` 15.7 ps short). For the same reason the repair after the
       clock tree sees a hold uncertainty of 20 ps on paths to the outputs,
       which a hook after global routing removes (``syn/cts.tcl``,
       ``syn/global_route.tcl``). The new budgets cost ``gv_seq`` about
       3,600 hold buffers and ``gv_s3`` about 2,300 more than the earlier
       ones. ``gv_bsw`` repairs hold with a margin 20 ps wider than the
       other units', the one rule of the layout hooks that names a unit,
       because the address pins of its ring RAM once ended 3.2 ps short of
       hold at the fast corner. Metal 5 is blocked over a strip inside the
       pin edge of every macro before global routing
       (``syn/macro_pins.tcl``), because a supply stripe outside the pin
       edge of a ``gv_refwin`` macro had pushed the router's vias within the
       end-of-line rule of the macro's supply straps. In nine units with RAM
       macros the router also reports 1 to 8 violations on metal 5 that it
       leaves out of its count as lying between supplies, fill and
       blockages. The router's DRC listing of a trial run showed each of
       them as a supply stripe against a strip of ``syn/macro_pins.tcl``,
       which is a routing blockage and not metal. A form of that hook that
       keeps the strips clear of the supply stripes removed them in trial
       layouts, but it is not in this version, because the layouts given
       here were run without it, and no extraction check for shorts was
       run on them. At the fast corner the timer reports that the kit's
       fast library has no matching timing group for the A to Y arc of its
       XOR2 and XNOR2 cells and passes that arc by. What this leaves out of
       the hold figures of the fast corner was not examined. ``make pnr``
       takes ``BUILD`` as a path below the repository, and an absolute path
       makes the flow look for the unit's netlist below the repository and
       stop before layout.
   * - Equivalence and gate level
     - ``make equiv`` proved the routed netlist of each of the twenty
       units equal to its RTL, with registers matched by the checker rather
       than by name, the RAM macros compared at their pins and both designs
       started from a reset of ``rst_n``. ``make gate`` runs the top-level
       cases ``idr_p``, ``regs`` and ``crop`` on the synthesized netlist of
       the current RTL from unknown state, and all three pass with every
       control output known after reset. The run has no delays, so it checks
       function and reset, not timing.
   * - Long cases in Verilator
     - The top-level cases marked ``sim-only`` in the seeds file (the rate
       sequences, the porch cases, ``ring_write_error``, ``vga`` and
       ``strip``) run in the simulator alone, because a Verilator build
       without optimization does not finish them in the time a run is
       given. Their lines and branches are not counted by ``make coverage``.
   * - Cover points
     - ``make coverage`` counts the covergroup bins of the top-level
       testbench and the cover properties of the checkers. The neighbour
       store cannot read a column for the MB issue in the cycle in which it
       commits that column, because of the commit interlock, so the checker
       asserts that it never does (``a_issue_apart``) and covers the same
       race on the S3 port (``c_s3_same_cycle``), which the issue testbench
       reaches.
   * - Coverage of return arms
     - Verilator does not count an ``if`` or ``case`` arm that ends in a
       ``return``, even when it runs, so such arms count as missed in the
       line and branch figures.
   * - Mutants
     - Rows M006 and M012 survive and are waived: each changes the reset
       value of a register whose value is never observed before it is
       loaded. Rows M002, M013, M027 and M029 survive and are proved
       equivalent by eqy under ``make mutants-equiv``, which runs outside CI
       because each proof takes minutes. M029 now names a line of the
       rewritten row QP requests of the MB issue, and its proof was run
       again on them and holds. M029 also changes only a reset
       value, so its proof starts both designs from their state after one
       reset cycle. ``make mutants`` runs each row on seed 1 of its
       testbench in the simulator only.

Failing tests
-------------

These runs stay in ``make test`` and are listed in ``dv/known_issues.txt``,
so they are reported without failing it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - Top case ``pcm_skip`` (seed 35)
     - The case looks for an I_PCM MB below a skipped MB whose QP differs
       from the QP that the model reports for the I_PCM MB, which is its
       predicted QP because an I_PCM MB carries no QP delta. Every MB of the
       bottom row of the P picture is I_PCM, so each takes the QP of the
       skipped MBs before it (27) as its prediction, although rate control
       sets the row to QP 20, and no I_PCM MB meets the condition. Targets
       of 3,000 and 12,000 bytes were tried and give the same pattern. The
       condition of R-4 is reached by the top case ``rc_pcm_skip`` (seed
       89), whose bottom row starts with a coded MB. The bytes, the
       reconstruction and the decode of ``pcm_skip`` still equal the model.
   * - Top cases ``rate_pan_noise4``, ``rate_scene_skip`` and
       ``rate_right_detail`` (seeds 36, 45, 47)
     - The RTL equals the model, and both miss the 15% band after the
       illumination step at 176x144 (section Targets).
   * - Top cases ``rate_detail_pan``, ``rate_detail_pan_qp37``,
       ``rate_detail_pan_large``, ``rate_detail_pan_large_qp37`` and
       ``rate_detail_pan_cap`` (seeds 110 to 114)
     - The RTL equals the model. The detailed pans at 64x32 and 96x48 miss
       the 15% band after the light step, and three of them miss the
       60-picture total (section Targets).
   * - Top case ``rate_porch_light_on`` (seed 43)
     - The RTL equals the model. The step picture, in which the light
       switches on over the still porch, is 1,354 bytes against a target of
       700 (+93.4%). Its rows climb from the porch QP by at most the row step
       of 1 a row and 6 in all, so the nine rows of a 176x144 picture reach
       a mean offset of +3.9, which does not absorb a full-frame step. The
       picture after it is 11 bytes, because the porch is still again, and
       no skip-only picture follows.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - State
   * - 1667 ps on the whole design (``make synth``)
     - Met by the last run of ``make synth`` on the current RTL, which aims
       at 90% of the period, by +37.5 ps (the IDR target sum of rate
       control's picture plan), with no negative path, while the synthesis
       estimate of the layout meets the clock by +199 ps. The margin is thin
       and not stable. Synthesis trades spare time for area, so a change in
       any unit moves the worst paths of the others by up to about a hundred
       picoseconds. A change of the reconstruction queue alone once moved
       the ROI map lookup of pre-analysis, which had not changed, to
       -33.9 ps, and pre-analysis keeps its walk phase in a register of its
       own for that path. The next paths lie in the weights of rate
       control's engine (+39.5 ps and +40.1 ps).
   * - Picture size within 15% of target within five pictures after an
       illumination step
     - Met on the model at 640x480 in all 16 held runs of ``make
       rate-model`` under the rules of the fractional picture QP (worst
       -7.5%), and at 176x144 by the noise 8 pan, the fractal pan, the porch
       with the light switching off, the moving texture and the pan with an
       IDR period of 30. Missed at 176x144 by the noise 4 pan (pictures 35
       and 47 at +18.7% with scene detection, up to +19.3% and picture 36 at
       -15.6% without it), the right-half pan with scene detection (picture
       35, +16.4%) and the porch with the light switching on without scene
       detection (picture 35, -16.6%). In the pans a bright edge of the
       scene slides into the bottom MB row of those pictures, after the last
       row decision, which lies seven MBs before the row. Two forms of the
       rules were measured on the model: with the row table made of each
       picture's own entries, 17 pictures of the 176x144 runs lay outside the
       band (worst +26.8%), and with each entry averaged with the table in
       use and no row lowered while the picture is mostly still, 7 do (the
       figures above). The second is kept. Three picture-step controllers
       before this design missed the band at 176x144 as well. The bucket
       lowers the aim of a P picture by a 32nd of the target at most. That
       pull can still move a picture that the picture loop lands near the
       edge of the band across it, and no smaller pull that still pays
       anything back avoids this. The bucket also takes pictures out of the
       band by its high mark in streams whose first QP lies far below the
       QP of their target. Their IDR picture and first P pictures fill the
       bucket to its high mark, the pull of a 32nd leaves the level near it,
       and a step then brings skip-only pictures from the fifth picture
       after it. ``rate_low_start_step`` meets the band with the texture of
       its seed, and other textures of the same settings can miss it this
       way. The
       runs of ``make rate-model`` that start at JOB_CTRL.QP 20 and 24 keep
       the band in two of six runs. The porch with the light switching on
       from QP 20 meets it (worst +14.1% and -8.9%), from QP 24 it misses at
       +15.1% with scene detection and -16.6% without it, and the noise 4
       pan from QP 20 misses at +20.6% and -16.7%. The detailed pan at 64x32
       and 96x48 misses the band in every run (up to +191.9% on the model),
       because its pictures of 8 and 18 MBs swing with their content before
       the light step as well as after it, and the runs from QP 30 also
       code skip-only pictures after the step. In ``make rate`` the RTL
       equals the model in every picture of the 17 sequences. Seven of the
       ten 176x144 sequences held to the band meet it (worst -12.3%,
       ``rate_idr_period``), and the noise 4 pan misses it at picture 35
       (+18.7%), with the same content under a small bucket at picture 47
       (+26.3%) and the right-half pan at picture 47 (+16.4%).
       ``rate_low_start_step``, the detailed pan at 176x144 from QP 20 with
       the level above half the bucket at the step, meets it from the fifth
       picture after the step (worst +8.7%). The five detailed pans miss it
       (+50.0% to +191.9%, and skip-only pictures after the step in seeds
       110, 112 and 114).
   * - No mean row offset beyond 1 QP for more than two pictures after the
       step (design review)
     - Met in 63 of the 64 runs of ``make rate-model``. The fractal pan at
       640x480 without scene detection keeps it for three pictures (-2.6,
       -1.3 and -1.1), after its step picture took the fractional QP from
       160 to 202 sixths. Met in all 17 sequences of ``make rate``, where
       ``rate_lavfi_pan`` and ``rate_vga_pan`` keep it for two pictures.
       The picture QP of the 96x48 detailed pan with a cap of 800 in ``make
       rate`` moves up and down by more than 1 QP at picture 57 (seed 114),
       and that of nine detailed pans of ``make rate-model`` one to four
       times.
   * - Total size within 5% of target over 60 pictures
     - Met by every 176x144 and 640x480 run of ``make rate-model`` that
       starts at JOB_CTRL.QP 30 (within +3.7%) and every 176x144 sequence
       of ``make rate`` held to it (within +3.8%), and by the 64x32
       walk-through with still detection off (-0.1% and -0.7%). Missed by
       streams whose first QP lies far below the QP of their target. Their
       IDR picture and first P pictures, coded while the fractional QP
       climbs from the job's QP, overshoot by more than the bucket holds.
       The clamp at the bucket size drops the rest, and the pull of a 32nd
       of the target pays back at most about 1.9 targets over 60 pictures,
       so the total ends above 5%. The runs of ``make rate-model`` from
       JOB_CTRL.QP 20 and 24 end +6.2% to +11.6% (the porch with the light
       switching on from QP 20 at +10.0% and +11.6%, from QP 24 at +6.2% and
       +7.0%, the noise 4 pan from QP 20 at +10.0% and +10.8%). Missed by
       the detailed pan, a fine texture panned 7 pixels right a picture and
       1 down every fourth, with noise 4 and a light step of +50 at picture
       20 (64x32 at 160 bytes and 96x48 at 360 bytes a picture, a bucket of
       eight targets with a high mark of 80%, QP limits 0 and 51, a row step
       of 1), whose first pictures climb from QP 30 over the target and whose
       small pictures spend over their own target. In ``make rate`` it ends
       +10.1% (64x32 from JOB_CTRL.QP 30 with scene detection), +9.4%
       (96x48 from QP 30) and +10.3% (96x48 from QP 30 with a cap of 800),
       and meets the total from QP 37 without scene detection (+4.1% at
       64x32, +1.4% at 96x48). On the model its runs from QP 30 end +7.9% to
       +10.3% in three textures (14 runs, scene detection on and off), and
       its runs from QP 37 end +1.4% to +7.9%, two of four within 5%. Larger
       pulls were measured on the model: a quarter of the target above half
       the bucket, an eighth above three quarters, a 16th at every level,
       caps that grow with the level and strong pulls only in the first
       pictures after an IDR picture. Each either took pictures after an
       illumination step out of the band or left these totals above 5%, so
       the 32nd is kept and these totals are listed as missed. Also missed
       by a sequence with still
       pictures, the 64x32 walk-through of ``make rate-model`` (160 bytes a
       picture, a figure that crosses a still scene with noise 4 in nine of
       every twelve pictures, a light step at picture 20), which ends 27.9%
       below its target with scene detection and 29.7% below without it
       under the default pre-analysis settings. A mostly still picture costs
       only what its content needs, and the bucket holds only bytes sent
       above the target, so the bytes that still pictures leave are never
       spent later.
   * - At most 900 cycles per MB on P pictures
     - Met, by the figures in the README (``make test-top``, cases
       ``throughput``, with the motion map and its history on, and
       ``throughput_cap``).
   * - Static noisy porch: at least 97% P_Skip, at most 1% false motion,
       at least 95% of a moving figure flagged
     - Met on the model with the motion-map history at 176x144 and 640x480
       at every QP from 0 to 51 and noise strengths 6, 12 and 18, the first
       P picture included (``make porch-model``, 312 runs), with the
       smallest margins at 176x144 and QP 51 (97.5% P_Skip, 0.83% false
       motion, 95.8% of the figure). The 95% is counted over every MB that
       the figure overlaps, on the figure of the porch cases, a sine
       texture that moves 6 pixels a picture (64x96 at 176x144, 160x256 at
       640x480). That figure covers at least 16 of the 256 luma samples of
       every MB it overlaps (32 at 640x480). Also met by the porch under
       rate control at 2,000 bytes a picture and by a figure that stands at the
       door (``make hist-model``). Met in the RTL at 176x144 and QP 0, 28
       and 51 (``make porch``, figures in the README), where the RTL equals
       the model in every picture.
   * - At least 95% of a small moving figure flagged
     - Missed on the model by a 28x60 ellipse of the same texture that
       moves 20 pixels a picture over the 176x144 porch (``make porch-model
       PORCH_SIZE=176x144``, noise 6, 12 and 18, every QP, 156 runs). Of
       the MBs that it overlaps, 91.9% are flagged over all runs and 82.6%
       to 96.7% in a run, and 114 runs lie below 95%. Of the MBs with at
       least 16 luma samples inside it, 96.2% are flagged (99.1%, 95.9% and
       93.8% at noise 6, 12 and 18). MBs that the figure covers with fewer
       samples are often not flagged, because so few samples raise the MB's
       SAD by less than the noise spreads the SAD of a still MB, and no
       threshold that flags them keeps false motion below 1% under noise 18.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Weakness
   * - Motion-map history
     - A moving MB without history starts from level 0, so an MB flagged in
       a picture without history (the first P picture of a stream or after a
       change of geometry, or map rows whose read failed) stays moving until its level climbs by
       LEVEL_STEP in pictures where no vector explains the change. A figure
       already present in the first P picture leaves level 0 behind it too.
       On the model at 176x144, with the figure of ``make porch-model``
       appearing in picture 1 and a cold offset of 2048, 12 of 156 runs (QP
       47 to 51) have 1.2% to 5.4% false motion in MBs that the figure has
       left, the first P picture flags as little as 80.0% of the figure, and
       a whole run as little as 93.0%. At 640x480 the same content meets
       every target.
   * - ``gv_s3``
     - The availability of neighbours is worked out from the last MB that
       started a slice, so every slice's first MB must pass S3 before the
       rest of that slice. ``above_tc`` and ``left_tc`` are 0 for I_PCM and
       P_Skip neighbours, which the CAVLC coder never reads for MBs without
       residual blocks. The Intra4x4 loop starts only when all 24 source
       rows are loaded, and the budget assertion does not count refused
       source reads. The row of C is also fetched when C is available and B
       is not (the MB at ``slice_first_mb`` plus the width minus 1), where no
       mode uses it.
   * - Intra4x4 decision
     - S2 estimates the Intra4x4 cost with three modes on source samples, so
       the choice between Intra4x4 and Intra16x16 is coarse. In the model,
       Intra4x4 saves about 3% to 8% of the bytes of IDR pictures of edges
       and moving content at QP 20 to 36, and a mosaic of flat 4x4 blocks
       costs about 15% more bytes than with Intra16x16 alone.
   * - Reset
     - The registered reset starts at an unknown value, so the block's
       units are not reset in the first cycle of ``rst_n`` low. The ports
       are gated with ``rst_n`` as well, and the top-level testbench holds
       the register low up to the first clock edge, as a reset held at
       power-up would. Synthesis must keep the 20 reset flops apart (they
       carry a keep attribute).
   * - ``gv_srcbuf``
     - The first MB row of a run is found by repeated subtraction, up to 128
       cycles per run start. S1 waits while an MB of the address it is to
       take next is still held, which costs time only in pictures of a few
       MBs.
   * - ``gv_issue``
     - A run start must find the unit idle or follow a flush, because the
       window and source buffer restart on the same pulse. An MB found bad
       only at S2 has already been searched in full at S1.
   * - ``gv_ime``
     - The window read takes three cycles since its bank addresses were
       registered for timing, so the search bound of the proof and the
       checker is 620 cycles, 20 over the S1 budget of the architecture.
   * - Read errors
     - Any failed reference read in a P or skip-only picture forces the
       next picture to IDR, even when no filler used the failed data.
   * - ``gv_pre``
     - The noise floor follows a steady pan whose zero-vector SAD lies
       within the noise margin, because no MB of such a pan is flagged as
       moving. The NumPy pan at 640x480 and QP 28 codes about 85% of its MBs
       as P_Skip with the floor at the FLOOR_MAX clamp, and the 640x480 and
       2560-wide cases clamp FLOOR_MAX to 512 to stay moving. A fix needs
       the SAD at the searched vector in the histogram. The first P picture
       of a stream, and the first after a change of geometry, takes its
       thresholds from FLOOR_MAX, so an MB of that
       picture is still below twice FLOOR_MAX plus the still offset (4,352
       with the defaults).
   * - Early close
     - A picture closed near its start holds the encoder until the
       deblocking filter has passed over every MB of the close, about 260 to
       290 cycles per MB, so 5.0 to 5.6 million cycles (8.3 to 9.3 ms) at
       2560x1920 in a P or an IDR picture. The writer's part is about 14 cycles per IDR
       filler, and a P picture's copy reads 24 beats per MB, which the filter
       outpaces. A job that ends with RING_NO_ROOM also waits for the
       filter's pass over its whole picture. The closing cost of a P slice
       still counts a skip run to the end of the picture, which a close no
       longer writes into the open slice, so a capped P slice can end up to
       5 bytes short of the cap where a close would not have needed them.
   * - ``gv_rc``
     - The two banks of both streams' row tables (512 words of 32 bits)
       take four 128x64 register file macros at half their width, because
       the wrapper tiles by depth.
   * - Bucket pull
     - The pull is capped at a 32nd of the target at every level, so a
       stream whose first pictures fill the bucket keeps its level near the
       high mark for the rest of a 60-picture sequence, and an illumination
       step can then bring skip-only pictures after the fifth picture
       (section Targets). The documents do not state PREV_STILL after a
       picture that ends in RING_ERROR, or how the level should follow a
       change of RC_TARGET, because it is kept in bytes and only RESET_STATE
       clears it (design review, DR-35 and DR-36).
   * - ``gv_cavlc``
     - The coder falls below one coefficient per cycle on blocks with more
       than about ten levels (595 cycles for the slowest MB measured).
   * - ``gv_tq``
     - The prediction travels with each block through the 15 pipeline
       stages (about 1,900 flip-flops), because removing it would change
       the interface between the transform unit and S3.
   * - ``gv_regs``
     - A reset drops queued and running jobs without a completion entry, as
       the interface document states.
   * - Unit references
     - The C references of the intra decision and of S3's predictors were
       written from the specification by the designers of those units, so
       their unit testbenches are not fully independent. The whole-encoder
       model, written by verification from the documents, checks them at the
       top level. The Intra4x4 reference of both testbenches was written by
       verification and is checked against a second implementation
       (testbench ``i4ref``). The rules of rate control in both the encoder
       model and the unit reference of ``gv_rc`` are checked against a third
       implementation written from the Rate control document
       (``gv_rc_rules_test.c``, run by testbench ``rc``). It found one
       difference, left out of its sweep: for a P picture without a valid
       reference the encoder model returns ``n6`` as the stream's ``qp6``
       where the document and the unit reference keep ``q6``. The top level
       never codes such a picture, because a stream without a reference
       always codes an IDR picture.
