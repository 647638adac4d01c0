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

* checks the upstream sequence and records a gap, which every book side
  must then carry,
* looks up the directory and counts an untracked locate,
* checks the exceptions in their first-match order and queues the one that
  matches, with the price range of the build (``RANGE_TICKS`` in the
  default build, ``WIN_TICKS`` in the no-far build),
* applies the event to its orders and levels with saturating arithmetic,
* applies CLEAR and LIVE: a CLEAR empties the book, advances its epoch and
  sets it BUILDING, and a LIVE of a BUILDING book sets it LIVE, or STALE
  when its stale flag is set,
* applies the stale causes, which mark a LIVE book STALE and set the stale
  flag of a BUILDING one,
* records the view of both sides of the book after the event, indexed by the
  event's sequence number,
* records which sides the event must publish, with a REPLACE publishing once
  and a BUILDING book publishing nothing.

Register writes from the testbench (directory entries, book bases and the
stale command) are applied to the model at the point in the event stream
where the testbench makes them. For a directory write the model first says
whether it must be refused, because it would give a book a second locate,
and a write that maps a book to a new locate marks the book. The model
remembers the orders that the book held at that point, and an event that
reaches one of them before the next CLEAR is reported as an error of the
test, because the specification leaves its outcome undefined. A reset of
the block resets the model.

TABLE_FULL depends on the hash functions, which the model does not mirror.
The model flags a TABLE_FULL below 85% load as an error and accepts one above
it, treating the ADD as rejected.

The model follows each side's window only to predict when a recentering
parks a book (see `Direct-path latency`_), and it cannot tell for sure
which level is a far level. Where a level is stored does not change what
is published, so the model needs that only for FAR_FULL and for a late far
pull, and both are handled as below.

Far-full drops
~~~~~~~~~~~~~~

FAR_FULL depends on the far store's hash, which the model cannot know. It
is the one place where the model follows the design. A test that may fill
the far store runs with ``+far_replay``. The testbench then logs every beat
and register write, keeps the updates and exception entries as they
arrive, and at the end replays the log into a fresh model that is told the
``seq`` of every ADD or REPLACE that the design reported as FAR_FULL. For
each of them the replay checks that the drop was possible and reports an
error otherwise:

* the build has the far store,
* the event created a new level, which did not exist before it,
* for an ADD, the side already held a level, because the first level of an
  empty side is placed in the window,
* at least 16 levels were held in the whole block, the number of candidate
  slots of one level.

The replay then drops that level, stores the order and marks the book as
the specification says, and every stored update and exception entry is
checked against the replay. Without ``+far_replay`` a FAR_FULL entry fails
the test. A reset inside a replayed test is refused, because the log does
not cover it.

A level lost by a recentering eviction has no exception entry, so neither
mode can follow it. Tests that fill the far store must keep it loaded
below the point where evictions lose levels.

Late far pulls
~~~~~~~~~~~~~~

An update held for a late far pull carries the view and header of the
latest event of its side, which need not have published. The model
therefore keeps, for each side in the default build, the view after every
event that touched the side since the side's last matched update. An
update that matches no due publication is accepted when it matches one of
these, which counts as a late pull. The publications up to that event are
then taken as sent. The end of the test prints the number of late pulls.

Where the latency monitor is armed, a late pull is also seen when the
update matches a due publication but skips earlier ones or arrives after
its fixed latency. The monitor excuses such a run of views only as the
specification describes a late pull, as follows:

* the build has the far store,
* the first view of the run leaves its side at least one level, because a
  pull is late only for a side that holds more levels than it shows,
* the update that ends the run arrives no earlier than the fixed latency of
  the event whose header it carries.

Every excused run is counted, and the testbench then reads
``CNT_PULL_LATE``, which must already count at least the runs excused so
far, because a held view is counted before its update leaves.

Testbench
---------

The top-level testbench is the module ``tb``, which instantiates
``gob_top`` with its default parameters. A second top, ``tb_tob``, sets
``TOPN_LEVELS`` to 1 for the top-of-book build, and a third, ``tb_nofar``,
sets ``FAR_LEVELS`` to 0 for the no-far build. The testbench passes
``FAR_LEVELS`` to the model, which chooses the price range from it. The
size set is chosen when the testbench is compiled, with ``-DGOB_SIZE_PNR``
or ``-DGOB_SIZE_FORMAL`` as for the design, and the testbench and the model
take ``NUM_BOOKS``, ``WIN_TICKS``, ``DIR_LOCATES`` and ``ORD_ENTRIES`` from
``gob_pkg``. At the start of every test the ``BUILD_`` registers are read
and compared with these values. The parts of the testbench are listed
below.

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
       update's ``seq``, checks that ``msg_seq`` runs from 0 without holes,
       checks the gap flag of every book side (see `Gap flags`_), the
       bid-first order of both-sides events and late far pulls
   * - Quiescence check
     - When the pipeline is drained, checks that the last update of every book
       side equals its final view and that no update is still due
   * - CSR driver
     - AXI4-Lite master tasks. Register offsets and fields come from the C
       register header through a DPI-C file, so the testbench and software use
       one map. Every directory write checks its response against the
       model's one-locate rule, and a book's state, epoch and
       ``REBUILD_STALE`` can be read back and compared.
   * - Exception drain
     - Pops the exception queue while random traffic runs and at the end of
       every test, and compares every entry with the model's. Rejects and
       late entries are each matched in event order, but an entry may also
       match an earlier one still unmatched, because an event of a parked
       book queues its entry when it is replayed.
   * - Latency monitor
     - Measures the cycles from each view-changing beat's handshake to its
       update, and checks the direct-path latency exactly where the
       specification fixes it (see `Direct-path latency`_)
   * - Counter check
     - Compares the counters that the model can predict at the end of a
       test (see `Counter check`_), and ``UPD_SENT`` with the updates
       received
   * - Assertion watch
     - Counts every failed bound assertion and every other error that the
       simulator reports, through its VPI error callback
       (``dv/tb/gob_assert_dpi.c``)
   * - Watchdog
     - Ends a test that runs past its cycle limit, as a failure

Every test prints its progress as it runs and ends with one line,
``PASS name`` or ``FAIL name: reason``, and a failure also makes the
simulator exit with a non-zero status. Every random test uses a fixed seed,
which is given in the test list.

