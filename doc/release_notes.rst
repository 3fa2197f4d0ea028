Release notes
=============

This version of Geranium-VENC holds every feature of the requirements and
encodes both streams end to end. No data corruption or hang is known. It
mends three faults of the previous version: a picture of 128 MB rows never
closed, CPL_RING_START carried the wrap bit of the write pointer, and the
reconstruction of a picture closed early by an abort or a full ring was not
the picture a decoder shows. An early close now ends the open slice and
codes the rest of the picture in slices of its own at JOB_CTRL.QP, and the
reconstruction queue rebuilds those MBs from the reference (P) or as 128
(IDR). The ring floor of a submission rose to 4 bytes per coded MB, so that
every accepted stream can start an IDR picture, and the port constraints of
the units now make the hold budgets between two units add up.

Every sign-off check below ran on the final RTL and passed. This version is
still not named release 1.0, for two reasons. Three targets of the
requirements are missed in part (the picture band after an illumination
step at 176x144, the 60-picture total of a sequence with still pictures and
the flagged share of a small fast figure), and in nine units with RAM macros
the router leaves 1 to 8 metal 5 violations out of its count, which a trial
listing showed as supply stripes against routing blockages and which the
layouts of this version still carry (section Layout of :doc:`known_issues`).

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
     - every fault case decodes and recovers as the model does, rate
       control's aborts and ring exhaustion inside a row included
     - ``make test``
   * - Slice byte cap
     - Met
     - no slice over the cap in any capped case
     - ``make test``, ``make rate``
   * - Picture size after an illumination step
     - Missed at 176x144
     - +18.7% (``rate_pan_noise4``), +26.3% (``rate_scene_skip``) and
       +16.4% (``rate_right_detail``) in three of ten 176x144 sequences,
       -6.2% at 640x480, and on the model -7.5% at worst at 640x480 and up
       to +19.3% at 176x144
     - ``make rate``, ``make rate-model``
   * - Total size over 60 pictures
     - Met for sequences whose pictures need their target, missed with
       still pictures
     - within +3.8% on the RTL and +3.7% on the model. On the model the
       64x32 walk-through with still pictures ends 23.6% and 25.3% below
       its target, and 7.2% and 6.7% above it with still detection off
     - ``make rate``, ``make rate-model``
   * - Cycles per MB over P pictures
     - Met
     - 466 at 176x144 with 150-cycle reads and 10% write backpressure
     - ``make test-top`` (case ``throughput``)
   * - 600 MHz on ASAP7 at the slow corner
     - Met
     - +4.9 ps against 90% of the period after synthesis of the whole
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
     - Passed in 40 minutes from a clean clone with an empty home folder on
       the final RTL and tests: lint clean, 287 runs passed with the six
       runs of the listed failing tests reported, 99.1% of lines and 98.8%
       of branches with all 57 cover points hit, no unintended latch, loop
       or net fault, 24 mutants killed, and all six proofs.
   * - ``make pnr`` and ``make equiv``
     - All twenty units laid out on the final RTL with the constraints and
       configuration of this version, every net routed, no router DRC
       violation counted and no negative setup or hold slack at the slow
       and fast corners, and every routed netlist proved equal to its RTL.
       The router's uncounted metal 5 violations beside the macros are
       listed in :doc:`known_issues`.
   * - ``make synth``
     - The whole design meets the clock by +4.9 ps at the 90% aim and by
       +171 ps in the synthesis estimate of the layout.
   * - ``make gate``
     - ``idr_p``, ``regs`` and ``crop`` pass on the netlist of the final RTL
       from unknown state, with every control output known after reset.
   * - ``make rate``
     - Run on the final RTL. Seven of the ten 176x144 sequences held to the
       picture band meet it, and ``rate_pan_noise4`` (+18.7%),
       ``rate_scene_skip`` (+26.3%) and ``rate_right_detail`` (+16.4%) miss
       it, as on the model. Every 60-picture total held to the target lies
       within +3.8%, and ``rate_vga_pan`` at 640x480 meets the band
       (-6.2%).
   * - ``make porch-model``, ``make hist-model``, ``make rate-model``
     - Run on the final model. The porch targets are met in the
       312 runs of the porch cases' figure and the 162 runs of ``make
       hist-model``, and the small ellipse misses the figure target in 114
       of 156 runs. Nine of the 40 rate runs miss a check, four of them the
       total of the 64x32 walk-through (section Targets of
       :doc:`known_issues`).

Open items
----------

Every open item is in :doc:`known_issues`, with its reason. The targets
missed are the picture band after an illumination step at 176x144, where a
bright edge enters the bottom MB row after its QP is decided, the total of a
sequence whose still pictures leave bytes that are never spent later, and
the share of a small figure whose MBs hold only a few of its samples. The
top case ``rate_porch_light_on`` fails its own check on the step picture, whose
rows cannot climb far enough in nine rows of one QP each, and ``pcm_skip``
fails on its own check, because its I_PCM MBs predict the QP of the skipped
MBs before them.
