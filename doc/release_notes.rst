Release notes
=============

This version of Geranium-VENC holds every feature of the requirements and
encodes both streams end to end. No data corruption or hang is known. Rate
control is redesigned around a fractional picture QP and a row loop that
decides each row inside the row above from the budget that is left. The
writer's staging buffer takes one register file macro, and a failed
reference read in an IDR picture now takes the affected MBs out of
pre-analysis instead of making them fillers.

This version is not release 1.0. The sign-off of its final RTL is not
complete: ``make gate`` was not run on its netlist, ``gv_dbf`` was not laid
out again after its picture setup port grew, and ``make rate`` ran on the
RTL before the last change to rate control, which left every row QP and
answer cycle of the unit test unchanged. Three targets of the
requirements are missed in part: the picture band after an illumination
step at 176x144, the 60-picture total of a sequence with still pictures and
the flagged share of a small fast figure. None of them would by itself stop
a release.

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
     - +11.6 ps against 90% of the period after synthesis of the whole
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
     - Passed in 29 minutes from a clean clone with an empty home folder on
       the RTL and tests of this version: lint clean, 279 runs passed with the six runs
       of the listed failing tests reported, 99.1% of lines and 98.8% of
       branches with all 57 cover points hit, no unintended latch, loop or
       net fault, 24 mutants killed, and every proof.
   * - ``make pnr`` and ``make equiv``
     - Every unit routed at both corners with no DRC violation, no unrouted
       net and no negative slack, and each routed netlist proved equal to
       its RTL. Twelve units were laid out again on the current RTL, and
       ``gv_dbf`` was not (section Tests and checks not yet in place of
       :doc:`known_issues`).
   * - ``make synth``
     - The whole design meets the clock by +11.6 ps at the 90% aim and by
       +197 ps in the synthesis estimate of the layout.
   * - ``make gate``
     - Not run on the netlist of this version.
   * - ``make porch-model``, ``make hist-model``, ``make rate-model``
     - Run on the model of this version. The porch targets are met in the
       312 runs of the porch cases' figure and the 162 runs of ``make
       hist-model``, and the small ellipse misses the figure target in 114
       of 156 runs. Nine of the 40 rate runs miss a check, four of them the
       total of the 64x32 walk-through (section Targets of
       :doc:`known_issues`).
   * - ``make rate``
     - Run on the RTL before the engine's lookup row was registered. Every
       picture of the 11 sequences equals the model, and three 176x144
       sequences miss the picture band.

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