A failed bound assertion ends the test with ``FAIL`` in the cycle after it
is reported, and the test also fails at the end if any was reported. The
simulator's own message above the ``FAIL`` line names the assertion. At the
start the testbench prints how many assertions are bound. If the simulator
gives no error callback, the testbench says so, and only the simulator's
exit status then reports a failed assertion, which the test runner also
treats as a failure. Note that the callback slows the simulator, so the long
tests run several times slower (the throughput test takes about 90 s instead
of 9 s).

Direct-path latency
~~~~~~~~~~~~~~~~~~~

The specification fixes the latency of an update on the direct path at 14
cycles from the handshake, and 15 for a REPLACE, while ``m_axis_tready``
stays high and nothing waits in the conflation queue. The latency monitor
checks exactly those updates. It is armed in the following cases:

* after a reset, when the output is ready,
* when the output is ready again and has drained, which means that every
  due view has been published and the output and input have been quiet for
  16 cycles.

It is disarmed when ``m_axis_tready`` can fall, and then the beats in
flight are not checked either. An event that publishes both sides has no
fixed latency, and the changes behind it may wait, so the monitor is
disarmed after it too. In the random tests the feed then offers nothing
until the output has drained, and the monitor is armed again. While armed,
every view change must be published by an update of its own, 14 (or 15)
cycles after its beat. The random tests and the latency tests check it,
and ``+latency_check`` turns it on in any other test.

An event of a book that is parked by a rebuild or a recentering is applied
late, so the latency monitor checks it only where the specification fixes
the latency. The model follows the windows that each side may have by the
placement, slide and jump rules of the specification. The placement of the
first level of a side and a slide of one bucket give one window, and a jump
may leave the window at any start at which the best needs no recentering
(best in bucket 1 or 2, or at an end of the range), because the
specification does not say where a jump places it. When any of these
windows needs a recentering after an event, the model tells the feed.

Where the monitor is armed, the feed then offers nothing until the
recentering's time limit has passed and the output has drained, so the
recentering works on the state that the model holds. Before it arms the
monitor again, the testbench reads ``CNT_SLIDE_DONE`` and ``CNT_JUMP_DONE``.
No other recentering can have run since the last reading, so the change
says which of the allowed windows the block took, and the model keeps only
those. A change that no window allows fails the test.

Elsewhere the model marks the book's windows as lost. The feed still takes
the output as drained only once every recentering that an event may have
started has passed its time limit. A trigger that waited for an engine can
end later, so when ``CNT_TRIG_WAIT`` has moved since the last reading, the
testbench also waits until it stays still for a whole jump limit. A lost
window then rests at one of the starts at which its best needs no
recentering, and the monitor checks every book again as soon as it is
armed. A LIVE publishes both sides, so it disarms the monitor like every
both-sides event, and in the random tests the feed then waits until every
parked event has been replayed and published. A late far pull is excused as
described under `Late far pulls`_.

Gap flags
~~~~~~~~~

The specification says that a gap is found 3 cycles after its beat is
handshaken and that an update is formatted in the cycle before it is first
offered. The checker records the cycle of every gap and of every update's
first offer, and for each update of a side it divides the gaps not yet
carried by that side into three groups:

* gaps of a beat taken no later than the event that the update carries, or
  found at least two cycles before the update was formatted, which the
  update must carry,
* gaps found at or after the first offer, which the next update of the side
  must carry, also when this one carried the flag,
* gaps found within two cycles of the format cycle, which either update may
  carry.

An update that carries the flag with no gap pending for its side is an
error as well. The checker applies the rule to every side of the build,
whatever book the gap was found on, and a side that publishes nothing
keeps its gaps pending.

Both sides of one event
~~~~~~~~~~~~~~~~~~~~~~~

The bid update of an event that publishes both sides must leave before its
ask update. The testbench checks this only when the book had no earlier
view still waiting 12 cycles after the event (13 for a REPLACE). When one
was waiting, the rules for a change that meets a popped update or an update
being formatted can send the merged ask update first and the bid side
again after it, and the order is then not checked. The end of each test
prints how many both-sides events had the order checked.

Counter check
~~~~~~~~~~~~~

At the end of every test the quiescence check compares the last update of
every book side that is not building with the model's final view, and the
counter check compares the following, counting from the last reset:

* the accept counters, ``CNT_UNTRACKED``, ``CNT_SEQ_GAP`` and every
  ``CNT_EXC(r)`` with the model's counts,
* ``CNT_UPD_SENT`` with the updates received, and, while ``CNT_PULL_LATE``
  reads 0, ``CNT_UPD_SENT`` plus ``CNT_UPD_CONFLATED`` as at most the views
  that the model published, because no view is both sent and replaced (the
  specification does not say whether a view merged into a popped update
  counts as replaced, so the two need not be equal),
* ``CNT_UPD_DIRECT`` as at most ``CNT_UPD_SENT``, and equal to it with
  ``CNT_UPD_CONFLATED`` at 0 when the output was ready from the reset on
  and no event published both sides,
* ``CNT_STALL_REPLACE`` as at most the REPLACEs taken, and equal to them
  when the other four stall counters read 0,
* ``CNT_STALL_CLEAR_WAIT`` against 0 in a test without a CLEAR, and
  ``CNT_STALL_REPLAY`` and ``CNT_STALL_PARK_FULL`` against 0 when no CLEAR
  was taken and no event may have needed a recentering, with
  ``CNT_STALL_ENGINE`` too in the no-far build,
* ``CNT_SLIDE_DONE``, ``CNT_JUMP_DONE`` and ``CNT_TRIG_WAIT`` against 0
  when no event may have needed a recentering, and the slide and jump
  counts against those that the windows confirmed while no window was lost,
* ``RC_SLIDE_MAX`` and ``RC_JUMP_MAX`` against 0 exactly when no slide or
  jump was counted, and against their limits when ``CNT_TRIG_WAIT`` reads 0.
  At most two recenterings run at once, so a third trigger waits and its
  time can pass the limit although the specification states the limit
  whatever the other books do,
* ``CNT_PULL_LATE`` as at least the late pulls excused. When every view
  change of the test was checked on the direct path and no event changed a
  book's state, every held view was excused, so the counter is also at most
  the views that the excused pulls held, and it reads 0 when none was
  excused.
* ``CNT_FAR_FULL_ENGINE`` against 0, because every test keeps the far store
  below the load at which evictions lose levels,
* ``CNT_TRIG_WAIT``, ``CNT_PULL_LATE``, ``CNT_SLIDE_DONE`` and
  ``CNT_JUMP_DONE`` against 0 in the no-far build,
