=====================
Coverage and mutants
=====================

Code coverage
=============

The unit and top-level testbenches of ``make test`` are built with Verilator
line, branch and cover-point counters, and every unit test and every test of
``dv/tests/list.txt`` except the two-instance test writes its data file to
``build/cov/data``. ``make coverage`` runs those tests on those builds with
the seeds of ``make test``, merges the data files with ``verilator_coverage``
and summarizes the lines and branches of ``rtl/`` with ``lcov``. With
``COVERAGE_ARGS=--from-test`` it takes the data and the results that a
finished ``make test`` of the same build folder left instead, which is how CI
runs it. Each figure must reach 90 %, and the target fails when a figure is
lower, when the summary lacks a section or cannot be read, when a test run
failed, or when a passing run left no data file.

You find the merged data in ``build/cov/merged.info`` and the cover-point
report in ``build/cov/points.txt``. To see the uncovered lines of one file, run
``genhtml`` on the merged file or read its ``DA`` records.

The two-instance testbench has no counters, because its logic is the same
``lmc_top``.

Exclusions
----------

Coverage is switched off only by ``coverage_off`` lines in
``dv/coverage/exclusions.vlt``, each with its reason on the same line. The
target fails on a line without a reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Files
     - Reason
   * - ``dv/``
     - Testbench, reference model and stack model are not part of the design
   * - ``rtl/*_checker.sv``
     - Bound assertion checkers are never synthesized
   * - ``rtl/lmc_cover_*.sv``
     - Cover modules, whose points are reported by name

No line or branch inside a design file is excluded.

Cover points
============

The test plan's cover points are cover properties in ``rtl/lmc_cover_top.sv``,
bound into ``lmc_top`` and listed in ``rtl/lmc_cover.f``, which only the
top-level testbench reads. They watch the ports and the wires between units. The
two points that need queue internals take them from the bind statement at the
end of the file, so a rename inside the queue changes one line there.

A bus beat is a lane with ``phy_wr_valid`` or ``phy_rd_valid`` set, within the
lanes of the active rate. Slots count on across frames, and the owner of a slot
follows the frame position given by ``phy_frame_start``.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Point
     - Hit when
   * - ``c_owner_indep_layerN``, ``c_owner_merged_layerN``
     - A beat is carried in a slot owned by layer N, in each organization
       (16 points)
   * - ``c_turn_read_write``, ``c_turn_write_read``
     - The bus changes direction
   * - ``c_turn_read_write_tight``, ``c_turn_write_read_tight``
     - The change uses the smallest legal gap (G_rw or G_wr empty slots)
   * - ``c_turn_read_write_last_slot``, ``c_turn_write_read_last_slot``
     - The beat before the change sits in the last slot of a turn
   * - ``c_queues_both_full``
     - Both occupancy counts equal their queue depth in one cycle
   * - ``c_forward_partial_write``
     - A read is enqueued that forwards from a write entry still missing bytes
   * - ``c_merge_open_entry``
     - A write merges into an open write entry
   * - ``c_fill_during_drain``
     - A write command issues while a fill read is in flight
   * - ``c_debt_minus8`` to ``c_debt_plus8``
     - Some active layer's refresh debt has that value (17 points)
   * - ``c_commit_fields``
     - A commit without address map or timing-set change is applied
   * - ``c_commit_address_map``
     - An address-map commit is applied
   * - ``c_commit_timing_switch``, ``c_commit_rate_switch``
     - A timing-set switch is applied without and with a rate change
   * - ``c_commit_spare_swap``
     - A sparing copy completes and its table entry is swapped in
   * - ``c_error_decerr``, ``c_error_ce``, ``c_error_ue``, ``c_error_phy``,
       ``c_error_poison``, ``c_error_scrub_ce``, ``c_error_scrub_ue``
     - An error event of that kind is raised
   * - ``c_reset_core_traffic``
     - ``rst_n`` falls while a queue holds a request or an AXI channel is valid
   * - ``c_reset_core_commit_pending``
     - ``rst_n`` falls while a commit is pending
   * - ``c_reset_apb_transfer``
     - ``preset_n`` falls during an APB transfer
   * - ``c_reset_apb_core_traffic``
     - ``preset_n`` falls while the core has traffic in flight

``make coverage`` reports every point as a check named ``cover_`` and the
point, with the tests that hit it. An unhit point fails unless it is listed in
``dv/tests/known_failures.txt``.

Results
-------

The table gives the figures that ``make coverage`` measured on the design as
it stands, and for each group of cover points the number of top-level tests
that hit it and some of them. No unit test can hit a cover point, because the
points are bound into ``lmc_top``. The two-instance test has no counters and
is left out.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Result
   * - Lines
     - 99.1 % of 3,915, target 90 %
   * - Branches
     - 98.2 % of 10,257, target 90 %
   * - Slot owners, independent, layers 0 to 3
     - 41 to 42 tests
   * - Slot owners, independent, layers 4 to 7
     - ``random_indep8``, and ``slot_turnaround_last_slot`` for layer 7
   * - Slot owners, merged, layers 0 to 3
     - 6 tests
   * - Slot owners, merged, layers 4 to 7
     - ``random_merged8``
   * - Turnarounds, read to write (any gap, smallest gap, last slot)
     - 43, 30 and 39 tests
   * - Turnarounds, write to read (any gap, last slot)
     - 45 and 42 tests
   * - ``c_turn_write_read_tight``
     - ``slot_turnaround_write_read_tight``
   * - ``c_queues_both_full``
     - ``queue_outstanding_64_64``
   * - ``c_forward_partial_write``, ``c_merge_open_entry``,
       ``c_fill_during_drain``
     - 30, 34 and 26 tests, among them the ordering tests
   * - Refresh debt -8 to +5
     - 15 to 49 tests
   * - Refresh debt +6, +7, +8
     - ``refresh_temperature_rate`` for all three, and two more tests for +6
   * - ``c_commit_fields``, ``c_commit_address_map``
     - 5 tests, ``commit_addr_map``
   * - ``c_commit_rate_switch``
     - ``switch_full_traffic``, ``reset_core_mid_switch``
   * - ``c_commit_timing_switch``
     - ``switch_same_rate``
   * - ``c_commit_spare_swap``
     - ``sparing_scrub_log``, ``sparing_restart_limit``,
       ``counters_errors_interrupts``
   * - Error kinds DECERR, CE, UE, PHY, POISON
     - 8, 6, 7, 4 and 4 tests
   * - Error kinds SCRUB_CE, SCRUB_UE
     - ``scrub_under_traffic``, ``scrub_poison_pattern`` and two more
   * - ``c_reset_core_traffic``, ``c_reset_core_commit_pending``
     - 17 and 11 tests, among them ``reset_core_mid_traffic``. A test that
       boots the controller again while requests are queued also hits them
   * - ``c_reset_apb_transfer``, ``c_reset_apb_core_traffic``
     - 21 tests, and ``reset_apb_mid_traffic`` with
       ``reset_each_domain_first_cycle``

Mutants
=======

The mutant table ``dv/mutants/table.tsv`` holds deliberate one-line faults.
Each row gives the file, line, old text, new text and the one test that catches
the fault. ``make mutants`` applies each row to a copy of the design under
``build/mutants``, builds the testbench of that test in the copy and runs it.
The product RTL is never changed.

The testbenches that a row runs are built with ``-fno-inline -fno-dfg
--output-groups 0``, so every module keeps its own C++ files and no
temporaries are numbered across modules. The test stage builds them with
these flags and fills the ccache, which every copy shares, so a faulted copy
recompiles only the files of its faulted module. The runner prints the hit
rate at the end.

A mutant counts as killed only when a test reports ``TEST FAILED`` (including
the testbench's cycle watchdog) or an assertion fails. A build error, a crash
or the wall-clock limit is never a kill. A row whose tests do not pass on the
product is not run and fails, and so does a row whose line can no longer be
found at its line or that no longer builds. A row whose line has moved is
re-pointed, and one that does not build or whose line is gone is removed from
the table, which is the only way a row leaves it. A line counts as gone only
when no line of the design does its job any more. When a change rewrites the
line, the row is put on the line that now does the job, with the same operator
on the same operand.

After the RTL changes, re-point the table with the command below. It moves every
row whose old text now stands on exactly one line of its file, and lists each
row whose text is gone or stands on several lines, with the line that the diff
since the table's last commit leads to. It changes no other field.

.. code-block:: console

   python3 dv/mutants/draw.py --repoint

A surviving row that ``dv/tests/known_failures.txt`` lists is reported as
``KNOWN`` with its reason and is not counted as a failure.

To run some rows only, name them:

.. code-block:: console

   python3 dv/mutants/run.py M31 M32

Drawing rows
------------

``dv/mutants/draw.py`` adds rows. It pools the lines of every unit, leaves out
comments, declarations, reset tests, the statements of reset branches, members
of constant assignment patterns and lines already in the table, and shuffles
the pool once with ``shuf`` from a seed file. It then takes lines in that order
until half of the new rows are in control logic (an ``if`` or ``case`` line, or
one that names a valid, ready, state, enable, idle or similar signal, alone or
as part of a name). The fault of each line is the first operator of its fixed
list that matches the code of the line, and its tests are the two top-level
tests and the unit test that the script names for its unit. The table is committed
before its new rows are run. The search for the killing test runs outside CI,
after ``make test``: it tries the tests of each named row in order, and
``--write`` replaces the list with the first test that kills the row.

.. code-block:: console

   make mutant-search ROWS="M47 M48"

Rows M01 to M30 come from an earlier draw whose pool still held reset tests and
reset values. Thirteen of them (M02, M05, M07 to M10, M16, M24 to M29) fault a
reset, and any test catches an inverted reset test. They stay in the table.

Rows M31 to M46 were drawn on the merged design with this command, and a
later draw takes a seed file of its own:

.. code-block:: console

   python3 dv/mutants/draw.py --count 16 --seed dv/mutants/draw_seed_2.txt

Add ``--dry-run`` to print the rows without writing the table.

History of the table
--------------------

The table was drawn twice and never redrawn. Rows M01 to M30 are the first
draw and rows M31 to M46 the second, each from its own seed file. No row has
had its old or new text rewritten in place. Two fields have changed over time.
The line number of a row whose line moved was set by ``draw.py --repoint``, and
by hand for M02 and M28, whose text stands on several lines. The test column
first named the unit test of each row, then a top-level test followed by the
unit test, and the search then replaced each list with the one test that
killed the row.

Seven rows were taken out when their text was no longer found at their line.
M04 and M29 went with the read-return change, M13 with the rework of the
address map's grants, and M01, M32, M34 and M40 with the rebuilt scheduler.
Six of them still had their job in the design. They are back as extra rows
with their original id and fault, on the line that now does that job. M32 had
once been listed as a survivor, before ``switch_full_traffic`` killed it, and
its line was never gone. Only its alignment had changed, so the re-pointing no
longer found its text.

.. list-table::
   :header-rows: 1
   :widths: 8 26 18 48

   * - Row
     - Earlier line
     - Present line
     - What changed
   * - M01
     - ``pwr_idle_q`` in ``lmc_scheduler.sv``
     - ``lmc_sched_status.sv:65``
     - The three queue terms arrive as one ``queue_busy_s0`` input. The first
       ``&&`` is turned into ``||`` as before
   * - M04
     - ``lane_missing`` in ``lmc_slot_read.sv``
     - ``lmc_slot_read.sv:300``
     - The missing-beat flag is formed from the capture register's valid
       instead of the pin
   * - M13
     - default of ``grant_internal_s0`` in ``lmc_addr_map.sv``
     - ``lmc_addr_map.sv:269``
     - The grants are worked out for every value of the room flags, so the
       default is that of ``case_internal_s0[room]``
   * - M29
     - reset value of ``rd_valid_q`` in ``lmc_phy_if.sv``
     - ``lmc_slot_read.sv:277``
     - The PHY interface passes the read lanes on unregistered, and the read
       valid is registered in the slot engine's capture. The row now counts
       to the slot engine
   * - M32
     - ``quiesce_s0`` in ``lmc_scheduler.sv``
     - ``lmc_scheduler.sv:122``
     - Alignment only
   * - M34
     - ``rank_present`` in ``lmc_sched_pick.sv``
     - ``lmc_sched_pick.sv:33``
     - The class is a two-bit code compared whole, so no ``~`` is left to
       drop. The new text has the effect of the dropped invert, so the
       presence of each class whose urgent bit is clear is taken from the
       urgent candidates

The six rows were run alone with ``python3 dv/mutants/run.py`` and their
ids. Five were killed, each by a failing check.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Row
     - Test
     - Check that failed
   * - M01
     - ``unit_scheduler``
     - ``sched_pwr_idle`` differs from the unit's reference model in cycle 1
   * - M04
     - ``unit_slot_engine``
     - The checker's ``a_early_matches``, because every expected beat is
       flagged missing in the captured completion but not in the early one
   * - M13
     - ``scrub_under_traffic``
     - The PHY interface checker's ``a_no_early_cmd``
   * - M29
     - ``unit_slot_engine``
     - None, the test passed. The row is proved equivalent with eqy (see
       below)
   * - M32
     - ``switch_full_traffic``
     - The scheduler checker's ``a_quiesce_no_act`` (50 s). ``unit_scheduler``
       also kills it, by a row command that its reference model holds back,
       but only in the quiesce phase, which runs last, after 1,101 s
   * - M34
     - ``unit_scheduler``
     - A row command other than the reference model's, in cycle 7

Three rows moved when the read side of the slot engine was split into
``lmc_slot_read_control`` and four data slices for layout. M29 kept its text
and changed only its file and line. M06 kept its fault on a line whose
alignment changed, because the flag now gates the held-beat select of the
control instead of the data. M04's line was rewritten, because the capture
register now loads every expected beat already marked at the pins, so the
missing-beat flag is formed only from the pin valid. M04 keeps its id and
its operator on the line that now does that job. The three rows were run alone with
``python3 dv/run_suite.py mutants M04 M06 M29``.

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 40

   * - Row
     - Earlier line
     - Present line
     - Result
   * - M04
     - capture marking of ``lane_beat`` in ``lmc_slot_read.sv``
     - ``lmc_slot_read_control.sv:214``
     - Killed by ``unit_slot_engine``, which finds the flags and data of an
       early completion wrong in cycle 19
   * - M06
     - ``found`` of the line assembly in ``lmc_slot_read.sv``
     - ``lmc_slot_read_control.sv:284``
     - Killed by ``top_random_indep4``, through the slot engine checker's
       ``a_early_matches``
   * - M29
     - reset value of ``capture_valid_q`` in ``lmc_slot_read.sv``
     - ``lmc_slot_read_control.sv:227``
     - Proved equivalent with eqy (108 s)

M40 stays out. It set the per-bank precharge hold flag (``pre_hold_q``) to one
instead of clearing it when the bank closed or the direction changed. The
rebuilt scheduler keeps no such flag. Stage 1 recomputes the precharge veto of
every bank in each cycle from the queued hits and conflicts
(``pre_veto_s0`` in ``lmc_sched_policy.sv``), so no held state is left for a
close to clear.

Results of the new rows
-----------------------

The rows below were run by ``make mutants``. M32, M34 and M40 were run on the
scheduler before its rebuild, and M32 and M34 again on their present lines.
The classes are those of the draw.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 60

   * - Row
     - Unit
     - Class
     - Result
   * - M31
     - ``cmd_queue``
     - control
     - Killed by ``ordering_merge_partial``
   * - M32
     - ``scheduler``
     - data
     - Killed by ``switch_full_traffic`` on the earlier scheduler. The fault
       ignores the sequencer's quiesce, which only a timing-set switch raises
       at the top level. On its present line killed by the same test
   * - M33
     - ``cmd_queue``
     - control
     - Killed by ``ordering_merge_partial``
   * - M34
     - ``scheduler``
     - data
     - Killed by ``random_indep4`` (checker assertion) on the earlier scheduler.
       On its present line killed by ``unit_scheduler``, whose reference
       predicts a different row command in cycle 7
   * - M35
     - ``cmd_queue``
     - control
     - Killed by ``ordering_merge_partial``
   * - M36
     - ``axi_host``
     - control
     - Killed by ``random_indep4``
   * - M37
     - ``axi_host``
     - data
     - Survives. RLAST stays high after the last beat while RVALID is low, which AXI allows and nothing checks
   * - M38
     - ``cmd_queue``
     - control
     - Killed by ``unit_cmd_queue``, which sends a second write-back after the one of its scrub read
   * - M39
     - ``axi_host``
     - control
     - Killed by ``random_indep4``
   * - M40
     - ``scheduler``
     - control
     - Killed by ``sched_write_stream_age_cap`` on the earlier scheduler. Out
       of the table since, because its flag is gone (see the history above)
   * - M41
     - ``axi_host``
     - data
     - Killed by ``random_indep4``
   * - M42
     - ``cmd_queue``
     - control
     - Killed by ``ordering_merge_partial``
   * - M43
     - ``addr_map``
     - data
     - Killed by the address map unit test after ``random_indep8`` and ``commit_addr_map`` passed
   * - M44
     - ``cmd_queue``
     - data
     - Killed by ``ordering_merge_partial``
   * - M45
     - ``regs``
     - data
     - Killed by ``error_log_overflow``
   * - M46
     - ``scheduler``
     - data
     - Proved equivalent with eqy

Directed rows
-------------

M47 is not drawn. It is written by hand to fault the retrain grant's exit
time in ``lmc_phy_if.sv``, which no drawn row reached. The row drops the
registered PDE readiness of the bank engine (``quiet_q``) from the grant, so
the grant waits only for the power unit's active flag. That flag covers the
default tXP of 3, so the row names ``train_pd_long_txp_indep``, which
programs tXP 24. Its operator, ``drop_term``, is not in the fixed list of the
draw.

The row was run alone with ``python3 dv/mutants/run.py M47`` and with
``--search --tests`` for the two entry tests:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Result against M47
   * - ``train_pd_long_txp_indep``
     - Killed by ``a_retrain_exit`` in ``lmc_phy_if_checker``, an
       acknowledge 21 cycles before tXP had passed
   * - ``train_pd_entry_indep``
     - Passed, the fault survives
   * - ``train_pd_entry_merged``
     - Passed, the fault survives

The entry tests run at tXP 3, which the active flag already covers.

Equivalent mutants
------------------

A fault that no input sequence can observe cannot be caught by a test. Such a
row gets an ``eqy`` configuration in ``dv/mutants/equivalence`` under its own
name, and the runner compares the product RTL with the faulted copy before it
runs any test. A proof counts as a pass. A failed or undecided proof falls
through to the tests.

Each configuration reads ``lmc_top`` and turns every unit that the argument
does not need into a black box, or reads the faulted module or its unit alone
when the fault cannot reach beyond it. The outputs of a black box are free and
equal on both sides, so the kept units see a wider environment than the real
one and a proof holds in the real design too. The flops on which the argument rests,
and the wires between them, are left out of matching, so that one partition
holds all of them. The ``sat`` strategy settles the partitions that are the
same on both sides, and ``sby`` proves the others.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Kept units
     - Argument
   * - M05
     - Queue, slot engine and its write side, with 16 read and 16 write
       entries
     - The line flag of the slot engine is reloaded every cycle, and its only
       reader ANDs it with the queue's line valid, which the same reset clears.
       At 64 entries the queue's merge logic makes one partition too large for
       the solver, and the flops of the argument do not depend on the depth
   * - M27
     - Register block, APB crossing and its synchronizers
     - The response error flag is loaded together with the acknowledge, and
       the APB side reads it only while the synchronized acknowledge is high
       and the core is out of reset. Both clocks are free inputs
       (``clk2fflogic``), so the proof holds for any ratio and phase of
       ``clk`` and ``pclk``. Induction cannot find the invariant, so the
       ``sby`` strategy runs PDR
   * - M29
     - Slot engine with its read side, every other submodule and every input
       free
     - The capture valid is set to one only while the reset is asserted and
       is reloaded from the pins at the first edge after it. Its one reader,
       the spurious-beat flag, ANDs it with the beat count, which the same
       reset clears, so the flag is zero on both sides until the valid
       agrees. The capture registers and the expected-beat outputs that alias
       them are kept out of matching, and ``sat`` proves every partition by
       induction (108 s)
   * - M46
     - Scheduler refresh issue alone, every input free
     - At ``serve_limit`` equal to 2 both forms of the comparison load
       2 - 2 = 0 into the polite refresh spacing counter, and they differ at no
       other value. The module is merged into one partition, which ``sat``
       proves in one to two minutes. Split at every matched net it gives about 950
       one-bit partitions, whose solver runs take close to half an hour

Waivers
-------

At most two surviving rows may be waived, each with its reason in
``dv/mutants/waivers.txt``. M37 is the one row waived. It leaves RLAST high
after the last R beat while RVALID is low, and an AXI master samples RLAST only
with RVALID.
