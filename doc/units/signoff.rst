.. ============================================================================
.. signoff.rst : coverage and formal proofs of Pecan-RX
.. ============================================================================

=========================================
Pecan-RX coverage and formal sign-off
=========================================

1 Coverage
==========

1.1 Flow
--------

``make coverage`` builds every unit testbench (``dv/unit/<unit>``) and the
top-level testbench in Verilator with line and user coverage, runs every
unit test and every top-level case except the acquisition statistics shards
on seed 1, merges the data with ``verilator_coverage`` and reports the RTL
under ``rtl/``. The macro models in ``rtl/macros`` and the testbench are
left out. Runs and builds go in parallel under ``$(BUILD)/coverage``.

The figures are counted as Verilator counts them. A line point is one
statement block, and every case item is a line point of its own. A branch
point is one arm of an ``if`` or of a conditional operator. The points of a
module are merged over its instances, so a point is hit when any instance
hits it. Assertions carry no points.

The target passes when line and branch coverage both reach the minimum and
every run passed. A run fails on a failed build, a non-zero exit, a
time-out, any ``%Error`` line, a missing pass line (unit tests) or a failed
``check.py`` (top-level cases). Runs go on after a failed assertion so that
their coverage is kept, but the failure is reported and fails the target.
The user cover points of the testbench are listed with those not hit and do
not gate the target.

The settings below can be given on the make command line.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Variable
     - Default
     - Meaning
   * - ``COV_MIN``
     - 90
     - Minimum line and branch coverage in percent
   * - ``COV_JOBS``
     - cores
     - Builds and runs in parallel
   * - ``COV_THREADS``
     - 2
     - Threads of one Verilator build
   * - ``COV_TIMEOUT``
     - 1200
     - Seconds allowed to one run

1.2 Exclusions
--------------

Exclusions are listed in ``dv/coverage_exclusions.txt``, one point or line
range per line with its reason. An exclusion that matches no point fails the
report. No point is excluded.

1.3 Results
-----------

The table below gives the figures of the last full run, 10 unit tests and 50
top-level cases. It took 2 minutes on eight cores and 8 minutes of processor
time, so about 5 minutes are expected on two cores.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - Hit
     - Total
     - Coverage
   * - Line points
     - 1,496
     - 1,550
     - 96.5 %
   * - Branch points
     - 1,766
     - 1,858
     - 95.0 %
   * - Cover points of the testbench
     - 26
     - 26
     - 100 %
   * - Runs passed
     - 59
     - 60
     -

Both figures are above the minimum, but the target failed because the case
``mixed_queue_s2`` fails its model check (integer offset of job 3), as it
does in the simulator. Its coverage up to the end of the run is counted.
The files below 90 % in either measure are listed in the next table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - File
     - Lines (%)
     - Branches (%)
   * - ``pcn_condition.sv``
     - 100.0
     - 86.4
   * - ``pcn_fine_mult.sv``
     - 100.0
     - 50.0
   * - ``pcn_fine_seq.sv``
     - 100.0
     - 83.3
   * - ``pcn_chest_inner.sv``
     - 91.7
     - 66.7
   * - ``pcn_chest_rotate.sv``
     - 90.0
     - 50.0
   * - ``pcn_recip.sv``
     - 84.6
     - 83.3
   * - ``pcn_cordic.sv``
     - 67.1
     - 91.5
   * - ``pcn_ram_sp.sv``
     - 100.0
     - 75.0
   * - ``pcn_reset_sync.sv``
     - 100.0
     - 75.0

2 Formal proofs
===============

2.1 Flow
--------

``make formal`` runs the SymbiYosys tasks in ``formal/`` in parallel under
``$(BUILD)/formal`` and prints one line per task. A task passes only when
SymbiYosys ends with ``PASS``. A failed, undecided or timed-out task fails
the target. Each unit is read with ``SYNTHESIS`` defined, which leaves out
the unit's own concurrent assertions, and with ``FORMAL`` defined, which
selects the immediate assertions and assumptions of the checkers.

Every proof top starts in reset and drives all inputs of the unit freely,
except for the assumptions listed per unit. Induction proofs use either
``abc pdr``, which needs no depth, or k-induction in ``smtbmc``, whose
depth is the induction length. A bounded task holds only up to its depth.

The table below gives the tasks and the results of the last run on eight
cores, which took under a minute for the whole target. ``make formal-sva``
took 8 s.

.. list-table::
   :header-rows: 1
   :widths: 22 28 14 10 14 12

   * - Task
     - Size
     - Method
     - Depth
     - Result
     - Time (s)
   * - ``job_queue small``
     - Depth 4, 9-bit job
     - pdr
     - unbounded
     - proved
     - 4
   * - ``job_queue full``
     - Depth 8, ``pcn_job_t``
     - k-induction
     - 3
     - proved
     - 8
   * - ``job_queue cover``
     - Depth 4, 9-bit job
     - cover
     - 20
     - reached
     - 1
   * - ``llr_out prove``
     - full size, 825 beats
     - k-induction
     - 4
     - proved
     - 1
   * - ``llr_out order``
     - full size, 825 beats
     - bounded
     - 16
     - no failure
     - 52
   * - ``llr_out cover``
     - full size, 825 beats
     - cover
     - 16
     - reached
     - 1
   * - ``specbuf prove``
     - full size, memory cut
     - k-induction
     - 2
     - proved
     - 1
   * - ``specbuf cover``
     - full size, memory cut
     - cover
     - 24
     - reached
     - 1