* ``BOOK_APPLIED``, ``BOOK_REJECTED`` and ``BOOK_CAUSES`` of every book of
  the build with the model's, and ``BOOK_UPDATES`` exactly while
  ``CNT_PULL_LATE`` reads 0 and otherwise as at most the model's count,
  because a late far pull sends only the latest of the views it held,
* ``STASH_USED`` as at most the stash, and before the first CLEAR as at
  most the live orders and at least those beyond ``BUILD_ORDERS``.

A cause that meets a book already STALE marks nothing, and ``BOOK_CAUSES``
is allowed to record it or not, because the specification does not say.
The other stall counters and ``CNT_KICK`` depend on timing and hashing that
the model does not follow.

Traffic at every size
~~~~~~~~~~~~~~~~~~~~~

The random generator keeps its traffic inside the size set. A book uses
locate 1000 + book where the directory has room, or otherwise a locate from
the middle of the directory (128 + book at the make pnr size). Untracked
beats use locates beyond the directory or unmapped entries at its top.
Prices stay inside the window (at most 24 ticks on each side of its middle),
a PRICE_RANGE error uses a price up to 99 ticks past the end of the build's
range, and ``+books`` is cut to ``NUM_BOOKS``. The random test holds the order
table at no more than half of ``ORD_ENTRIES``, because a TABLE_FULL is not
predicted by the model.

Running tests
-------------

The top-level tests are listed in ``dv/tests/tests.list``, one a line with
its file list, top module, seed, the C files and the plusargs and defines.
``rinit`` starts the design from a random two-state value seeded by the
test's seed. The unit tests are listed in ``dv/unit/units.list`` in the same
way. ``make test`` runs both lists and ends with the number of tests passed
and failed.

``make coverage`` measures the line and branch coverage of the RTL in
Verilator, outside CI. It builds each combination of file list, top module
and defines in the two lists once, with line, branch and user coverage, and
runs every test that the known-issues list does not mark as failing, with
its seed and plusargs. ``rinit`` becomes a random two-state start of the
whole model (``+verilator+rand+reset+2``), testbench included. A test that
fails, or whose build fails, fails the run and is listed. The data of the
passing tests is merged, the RTL outside the checkers is annotated in
``$(BUILD_DIR)/coverage/annotated``, and the run prints the line and branch
coverage of each unit and in total, and last whether 90% of each is met.
``COVER_LISTS`` names other list files, for a subset.

A line counts as covered when every coverage point on it was hit, as in the
annotation, and each arm of an if, case or conditional operator counts as
one branch. Verilator places points only in procedural code and on those
arms, and only in the builds that were run, so a continuous assignment
without a condition and the code of a size set that was not run are not
counted.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it does
   * - ``case_NAME``
     - Runs the directed case file ``dv/tests/cases/NAME.case``, selected with
       ``+case=FILE``. Every case file has at least one such entry. A name
       that ends in ``_pnr`` or ``_formal`` runs its case at that size, and
       ``_far`` runs a window-only case in the far build.
   * - ``random_s11`` to ``random_s13``
     - 20,000 events over 16 to 256 books, a random mix with errors, random
       backpressure, one reset under traffic and a random initial state
   * - ``random_tob_s14``
     - The same on the top-of-book build (top module ``tb_tob``)
   * - ``random_rebuild_s15``, ``random_rebuild_s16``
     - The same mix with rebuilds over 32 and 8 books. A CLEAR starts on
       2% and 6% of the beats, followed by 4 to 44 beats for the book (a
       third of them snapshot ADDs, the rest the usual mix) and its LIVE,
       with up to six books building at once. The second reaches the epoch
       limit often, so the wait for the output to drain after a LIVE may
       last a sweeper pass.
   * - ``random_nofar_s17``
     - The same with rebuilds on the no-far build (top module ``tb_nofar``)
   * - ``random_rebuild_pnr_s65``, ``random_rebuild_formal_s66``
     - The rebuild mix at the make pnr and formal sizes
   * - ``random_pnr_s61``, ``random_pnr_s62``
     - The same mix at the make pnr size over its 16 books, the second from
       a random initial state
   * - ``random_tob_pnr_s64``
     - The same mix on the top-of-book build at the make pnr size
   * - ``random_formal_s63``
     - The same mix at the formal size over its 4 books, from reset
   * - ``hold_s51``, ``hold_pnr_s52``
     - 4,000 events over 64 books (16 at the make pnr size), the second half
       with the output held, then 10,000 cycles more before the release.
       Every dirty side must leave once, and only the beat already offered
       may repeat one.
   * - ``latency``, ``latency_tob``, ``latency_pnr``
     - Back-to-back bursts of view-changing events and of REPLACEs with the
       output ready, at the default size, on the top-of-book build and at the
       make pnr size. Each prints the minimum and maximum latency.
   * - ``throughput``, ``throughput_ready50``
     - 200,000 events of the throughput mix of the requirements, with the
       order table near 75% load and the output ready 80% (50%) of the time.
       It prints the slots per cycle beside the target.
   * - ``fill_s41`` to ``fill_s43``, ``fill_pnr_s44``, ``fill_formal_s45``
     - ADDs at one per cycle until the first TABLE_FULL or 95% load, at the
       default, make pnr and formal sizes. It prints the load at the first
       reject and the fill curve.

The case runner finds a case file by the path given, or else under the
repository root named by the ``GOB_ROOT`` environment variable. The watchdog
ends a test after 3,000,000 cycles unless ``+max_cycles=N`` sets another
limit, and ``+trace`` prints every beat and update. ``+rebuild=N`` adds
rebuilds to the random test, with a CLEAR on N beats in a thousand, and
``+far_replay`` checks a test against the replay with the design's FAR_FULL
drops (see `Far-full drops`_).

Directed cases
--------------

A case file holds one command a line. A ``#`` starts a comment, and numbers
are decimal or hexadecimal with ``0x``. Events are offered back to back, one
a cycle as ``s_axis_tready`` allows, unless a command in between waits. The
commands are listed below.

