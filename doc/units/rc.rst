Rate control
============

Rate control (``gv_rc``) sets the QP of every MB row and keeps the per-stream rate
state between pictures. In its present form the picture QP comes from the job
(``pic.qp``), every row QP equals it, and the unit counts the committed bits per
row and per picture from the writer's accounting events. The full controller
(picture target, leaky bucket, row steps, scene change and skip-only pictures)
adds logic behind the same ports.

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
     - ``gv_pic_if.mon``
     - The sequencer's picture setup, observed at its handshake with the writer
   * - ``acct``
     - ``gv_acct_if.dst``
     - Bit accounting from the writer
   * - ``row_qp``
     - ``gv_rowqp_if.ctl``
     - Row QP requests from the pipeline
   * - ``state_in``
     - ``gv_stream_state_t``
     - Rate state of the picture's stream, sampled at picture start
   * - ``state_valid``, ``state_stream``, ``state_out``
     - output
     - Updated rate state, one cycle at picture end

Row QP
------

A stage asks for the QP of MB row ``r`` by driving ``req_valid`` and ``row``.
``req_ready`` is asserted, and ``qp`` is valid, once ``r - 2`` rows of the picture
have ended (rows 0 and 1 at once). The sequencer's commit interlock ensures that
a request never waits on a row that cannot end. A row ends with the accounting
event of its last MB (``row_end``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction (stage)
     - Meaning
   * - ``req_valid``
     - output
     - Request for row ``row``
   * - ``req_ready``
     - input
     - The QP of that row is final
   * - ``row``
     - output
     - MB row
   * - ``qp``
     - input
     - Row QP, valid with ``req_ready``

Rate state
----------

At picture start the unit copies ``state_in`` and counts the picture's committed
bits from every accounting event of its stream. At the event with ``pic_end``
it returns the copied state with ``prev_qp`` set to the picture QP and
``prev_bytes`` to the picture's size in bytes. The bucket level, the zero-vector
statistics and the skip and scene flags pass through unchanged in this form.

Full controller interface
-------------------------

The full controller keeps these ports and adds the following behaviour.

* The picture QP is derived from ``prev_qp``, ``prev_bytes`` against the stream's
  ``rc_target`` and ``bucket_level`` through comparison tables.
* The QP of row ``r + 2`` is stepped from the bits committed up to the end of row
  ``r``, by at most ``qp_row_step`` and within ``qp_min`` and ``qp_max``.
* ``bucket_level`` is updated with the picture size against the target, and
  ``skip_next`` is set when it passes ``rc_bucket_high``.
* ``scene_change`` is set when the zero-vector SAD sum differs from
  ``prev_sad_sum`` by more than ``scene_threshold``.

Verification
------------

The unit testbench (``make test-rc``) drives random pictures of 4 to 160 MBs
by 2 to 128 rows for both streams, committed MB bits in raster order with
gaps, and row QP requests as a stage makes them under the interlock. A bound
checker compares the row and picture totals, the two-row lag, the QP limits
and the quiet outputs in reset with its own model of this document.
