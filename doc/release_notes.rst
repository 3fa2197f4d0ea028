Release notes
=============

This version of Geranium-VENC holds every feature of the requirements and
encodes both streams end to end. No data corruption or hang is known. Rate
control caps the pull of the bucket on the target of a P picture at a 32nd
of the target at every level. The previous version pulled by up to a
quarter while the bucket was more than half full, and a stream that started
far below the QP of its target then coded the pictures after an
illumination step up to 30% below the target. The new top-level case
``rate_low_start_step`` holds such a stream to the 15% band from the fifth
picture after the step, which the previous version missed on all five
pictures, and meets it (worst +8.7%). The cost is in the
60-picture totals of the streams whose first pictures fill the bucket. The
detailed pans from QP 30 end +9.4% to +10.3% in the RTL (they ended +5.5% to
+6.7%), and such streams keep the level near the high mark, so a later step
can bring skip-only pictures. The 176x144 and 640x480 sequences that start
at QP 30 code exactly as before.

Every sign-off check below ran on the final RTL and passed. This version is
not named release 1.0, for two reasons. Targets of the requirements are
missed in part (the picture band after an illumination step, the
60-picture total of the detailed pan, of streams that start far below the
QP of their target and of a sequence with still pictures, and the flagged
share of a small fast figure), and in nine units with RAM macros the router
leaves 1 to 8 metal 5 violations out of its count, which a trial listing
showed as supply stripes against routing blockages and which the layouts of
this version still carry (section Layout of :doc:`known_issues`).

Targets
-------

Each figure below was measured by the make target named. The limits are
those of the requirements, listed once in the Targets section of
:doc:`known_issues`.

.. list-table::
   :header-rows: 1
   :widths: 30 14 38 18

   * - Target
     - State
     - Figure
     - Measured by
   * - Conforming streams, with bytes and reconstruction equal to the
       model
     - Met
     - every top-level case, decoded by ffmpeg, the listed failing cases
       included
     - ``make test``
   * - Static noisy porch
     - Met on the figure of the porch cases, missed on a small figure
     - on the model at 176x144 and 640x480, every QP and noise 6, 12 and
       18, lowest 97.5% P_Skip, highest 0.83% false motion, lowest 95.8% of
       the figure flagged, and under rate control on the model at 640x480.
       Of the MBs that a 28x60 ellipse moving 20 pixels a picture overlaps
       at 176x144, 91.9% are flagged (96.2% of those with at least 16 luma
       samples inside it)
     - ``make porch-model``, ``make hist-model``
   * - Bus faults, aborts, a full ring, flare and illegal jobs
     - Met
     - every fault case decodes and recovers as the model does, aborts and
       ring exhaustion under 150-cycle reads and around the hand-over
       between jobs included, and every completion follows the end of its
       job's AXI traffic
     - ``make test``
   * - Slice byte cap
     - Met
     - no slice over the cap in any capped case
     - ``make test``, ``make rate``
   * - Picture size after an illumination step
     - Missed at 176x144 and below
     - +18.7% (``rate_pan_noise4``), +26.3% (``rate_scene_skip``) and
       +16.4% (``rate_right_detail``) in three of ten 176x144 sequences,
       +8.7% in ``rate_low_start_step``, +50.0% to +191.9% in the five
       detailed pans at 64x32 and 96x48, -6.2% at 640x480. On the model
       -7.5% at worst at 640x480, up to +19.3% at 176x144 from QP 30, and
       +20.6% and -16.7% from QP 20 and 24
     - ``make rate``, ``make rate-model``
   * - Total size over 60 pictures
     - Met from QP 30 at 176x144 and 640x480, missed by the detailed pan,
       by streams that start low and with still pictures
     - within +3.8% on the RTL and +3.7% on the model for the sequences
       from QP 30 at 176x144 and 640x480. The detailed pans end +10.1%,
       +9.4% and +10.3% from QP 30 and +4.1% and +1.4% from QP 37 on the
       RTL, and +7.9% to +10.3% from QP 30 in three textures on the model.
       On the model the runs from QP 20 and 24 end +6.2% to +11.6%, and
       the 64x32 walk-through with still pictures ends 27.9% and 29.7% below
       its target (-0.1% and -0.7% with still detection off)
     - ``make rate``, ``make rate-model``
   * - Cycles per MB over P pictures
     - Met
     - 466 at 176x144 with 150-cycle reads and 10% write
       backpressure
     - ``make test-top`` (case ``throughput``)
   * - 600 MHz on ASAP7 at the slow corner
     - Met
     - +37.5 ps against 90% of the period after synthesis of the whole
       design, and every unit laid out at both corners
     - ``make synth``, ``make pnr``