The case fails at the first line that the runner cannot take: an unknown
command, a wrong number of arguments, a number that does not parse or does
not fit its field (a 16-bit locate, a book of the build, a 32-bit price or
quantity, a type code up to 15), or a character that is not printable text.
A file that cannot be opened, or that holds no command at all, also fails.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Command
     - Effect
   * - ``dir LOCATE BOOK``
     - Maps the locate to the book by a register write
   * - ``dir_refused LOCATE BOOK``
     - A directory write that must answer SLVERR, because the book already
       has another locate. The case fails if the model would take it.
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
   * - ``expect_counter_at_least NAME N``,
       ``expect_counter_at_most NAME N``
     - The global counter NAME is at least, or at most, N. Use these for
       counts that depend on timing, such as ``STALL_CLEAR_WAIT``.
   * - ``expect_book_counters BOOK``
     - ``BOOK_APPLIED``, ``BOOK_REJECTED``, ``BOOK_UPDATES`` and
       ``BOOK_CAUSES`` of the book equal the model's, with ``BOOK_UPDATES``
       bounded as in the end check (see `Counter check`_). With
       ``+far_replay`` it holds only where no FAR_FULL can have occurred.
   * - ``expect_stash_used N``, ``expect_stash_used_at_least N``,
       ``expect_stash_used_at_most N``
     - ``STASH_USED`` equals N, or is at least or at most N. Every read also
       checks that the count fits the stash and, before the first CLEAR,
       that it lies between the live orders beyond ``BUILD_ORDERS`` and the
       live orders.
   * - ``expect_exc_count N``
     - N exceptions are queued, counting from the case start or the last reset
   * - ``expect_book BOOK``
     - The state and epoch in ``BOOK_STATE`` equal the model's. With
       ``+far_replay`` the model as it runs does not know the drops, so a
       replayed case uses this only after a rebuild.
   * - ``drain_exceptions``
     - Pops every queued exception, so that a long case does not overflow
       the queue

The model checks every case throughout. The ``expect_`` lines add exact
counts where the model alone would not catch a fault, such as an update that
is sent twice or never. At the end of a case the testbench quiesces, checks
the last update of every book side against its final view, and drains the
exception queue against the model's entries.

Every case maps its locates and sets its bases at the top. The cases are
written for the default size with five published levels. Books are numbered
below 16 and locates below 256, except where a case tests the last locate,
and prices stay inside the 256-tick window except where a case tests
PRICE_RANGE or the far store. A case that runs only at the make pnr or the
formal size keeps to the books and locates of that size. In the top-of-book
build the model still checks every update, but the ``expect_updates`` lines
no longer hold.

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
   * - ``exc_far_full``
     - More far levels than the far store holds, at the formal size with
       ``+far_replay`` (test ``case_exc_far_full_formal``), then events on
       the dropped levels, new ADDs at their prices and a rebuild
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
   * - ``gap_every_side``
     - A gap revealed by an untracked locate and by another book's event,
       with the next update of every book side checked for the flag, and a
       building book's flag carried by its LIVE
   * - ``gap_held_update``
     - A second gap found while a flagged update waits at the held output,
       on another book and on an untracked locate
   * - ``dir_remap``, ``dir_two_locates``
     - Directory entries moved between events, and a second locate of a
       book refused
   * - ``dir_locate_change``
     - A book moved to a new locate with live orders and while building,
       each marked STALE until a rebuild, and a book mapped to its last
       locate again
   * - ``ordtab_shared_id``
     - Order ID 1 added in 41 and then 48 books on back-to-back beats,
       then reduced, replaced and removed in each
   * - ``level_sum_formal``
     - Six rounds that fill the table to 16 orders over the 4 books of the
       formal size and then reduce, replace and remove them, with the level
       sum checker of the formal proofs bound (test ``case_level_sum_formal``)
   * - ``refill_dense_chain``
     - Five back-to-back removals of the best in a book with a level at
       every tick, also after seven ADDs that move the refill chain
   * - ``stale_register``
     - A stale mark by register, which publishes nothing by itself
   * - ``counters``
     - The global counters after a small mix of every type and reject
   * - ``base_change``
     - A base moved on an empty book, with new levels on the offsets of the
       old ones
   * - ``base_odd``
     - Odd bases, one of them negative, under ADD, CANCEL, EXECUTE, REPLACE
       and DELETE, and an odd base moved on an emptied side. The other
       top-level tests use even bases.
   * - ``negative_prices``, ``nofar_window_edge``
     - Prices around zero on a negative base, and the first and last window
       offsets of the no-far build
   * - ``reset_mid_traffic``
     - Reset with the pipeline full, and reset with the output held
   * - ``snap_clear_rebuild``, ``snap_epoch_wrap``
     - CLEAR, snapshot ADDs and LIVE, and an epoch that wraps after 16 clears
   * - ``snap_clear_burst``
     - Five and six CLEARs on consecutive beats, with the fifth book's
       snapshot right behind its CLEAR and another book publishing meanwhile
   * - ``snap_stale_flag``
     - A snapshot order lost to PRICE_RANGE, a saturated snapshot level and
       a stale mark during a rebuild, each ending in STALE, and clean and
       restarted rebuilds ending LIVE
   * - ``snap_building_events``
     - Every event type for a building book, REPLACEs back to back among
       them, publishing nothing until LIVE
   * - ``snap_epoch_limit``
     - Sixteen epoch changes on back-to-back beats, the last waiting for the
       sweeper's pass boundary while another book publishes
   * - ``snap_reset_midbuild``
     - Reset while a snapshot arrives and with the CLEAR in the pipeline
   * - ``snap_clear_after_reset``
     - A CLEAR soon after reset, and again after a reset under the case,
       whose epoch must advance at once because the book is far inside the
       epoch limit. It also runs at the make pnr size.
   * - ``far_add_above_window``, ``far_jump_midflight``,
       ``far_window_place``, ``far_row_share``, ``far_slide_park``
     - Far levels, window placement, slides and jumps, and events for a book
       that is being recentered
   * - ``far_add_best_now``
     - An ADD above the bid window and one below the ask window published as
       the best at once, a bid window emptied above far levels, and a sparse
       side whose fifth level is far, all with the latency check on
   * - ``far_pull_window_tail``
     - A cache of eight window levels with two far levels below the window,
       shrunk by DELETEs and EXECUTEs, so that the far levels must be pulled
   * - ``far_pull_add_race``
     - An ADD to a far level 0 to 30 cycles after the DELETE that starts its
       pull, followed by EXECUTEs on that level
   * - ``rc_jump_busy_book``
     - A jump that pulls about 100 far levels while 24 events of the book and
       of another book follow it, then a jump back above the window
   * - ``rc_two_jumps``, ``rc_third_trigger``
     - Two jumps at once, and three jumps and a slide triggered back to back
       while two engines run, each with events parked behind it
   * - ``park_replace_split``
     - 40 slides, each followed by a REPLACE one cycle later than the last,
       so that a claim falls between its two slots, with every other REPLACE
       out of range
   * - ``rc_dense_drain``
     - Bids at every tick from 143 to 64 drained by five back-to-back
       EXECUTEs, and the same after seven ADDs to level 70
   * - ``rc_reset_mid_jump``
     - Reset during two jumps, and during a slide with the output held
   * - ``rc_trigger_corners``
     - Both windows of one book emptied back to back, five ADDs above a bid
       window in a row, and a new best removed right behind the ADD that
       moves its window
   * - ``rc_range_edges``
     - Windows at both ends of the price range, where they cannot slide
       further, and prices one tick beyond each end
   * - ``rc_clear_mid_jump``
     - A CLEAR, snapshot ADDs and LIVE for a book whose jump is running
   * - ``rc_clear_other_book``
     - Two jumps and the CLEARs of two other books, which bind all four park
       queues, a third CLEAR that waits for a free queue, events and REPLACEs
       for every parked book, and a CLEAR of one jumping book behind its jump
   * - ``far_row_four``
     - At the make pnr size (``case_far_row_four_pnr``), 411 far ADDs in an
       order chosen with the far hash of the design description, so that 13
       back-to-back pairs would take one slot without forwarding and four
       levels end in one far row. The four are changed on back-to-back beats,
       one is emptied and added again, and every book is deleted from the best.
   * - ``rc_evict_main_insert``, ``rc_evict_main_insert_pnr``
     - 160 rounds in which two slides each evict one level and a far ADD of a
       third book follows after 0 to 159 idle cycles. By the far hash, the
       ADD's level and an evicted level share their bank 0 row, and in half the
       rounds both evicted levels do. Partial EXECUTEs then read every level
       back. The second case is laid out for the make pnr size and runs there.
   * - ``rc_many_jumps``
     - Both windows of 24 books emptied on back-to-back beats, so that 48
       jumps wait for the two engines, then three far levels of every side
       deleted from the best
   * - ``far_pull_many_sides``
     - Eight far levels on one side of each of eight books, deleted from the
       best one side after another on back-to-back beats, so that the sides
       need far pulls at once
   * - ``rc_jump_rest``
     - An ADD below an ask window and one above a bid window, each followed
       by a REPLACE that moves the best one tick further, which may slide
       the window but never jump it again (also ``case_rc_jump_rest_pnr``)
   * - ``book_counters``
     - Every event type, each reject reason, a saturated level, five changes
       of a held side, untracked events, a rebuild with a second LIVE, events
       parked behind a slide and a stale mark, for the end check of the book
       counters
   * - ``snap_epoch_wrap_midbuild``
     - At the make pnr size, fifteen rebuilds and a sixteenth CLEAR that wraps
       the epoch to 0. Inside that rebuild the orders of the first epoch,
       one of them on a far level, are reached, their IDs are added again and
       one is added twice, and the far level is shown after the LIVE.
   * - ``snap_far_full_building``
     - At the formal size with ``+far_replay``, a snapshot ADD whose 16 far
       candidate slots are all taken, chosen with the far hash. The FAR_FULL
       sets the stale flag, and the LIVE ends in STALE.
   * - ``stash_overflow``
     - At the formal size with ``+far_replay``, 28 back-to-back ADDs into the
       16 entries and 4 stash entries, CANCELs and REPLACEs of the full table,
       then eight entries freed and 12 more ADDs