2.2 Job queue
-------------

``pcn_job_queue_check`` keeps a reference queue whose entry 0 is the head
and compares the unit with it in every cycle. The reduced job type keeps
``tag`` at full width and two bits of every other field, so bad jobs and
tag wrap are both reached. There are no assumptions. A pop of an empty
queue is allowed and must be ignored.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``job_count``
     - ``count_o`` equals the reference count
   * - ``job_valid``
     - ``valid_o`` is set exactly when the queue holds a job
   * - ``job_order``
     - The head equals the oldest job not yet popped, with the tag given at
       its push, so jobs leave in push order and none is lost or duplicated
   * - ``job_tag``
     - ``next_tag_o`` advances by one on an accepted push only
   * - ``job_full_drop``
     - ``full_event_o`` is raised exactly for a good push into a full queue,
       which is dropped even when a pop retires a job in the same cycle
   * - ``job_bad_drop``
     - ``bad_event_o`` is raised exactly for a push with ``window_len`` or
       ``nsym`` zero, which is dropped
   * - ``job_count_range``, ``job_pointer_distance``, ``job_stored``
     - Induction invariants relating the pointers and storage to the
       reference queue

2.3 LLR output
--------------

``pcn_llr_out_check`` counts accepted and sent beats modulo 1,024, which is
above the 832 beats the unit can hold. The unit is proved at full size with
its skid RAM of 825 beats in the macro models. For the order task the
input of transfer ``n`` is assumed to be a fixed 64-bit pattern of ``n``,
so the expected stream beat follows from the output count alone.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``llr_stall_stable``
     - A beat held by ``TREADY`` low stays valid and unchanged
   * - ``llr_count``
     - Beats accepted minus beats sent equals the beats held in the input
       queue, the RAM, the pending read and the output queue, so none is
       lost or created
   * - ``llr_empty``, ``llr_valid``
     - ``empty_o`` is set exactly when no beat is held, and ``TVALID`` is
       never set then
   * - ``llr_done``, ``llr_done_tag``
     - The job completion comes exactly with the ``TLAST`` transfer and
       carries its tag
   * - ``llr_order``
     - Every stream beat is the image of the next input beat in order
       (bounded task only)
   * - ``llr_in_range``, ``llr_ram_range``, ``llr_out_range``,
       ``llr_out_space``, ``llr_out_pointers``
     - Induction invariants of the three queues

2.4 Spectrum buffer
-------------------

``pcn_specbuf_check`` models slot ownership. A slot is held from the first
bin of a stored block until its release, and the slots are taken in turn.
The memory macros are cut out of the proof, because ownership does not
depend on the stored spectra. The neighbours are assumed to keep the rules
below, which the checker asserts instead in simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Meaning
   * - ``input_in_order``
     - Input transfers come in bin order with the antenna index fastest,
       ``first`` on position 0 and ``final_sample`` on position 4,095
   * - ``release_held``
     - Only a held slot is released, so no slot is released twice
   * - ``release_filled``
     - A slot is not released while its block is written, including the
       cycle of its last write

The properties are listed in the next table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``spec_claim_free``
     - A block never takes a slot that is held
   * - ``spec_write_expected``
     - Every complete bin of a stored block is written once, one cycle
       after its last antenna, and nothing else is written
   * - ``spec_write_owner``, ``spec_write_room``
     - Every write goes to the slot of its own block, which is held and not
       yet complete, so a held slot is never overwritten
   * - ``spec_progress0``, ``spec_progress1``
     - ``progress_o`` equals the bins written into the slot since it was
       taken
   * - ``spec_ready_rule``
     - Input is refused only in sleep or for the first bin of a stored
       block whose slot is held
   * - ``spec_busy`` .. ``spec_fill_count1``
     - Induction invariants relating the unit's slot state to the model

2.5 Checkers in simulation
--------------------------

Every property is also written as a concurrent assertion in the same
checker. The checkers are bound to their units as the table below shows.
``make coverage`` runs them in Verilator and ``make formal-sva`` runs them
in the simulator. In simulation the LLR checker compares the stream with a
queue of the accepted beats, so order is checked without a depth limit and
across RAM wrap.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Checker
     - Unit test
     - Top-level testbench
   * - ``pcn_job_queue_check``
     - none
     - ``tb_top`` (sequencer's queue)
   * - ``pcn_llr_out_check``
     - ``tb_demap``
     - ``tb_top``
   * - ``pcn_specbuf_check``
     - ``tb_specbuf``
     - ``tb_top``

2.6 Not proved
--------------

The capture buffer margins are not proved. The margin rule depends on the
sample count and the read schedule of several requesters, and no reduced
model of it has been written.

The LLR order is proved only for the first 16 cycles after reset, which
reach the bypass, the RAM write and read-back and the output queue but not
the RAM wrap at 825 beats. Order over longer runs rests on the simulation
checker. The release of a spectrum slot twice is a rule of the channel
estimator and is an assumption of the unit proof. It is asserted in the
top-level testbench only.
