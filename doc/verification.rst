Verification guide
==================

Gairdner-OBE is verified against one transaction-level reference model. The
top-level testbench drives events into ``gob_top``, applies the same beats to
the model, and compares every update and every exception that the block
produces with what the model expects. Directed case files and random tests
feed the same testbench, so every test is self-checking in the same way.
Expected values always come from the model, never from the design.

The model and the tests are written from the interface specification alone.
When the block and the model disagree, the specification decides which one
is fixed.

Reference model
---------------

The reference model is a SystemVerilog class (``gob_ref_model``) that keeps
its state in associative arrays. It applies accepted beats one at a time, in
the order in which they were accepted, and knows nothing about pipeline
timing. For each beat it does the following:

* checks the upstream sequence and counts a gap,
* looks up the directory and counts an untracked locate,
* checks the exceptions in their first-match order and queues the one that
  matches,
* applies the event to its orders and levels with saturating arithmetic,
* applies the stale mark of PRICE_RANGE and LEVEL_OVERFLOW,
* records the view of both sides of the book after the event, indexed by the
  event's sequence number,
* records which sides the event must publish, with a REPLACE publishing once.

Register writes from the testbench (directory entries, book bases and the
stale command) are applied to the model at the point in the event stream
where the testbench makes them. A reset of the block resets the model.

TABLE_FULL depends on the hash functions, which the model does not mirror.
The model flags a TABLE_FULL below 85% load as an error and accepts one above
it, treating the ADD as rejected.

Testbench
---------

The top-level testbench is the module ``tb``, which instantiates
``gob_top`` with its default parameters. A second top, ``tb_tob``, sets
``TOPN_LEVELS`` to 1 for the top-of-book build. The parts of the testbench
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Role
   * - Feed-handler model
     - Offers event beats on ``s_axis``, from a case file or from a random
       generator with a fixed seed, and fills in the sequence numbers and
       timestamps
   * - Strategy model
     - Drives ``m_axis_tready`` (always high, held low, or random with a set
       duty) and checks the AXI4-Stream rules on the update stream
   * - Update checker
     - Compares every update with the model's view of that book side at the
       update's ``seq``, checks that ``msg_seq`` runs from 0 without holes and
       checks the gap flag rule
   * - Quiescence check
     - When the pipeline is drained, checks that the last update of every book
       side equals its final view and that no update is still due
   * - CSR driver
     - AXI4-Lite master tasks. Register offsets and fields come from the C
       register header through a DPI-C file, so the testbench and software use
       one map.
   * - Exception drain
     - Pops the exception queue at the end of a test and compares every entry
       with the model's
   * - Latency monitor
     - For every accepted beat whose event changes a view while the output is
       ready, counts the cycles from the handshake to its update's first beat
   * - Counter check
     - Reads every global counter at the end of a test and compares it with
       the model's, and ``UPD_SENT`` with the updates received
   * - Watchdog
     - Ends a test that runs past its cycle limit, as a failure

Every test prints its progress as it runs and ends with one line,
``PASS name`` or ``FAIL name: reason``. A failure also makes the simulator
exit with a non-zero status. Every random test uses a fixed seed, which is
given in the test list.

Running tests
-------------

The top-level tests are listed in ``dv/tests/tests.list``, one a line with
its file list, top module, seed and plusargs. The unit tests are listed in
``dv/unit/units.list`` in the same way. ``make test`` runs both lists and
ends with the number of tests passed and failed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it does
   * - ``case_NAME``
     - Runs the directed case file ``dv/tests/cases/NAME.case``, selected with
       ``+case=FILE``. Every case file has one such entry.
   * - ``random_s11`` to ``random_s13``
     - 20,000 events over 16 to 256 books, a random mix with errors, random
       backpressure, one reset under traffic and a random initial state
   * - ``random_tob_s14``
     - The same on the top-of-book build (top module ``tb_tob``)
   * - ``latency``, ``latency_tob``
     - Back-to-back bursts of view-changing events and of REPLACEs with the
       output ready. Each prints the minimum and maximum latency.
   * - ``throughput``
     - 200,000 events of the throughput mix of the requirements, with the
       order table near 75% load and the output ready 80% of the time. It
       prints the slots per cycle beside the target.
   * - ``fill``
     - ADDs at one per cycle until the first TABLE_FULL or 95% load. It prints
       the load at the first reject and the fill curve.

The case runner finds a case file by the path given, or else under the
repository root named by the ``GOB_ROOT`` environment variable. The watchdog
ends a test after 3,000,000 cycles unless ``+max_cycles=N`` sets another
limit.

Directed cases
--------------