LEVEL_OVERFLOW is shown by quantity only. An overflow of the order count
needs 65,535 live orders on one level. That is nearly the whole default order
table, where TABLE_FULL may reject ADDs first, so no case covers it.

Cases changed with the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four cases were rewritten because the specification changed, not because
they were wrong. ``dir_two_locates`` mapped two locates to one book, which
the directory now refuses. ``dir_remap`` ended with the same mapping.
``seq_gap`` kept a gap flag away from the other book, and now every book
side carries it. ``base_change`` rejected a price just past the old
window, which the default build now accepts into the far store, so it
uses a price past the end of the moved range. The ``nofar_window_edge``
case holds for the no-far build only and runs on ``tb_nofar``.

Cases of the units of this release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases whose names begin with ``snap_`` exercise the rebuild, those whose
names begin with ``far_``, ``rc_`` or ``park_`` the far store, recentering
and the park queues, and those whose names begin with ``gap_`` and ``dir_``
the gap flags of every book side and the one-locate directory. The
known-issues list names those that fail.

Recentering tests
-----------------

The recentering tests are selected with ``+test=`` and run at the default and
make pnr sizes. Their lines in the test list are named after the test and its
options, so that ``rc_two_jumps_far100`` runs ``rc_measure`` with two jumps and
every event of the other books on a far level. Each book is set up the same way, with offsets from its base.
The first bid, near offset 8,000, places the bid window with it in bucket 2,
and the first ask, near offset 8,400, places the ask window with it in bucket 1.
These anchor orders are never removed. The other books then add only behind
their anchors inside the inner buckets, or on far levels on the worse side
(bids below the window, asks above it), so that they never recenter.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it does
   * - ``rc_measure``
     - One recentering of book 0 (``+kind=``): a slide up that evicts a full
       bucket, a slide down that pulls a full far bucket, a jump of an emptied
       window that pulls three buckets, a jump above a window of three full
       buckets, or two such jumps at once on books 0 and 1. The other books
       keep the input busy in every cycle, with ``+far_share=`` percent of
       their events on far levels. Afterwards every level of the recentered
       sides is deleted from the best, so that each moved level is published.
   * - ``rc_random``
     - Random traffic whose prices drift, with ADDs and REPLACEs far above and
       below the window, sides emptied and refilled up to 3,000 ticks away,
       errors, random backpressure and one reset under traffic. Both halves
       must recenter by slide and by jump.
   * - ``rc_far_latency``
     - Events of which half are on far levels, with eight fixed window levels
       per side, so that nothing recenters. Every direct-path update is
       checked at 14 cycles, 15 for a REPLACE.
   * - ``rc_evict_race``
     - Three slides that each evict a full bucket while 400 far ADDs of 29
       other books follow the trigger, then every level of every book
       deleted from the best, so that each one is published
   * - ``park_full``
     - Two jumps at once, with 1.5 park queues' worth of events for the first
       book behind them. The input must stall on the full queue
       (``CNT_STALL_PARK_FULL``). Both sides are then deleted from the best,
       so that the model sees every level and nothing lost or reordered goes
       unnoticed.
   * - ``far_full``
     - At the default and make pnr sizes and with ``+far_replay``, one new
       far level per cycle over every book side until the first exception,
       or 64 levels past the size of the far store. Every FAR_FULL must mark
       its book STALE and be counted in ``CNT_EXC(8)``. Every level is then
       deleted from the best, and the updates and exception entries are
       checked at the end against the far replay.