Sign-off checks
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - ``make ci`` (lint, test, coverage, elab, mutants, formal)
     - Passed in 18 minutes 2 seconds on a clean clone with an empty home
       folder, on the final RTL and tests: lint clean, 296 runs passed and the
       eleven runs of the listed failing tests reported, 99.0% of lines and
       98.8% of branches with all 57 cover points hit, elaboration clean, 24
       mutants killed (M006 and M012 waived; the four rows proved
       equivalent by ``make mutants-equiv`` are not run by CI), and all six
       proofs passed.
   * - ``make pnr`` and ``make equiv``
     - ``gv_rc``, the one unit whose RTL changed in this version, was laid
       out on the final RTL, and the other nineteen units on RTL and
       constraints that the final version shares with them. Every net is routed, no router DRC violation is counted,
       no setup or hold slack is negative at the slow and fast corners, and
       every routed netlist is proved equal to its RTL. The router's
       uncounted metal 5 violations beside the macros are listed in
       :doc:`known_issues`.
   * - ``make synth``
     - The whole design meets the clock by +37.5 ps at the 90% aim and by
       +199 ps in the synthesis estimate of the layout (434,930 cells).
   * - ``make gate``
     - ``idr_p``, ``regs`` and ``crop`` pass on the netlist of the final RTL
       from unknown state, with every control output known after reset.
   * - ``make rate``
     - Run on the final RTL, 17 sequences, the RTL equal to the model in
       every picture. Seven of the ten 176x144 sequences held to the
       picture band meet it, and ``rate_pan_noise4`` (+18.7%),
       ``rate_scene_skip`` (+26.3%) and ``rate_right_detail`` (+16.4%) miss
       it. Every 176x144 total lies within +3.8%, ``rate_vga_pan`` at
       640x480 meets the band (-6.2%) and ``rate_low_start_step`` meets it
       from the fifth picture after the step (+8.7%). The five detailed pans
       miss the band, and three of them the total.
   * - ``make porch-model``, ``make hist-model``, ``make rate-model``
     - ``make rate-model`` ran on the final model: 31 of its 64 runs miss a
       check, the 18 detailed pans, the six runs from QP 20 and 24, the two
       runs of the walk-through with still pictures and five runs from QP 30
       at 176x144 and 640x480 (section Targets of :doc:`known_issues`).
       ``make porch-model`` at both sizes and ``make hist-model`` ran on the
       final model: the porch targets are met in the 312 runs of the porch
       cases' figure and the 162 runs of ``make hist-model``, and the small
       ellipse misses the figure target in 114 of 156 runs.

Open items
----------

Every open item is in :doc:`known_issues`, with its reason. The targets
missed are the picture band after an illumination step at 176x144, where a
bright edge enters the bottom MB row after its QP is decided, and at 64x32
and 96x48, where pictures of 8 and 18 MBs swing with their content, the
60-picture total of the detailed pan and of streams that start far below
the QP of their target, whose excess a pull of a 32nd of the target cannot
pay back and whose full bucket can bring skip-only pictures after a step, the total of a sequence whose still pictures leave bytes that are
never spent later, and the share of a small figure whose MBs hold only a few
of its samples. The top case ``rate_porch_light_on`` fails its own check on
the step picture, whose rows cannot climb far enough in nine rows of one QP
each, and ``pcm_skip`` fails on its own check, because its I_PCM MBs predict
the QP of the skipped MBs before them.