A case file holds one command a line. A ``#`` starts a comment, and numbers
are decimal or hexadecimal with ``0x``. Events are offered back to back, one
a cycle as ``s_axis_tready`` allows, unless a command in between waits. The
commands are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Command
     - Effect
   * - ``dir LOCATE BOOK``
     - Maps the locate to the book by a register write
   * - ``undir LOCATE``
     - Makes the directory entry of the locate invalid
   * - ``base BOOK PRICE``
     - Sets the base of the book, which must hold no orders
   * - ``add LOCATE b|a ID PRICE QTY``
     - ADD on the bid (``b``) or ask (``a``) side
   * - ``cancel LOCATE ID QTY``
     - CANCEL
   * - ``exec LOCATE ID QTY``
     - EXECUTE
   * - ``del LOCATE ID``
     - DELETE
   * - ``repl LOCATE ID PRICE QTY``
     - REPLACE
   * - ``clear LOCATE``, ``live LOCATE``
     - CLEAR and LIVE
   * - ``raw TYPE LOCATE b|a ID PRICE QTY``
     - A beat with any type code
   * - ``gap N``
     - Skips N sequence numbers before the next event
   * - ``idle N``
     - Offers no beat for N cycles
   * - ``hold``, ``release``
     - Holds ``m_axis_tready`` low, or high, from now on
   * - ``ready PERCENT``
     - Drives ``m_axis_tready`` at random with this duty from now on
   * - ``stale BOOK``
     - Marks the book stale by register
   * - ``reset``
     - Asserts ``rst_n`` for 4 cycles under the traffic in flight, waits for
       the initialization walk, and programs nothing again
   * - ``quiesce``
     - Waits until the pipeline drains and every dirty book has been published
   * - ``expect_updates N``
     - Exactly N update beats have arrived since the case began
   * - ``expect_counter NAME N``
     - The global counter NAME equals N, with NAME as in the register header
       without its ``GOB_CNT_`` prefix (for example ``UNTRACKED``)
   * - ``expect_exc_count N``
     - N exceptions are queued, counting from the case start or the last reset

The model checks every case throughout. The ``expect_`` lines add exact
counts where the model alone would not catch a fault, such as an update that
is sent twice or never. At the end of a case the testbench quiesces, checks
the last update of every book side against its final view, and drains the
exception queue against the model's entries.

Every case maps its locates and sets its bases at the top. The cases are
written for the default size with five published levels. Books are numbered
below 16 and locates below 256, except where a case tests the last locate,
and prices stay inside the 256-tick window except where a case tests
PRICE_RANGE or the far store. In the top-of-book build the model still
checks every update, but the ``expect_updates`` lines no longer hold.