``rc_measure`` takes the number of slides and jumps and the longest
trigger-to-release time of each from the recentering registers, and fails when
the count differs from the one it caused or the time passes its limit. The
other books' rate is counted at the input. Every beat taken on ``s_axis`` is
recorded with its cycle and book, and a REPLACE counts two slots. The interval
starts 12 cycles after the first trigger's handshake, when it reaches the
recentering unit, and ends the register's time after the last trigger's
arrival. The rate is the other books' slots in that interval divided by its
length, and it must be at least 0.9. The cancels of each recentered book
follow its trigger after 16 events of other books, so that they arrive once
its park queue is bound and are parked. They are left out of the count. The
test also reports how long after the end of the interval each book's last
parked event was published, beside the figures. With two jumps the shorter
one ends first, so this time can be negative for its book.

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
     - ``fill_s41`` to ``fill_s43``, ``stash_overflow``
   * - Events arrive for a book in the middle of a jump
     - ``far_jump_midflight``, ``rc_jump_busy_book``, ``rc_two_jumps``,
       ``rc_clear_other_book``
   * - The output is held for 10,000 cycles, then every dirty book is
       published exactly once with its latest state
     - ``hold_output``, ``hold_first_change``, ``hold_four_books``,
       ``hold_many_books``, ``hold_all_books``
   * - The epoch counter wraps during a snapshot rebuild
     - ``snap_epoch_wrap``, ``snap_epoch_limit`` and
       ``snap_epoch_wrap_midbuild``. At the default size a sweeper pass
       outlasts the testbench's quiesce limit, so the first two also run at
       the make pnr size (``case_snap_epoch_wrap_pnr``,
       ``case_snap_epoch_limit_pnr``).
   * - CLEAR, snapshot and LIVE, with the book state machine
     - ``snap_`` cases, ``random_rebuild_s15``, ``random_rebuild_s16``
   * - Throughput of at least 0.97 slots per cycle
     - ``throughput``, ``throughput_ready50``
   * - Latency of at most 16 cycles, fixed
     - ``latency``, ``latency_tob``, ``latency_pnr``, and the latency
       monitor in every random test
   * - No ADD rejected below 85% load, with the fill curve reported
     - ``fill_s41`` to ``fill_s43``, ``fill_pnr_s44``, ``fill_formal_s45``
   * - One-bucket slide within 400 cycles, jump within 1,200, other books at
       0.9 slots per cycle meanwhile
     - ``rc_slide_``, ``rc_jump_`` and ``rc_two_jumps_`` tests
   * - Every exception and its effect
     - ``exc_`` cases, ``repl_rejected``, ``excq_overflow``, ``exc_same_cycle``
   * - Untracked locates and sequence gaps
     - ``untracked_locate``, ``seq_gap``, ``gap_every_side``,
       ``gap_held_update``
   * - Per-book configuration and the stale command
     - ``dir_remap``, ``dir_two_locates``, ``dir_locate_change``,
       ``base_change``, ``base_odd``, ``stale_register``
   * - Counters
     - ``counters``, ``book_counters``, and the counter check at the end of
       every test
   * - Backpressure, errors and reset under traffic
     - ``random_`` tests, ``pop_meets_change``, ``reset_mid_traffic``
   * - Top-of-book build
     - ``random_tob_s14`` and ``latency_tob``
   * - No-far build
     - ``random_nofar_s17`` and ``nofar_window_edge``
   * - The make pnr and formal sizes
     - ``random_pnr_s61``, ``random_pnr_s62``, ``random_tob_pnr_s64``,
       ``hold_pnr_s52``, ``latency_pnr``, ``fill_pnr_s44``,
       ``random_formal_s63`` and ``fill_formal_s45``
   * - Assertions on, every failure a failed test
     - The assertion watch in every top-level test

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
     - ``throughput``, ``throughput_ready50``
     - Slots per cycle and the number of events
   * - Latency with the output ready
     - 14 cycles, 15 for a REPLACE, at most 16
     - ``latency_`` and ``random_`` tests
     - Minimum and maximum
   * - Order table fill
     - No TABLE_FULL below 85% load
     - ``fill_`` tests
     - Load at the first reject and the fill curve
   * - Recentering
     - Slide 400 cycles, jump 1,200, others 0.9 slots per cycle
     - ``rc_slide_``, ``rc_jump_`` and ``rc_two_jumps_`` tests, and the unit
       tests ``recenter_default`` and ``recenter_largest``
     - Longest slide or jump, other books' slots per cycle, replay time
   * - Coverage
     - 90% of lines and branches, and every cover point below
     - ``make coverage``
     - Lines and branches per unit and in total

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
     - Every exception reason
     - ``exc_`` cases, TABLE_FULL in ``fill``, FAR_FULL in ``exc_far_full``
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
     - A gap flag carried by an update of another book than the one whose
       beat revealed the gap, and a second gap found while a flagged update
       waits
     - ``gap_every_side``, ``gap_held_update``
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
   * - CP23
     - A CLEAR that waits for a free park queue
     - ``snap_clear_burst``
   * - CP24
     - A LIVE that ends a rebuild in STALE, per stale cause
     - ``snap_stale_flag``
   * - CP25
     - A CLEAR beyond the epoch limit
     - ``snap_epoch_limit``
   * - CP26
     - A directory write refused for a second locate
     - ``dir_two_locates``, ``dir_remap``
   * - CP27
     - Four levels in one far row, changed on back-to-back beats
     - ``far_row_four``
   * - CP28
     - An engine insert and a main far insert on one far row within a few
       cycles
     - ``rc_evict_main_insert``
   * - CP29
     - A FAR_FULL during a rebuild
     - ``snap_far_full_building``
   * - CP30
     - A CLEAR that waits while recentering engines hold two park queues
     - ``rc_clear_other_book``

