Release notes
=============

This version of Geranium-VENC holds every feature of the requirements and
encodes both streams end to end. No data corruption or hang is known. It is
not a release, because one target of the requirements is missed: after an
illumination step, four of the seven 176x144 rate sequences hold a picture
outside the band from the fifth picture on. Every other target is met, and
every unit passes the layout at both corners and the equivalence check.

Targets
-------

Each figure below was measured on the RTL of this version by the make target
named. The limits are those of the requirements, listed once in the Targets
section of :doc:`known_issues`.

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
     - Met
     - 98.5% P_Skip, 0.3% false motion, 95.8% of the figure flagged
       (176x144, noise 6, 12 and 18, QP 0, 28 and 51)
     - ``make test-top`` (seeds 48 to 59, the cases of ``make porch``)
   * - Bus faults, aborts, a full ring, flare and illegal jobs
     - Met
     - every fault case decodes and recovers as the model does
     - ``make test``
   * - Slice byte cap
     - Met
     - no slice over the cap in any capped case
     - ``make test``, ``make rate``
   * - Picture size after an illumination step
     - Missed at 176x144
     - +17.3%, -18.8%, +24.4% and +19.1% in four of seven sequences, and
       -8.7% at 640x480
     - ``make rate``
   * - Total size over 60 pictures
     - Met
     - within +3.7%
     - ``make rate``
   * - Cycles per MB over P pictures
     - Met
     - 466 at 176x144 with 150-cycle reads and 10% write backpressure
     - ``make test-top`` (case ``throughput``)
   * - 600 MHz on ASAP7 at the slow corner
     - Met
     - +11.5 ps against 90% of the period after synthesis of the whole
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
     - Passed on the RTL and tests of this version, from a clean clone with
       an empty home folder: lint clean, every run passed apart from the
       listed failing tests, 99.2% of lines and 98.6% of branches with every
       cover point hit, no unintended latch, loop or net fault, 24 mutants
       killed (two waived and four proved equivalent outside CI), and six
       proofs.
   * - ``make pnr`` and ``make equiv``
     - Every unit routed at both corners with no DRC violation, no unrouted
       net and no negative slack, and each routed netlist proved equal to
       its RTL. The design is laid out unit by unit.
   * - ``make synth``
     - The whole design meets the clock by +11.5 ps at the 90% aim and by
       +173 ps in the synthesis estimate of the layout. The margin moves by
       up to a hundred picoseconds with any change of the RTL (section
       Targets of :doc:`known_issues`).
   * - ``make gate``
     - The netlist of the whole design runs the cases ``idr_p``, ``regs``
       and ``crop`` from unknown state and leaves reset with every control
       output known.

Open items
----------

Every open item is in :doc:`known_issues`, with its reason. The one that
keeps this version from a release is the picture band after an
illumination step at 176x144, with the regression of ``rate_porch_light``,
which met the band under the earlier rate rules. The top case ``pcm_skip``
fails on its own check, because its I_PCM MBs predict the QP of the skipped
MBs before them, and its condition is reached by ``rc_pcm_skip``.
