Formal verification
===================

The properties that simulation checks least reliably are proved with
SymbiYosys on small formal wrappers. Each wrapper places one unit, drives every
input freely within the rules of its environment, and states the properties as
immediate assertions over the unit's ports and registers, because Yosys reads
SystemVerilog through its slang front end and proves only immediate assertions
and one-expression clocked assertions. Every property is also written as a
concurrent assertion in a bound checker, so it is checked in every simulation
of the unit.

Every proof runs from the repository root in under two minutes, for example

.. code-block:: none

   sby --prefix build/formal/regs/queue -f dv/formal/regs/queue.sby

An undecided proof (an induction step that fails or an engine that gives up)
counts as a failure.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Proof
     - File
     - Task
     - Depth
   * - job queue
     - ``dv/formal/regs/queue.sby``
     - ``prove``
     - unbounded, k-induction with k = 4
   * - diamond search, range
     - ``dv/formal/ime/ime.sby``
     - ``range``
     - unbounded, k-induction with k = 16
   * - diamond search, bounds
     - ``dv/formal/ime/ime.sby``
     - ``bound``
     - unbounded, k-induction with k = 16
   * - writer, drop after a replay
     - ``dv/formal/bsw/drop_epoch.sby``
     - (single task)
     - unbounded, k-induction with k = 4

Every file of these also has a task ``cover`` that reaches the interesting
cases, so that the environment is known not to exclude them, except the
writer's, because a cover run did not reach an armed drop within 48 cycles of
reset. Its unit testbench arms the drop and then changes the epoch 16 times. On one core the queue
proof takes about a minute, each search proof under 30 seconds and the search
cover about 100 seconds.

Job queue
~~~~~~~~~

The wrapper ``gv_regs_queue_formal`` places the queue ``gv_regs_queue`` alone.
Its inputs follow the register file. A job is pushed only when the queue is not
full, it carries the next job ID (0 after reset, then one more per push) and a
clear abort flag, and a job is popped only when the queue offers one. Reset may
be asserted in any cycle. Abort requests, their job IDs, completions and the
job contents are unconstrained.

The wrapper counts the submissions not yet handed over and follows one
submission, chosen freely by the input ``pick``, through the queue. It records
the job and the number of jobs ahead of it, counts down at every hand-over, and
expects the job to leave when none is left ahead. An abort of the followed job
that does not coincide with its hand-over sets the expected abort flag.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``count_bound``
     - the count never exceeds 4
   * - ``offer_backed``
     - a job is offered exactly when a submission has not been handed over
   * - ``handover_match``
     - the followed job leaves exactly when every job submitted before it has
       left, with its own contents and with the abort flag set exactly when it
       was aborted while queued
   * - ``abort_marked``
     - an abort of a queued job that is not leaving reports ``ABORT_QUEUED``

Because the followed submission is arbitrary, every accepted job is handed over
once, in submission order, unless reset intervenes, and no job is handed over
without a submission. The helper invariants relate the wrapper's counters to
the queue pointers, require the followed slot to hold the recorded job and
flag, and require the queued job IDs to be consecutive, which makes an abort
match at most one entry.

Diamond search
~~~~~~~~~~~~~~

The wrapper ``gv_ime_formal`` places ``gv_ime`` with every input free,
including reset, flush, the window and source handshakes, and the pre-analysis
answer. The SAD datapath is cut out: the script replaces the SAD and the
motion-vector cost at the output of ``gv_ime_sad`` with values that are new in
every cycle, so the bounds hold for any SAD values. The candidate tags and
valid bits of the SAD pipeline stay in the model.

The wrapper follows one MB from its acceptance to the push of its result and
drops it at a flush. It counts the candidates read (window handshakes of group
3), the iterations (cycles in the planning state) and the cycles without
stall. A cycle is a stall when a window request is refused, when
``pa_ans_ready`` is high, or when a finished result waits for room in the
output buffer. The cycle counter for a phase restarts at every iteration.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``req_inside``
     - every window request has -61 <= ``req_x`` <= 61 and
       -37 <= ``req_y`` - 4g <= 37 for its group g
   * - ``result_inside``
     - the pushed vector is a multiple of 4 with -244 <= x <= 244 and
       -148 <= y <= 148
   * - ``read_bound``
     - at most 63 candidates are read per MB
   * - ``iter_bound``
     - at most 20 iterations per MB
   * - ``phase_bound``
     - at most 30 cycles without stall from acceptance to the first iteration,
       and at most 27 from one iteration to the next or to the result
   * - ``cycle_bound``
     - at most 620 cycles without stall from acceptance to the result

Both search proofs need helper invariants on the search state and prove them
together with their properties. They state that
the planned and remaining directions lie in the range and skip the previous
centre, that from the second iteration on the previous centre is a neighbour of
the centre, that the best position is the centre or one of its neighbours, and
that every tag in the SAD pipeline belongs to the current iteration and lies in
the range. During the start, the last group of the zero vector leads every
other start candidate through the pipeline, so the best position is inside the
range by the time the first iteration plans. For the cycles it adds that the
cycles of a phase are its window reads without stall plus the cycles spent
waiting for the youngest candidate to leave the SAD pipeline (at most 10, or 11
with the answer), and that the cycles so far are within the budgets of the
phases already finished, 31 cycles for the start and 28 for every iteration.
With at most 20 iterations this gives at most 590 cycles.

Writer drop
~~~~~~~~~~~

The wrapper ``gv_bsw_drop_fv`` places ``gv_bsw`` with the flush pulse and epoch
as free inputs and every other input left undriven, which the script makes
free in every cycle. A checker bound into the writer records the flush epoch
of each cycle and asserts, after the first reset cycle, that whenever the drop
is armed its epoch equals the epoch recorded in the previous cycle. The
property is 1-inductive, so it needs no helper invariant.

Checkers in simulation
----------------------

The concurrent twins are in ``gv_regs_queue_chk`` (bound to
``gv_regs_queue``), ``gv_ime_bound_chk`` (bound to ``gv_ime``) and
``gv_bsw_chk`` (``a_drop_epoch``, bound to ``gv_bsw``). The queue
checker keeps a reference queue of the pushed jobs instead of a single followed
job, and also asserts the wrapper's assumptions (push only when not full,
consecutive job IDs, pop only when offered), which the register file must
meet. The helper invariants name internal registers at the proof's scope and
have no twins.