Unit testbenches
----------------

The RAM wrapper has a unit testbench of its own, which checks the tiled
arrays against the behavioural model of the wrapper. gob_hazard with the
level store also has a unit testbench. The unit tests run from the unit
list, and each prints ``PASS`` or ``FAIL`` as the top-level tests do.

Recentering unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_recenter`` drives ``gob_recenter`` with its recentering checker bound.
Its models stand in for the units around it. The issue model grants the
engines every slot without an input beat, and one slot in 16 when the
input is busy. The claim model grants a claim a few cycles after the
request to a free queue and raises quiet up to 20 cycles later, once no
slot of the book is in S4 to S14. The level
rows and the side state are kept per book side, and the far store model
keeps its own levels and 64-tick bucket counts and answers every request
four cycles after its grant, one request a cycle for all three ports.
Beside these stores the testbench keeps the true set of levels of every
side. After each release it checks that every level lies in its ring row
or in the far store as the window says, with its value intact, that no far
level lies on the better side of the window, that ring rows and bitmap
match the levels, and that the window starts where the placement rule puts
it. A merge is checked against the far levels past ``pull_from`` in the far
model in the cycle of the merge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Cases
   * - Slides
     - Up and down on both sides, a best already inner, a window at the top
       of the range
   * - Jumps
     - An empty window with and without a cached best, an ADD above the
       bid window and below the ask window, two jumps at once
   * - Queue
     - Three books triggered with repeats while one queue is free, and both
       sides of one book triggered ahead of another book, and a repeat
       trigger while its side waits to be read
   * - Far full
     - A slide whose evictions find no free far slot, marking the book
       stale
   * - Pulls
     - Levels past a window tail, main writes that change, add and remove
       levels during the pull (including a level written from 100 to 150),
       a held view, and 100 pulls with random main writes
   * - Random
     - 150 rounds of up to four books at once, random windows and levels,
       repeated triggers, busy or idle input and one to four free queues
   * - Times
     - Slides, two slides at once and two pairs of jumps at once under busy
       input, each against its limit
   * - Reset
     - A reset during a jump, after which no request is left and a slide
       completes

The unit list runs it at the default and the layout size, and runs the
largest jumps (``+largest``) as tests of their own.

Results
-------

The whole suite (``make test``: unit tests and top-level tests, assertions
on) was run on the merged RTL of this release. The runner counted 161
passing tests and 21 failing ones, each of which has its line and reason in
the known-issues list. Coverage was measured on a subset of the suite, as
described in `Coverage results`_.

The directed cases added since were run on their own with the test
runner, together with every case of the test list and every simulation
test that the design review record names. The record's proofs and
synthesis were not run. The new cases pass except
``case_far_pull_many_sides``, which has its line in the known-issues list,
and the other results matched that list.

The stricter case runner, latency monitor and end checks were then run on
the whole top-level test list (not the unit list). It counted 131 passing
tests, 18 failing ones and the 2 known failures. Thirteen of the failures came
from the checks themselves (the far replay and fill tests handing over their
model, and the recentering time limits under trigger waits). They were fixed
in the testbench, and the far replay tests, the fill tests, the
``rc_random_`` tests of the default build, ``rc_two_jumps_pnr``,
``case_rc_third_trigger`` and both throughput tests were run again and pass.
The five that still fail have their lines in the known-issues list. Because
the new counter reads move the reset under traffic in the random tests,
``rc_random_pnr_s74`` now passes although its line is kept. The top-level
list has not been run again as a whole since those fixes.