Cases by topic
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it shows
   * - ``del_refill_best_bid``, ``del_refill_best_ask``,
       ``del_refill_both_sides``
     - A DELETE, CANCEL or EXECUTE empties the best level and the next beat
       adds to it again, on each side and on both sides in turn
   * - ``repl_cross_best_bid``, ``repl_cross_best_ask``
     - A REPLACE moves an order across the best price of its side
   * - ``repl_best_to_deep``
     - A REPLACE empties the best level and lands below the top five, and a
       REPLACE below the top five publishes nothing
   * - ``repl_same_price``
     - A REPLACE to the same price and quantity still publishes once
   * - ``repl_back_to_back``
     - Three and six REPLACEs in a row, on one order and on alternating sides
   * - ``repl_rejected``
     - REPLACEs rejected for an unknown ID, a zero quantity and a price out of
       range, each followed by an ADD at its target price
   * - ``add_then_remove``
     - An ADD followed on the next beat by a CANCEL, DELETE, EXECUTE or
       REPLACE of the same order
   * - ``burst_one_level``, ``burst_one_side``
     - Long runs of back-to-back events on one level and on one book side
   * - ``forward_distance``
     - Events on one order, one level, two adjacent levels and both levels
       of a REPLACE, repeated at every slot distance from 1 to 9
   * - ``exec_top_six``
     - Six, eight and twelve back-to-back removals at the top of a side, on
       adjacent prices and across level rows
   * - ``deep_side``
     - A full bid window and an ask window with one level per row, each
       drained from the best, and levels kept on both window edges
   * - ``exec_partial``
     - Partial EXECUTEs on published and unpublished levels
   * - ``hold_output``
     - The output held for 10,000 cycles under traffic, then every dirty book
       side published exactly once
   * - ``hold_first_change``, ``hold_four_books``
     - The smallest held-output cases: one side changed twice, and four books
       changed twice each, each side to leave once with its latest view
   * - ``hold_many_books``, ``hold_all_books``
     - 48 dirty books, and both sides of all 512 books dirty at once, so that
       the dirty-book queue is full when the output is released
   * - ``pop_meets_change``
     - Output releases timed so that pops of a book meet its changes, and
       random backpressure under a steady stream
   * - ``backpressure_many_books``
     - 3,300 events over 64 books with the output ready 30% and 90% of the
       time, and held in between
   * - ``output_capacity``
     - 480 back-to-back view changes over 16 books with the output ready
   * - ``exc_unknown_id``, ``exc_duplicate_add``, ``exc_qty_mismatch``,
       ``exc_price_range``, ``exc_bad_type``, ``exc_level_overflow``
     - Each exception, its conditions and its effect
   * - ``exc_precedence``
     - The first-match order of the exceptions
   * - ``exc_same_cycle``
     - A reject and a LEVEL_OVERFLOW queued in one cycle, also with one free
       queue entry
   * - ``excq_overflow``
     - 70 rejects with no pop, so that 6 are dropped and counted
   * - ``untracked_locate``
     - Events on unmapped locates, on an entry made invalid and on the last
       locate
   * - ``seq_gap``
     - Gaps on the first beat, on rejected and untracked events, on an event
       that publishes nothing, on a REPLACE and on an event that publishes
       both sides, a repeated sequence number and the wrap of the sequence
   * - ``dir_remap``, ``dir_two_locates``
     - Directory entries moved between events, and two locates on one book
   * - ``stale_register``
     - A stale mark by register, which publishes nothing by itself
   * - ``counters``
     - The global counters after a small mix of every type and reject
   * - ``base_change``
     - A base moved on an empty book, with new levels on the offsets of the
       old ones
   * - ``negative_prices``, ``nofar_window_edge``
     - Prices around zero on a negative base, and the first and last window
       offsets of the no-far build
   * - ``reset_mid_traffic``
     - Reset with the pipeline full, and reset with the output held
   * - ``snap_clear_rebuild``, ``snap_epoch_wrap``
     - CLEAR, snapshot ADDs and LIVE, and an epoch that wraps after 16 clears
   * - ``far_add_above_window``, ``far_jump_midflight``,
       ``far_window_place``, ``far_row_share``, ``far_slide_park``
     - Far levels, window placement, slides and jumps, and events for a book
       that is being recentered

LEVEL_OVERFLOW is shown by quantity only. An overflow of the order count
needs 65,535 live orders on one level. That is nearly the whole default order
table, where TABLE_FULL may reject ADDs first, so no case covers it.

Cases that cannot pass yet
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases whose names begin with ``snap_`` need the rebuild, and those whose
names begin with ``far_`` need the far store, recentering and the park
queues. None of these is built in this release, so these cases fail until
those units exist. The ``nofar_window_edge`` case holds for the
no-far build only, because the far build accepts offsets beyond the window.

Requirements and corner cases
-----------------------------

Each requirement that can be shown at the ports maps to a test or case file
as below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requirement or corner case
     - Test or case
   * - A DELETE empties the best level and the next cycle adds to it again
     - ``del_refill_best_bid``, ``del_refill_best_ask``,
       ``del_refill_both_sides``
   * - A REPLACE moves an order across the best price on its side
     - ``repl_cross_best_bid``, ``repl_cross_best_ask``
   * - The stash overflows at full load
     - ``fill``
   * - Events arrive for a book in the middle of a jump
     - ``far_jump_midflight`` (not built)
   * - The output is held for 10,000 cycles, then every dirty book is
       published exactly once with its latest state
     - ``hold_output``, ``hold_first_change``, ``hold_four_books``,
       ``hold_many_books``, ``hold_all_books``
   * - The epoch counter wraps during a snapshot rebuild
     - ``snap_epoch_wrap`` (not built)
   * - Throughput of at least 0.97 slots per cycle
     - ``throughput``
   * - Latency of at most 16 cycles, fixed
     - ``latency``, and the latency monitor in every test
   * - No ADD rejected below 85% load, with the fill curve reported
     - ``fill``
   * - One-bucket slide within 400 cycles, jump within 1,200, other books at
       0.9 slots per cycle meanwhile
     - Recentering test (not built)
   * - Every exception and its effect
     - ``exc_`` cases, ``repl_rejected``, ``excq_overflow``, ``exc_same_cycle``
   * - Untracked locates and sequence gaps
     - ``untracked_locate``, ``seq_gap``
   * - Per-book configuration and the stale command
     - ``dir_remap``, ``dir_two_locates``, ``base_change``, ``stale_register``
   * - Counters
     - ``counters``, and the counter check at the end of every test
   * - Backpressure, errors and reset under traffic
     - ``random_s11`` to ``random_s13``, ``pop_meets_change``, ``reset_mid_traffic``
   * - Top-of-book build
     - ``random_tob_s14`` and ``latency_tob``