The measurement tests printed these figures, each beside its target.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Result
   * - Latency (``latency``, ``latency_tob``, ``latency_pnr``)
     - 14 cycles, 15 for a REPLACE
     - Minimum 14, maximum 15
   * - Throughput (``throughput``, ``throughput_ready50``)
     - 0.97 slots per cycle
     - 1.00
   * - Order table fill (``fill_s41`` to ``fill_s43``)
     - No TABLE_FULL below 85% load
     - First TABLE_FULL at 87.6%, 88.3% and 88.6%
   * - One-bucket slide (``rc_slide_*``)
     - 400 cycles
     - 147 to 173
   * - Jump (``rc_jump_*``)
     - 1,200 cycles
     - 358 to 413
   * - Two jumps at once (``rc_two_jumps_*``)
     - 1,200 cycles
     - Longest 574 and 637, and 289 at the make pnr size
   * - Other books during a recentering (``rc_*``)
     - 0.9 slots per cycle
     - 0.91 to 0.95
   * - Last parked event published after the release (``rc_*``)
     - Reported only
     - 34 to 36 cycles

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` was run with ``COVER_LISTS`` set to a subset of 118 of the
169 tests that are not known to fail: every test of the default size set on
the default, no-far and top-of-book tops, and every unit test of the default
size. It left out the 51 tests at the make pnr, formal and ASAP7 sizes and
the unit tests of the no-far and top-of-book variants. Of the 118, 90 passed
and 28 failed in Verilator, although they pass in the simulator. Only the
passing tests are counted.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - common
     - 100% (31 of 31)
     - 100% (12 of 12)
   * - conflate
     - 100% (212 of 212)
     - 100% (68 of 68)
   * - csr
     - 85.2% (465 of 546)
     - 83.5% (137 of 164)
   * - far
     - 93.9% (582 of 620)
     - 91.5% (150 of 164)
   * - hazard
     - 99.7% (346 of 347)
     - 98.7% (77 of 78)
   * - ingress
     - 99.2% (117 of 118)
     - 100% (38 of 38)
   * - level
     - 98.9% (92 of 93)
     - 97.2% (35 of 36)
   * - ordtab
     - 98.2% (714 of 727)
     - 98.6% (146 of 148)
   * - recenter
     - 98.7% (676 of 685)
     - 99.0% (311 of 314)
   * - side
     - 98.7% (740 of 750)
     - 98.9% (259 of 262)
   * - snap
     - 98.6% (138 of 140)
     - 100% (46 of 46)
   * - Total
     - 96.3% (4,113 of 4,269)
     - 96.2% (1,279 of 1,330)

The totals pass 90%, but the run does not meet the coverage target, because
28 of its tests fail, 51 tests were not run, and the test plan's cover
points have no covergroups yet. Of the checkers' cover statements, 14 of 16
were hit. The CSR unit misses most: register reads that only the failing
``csr`` unit test makes (``VERSION``, ``SCRATCH``, the interrupt registers,
the recentering maxima, ``BOOK_CAUSES`` and an unmapped address), and the
walk of the per-book counters after a counter clear through ``CTRL``. The
far store's engine port misses its replay of refused operations. No line or
branch is excluded yet, although several misses are default arms of case
statements that decode every value, which need an exclusion with its reason.

The failures come from three causes in Verilator 5.052:

* In 24 top-level tests and the ``hazard_default`` and ``hazard_seed4`` unit
  tests, the hazard checker's ``a_req_held`` fails as soon as an engine's
  request waits a cycle for its grant. The property applies ``$stable`` to a
  signal declared in each iteration of a generate loop. In a reduced case,
  ``$past`` of that signal in the second iteration returned the first
  iteration's value. A copy of the signal registered in each iteration
  avoids the fault.
* ``rc_slide_up_far100`` crashes in ``free`` when the testbench's measure
  task resumes after a register read, which is a fault of Verilator's
  coroutines for timed class tasks.
* The ``csr`` unit test stops at its 200,000-cycle watchdog while a register
  read waits for the end of the init walk. The cause has not been found.

Mutants
-------

A mutant is a one-line fault put into a copy of the RTL to show that the
tests notice it. The table ``dv/mutants/mutants.tsv`` holds 30 of them, one
a row, with the file, the old text, the new text, the kind (control or
data) and the test that kills it, named as in the test lists. The old text
must occur exactly once in its file. A mutant that no test kills may carry
a waiver with its reason in the last column, and at most two may.

The lines were drawn once, from the RTL of commit 56896e6, with this
command:

.. code-block:: sh

   bash dv/mutants/run_mutants.sh --draw

It lists the candidate lines of the unit folders of ``rtl/``, which are all
folders except ``chk``, ``if``, ``pkg`` and ``top``. Comments, declarations,
blank lines, block structure, port connections and lines whose text occurs
more than once in their file are left out. A candidate is a control line
when it holds a condition (an if, a case or case label, a loop, a ``?:``
select, or a logical or relational operator) or assigns a signal named as a
valid, ready, enable, state, select, request, grant or flag, and a data line
otherwise. Of the 4,065 candidates, 2,179 were control lines and 1,886 data
lines, and ``shuf -n 15 --random-source=<(yes gairdner-obe)`` took 15 of
each. The fault on each drawn line was then written by hand.

Running mutants
~~~~~~~~~~~~~~~

``make mutants`` runs every row of the table, two at a time unless ``JOBS``
sets another number, and ``bash dv/mutants/run_mutants.sh m04 m25`` runs
only the rows named. It is not part of CI. For each row the runner copies
``rtl/``, ``dv/``, ``include/`` and ``tools/`` to
``$(BUILD_DIR)/mutants/ID/copy``, replaces the old text there and runs the
row's test in the copy with the test runner. The repository itself is never
changed. Each mutant ends with one of these verdicts:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - When
   * - ``KILLED``
     - The test failed on a testbench check, a bound assertion or the
       testbench's cycle watchdog
   * - ``SURVIVED``
     - The test passed
   * - Not decided
     - The build failed, the simulator crashed, the test reached the
       wall-clock limit, the old text was not found exactly once, or the test
       is a known failure

The runner prints one line per mutant and then ``N killed, N survived, N not
decided``. It exits with a non-zero status unless every mutant is killed or
waived.

Mutant results
~~~~~~~~~~~~~~

``make mutants`` was run once on this release with ``JOBS=2`` and took
137 s. Every mutant was decided.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Kind
     - Killed
     - Survived
     - Not decided
   * - Control
     - 13
     - 2 (waived)
     - 0
   * - Data
     - 15
     - 0
     - 0

Eight mutants survived the test first chosen for them. Four were killed by
another test that was already in the lists, and the table names it. Two
show where the suite was thin, and a case was added for each:

* No top-level test used an odd book base, so a base that loses its low bit
  (``m18``) was seen only by the ``ingress`` unit test. The case
  ``base_odd`` now kills it at the top level.
* An epoch count that starts full after reset (``m25``) was seen only by
  the ``snap`` unit test. The case ``snap_clear_after_reset`` checks that a
  CLEAR far inside the epoch limit advances the epoch at once, and kills it.

Both cases pass on the design. Note also that the directory range check
(``m08``) cannot fail at the default size, because a 16-bit locate never
reaches 65,536, so only ``ingress_pnr`` kills it.

Two mutants are waived:

* ``m01`` sets the reset value of the far sweeper's ``clear_dirty_q``. It is
  equivalent, because the register is read only while ``clear_q`` is set and
  is loaded from ``check_dirty_q`` in the first cycle after reset, before
  ``clear_q`` can rise. This was argued from the RTL and not proved with
  eqy or mcy.
* ``m02`` inverts the row compare of the order table's sweep log. It changes
  only where an ADD is placed, because a victim that the sweeper freed goes
  back into the stash as a stale entry that lookups ignore, and free slots of
  other rows are refused, so the ADD goes to the stash. None of the 14 tests
  that were tried, among them the order-table unit tests and the fill tests,
  kills it.

Formal proofs
-------------

Five SymbiYosys proofs at the formal size check what simulation misses most
easily: the level update against a one-at-a-time model, the best bid and ask
search, the level sums against the order table, the conflation unit's order,
loss and publication bound, and the replay order of the park queues. Each
property of these claims is also written as concurrent SVA in a checker that
runs in ``make test``. Only the invariants that help the level update
induction close have no such twin. The guide *Formal proofs*, beside the
proofs, gives every property, its depth, its time budget and its run time.

``make formal`` runs the default tasks of every proof, each within its
budget. It was run in two parts on the RTL of commit ad0881d, with these
results:

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Proof
     - Kind
     - Result
   * - ``level_rmw``
     - Full, k-induction at k=4
     - Pass
   * - ``encoders``
     - Full, every input free
     - Pass
   * - ``no_loss_order``
     - Bounded at depths 9 and 23
     - Pass
   * - ``level_sum``
     - Bounded at depths 18 and 14
     - Pass
   * - ``park_order``
     - Bounded at depth 18
     - Pass

The cover tasks, which show that the properties are not vacuous, were run
on their own. Every cover of the encoders, conflation, level sum and park
order proofs was reached. The cover task of the level update proof was
stopped before it reached any of its covers, so that proof is not yet
shown to be non-vacuous.