Measured targets
----------------

The targets below are fixed by the requirements, and a test fails when its
result misses them.

.. list-table::
   :header-rows: 1
   :widths: 28 24 22 26

   * - Target
     - Limit
     - Test
     - Printed result
   * - Throughput
     - At least 0.97 slots per cycle
     - ``throughput``
     - Slots per cycle and the number of events
   * - Latency with the output ready
     - 14 cycles, 15 for a REPLACE, at most 16
     - ``latency``
     - Minimum and maximum
   * - Order table fill
     - No TABLE_FULL below 85% load
     - ``fill``
     - Load at the first reject and the fill curve
   * - Recentering
     - Slide 400 cycles, jump 1,200, others 0.9 slots per cycle
     - Not built
     - None yet
   * - Coverage
     - 90% of lines and branches, and every cover point below
     - Coverage run
     - Not run yet

Cover points
------------

The cover points below are the events that the test plan must see at least
once. Each names the case that is written to hit it. The covergroups that
count them in the testbench are not yet written, so their counts are not yet
reported.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Id
     - Event
     - Case written to hit it
   * - CP1
     - The best level of a side empties and the next slot adds to it, per side
     - ``del_refill_best_bid``, ``del_refill_best_ask``
   * - CP2
     - Two slots on one order at every distance from 1 to 8 slots
     - ``forward_distance``
   * - CP3
     - Two slots on one level at a distance of 1, 2 and 3 slots
     - ``forward_distance``, ``burst_one_level``
   * - CP4
     - Back-to-back removals at the top of a side, runs of 1 to 8
     - ``exec_top_six``, ``deep_side``
   * - CP5
     - A REPLACE that crosses the best, per side
     - ``repl_cross_best_bid``, ``repl_cross_best_ask``
   * - CP6
     - A REPLACE whose halves change the view and end where they began
     - ``repl_same_price``
   * - CP7
     - A rejected REPLACE, per reason
     - ``repl_rejected``
   * - CP8
     - Every exception reason except FAR_FULL
     - ``exc_`` cases, TABLE_FULL in ``fill``
   * - CP9
     - An exception queue that is full and drops an entry
     - ``excq_overflow``
   * - CP10
     - A reject and a LEVEL_OVERFLOW queued in one cycle
     - ``exc_same_cycle``
   * - CP11
     - A level with a positive count and quantity 0 after a saturation
     - ``exc_level_overflow``
   * - CP12
     - An event that publishes both sides
     - ``exc_price_range``, ``exc_level_overflow``
   * - CP13
     - Every ``nlevels`` value from 0 to 5, per side
     - ``del_refill_best_bid``, ``exec_top_six``
   * - CP14
     - An update on the direct path and one on the conflation path
     - ``output_capacity``, ``hold_output``
   * - CP15
     - A pop of a book in the same cycle as a change of that book
     - ``pop_meets_change``
   * - CP16
     - The output held for 10,000 cycles with dirty books
     - ``hold_output``
   * - CP17
     - A gap flag carried by an update of the other side of its book
     - ``seq_gap``
   * - CP18
     - An untracked event, by an invalid entry
     - ``untracked_locate``
   * - CP19
     - A directory write between two events of its locate
     - ``dir_remap``
   * - CP20
     - A stale mark by register
     - ``stale_register``
   * - CP21
     - A reset with slots in flight and with the output held
     - ``reset_mid_traffic``
   * - CP22
     - Every book dirty at once, with the dirty-book queue full
     - ``hold_all_books``

Unit testbenches
----------------

The RAM wrapper has a unit testbench of its own, which checks the tiled
arrays against the behavioural model of the wrapper. gob_hazard with the
level store also has a unit testbench. The unit tests run from the unit
list, and each prints ``PASS`` or ``FAIL`` as the top-level tests do.

Results
-------

The directed cases were run on the RTL of this release in the default build,
one simulation per case with seed 1. The table gives the outcome of the model
checks and ``expect_`` lines.

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Cases
     - Outcome
     - Failing check
   * - The 40 cases not named below
     - Pass
     - None
   * - ``hold_first_change``
     - Fail
     - Two updates instead of one. The first change after the output is held
       leaves with its own view, and the side leaves again with its latest
       view.
   * - ``hold_many_books``, ``hold_all_books``
     - Fail
     - Dirty book sides are never published once more than 40 books are
       dirty under a held output.
   * - ``far_`` and ``snap_`` cases
     - Fail
     - Their units are not built

Every case also ends with a non-zero exit status at present, because two
bound assertions fail during reset and the initialization walk, before the
first event is offered. Coverage has not been run.
