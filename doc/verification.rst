Verification guide
==================

Gairdner-OBE is checked against one transaction-level reference model. The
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
test, because the specification leaves its outcome undefined. In the
``dir_churn`` test the writes run beside the traffic, and the model takes
each one at its write response (see `Directory writes under traffic`_). A
reset of the block resets the model.

TABLE_FULL depends on the hash functions, which the model does not mirror.
The model flags a TABLE_FULL below 85% load as an error and accepts one above
it, treating the ADD as rejected.

The model follows each side's window to predict when a recentering parks a
book (see `Direct-path latency`_) and which views may wait for a late far
pull. Where a level is stored does not change what is published, so the
model needs the window only for those two and for FAR_FULL, which are
handled as below.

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

Every update of a side must carry a later event of that side than the
side's previous update since reset, whether either of them was held or
not, so the view of one event is never accepted twice. The checker orders
events by the order in which their beats were taken, which is the order of
``seq`` modulo 2**32 wherever no gap lies between them, and it fails an
update whose event is the same as, or earlier than, that of the side's
previous update. This holds in every test.

A view of an event taken before a CLEAR belongs to the old book, and the
CLEAR is applied only once no view of its book is held, so every such view
must be published by an update that carries its event or a later event of
its side from before the CLEAR. When a CLEAR is taken, the checker notes the
views of each side of its book that are still due. The first update of that
side that carries an event from after the CLEAR fails the test when one of
them was not sent, and so does the end of the test or a drain that finds one
unsent. The failure prints the views due, the latest of them as expected and
the update seen. Conflation can still fold such a view into the rebuilt
book's update, but only while it waits in the conflation queue. The side then
stays dirty from before the CLEAR is applied, which is at least 12 cycles
before the rebuilt book's state is read, up to the cycle before that update is
offered. The testbench takes an output that offered nothing for 3 cycles in a
row to hold no dirty side, so the check applies when such a run lies in the
10 cycles before the update is offered. With the output always ready this is
nearly every case, and under backpressure it applies once the queue has
drained. The end of the test prints how many CLEARs met views still due, how
many of them had those views sent first, and on how many the check was waived
because conflation may have folded them into the rebuilt book's update.

A held update carries the book state of the moment its pulled levels
arrive. A stale command or a locate change publishes nothing, so when one
of them marks a LIVE book, the model adds a second entry for the latest
event of each side, with the view and header of that event and the new
state. A held update may match either entry, and an update that is not
held must still carry the state of its own event.

A view may wait only when the best level missing from it lies outside the
side's window, in the window that the side holds when the event is applied.
The model does not know which levels the block has cached, so it notes for
every event of a side whether any level of the event's view lies outside that
window. The window is the one that the model follows by the placement, slide
and jump rules (see `Direct-path latency`_):

* The first level of an empty side places the window at its own event, so
  that event is judged against the window it places.
* A slide or jump moves the window only after the event that needs it, so
  that event is judged against the window before the move and the events
  after it against the window after it.
* Where the model keeps several possible windows for a side, a level outside
  any of them counts.

An update under the header of an event that did not publish is accepted only
when one of the events since the side's last matched update had a level of
its view outside its window. In the no-far build, and on a side whose view
levels stay inside its window, no view can therefore be held, whatever far
levels the side holds further out.

The model cannot know the window when a recentering may have run on a later
state than the one that needed it, which makes the windows of the book lost
(see `Direct-path latency`_). This happens when an event needs a recentering
while the latency monitor is not armed, so that the feed does not pause.
Until a lost window settles, every view of its side counts as one that may
wait, and the latency monitor does not check the book. The model also marks
a side once it holds a level outside one of the windows that it may have,
and keeps the mark until the next reset. The mark serves only the order of
both-sides updates (see `Both sides of one event`_) and the counter check.

Where the latency monitor is armed, a late pull is also seen when the
update matches a due publication but skips earlier ones or arrives after
its fixed latency. The monitor excuses such a run of views only as the
specification describes a late pull, as follows:

* the build has the far store,
* the view of the first event of the run has a level outside the side's
  window at that event, as above, so that an empty view never starts a run,
* the update that ends the run arrives no earlier than the fixed latency of
  the event whose header it carries.

The later views of the run need no such level, because the specification
lets the updates of later events of the side wait with the first.

Every excused run is counted, and the testbench then reads
``CNT_PULL_LATE``, which must already count at least the runs excused so
far, because a held view is counted before its update leaves.

Testbench
---------

The top-level testbench is the module ``tb``, which instantiates
``gob_top`` with its default parameters. A second top, ``tb_tob``, sets
``TOPN_LEVELS`` to 1 for the top-of-book build, a third, ``tb_nofar``,
sets ``FAR_LEVELS`` to 0 for the no-far build, and a fourth,
``tb_tob_nofar``, sets both. The testbench passes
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
   * - Recentering timer
     - Times every slide and jump of the far builds against the limits of
       the specification (see `Recentering times`_)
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
first level of a side, a slide of one bucket and a jump each give one
window, because a jump places the window as the first level of an empty
side does (the best bid in bucket 2 and the best ask in bucket 1, clamped
to the range). When any of these windows needs a recentering after an
event, the model tells the feed.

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

The ``above_random`` test also checks updates while the output is ready at
random. A view change is then held to its fixed latency when the output was
ready from 3 cycles before its update is due and every update of an earlier
event had been taken by then, which is the rule of the specification for one
update. In that test the model keeps a side's window while its trigger waits
for an engine, because the window moves only once an engine has parked the
book. The recentering timer reports each claim and release, and a claim makes
the windows of its book lost. A release takes them back when the book took no
beat from shortly before the claim until the release, so that its park queue
is empty and its engine read the state that the model holds. The count of
slides and jumps at that release then picks the window as it does for a paused
feed. A view change of a book that an engine claims while the event is in
flight is not checked, because its event may be parked. An engine that holds a
book for more than 1,200 cycles fails the test at once, since its book would
stay parked.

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
again after it, and the order is then not checked. A held side never holds
the other side of its book, so the order is not checked either when the bid
side was marked as having held a far level at the event (see `Late far
pulls`_). The end of each test prints how many both-sides events had the
order checked.

Counter check
~~~~~~~~~~~~~

At the end of every test the quiescence check compares the last update of
every book side that is not building with the model's final view, and the
counter check compares the following, counting from the last reset:

* the accept counters, ``CNT_UNTRACKED``, ``CNT_SEQ_GAP`` and every
  ``CNT_EXC(r)`` with the model's counts,
* ``CNT_UPD_SENT`` with the updates received, and, while ``CNT_PULL_LATE``
  reads 0, ``CNT_UPD_SENT`` plus ``CNT_UPD_CONFLATED`` as at most the views
  that the model published, because no view is both sent and replaced,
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
  Every move is also timed on its own (see `Recentering times`_),
* ``CNT_PULL_LATE`` as at least the late pulls excused. When every view
  change of the test was checked on the direct path and no event changed a
  book's state, every held view was excused, so the counter is also at most
  the views that the excused pulls held, and it reads 0 when none was
  excused. It must read 0 when no side was marked as holding a far level
  since the reset (see `Late far pulls`_).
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

A cause that meets a book already STALE marks nothing, and the testbench
accepts ``BOOK_CAUSES`` with or without it.
The other stall counters and ``CNT_KICK`` depend on timing and hashing that
the model does not follow.

Recentering times
~~~~~~~~~~~~~~~~~

In the far builds the testbench top times each recentering engine through
hierarchical references into the block. An engine's time starts in the
cycle in which its claim of a book is granted and ends when the park queue
bound by that claim is released. A release in the cycle in which the block
counts a slide or a jump is that move, and a release without either moved
nothing. Every move is checked twice against the limit of its kind, as
below, and the first move past a limit fails the test.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Figure
     - Measured
     - Checked
   * - Claim to release
     - By the testbench, from the claim grant to the release of the queue
     - On every move
   * - Trigger to release
     - By the block, as the time that it takes into ``RC_SLIDE_MAX`` or
       ``RC_JUMP_MAX`` for the move
     - On every move during whose time no trigger waited, that is, with no
       cycle counted in ``CNT_TRIG_WAIT`` from its trigger to its release

The specification limits the time from the trigger only while no trigger
waits. The engine's own time is held to the limits in every run, because the
requirements state them whatever the other books do. At the end of every
test the testbench prints, for slides and for jumps, how many were timed and
the longest of each figure. Beside them it prints the most trigger-wait
cycles counted within the time of one move, from its trigger to its release,
which bounds the wait of that move's own trigger, and ``CNT_TRIG_WAIT``, the
moves left out of the trigger figure and the releases that moved nothing.
These figures count from the start of the test, across a reset under
traffic.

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

``make test`` compiles each build of the lists once and runs its tests on
that binary. A build is a combination of file list, top module, defines
and C files, and the two lists hold 52 of them. The seed and plusargs of a
test are given to the binary at run time, so a compile error fails every
test of its build. A test with ``rinit`` is compiled on its own, because
the random two-state start is an option of the compile. The compiled
binary draws its random numbers differently from a test that is compiled
and run at once with the same seed, so the random tests meet other traffic
in the two modes. The mutant runs compile and run each test at once, as
before. The simulator's commands of both modes are given in ``tools/``.

A test passes when it exits with 0 and its log has a line that begins with
``PASS``. A failing test is excused only by its entry in the known-issues
list (section Tests), which names a text that must occur in the test's first
failure, for example the assertion ``a_view_full`` or the message
``updates is 692, expected 717``. The first failure is the first error
message of the log, taken with the line after it where the simulator gives
the scope of a failed assertion there. A test that stops without such a
message (a time-out or a failed build, for example) has its result line as
its first failure, so no entry excuses it. A failure that does not contain
the named text is counted, and the runner prints the first failure beside it
and keeps it in ``first_failure`` in the test's folder. A ``- test`` line
that names no failure fails the run.

``make coverage`` runs the same two lists in Verilator and measures line,
branch and cover point coverage (see `Coverage`_).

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
     - The same mix on the no-far build at the make pnr size over its 16
       books, the second from a random initial state
   * - ``random_tob_pnr_s64``
     - The same mix on the top-of-book build without the far store at the
       make pnr size (top module ``tb_tob_nofar``)
   * - ``random_formal_s63``
     - The same mix on the no-far build at the formal size over its 4 books,
       from reset
   * - ``random_far_pnr_s61``, ``random_far_pnr_s62``,
       ``random_far_tob_pnr_s64``, ``random_far_formal_s63``
     - The four tests above with the far store built (top modules ``tb`` and
       ``tb_tob``)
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
   * - ``refill_`` tests with seeds 201 to 288
     - 12,000 or 20,000 events at the top of one or two book sides, back to
       back with the output ready and the latency check on (see `Refill
       tests`_), in the default, no-far, top-of-book and make pnr builds
   * - ``csr_meet_s401``, ``csr_meet_pnr_s402``
     - 6,000 valid events at one per cycle, 70% of them on book 0 and the
       rest on book 1, which is marked STALE first, with the output ready
       and the latency check on, at the default and make pnr sizes
       (``+test=csr_meet``). Meanwhile a second process maps book 0 to its
       own locate again, tries to give it a second locate (which must answer
       SLVERR), reads its ``DIR_ENTRY``, ``BOOK_BASE``, ``BOOK_STATE`` and
       ``BOOK_APPLIED``, reads ``CNT_ACC_ADD`` by its two halves and marks
       book 1 again. See `Register accesses under load`_.
   * - ``read_bound_s403``, ``read_bound_nofar_s404``
     - ``DIR_ENTRY`` and ``BOOK_BASE`` accesses beside four replays of 450
       parked ADDs, and in the default build beside 24 jumps, each checked
       against its grant limit (``+test=read_bound``, see `RAM reads beside
       replays`_)
   * - ``read_bound_replace_s405``, ``read_bound_replace_nofar_s406``
     - The same with a third of the parked snapshot beats made REPLACEs of
       earlier snapshot orders (``+parked_replace``)
   * - ``dir_churn_s5101`` to ``dir_churn_s5103``, ``dir_churn_nofar_s5104``,
       ``dir_churn_pnr_s5105``
     - 60,000 events of the random mix with rebuilds over 16 to 40 books,
       while a second process unmaps, maps and moves locates, makes writes
       that must be refused and reads entries back, and bursts of five to
       seven CLEARs make the last of them wait for a park queue
       (``+test=dir_churn``, see `Directory writes under traffic`_), in the
       default and no-far builds and at the make pnr size
   * - ``dir_churn_dense_s7814``, ``dir_churn_epoch_s7501``,
       ``dir_churn_epoch_nofar_s7401``
     - The same mode over 6 or 8 books and 3 or 6 spare books, with a
       register access every 12 cycles on average and bursts and rebuilds on
       14 to 20 beats in a thousand, the last two with every CLEAR sent.
   * - ``checker_probes``
     - Feeds the update checker and the latency monitor, without the block,
       a short view, a late view, a skipped view and a held view under a
       later header, on a window-only side and on a side whose view reaches
       a far level after a removal of the best. Each of them must fail on
       the window-only side, and only the short view on the other. Three
       more probes must fail on both sides: one view sent on time and again
       later, a held view sent twice, and a held update of an event older
       than the side's previous update. Two more must fail only on the
       window-only side: a held view that carries the state of a stale
       command made after its event, and the ask update of a both-sides
       event sent before its bid update. A late view and a held view of
       five window levels above a far level must fail as well.

The case runner finds a case file by the path given, or else under the
repository root named by the ``GOB_ROOT`` environment variable. The watchdog
ends a test after 3,000,000 cycles unless ``+max_cycles=N`` sets another
limit, ``+trace`` prints every beat, update and change of the output ready,
and ``+rc_trace`` prints
every move that the recentering timer checks. ``+rebuild=N`` adds
rebuilds to the random test and to ``rc_random``, with a CLEAR on N beats in
a thousand, and
``+far_replay`` checks a test against the replay with the design's FAR_FULL
drops (see `Far-full drops`_).

Refill tests
~~~~~~~~~~~~

The refill tests (``+test=refill``) aim their traffic at the best levels of
a few book sides, so that the refill of the top-N cache is exercised far
more often than in the random mix. Each book side in use has a region of
three buckets at the bottom of its range (offsets 0 to 191 at the default
size), or half of it when both sides of a book are used (bids below 96, asks
from 96). The first ADD of a side places its window at the book's base, and
a level at the worst end of the region is never removed, so every level lies
in its window and nothing recenters. No view then has a level outside its
window, and every view change must leave on the direct path at its fixed
latency.

Levels lie on a lattice of ``+spacing=`` ticks (1 for a dense side, 16 or 17
for one level per level row). A side holds at most 40 levels, or its whole
lattice when that is smaller, and is refilled by ADDs when it falls to a
third of that. The events come in bursts of one to eight beats on one
side, or alternating between sides, of three kinds:

* removals of the best by DELETE, EXECUTE, CANCEL or a REPLACE to behind the
  cache tail, with an ADD ahead of or behind the tail among them,
* ADDs near the best, most of them new levels among the best eight, some
  just behind the tail, and some second orders on a cached level,
* REPLACEs that move an order from the best eight to behind the tail or
  back.

``+books=`` and ``+sides=`` (1 or 2) choose the sides, with the bid side on
even books and the ask side on odd books when ``+sides=1``. The end of the
test prints how many removals, adds ahead of and behind the tail and moves it
sent.

``+shape=add_drain`` and ``+shape=replace_drain`` replace the mixed bursts
with pairs of bursts on one side. The first burst fills the top of the side
with two to eight ADDs ahead of the cache tail (``add_drain``) or REPLACEs
across the tail (``replace_drain``), and three to eight removals of the best
follow it back to back. After a drain that follows REPLACEs, one or two ADDs
ahead of the tail come right behind it half of the time. These are the
shapes of ``refill_add_burst_drain`` and ``refill_replace_then_drain``. The
tests below run them and the sparse lattices at more seeds, with
``+latency_check``. At the make pnr size a region holds only 48 ticks, so
lattices of 3 and 5 ticks stand in for the one level per row of the other
sizes.

``+shape=chain`` sends bursts of four to eight beats on one side in one of
four patterns, each equally likely:

* an ADD of a new level between the third and fourth best, which pushes the
  eighth out of a full cache, and four removals of the best right behind it,
* an ADD of a new ninth level, just past the tail of a full cache, and four
  removals of the best,
* two removals of the best, followed by two ADDs of new eighth or ninth
  levels,
* a mix of removals of the best, new eighth or ninth levels, ADDs that push
  the eighth out, REPLACEs across the best (a deeper order to a new best, or
  the best order to a place among the next eight levels) and partial
  EXECUTEs on the best eight.

A side with fewer than nine levels, which cannot hold a full cache and a
ninth level, gets a burst of two to six ADDs instead half of the time. The
chain shape leaves at least two lattice points free, so on a sparse lattice
a side holds at most ten levels. The end of the test prints how many ADDs
pushed the eighth level out, how many made a new eighth or ninth level, and
how many REPLACEs across the best and partial EXECUTEs were sent.

``+shape=alternate`` sends runs of 16 to 48 beats on one side that cycle
through a DELETE of the best, a new level just behind the tail of a full
cache (rank 8 or 9, or else the worst free point behind the five published
levels) and a REPLACE across the best as in the chain shape. On a lattice of
fewer than 40 points the side is kept within two levels of full, so that free
points lie behind the tail, unless ``+floor=N`` sets the fewest levels.
``+ready_turn=N`` switches the output between ready and random backpressure
every N beats, with the duty set by ``+ready_low=`` (50% unless set). Each ready turn starts once the output has
drained, and the latency monitor then checks every view change on the direct
path, excusing only late far pulls. The end of the test prints the DELETEs,
the new levels behind a full cache and behind the fifth level, the REPLACEs
and the turns of backpressure.

``+shape=run`` sends runs of 6 to 12 removals of the best on one side. Before
a run the side is filled by ADDs at free points among its best twelve, or by
second and third orders on levels past the seventh, until eight to twelve
levels lie behind the best, as far as the lattice and the ceiling allow.
Between two removals the run puts, with the chance set by ``+mix=`` (60%
unless set), one of these:

* a DELETE or full CANCEL of one order of the eighth or ninth level, which
  keeps other orders,
* an ADD of a new ninth level, or of a new eighth level that pushes the
  eighth out,
* an ADD of one more order on the ninth to eleventh level,
* a partial EXECUTE or CANCEL at the best, the eighth, the ninth or any of
  the best ten levels,
* a REPLACE across the best as in the chain shape, or of a best order to a
  new level or an existing level behind the eighth,
* a DELETE at the best, the eighth or the ninth level and an ADD at the same
  tick on the next beat.

A removal takes one order off the best, so a best level with several orders
loses one of them and stays. ``+weave=P`` puts one or two beats of other
lanes (the other side of the book with ``+sides=2``, or another book) between
two slots of the run in P% of the gaps. The side's floor is three levels
unless ``+floor=`` sets it, and ``+ceiling=N`` caps its levels. A region of
three buckets holds only 12 points at spacing 16, so a sparse side of the
default build holds at most 10 levels and rarely has a ninth level during a
run. In the no-far build, where no window moves, ``+region=N`` gives each
lane N ticks up to the whole window, so that a sparse side holds 14 levels.
The end of the test prints the runs and how many of each mix were sent.

``+far_tail=N`` (default build, ``+sides=1``) adds N far levels to every
side, which no event touches. Bid sides then use the top three buckets of
the range (offsets 16,192 to 16,383 at the default size), where the window
cannot slide up, with the far bids three ticks apart from half a bucket
below the window. Ask sides keep the bottom of the range, with the far asks
as far above their window. Every view of window levels must still leave at
its fixed latency. Only a side that has drained to four window levels or
fewer shows a far level, and only then may its view wait for a late far
pull. Before a chain burst, a side with far levels and six window levels or
fewer is refilled seven times in eight, so that such views stay rare.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Tests
     - Build and size
     - Traffic
   * - ``refill_sparse16_s221``, ``refill_sparse16_s222``
     - Default
     - Mixed, spacing 16
   * - ``refill_sparse17_s223``, ``refill_sparse17_s224``
     - Default
     - Mixed, spacing 17
   * - ``refill_add_drain_sparse16_s225``, ``refill_add_drain_sparse17_s226``
     - Default
     - ``add_drain``, spacing 16 and 17
   * - ``refill_replace_drain_sparse16_s227``,
       ``refill_replace_drain_sparse17_s228``
     - Default
     - ``replace_drain``, spacing 16 and 17
   * - ``refill_add_drain_s229``, ``refill_replace_drain_s230``
     - Default
     - Dense, both sides for ``add_drain``
   * - ``refill_nofar_sparse16_s231``, ``refill_nofar_sparse17_s232``
     - No-far
     - Mixed, spacing 16 and 17
   * - ``refill_nofar_add_drain_sparse16_s233``
     - No-far
     - ``add_drain``, spacing 16
   * - ``refill_nofar_replace_drain_sparse17_s234``,
       ``refill_nofar_replace_drain_sparse16_s235``
     - No-far
     - ``replace_drain``, spacing 17 and 16
   * - ``refill_pnr_sparse3_s236``
     - Default, make pnr size
     - Mixed, spacing 3
   * - ``refill_pnr_add_drain_sparse3_s237``
     - Default, make pnr size
     - ``add_drain``, spacing 3
   * - ``refill_pnr_replace_drain_sparse3_s238``,
       ``refill_pnr_replace_drain_sparse5_s239``
     - Default, make pnr size
     - ``replace_drain``, spacing 3 and 5
   * - ``refill_nofar_pnr_add_drain_sparse3_s240``,
       ``refill_nofar_pnr_replace_drain_sparse3_s241``
     - No-far, make pnr size
     - ``add_drain`` and ``replace_drain``, spacing 3
   * - ``refill_chain_dense_s251``, ``refill_chain_sparse16_s252``,
       ``refill_chain_sparse17_s253``
     - Default
     - ``chain``, dense and spacing 16 and 17
   * - ``refill_chain_far_sparse16_s254``, ``refill_chain_far_sparse17_s255``,
       ``refill_chain_far_dense_s256``
     - Default
     - ``chain`` with six far levels per side, spacing 16, 17 and dense
   * - ``refill_chain_nofar_dense_s257``, ``refill_chain_nofar_sparse16_s258``,
       ``refill_chain_nofar_sparse17_s259``
     - No-far
     - ``chain``, dense on both sides of each book, spacing 16 and 17
   * - ``refill_chain_tob_dense_s260``, ``refill_chain_tob_sparse16_s261``
     - Top of book
     - ``chain``, dense on both sides of each book, spacing 16
   * - ``refill_chain_pnr_sparse3_s262``, ``refill_chain_pnr_far_sparse3_s263``,
       ``refill_chain_pnr_dense_s264``
     - Default, make pnr size
     - ``chain``, spacing 3 without and with four far levels per side, dense
   * - ``refill_chain_nofar_pnr_sparse3_s265``
     - No-far, make pnr size
     - ``chain``, spacing 3
   * - ``refill_chain_one_side_s266``, ``refill_chain_one_side_sparse17_s267``
     - Default
     - ``chain`` on a single side, so that every beat goes to it, dense and
       spacing 17
   * - ``refill_alternate_dense_s281``, ``refill_alternate_sparse16_s282``
     - Default
     - ``alternate``, dense and spacing 16, backpressure every other 1,500
       beats
   * - ``refill_alternate_far_sparse17_s283``
     - Default
     - ``alternate``, spacing 17 with six far levels per side
   * - ``refill_alternate_one_side_s284``
     - Default
     - ``alternate`` on a single dense side, with the output ready 30% of
       the time every other 1,000 beats
   * - ``refill_alternate_pnr_dense_s285``, ``refill_alternate_pnr_sparse3_s286``
     - Default, make pnr size
     - ``alternate``, dense and spacing 3
   * - ``refill_alternate_pnr_far_sparse3_s287``
     - Default, make pnr size
     - ``alternate``, spacing 3 with four far levels per side
   * - ``refill_alternate_far_drain_sparse17_s288``
     - Default
     - ``alternate``, spacing 17 with six far levels per side and
       ``+floor=4``, so that views reach the far levels
   * - ``refill_run_dense_s301``, ``refill_run_sparse16_s302``,
       ``refill_run_sparse17_s303``
     - Default
     - ``run``, dense and spacing 16 and 17
   * - ``refill_run_weave_dense_s304``, ``refill_run_weave_sparse16_s305``
     - Default
     - ``run`` with beats of other lanes in 40% of the gaps, on both sides
       of two dense books and on three sparse books
   * - ``refill_run_far_sparse16_s306``, ``refill_run_far_dense_s307``
     - Default
     - ``run`` with six far levels per side, spacing 16 and dense with at
       most 14 levels, so that runs reach the far levels
   * - ``refill_run_nofar_dense_s308``, ``refill_run_nofar_sparse16_s309``,
       ``refill_run_nofar_weave_s310``
     - No-far
     - ``run`` over the whole window, dense with beats of the other book,
       spacing 16 with at most 12 levels, and both sides of each book with
       beats of other lanes in half of the gaps
   * - ``refill_run_tob_dense_s311``, ``refill_run_tob_sparse16_s312``
     - Top of book
     - ``run``, dense on both sides with beats of other lanes, and spacing 16
   * - ``refill_run_pnr_dense_s313``, ``refill_run_pnr_sparse3_s314``,
       ``refill_run_pnr_far_sparse3_s315``
     - Default, make pnr size
     - ``run``, dense, spacing 3 with beats of other lanes, and spacing 3
       with four far levels per side
   * - ``refill_run_nofar_pnr_sparse3_s316``, ``refill_run_nofar_pnr_dense_s317``
     - No-far, make pnr size
     - ``run`` over the whole window, spacing 3 with beats of other lanes,
       and dense with at most 16 levels
   * - ``refill_run_one_side_sparse16_s318``, ``refill_run_one_side_dense_s319``
     - Default
     - ``run`` on a single side, spacing 16 and dense with at most 14 levels
   * - ``refill_run_tob_pnr_sparse3_s320``
     - Top of book, make pnr size
     - ``run``, spacing 3 with beats of other lanes
   * - ``refill_run_tob_nofar_sparse16_s321``
     - Top of book without the far store
     - ``run`` over the whole window, spacing 16 with at most 12 levels

The ``refill_`` cases under `Cases by topic`_ run with ``+latency_check``.
Those that hold no far level keep their prices between offsets 0 and 191 in
the same way, and each also runs in the no-far build under a test name that
ends in ``_nofar``. The cases whose names end in ``_far_tail``, and
``refill_after_slide``, run only in the default build. Their books
have a base of -1,024, so that each window lies 1,024 ticks above the base
and far levels fit beyond it, while the prices keep the level rows of the
other cases. ``case_refill_dense_chain`` runs without the latency check, so
the same case also runs with it (``case_refill_dense_chain_latency``), in
the no-far build and on the top-of-book build. ``rc_dense_drain`` runs in the no-far
build too (``case_rc_dense_drain_nofar``).
The ``refill_run_`` cases run in the default, no-far and top-of-book builds
(test names ending in ``_nofar`` and ``_tob``), except ``refill_run_far_pull``
and ``refill_run_far_merge``, which run in the default and top-of-book builds.
The two make pnr size cases keep their prices in the 64-tick window of that
size and run as
``case_refill_run_pnr``, ``case_refill_run_nofar_pnr`` and
``case_refill_run_far_pull_pnr``, and both also on the top-of-book build
(``case_refill_run_tob_pnr``, ``case_refill_run_far_pull_tob_pnr``).
``refill_run_same_tick`` and ``refill_run_uncached`` also run on the
top-of-book build without the far store (``_tob_nofar``).

The ``refill_gap_`` cases aim at the open cases of the refill prediction
that the design guide lists (section Completeness). Each book of a case
takes one shape on one side with its beats back to back, and the side is
then drained one level at a time to three levels, except in the two cases
whose names end in ``_short``, which end at their short view. A level that
the cache missed during the shape, and that no later slot finds, then shows
as a short view once the side holds five levels, although the views right
after the shape still have three cached levels in hand.

A far level above a window makes its side jump, and the events of the book
that follow it by more than a few slots are parked. The cases with such
levels therefore first jump two other books, each with 60 window bids
and 40 far bids below them, so that both recentering engines are busy for
about 300 cycles. The jump trigger of the book under test then waits for an
engine, and its shape and its drain pass unparked, which
``expect_counter_at_least TRIG_WAIT 1`` confirms. These cases run in the
default build only and without ``+latency_check``, because the feed would
otherwise pause after every event that needs a recentering. The model still
checks every update, and the side checker still asserts ``a_view_full`` and
``a_short_pulls``. The other three cases keep every level in the window and
run in the default and no-far builds with ``+latency_check``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Shape
   * - ``refill_gap_partial_chain``
     - One order of two removed at the first uncached window level that the
       chain points at, after none to three removals of the best and ahead of
       three to six more, at spacings of 1, 4 and 16 ticks on both sides
   * - ``refill_gap_same_tick``
     - A DELETE and an ADD on one tick of a level that keeps an order, in
       either order, at the best, the fourth and the seventh to ninth levels,
       two or three such pairs in a row, ahead of three to five removals of
       the best
   * - ``refill_gap_behind_writer``
     - One order removed at one to three cached levels and a removal of the
       best, then two or three rounds of three to five events of the other
       side and a removal of the best, so that each removal runs five or six
       slots behind the last writer of its side, at spacings of 4, 16 and 17
   * - ``refill_gap_far_orders``
     - Two to four orders added in a row to an existing far level above the
       window, one of one to nine such levels, or to a new one, ahead of four
       to seven removals of the best or of the best window level
   * - ``refill_gap_pushed_rows``
     - Five to seven cached far levels above the window, which leave one to
       three window levels in the cache, then three or four new window levels
       or far levels above the window that push window levels out, then five
       or six removals of the best
   * - ``refill_gap_far_orders_short``
     - Four cached far bids above the window and twelve window bids 16 ticks
       apart, one order added to each of the three far levels nearest the
       window, then six DELETEs of the best window level, with no drain
   * - ``refill_gap_far_replace_short``
     - The same side, with three REPLACEs that move the best window bids onto
       the three far levels nearest the window, then five DELETEs of the best
       window level, with no drain

All ten lines pass on this release. On the RTL before the refill prediction
compared an ADD with the cached levels of its row,
``case_refill_gap_far_orders_short`` and ``case_refill_gap_far_replace_short``
failed, with the last DELETE publishing four levels at its fixed latency, and
the other eight passed.

The same shapes were also swept by a script kept outside the project, in the
default build, on both sides, at spacings of 1 to 17 ticks, with up to five
added orders, partial removals or pushes and three to eight removals, in
about 10,000 shapes and 640 random bursts that mix them. The window-only
shapes of ``refill_gap_partial_chain`` and ``refill_gap_same_tick`` also ran
in the no-far build with ``+latency_check``. On the RTL before that compare,
only shapes of the kind of ``refill_gap_far_orders_short`` failed: one order added to each of two to
four far levels above the window, by ADD or by REPLACE, ahead of or among
five or more removals of window levels 16 or 17 ticks apart. Several orders
added to one far level, and one order removed from each of several far
levels, passed in every shape tried.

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
   * - ``dir_now LOCATE BOOK``, ``undir_now LOCATE``
     - The same writes, made as soon as every beat before them has been
       taken, so that they meet those beats in flight or parked. The model
       takes the write after those beats.
   * - ``expect_write_within N``
     - The last register write was answered at most N cycles after its
       address and data were both taken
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
   * - ``expect_book_register BOOK NAME VALUE``
     - After the pipeline drains, the book register NAME (``BOOK_STATE`` or
       ``BOOK_APPLIED``, for example) of the book reads VALUE
   * - ``watch_clear LOCATE INTERVAL LIMIT``
     - Sends a CLEAR of the locate and polls its book every INTERVAL cycles
       in the background, 0 meaning as fast as the register port allows, until
       the CLEAR is applied (see `Watched CLEARs`_). The watch fails if the
       CLEAR is not applied within LIMIT cycles of its beat.
   * - ``watch_wait LOCATE``
     - Waits until the watch of the locate's book has seen its CLEAR applied
   * - ``expect_watch_pending LOCATE``
     - The CLEAR watched on the locate's book is not yet applied
   * - ``drain_exceptions``
     - Pops every queued exception, so that a long case does not overflow
       the queue
   * - ``flush_exceptions N``
     - Waits N cycles, without draining the pipeline, and writes
       ``EXCQ_FLUSH`` while the beats before it flow (see `Flush under
       traffic`_)

The model checks every case throughout. The ``expect_`` lines add exact
counts where the model alone would not catch a fault, such as an update that
is sent twice or never. At the end of a case the testbench quiesces, checks
the last update of every book side against its final view, and drains the
exception queue against the model's entries.

Flush under traffic
~~~~~~~~~~~~~~~~~~~

The specification lets ``EXCQ_FLUSH`` act in any one cycle from the write
handshake to ``s_axil_bvalid`` and keeps an entry queued in that cycle. It
also states when an entry is queued: 6 cycles after its beat is taken for a
reject, and 12 for LEVEL_OVERFLOW and FAR_FULL (13 for a REPLACE). The
testbench records the cycle in which every beat is taken, and
``flush_exceptions`` records the cycles of the write handshake and of the
response. The exception check then treats the model's entries as follows:

* an entry queued before the handshake must be gone,
* an entry queued after the response must still be in the queue,
* an entry queued between the two may be either, but once the queue has been
  drained, no entry that the flush removed may have been queued later than
  one that it kept.

The queue cycle of an event of a parked book is not known, so a flush must
not meet such events. ``expect_exc_count`` does not count flushed entries, so
a case that flushes does not use it.

Every case maps its locates and sets its bases at the top. The cases are
written for the default size with five published levels. Books are numbered
below 16 and locates below 256, except where a case tests the last locate,
and prices stay inside the 256-tick window except where a case tests
PRICE_RANGE or the far store. A case that runs only at the make pnr or the
formal size keeps to the books and locates of that size. In the top-of-book
build the model still checks every update, but the ``expect_updates`` lines
no longer hold.

Watched CLEARs
~~~~~~~~~~~~~~

A CLEAR is applied in one step, in which its book becomes BUILDING, its stale
flag clears, its epoch advances and ``BOOK_APPLIED`` counts it (interface
specification, sections Rebuild and Book counters). Until then the book keeps
its values from before the CLEAR, also while a CLEAR beyond the epoch limit
waits for the pass boundary. The
model applies a CLEAR when it is taken, so a case does not compare
``BOOK_STATE`` with the model while a CLEAR may wait. ``watch_clear`` instead
takes the old values from the model before the CLEAR and the new ones right
after it, and each poll reads ``BOOK_APPLIED`` and then ``BOOK_STATE``. A
book's count is never updated before its state, so every poll must read the
old count and state, or the new ones, except for one poll that meets the
change and reads the old count beside the new state. Once a poll has seen a
new value, no later poll may read an old one. Polls of two books take turns
on ``BOOK_SEL``, so a case runs no other command that selects a book while a
watch polls.

The cases ``epoch_clear_limit``, ``epoch_clear_within`` and
``epoch_clear_two_books`` watch their CLEARs this way in the default and the
no-far builds (lines ending in ``_nofar``).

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
   * - ``gap_clear_wait``, ``gap_clear_wait_count``, ``gap_clear_free``
     - A gap on the fifth of five CLEARs on consecutive beats, which waits for
       a park queue, with and without updates behind it, and on the fourth,
       which finds a free queue
   * - ``gap_issue_waits``
     - Gaps on the beat behind a REPLACE, on an untracked beat behind a
       waiting CLEAR, on events parked behind their book's CLEAR and on a
       beat between replays
   * - ``gap_park_full``
     - A gap on the beat held back by a full park queue, at the make pnr
       size
   * - ``dir_remap``, ``dir_two_locates``
     - Directory entries moved between events, and a second locate of a
       book refused
   * - ``dir_locate_change``
     - A book moved to a new locate with live orders and while building,
       each marked STALE until a rebuild, and a book mapped to its last
       locate again
   * - ``park_dir_remap``, ``park_dir_unmap``, ``park_dir_unmap_back``
     - Six snapshot ADDs parked behind a CLEAR while the entry of their
       locate is written 0 to 60 cycles after the last of them: mapped to a
       book never mapped before, made invalid, or made invalid and mapped
       back to the same book. The ADDs must be applied to the book that they
       were taken for, an ADD taken after the write to the new entry's book,
       and the first two forms end with the book mapped to a new locate and a
       LIVE that ends in STALE. Each also runs in the no-far build
       (``_nofar``).
   * - ``park_dir_wait_unmap``, ``park_dir_wait_remap``,
       ``park_dir_wait_unmap_back``, ``park_dir_wait_other``
     - The CLEARs of four books, 60 snapshot ADDs for each of them and the
       CLEAR of a fifth book on consecutive beats, so that the last CLEAR
       finds every park queue bound and waits. About 7 cycles into the wait
       the entry of its locate is made invalid, mapped to a book never mapped
       before, or made invalid and mapped back, or another locate is mapped
       to a new book. The CLEAR must use the old entry, so the fifth book
       ends BUILDING at epoch 1 and a book newly mapped to its locate is
       untouched. The write of the other locate must be answered within 32
       cycles and take effect. ``CNT_STALL_CLEAR_WAIT`` of at least 60 shows
       that the wait outlasted every write. Each also runs in the no-far
       build (``_nofar``).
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
   * - ``refill_dense_ask``
     - The same on the ask side: asks at every tick from 112 to 191, five
       back-to-back EXECUTEs of the best, and the same after seven ADDs to
       level 185, twelve ask slots in a row, then both books drained from the
       best
   * - ``refill_sparse_rows``
     - Sides with one level every 16 and every 17 ticks, so that no two
       levels share a level row, with five and eight back-to-back removals
       of the best, thirty-two removals over four sides in turn, and new
       levels between the lattice points
   * - ``refill_removal_runs``
     - Runs of one to eight removals of the best on a dense and a sparse
       side, each with a second order at the fourth level, a new best, a
       second order at the tenth level and a new level behind the tail among
       the removals, first with a pause after each run and then back to back
   * - ``refill_added_orders``
     - A bid side with one level every 16 ticks and a full cache, where
       three second orders at the seventh level, three DELETEs of the best,
       a fourth order there and two more DELETEs run back to back, so that
       the fifth DELETE needs the tenth level. It has passed since the
       refill prediction counts an added order as a new level only when its
       tick was empty
   * - ``refill_replace_behind``
     - REPLACEs that move the best, the second, the fifth and the eighth level
       behind the cache tail, the ninth to the best, and an ask best behind
       the tail and back eight times in a row
   * - ``refill_two_sides``
     - Removals of the best alternating between the bid and ask sides of one
       book, and between the bid sides of a dense and a sparse book
   * - ``refill_cached_removals``
     - Five back-to-back removals of the second level and of the eighth,
       removals of the best each followed by a partial EXECUTE of the new
       best, removals of the best, fifth and third levels among partial
       CANCELs, and REPLACEs at the same price between removals, on a dense
       bid side and a sparse ask side
   * - ``refill_replace_then_drain``
     - A sparse ask side with five back-to-back REPLACEs across the cache tail,
       then six removals of the best and two ADDs right behind them
   * - ``refill_sparse_seven_removals``
     - A bid side with one level every 17 ticks, where a REPLACE moves a deep
       order to a new best and a CANCEL removes it, a REPLACE moves the best
       behind the tail, and five removals of the best follow, all back to
       back, so that the fifth view needs the level that the REPLACE wrote
   * - ``refill_add_burst_drain``
     - A sparse side filled by seven back-to-back ADDs ahead of the cache tail,
       two of them second orders on cached levels, with six removals of the
       best right behind them
   * - ``refill_pushed_tail``
     - A bid and an ask side with a full cache and more levels behind it,
       the eighth and ninth in different level rows. An ADD between the third
       and fourth levels pushes the eighth out, and four back-to-back DELETEs
       of the best then need it in the view, followed by four more.
   * - ``refill_past_tail``
     - The same sides with a new ninth level made just past the tail of the
       full cache, in a row of its own, and four back-to-back DELETEs of the
       best that need it as the fifth level, then four more
   * - ``refill_two_behind``
     - Two DELETEs of the best followed on the next beats by two ADDs of new
       levels behind the cache tail, and three more DELETEs that need both,
       twice on each side
   * - ``refill_replace_cross``
     - Sides with one level in each level row, eight cached and four behind
       the tail. Eight REPLACEs on consecutive slots move a deeper order to a
       new best or the best order behind the tail, and four DELETEs of the
       best follow at once.
   * - ``refill_new_levels_run``
     - Three ADDs on consecutive slots create new levels between the eighth
       and ninth of a full cache, each in a level row of its own, and five
       DELETEs of the best then need two of them. On the ask side each ADD is
       followed by a DELETE.
   * - ``refill_pushed_tail_far_tail``, ``refill_past_tail_far_tail``,
       ``refill_two_behind_far_tail``, ``refill_replace_cross_far_tail``,
       ``refill_new_levels_run_far_tail``
     - The five cases above on books whose window lies 1,024 ticks above the
       base, with three far levels beyond each window that never reach the
       view, so that every update must still leave at its fixed latency
   * - ``refill_after_slide``
     - A bid and an ask side with five window levels and far levels in the
       bucket just beyond the window. Two DELETEs of the best slide the
       window one bucket, and DELETEs of the best on back-to-back beats then
       need the levels that the slide moved into the window, whose views
       must leave at their fixed latency.
   * - ``refill_dense_far_tail``
     - Bids at every tick from 143 down to 64 above three far bids. Five
       back-to-back EXECUTEs empty the best, and in a second book seven ADDs
       to level 70 go first, twelve bid slots in a row. The first book is
       then deleted from the best until its window empties, where the views
       that show a far bid may wait.
   * - ``refill_run_sparse``
     - An ask side with a level every 16 ticks from 0 to 240 and a bid side
       every 16 ticks from 191 down to 15, one level per level row. Runs of 6,
       9 and 11 removals of the best on the asks and 6 and 11 on the bids, each
       back to back, then eight removals on each side in turn.
   * - ``refill_run_dense``
     - Runs of 6, 9 and 12 removals on asks at every tick from 8 to 27, whose
       cache ends at a row edge, 6 and 12 on bids from 150 down to 131, whose
       cache crosses one, and 10 on asks every second tick from 4 to 42
   * - ``refill_run_stays``
     - Removals of the best with a DELETE or CANCEL of one order of the ninth,
       the eighth or the best level between them, each level keeping others,
       on a sparse and a dense ask side and a sparse bid side
   * - ``refill_run_tail_adds``
     - Removals of the best with new ninth levels, new eighth levels that push
       the eighth out and more orders on the ninth to eleventh levels between
       them, and two removals followed by two new ninth levels
   * - ``refill_run_partials``
     - Removals of the best with partial EXECUTEs and CANCELs at the best, the
       eighth and the ninth levels, a REPLACE of the sixth level to a new best,
       REPLACEs of the best to behind the ninth level (to a new level, or onto
       the tenth where none is free) and of the best to a new level between the
       third and fourth
   * - ``refill_run_same_tick``
     - Removals of the best with a DELETE and an ADD at the same tick on
       consecutive beats, where the DELETE empties the level or leaves it, at
       the best, the eighth and the ninth levels, and a DELETE, ADD and DELETE
       in a row on the best tick
   * - ``refill_run_uncached``
     - Removals of the best with DELETEs, CANCELs and EXECUTEs that empty the
       ninth, tenth and eighth levels between them, a DELETE of the ninth
       level right before four removals, and REPLACEs of the ninth level to
       a new best and of another to behind the last level
   * - ``refill_run_interleave``
     - Removals of the best asks of a book with one bid event of the same
       book, or one or two events of another book, between each two of them,
       among them the mixes of the cases above
   * - ``refill_run_far_pull``
     - Books whose window lies 1,024 ticks above the base, with eight window
       levels and six (dense bids twelve) far levels on each of three sides.
       Runs of removals with partial reductions, new window levels and a
       same-tick pair among them drain each side toward its last window level,
       once with a new window level behind the last one and a far level ahead
       of the other far levels added while the pull may still run. Only views
       whose first missing level is far may wait.
   * - ``refill_run_far_merge``
     - A bid side with eight window levels above twelve far levels, where
       five removals of the best start the far pull and 240 more events of
       the side follow back to back (new window levels, partial EXECUTEs and
       CANCELs, removals of the best and same-tick pairs), so that the pull
       merges inside the stream
   * - ``refill_run_pnr``, ``refill_run_far_pull_pnr``
     - The removal-run mixes on the 64-tick window of the make pnr size, asks
       every 4 ticks, dense asks and bids every 3 ticks, with events of other
       books between the slots, and a bid side with eight window levels every
       3 ticks above eight far bids drained toward its last window level
   * - ``va_far_pull_after_empty``
     - Five window bids and twelve far bids deleted back to back, every other
       one first, so that the side empties while a far pull of it is in
       flight. The empty view must leave once. It also runs at the make pnr
       size (``case_va_far_pull_after_empty_pnr``).
   * - ``va_jump_other_side``
     - An ask ADD far below the ask window jumps that window while the bid
       side, which held a far level before it emptied, has one level. No bid
       update may follow without a bid event, also with the output ready
       half of the time.
   * - ``va_held_other_side_add``
     - Two books, each with one side that waits for a far pull after four
       deletes from the best leave four window levels (the bids of book 0
       and the asks of book 1). An ADD of the other side follows 0 to 200
       cycles after the held view, and after the merge both sides get eight
       events back to back, two of which change no view. Every update count is
       exact. Six more rounds per book send the other side's events right
       behind the held view and around its merge.
   * - ``va_clear_pull_pending``
     - Rounds in which four deletes post the far pull of 7933 and 7927 and a
       CLEAR follows 0 to 200 cycles later. The rebuild adds 7927 with a new
       quantity and nothing at 7933, and after the LIVE, ADDs, an EXECUTE, a
       CANCEL and DELETEs reach both prices, so that a level from before the
       CLEAR that came back after the LIVE would show. The view held when
       the CLEAR is taken must leave before the LIVE's update. It also runs with the latency check
       (``case_va_clear_pull_pending_latency``).
   * - ``va_clear_pull_slide``
     - The same rounds with three more deletes, which leave the best in
       bucket 0 and slide the window down over both pulled prices. The CLEAR
       follows the slide's trigger after 0 to 300 cycles, so that it is
       parked behind the slide or meets the pull posted again at the release.
   * - ``va_clear_pull_jump``
     - The same rounds with four more deletes, which empty the window so
       that it jumps to 7933, and the CLEAR 0 to 400 cycles after the jump's
       trigger
   * - ``va_refill_replace_past_tail``
     - A sparse bid side with eight cached levels and a ninth. On
       back-to-back slots a REPLACE moves a cached order to a new level
       between the tail and the ninth level, an ADD joins a cached level and
       three removals of the best follow, so that the last view needs the
       level that the REPLACE made. It runs in the default and no-far builds.
   * - ``va_excq_flush_traffic``
     - 17 rounds of 20 back-to-back events that each queue an entry
       (UNKNOWN_ID, DUPLICATE_ADD, BAD_TYPE, and LEVEL_OVERFLOW on a
       saturated ask level), with ``flush_exceptions`` after 0 to 32 cycles,
       then a drain, and one more round after the traffic has stopped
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
   * - ``epoch_clear_limit``
     - Ten ADDs and 15 rebuilds of one book on back-to-back beats, after which
       the book reads LIVE with epoch 15 and 85 events applied. A sixteenth
       CLEAR is watched every 20 cycles for up to 25,000 cycles, two pass
       boundaries at the default size, and a rebuild then ends LIVE with epoch 0.
   * - ``epoch_clear_within``
     - A CLEAR of a STALE book and a CLEAR of a rebuild whose stale flag is
       set, each within the epoch limit and watched from its beat on, and a
       rebuild that ends LIVE
   * - ``epoch_clear_two_books``
     - A sixteenth CLEAR of one book watched while a second book is cleared
       within the limit, rebuilt and published, with the first CLEAR still
       waiting afterwards. A pass takes about 8,200 cycles, so the first
       CLEAR waits at least 6,000 cycles after the rebuilds of its book.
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
   * - ``probe_clear_meets_slide``
     - 13 slides of one book, each followed 0 to 12 cycles later by a CLEAR,
       a snapshot and a LIVE of the same book, three CLEARs followed at once by
       snapshot ADDs that slide the new window, and five jumps each followed
       0 to 9 cycles later by a CLEAR
   * - ``probe_clear_park_full``, ``probe_clear_park_full_pnr``
     - Two jumps at once, then more CANCELs of the first book than its park
       queue holds (1,000 at the default size, 90 at the make pnr size), so
       that the book's CLEAR, its snapshot and its LIVE arrive while the queue
       is full. ``STALL_PARK_FULL`` must have moved.
   * - ``probe_clear_fourth_queue``
     - Two jumps and a CLEAR hold three park queues when a fourth book's CLEAR
       arrives, which must take the last queue with ``STALL_CLEAR_WAIT`` and
       ``TRIG_WAIT`` at 0. Two more jumps and four CLEARs then make two of the
       CLEARs wait, each with a snapshot behind it.
   * - ``probe_replace_at_release``
     - 50 slides, each followed by a REPLACE 120 to 414 cycles after the
       trigger in steps of 6, so that some REPLACE meets the release of the
       book and the replay of its queue, every third one out of range. Then
       40 CLEARs of another book, each followed 0 to 39 cycles later by a
       REPLACE of a snapshot order.
   * - ``probe_replace_at_jump``
     - 24 jumps up, each started by an ADD above the bid window and followed
       0 to 23 cycles later by a REPLACE, so that a claim falls between its
       two slots, with every third REPLACE out of range
   * - ``probe_stash_clear_pnr``
     - At the make pnr size with ``+far_replay``, 870 back-to-back ADDs over
       16 books and 200 more past the stash, then CLEARs of eight books on
       consecutive beats and 300 snapshot ADDs at once, which must find the
       stale entries free below 85% load. The other eight books are cleared
       and refilled in the same way while the sweeper frees the first ones.
   * - ``probe_hold_recenter_clear``
     - The output held for 10,000 cycles while one book jumps, one slides and
       one is cleared and rebuilt, then released. The first held change is
       on a side that changes once, so it is the beat left on the port, and
       the case counts exactly one update for every other dirty side. A
       second hold covers a jump back up and a CLEAR right after a change of
       the cleared book.
   * - ``probe_reset_clear_wait``, ``probe_reset_clear_wait_pnr``
     - Reset right after a third CLEAR is taken behind two jumps and two
       CLEARs, which bind every park queue, with parked events and a REPLACE
       among them. After the walk, a jump and three CLEARs must run with
       ``STALL_CLEAR_WAIT`` and ``TRIG_WAIT`` at 0. A second reset falls in a
       slide with the output held.
   * - ``probe_gap_clear``
     - Sequence gaps on a CLEAR 0 to 3 beats behind a change of another book,
       on the LIVE that ends the rebuild, on a second CLEAR of a building book
       and on a CLEAR that waits because four others bind every queue. Every
       side's next update must carry the flag. It also runs in the no-far
       build (``case_probe_gap_clear_nofar``).
   * - ``probe_trigger_wait_clear``
     - Four CLEARs on consecutive beats bind every queue, and an ADD right
       behind them triggers a slide of another book, three times, once with
       a CLEAR of the sliding book behind its waiting trigger. Then the window
       of a book with far bids is emptied behind four CLEARs.
   * - ``probe_gap_epoch_limit``
     - At the make pnr size (``case_probe_gap_epoch_limit_pnr``), fifteen
       rebuilds of one book and a sixteenth CLEAR with a gap, which waits in
       the park queue for the sweeper's pass boundary, with a second gap among
       the other book's events and a third on the LIVE
   * - ``held_clear_ask_N``, ``held_clear_bid_N``
     - Four window levels and ten far levels beyond the worse end of one
       side, then seven DELETEs of the best levels back to back, of which the
       last four leave a view that reaches a far level. A CLEAR follows N
       cycles after the last DELETE (N is 1, 2, 5, 12, 40 and 400), then two
       snapshot ADDs and a LIVE. The view after the last DELETE must leave
       before the LIVE's update of that side.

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
       buckets, or two such jumps at once on books 0 and 1. The kinds
       ``two_slides_fill`` and ``two_jumps_fill`` recenter two books at once
       so that the release fill has work to do (see `Recentering with the
       release fill`_). The other books keep the input busy in every cycle,
       with ``+far_share=`` percent of their events on far levels. Afterwards
       every level of the recentered sides is deleted from the best, so that
       each moved level is published.
   * - ``rc_random``
     - Random traffic whose prices drift, with ADDs and REPLACEs far above and
       below the window, sides emptied and refilled up to 3,000 ticks away,
       errors, random backpressure and one reset under traffic. Both halves
       must recenter by slide and by jump. ``+rebuild=N`` adds a CLEAR on N
       beats in a thousand, with at most four books building at once, and
       the book's LIVE after 4 to 44 more of its beats from the usual mix.
       ``+gap=N`` skips 1 to 10 sequence numbers before N beats in a
       thousand.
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
one ends first, so this time can be negative for its book. The parked cancels
take input slots inside the interval, and they are offered input rather than a
cost of the recentering. The limit is therefore checked on the other books'
rate over the cycles that the recentered books' own beats leave, and the test
prints both figures.

Recentering behind far pulls
----------------------------

These tests check the recentering limits, the placement of a jump and the
published views while far pulls of several books are queued or hold views,
and they run one throughput mix in which nothing may recenter. They were
written against the recentering and far pull rules of the interface
specification. Expected views come from the model, and the expected
recentering counts and limits from the rules that the specification gives.

The model accepts a window after a jump with the best in bucket 1 or 2,
although placement puts the best bid in bucket 2 and the best ask in bucket
1. The tests below therefore check placement themselves. After each jump they
add a level one bucket past the new best toward the better side, which must
slide the window exactly once, and they compare ``CNT_SLIDE_DONE`` and
``CNT_JUMP_DONE`` with their own counts. A window placed with the best one
bucket further in would not slide.

``rc_pull_queue`` runs at the default and make pnr sizes, with ``+kind=`` as
below. Books 0 and 2 to 6 each get a short bid side of six window levels in
the inner buckets and 12 far levels, two in each of the six far buckets below
the window, so that every pull of such a side scans several buckets. The first
pulls are allowed to merge, and the other books are set up as for
``rc_measure``. In one burst, books 2 to 4 then delete one window level each,
which queues one pull each, book 0 deletes one so that its own pull is queued
fourth, and books 5 and 6 delete four each, which holds their views with pulls
that wait in the backlog. The triggers follow at once, and the other books then
keep the input busy in every cycle, with half of their events on far levels,
until every engine has released its book.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Recentering
   * - ``slide_up``
     - An ADD in bucket 3 of book 0, whose own pull is queued fourth
   * - ``slide_down``
     - Book 0 holds its other window levels in bucket 0 and deletes its best,
       which both triggers the slide and queues its pull fourth
   * - ``jump_above``
     - An ADD 1,000 ticks above the window of book 0
   * - ``slide_held``
     - An ADD in bucket 3 of book 6, whose view is held
   * - ``jump_held``
     - Book 6 deletes its last two window levels while its view is held, so
       that its window empties with far levels left
   * - ``two_jumps``
     - ``jump_above`` and ``jump_held`` at once
   * - ``slide_jump``
     - ``slide_up`` and ``jump_held`` at once

The test fails when the slides and jumps counted differ from those caused,
when ``RC_SLIDE_MAX`` passes 400 or ``RC_JUMP_MAX`` passes 1,200 cycles, or
when the other books take fewer than 0.9 slots per cycle, counted as for
``rc_measure`` from the first trigger's arrival to the last release. It prints
the views held by late pulls (``CNT_PULL_LATE``) and the cycles of trigger wait
(``CNT_TRIG_WAIT``), which must stay 0 for the register limits to apply,
while the recentering timer checks every move. Every level of
the short sides is then deleted from the best.

``rc_drain_jump`` runs random traffic at the make pnr, formal and default
sizes in which windows empty while far levels remain. Every side holds one order per
level, and the test follows each window by the placement rules. Its events
keep the best bid in bucket 2 and the best ask in bucket 1, except for three
kinds of planned recentering:

* A drain deletes every window level of a side, worst first, so that the
  side jumps to its best far level. Right before it, up to three other books
  delete a window level behind their best, which queues a far pull on a side
  that holds more levels than its cache, or add a far level where the sides
  are small. Half of the drains first replace the side's far levels with new
  ones, whose pulls queue behind those, so that the engine finds the cache
  short or empty.
* An ADD beyond the better end of a window jumps to it. Sides that come
  within about 1,200 ticks of an end of the range do this or are emptied,
  far levels first.
* After every jump, the level one bucket past the best described above
  slides the window once.

The other events add window levels that leave the best in its bucket and
far levels within three far buckets on the worse side of the window, cancel
or execute part of an order, and delete far levels or window levels behind
the best. A book
that recenters gets no event until its release is due (the trigger plus the
limit), and at most two recenterings are planned at once, because a third
would wait for an engine without parking its book. The output is ready,
ready at random (70% or 30%) or held, in turns of 1,500 beats, and the
latency check is on. Each half of the run ends by waiting for every engine,
and it fails when ``CNT_SLIDE_DONE`` or ``CNT_JUMP_DONE`` differs from the
planned count. With ``+mid_reset`` the block is reset during a burst of the
same traffic after the first half, and the second half starts again from
empty books. Every level left is then deleted, and the end-of-test checks
follow.

.. list-table::
   :header-rows: 1
   :widths: 24 14 20 20 22

   * - Size
     - Books
     - Orders at most
     - Levels per side
     - Reason for the limit
   * - Default (``+books=32``)
     - 32
     - 768
     - 10 window, 10 far
     - 24 orders a book
   * - make pnr
     - 16
     - 341
     - 10 window, 10 far
     - A third of the far store, so that no far level is refused
   * - Formal
     - 4
     - 7, or 8 with the ADD after a jump
     - 2 window, 2 far
     - Half of the order table, as in the other formal-size tests

The case files whose names begin with ``rc2_`` and ``rc3_`` cover the
remaining shapes.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - What it does
   * - ``rc2_jump_empty_cache_pnr``, ``rc2_jump_empty_cache_formal``
     - At the make pnr and formal sizes, where a far bucket is wider than a
       window bucket. A side holds one window level, its far levels are added
       in one 64-tick far bucket on the next beats, and the window level is
       deleted right behind them, so that the window empties while the cache
       holds no far level. The best far level lies at ticks 0, 1, 15, 16, 17,
       31, 32, 33, 47, 48, 62 and 63 of its far bucket, on the bid and the ask
       side. Exactly one jump must follow, and no slide. An ADD in bucket 3 (bid)
       or bucket 0 (ask) of the window that placement gives must then slide it
       once, which fails if the jump left the best in another bucket. At the
       make pnr size four more sides drain nine window levels best first
       instead, so that the pull starts behind a window tail.
   * - ``rc3_jump_behind_pulls_pnr``
     - At the make pnr size, books 1 to 4 each queue one far pull, and books
       0 (bid) and 5 (ask), which hold nine window levels and no far level,
       get two far levels each and then delete every window level worst
       first. Both jump
       from a cache that holds no far level while the four pulls wait, with
       the best far level at tick 14 and 52 of its far bucket. Exactly two
       jumps and then, on one ADD each one bucket past the best, two slides
       must be counted.
   * - ``rc2_held_stale_then_event``
     - The stale command while a bid view waits behind four queued pulls,
       followed by an EXECUTE of a window level and a CANCEL of a far level
       that the pull brings in. The merged update must carry STALE and the
       header of the CANCEL.
   * - ``rc2_held_stale_mark``
     - The stale command while a bid view is held, with no later bid event.
       The merged update must carry the header of the last bid event and
       STALE, which is the state of the book when the pulled levels arrive.
   * - ``rc2_held_live``, ``rc2_held_live_backlog``
     - A LIVE ends a rebuild whose bid cache is short of far levels, with the
       pull queue free, and with it full so that the held pull waits in the
       backlog. Both updates carry the header of the LIVE. The ask update
       leaves without waiting and the bid update when the pulled levels
       arrive.
   * - ``rc2_held_live_after_hold``
     - A book whose bid view waits in the backlog is cleared and rebuilt,
       and its LIVE holds the bid view again.
   * - ``rc2_held_price_range_same_side``, ``rc2_held_price_range_other_side``
     - An ADD out of range on the bid or the ask side while the bid view
       waits in the backlog. Both updates must carry STALE and the header of
       the rejected ADD.

The expectations of ``rc2_held_stale_mark``, ``rc2_held_live`` and
``rc2_held_live_backlog`` changed when the specification settled the state
that a held update carries and that a held side never holds the other side
of its book. Their events are the same as before.

``throughput_inside`` runs 200,000 events of the throughput mix (40% ADD, 25%
DELETE, 15% CANCEL, 15% EXECUTE and 5% REPLACE, 30% of them on the book of the
event before) over every book, with the order table held near 75% load and
the output ready on 80% of the cycles at random. Every bid of a book lies in
one window bucket and every ask in the next, so that wherever a side's window
is placed its best stays in an inner bucket. The test prints the mix as sent,
and it fails below 0.97 slots per cycle, when the model finds an event that
needs a recentering, or when ``CNT_SLIDE_DONE`` or ``CNT_JUMP_DONE`` is not 0.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Result on this release
   * - ``rc_pull_queue``, every kind and size
     - Passes. Slides take 76 to 149 cycles and jumps 135 to 359, with no
       trigger wait, while the other books keep 0.967 to 0.987 slots per
       cycle.
   * - ``rc_drain_jump_pnr_s131``
     - Passes, with 133 slides and 154 jumps over 16,304 events and 186
       views held by late pulls
   * - ``rc_drain_jump_reset_pnr_s133``
     - Passes, with 145 slides and 157 jumps before the reset and 214 and
       229 after it
   * - ``rc_drain_jump_s134``
     - Passes, with 315 slides and 344 jumps over 16,542 events and 325
       views held by late pulls
   * - ``rc_drain_jump_formal_s132``
     - Passes, with 947 slides and 948 jumps over 20,006 events. No view
       is held (``CNT_PULL_LATE`` 0), as in ``rc2_jump_empty_cache_formal``,
       so the jumps at this size are not known to have read an empty cache.
   * - ``rc3_jump_behind_pulls_pnr``, ``rc2_jump_empty_cache_pnr``,
       ``rc2_jump_empty_cache_formal``
     - Pass
   * - ``rc2_held_stale_then_event``, ``rc2_held_live_after_hold``,
       ``rc2_held_price_range_same_side``, ``rc2_held_price_range_other_side``
     - Pass, each with at least one view held
   * - ``rc2_held_stale_mark``
     - Passes. The merged bid update carries STALE with the header of the
       last bid delete.
   * - ``rc2_held_live``, ``rc2_held_live_backlog``
     - Pass. The ask update leaves before the held bid update.
   * - ``throughput_inside``
     - Passes at 1.0000 slots per cycle, with a mix of 40.3% ADD, 24.9%
       DELETE, 14.9% CANCEL, 14.9% EXECUTE and 5.1% REPLACE, 30.2% on the
       same book, 75.0% load, and no slide or jump

Moving mids
-----------

The ``short_random`` test (``+test=short_random``) keeps each book's prices
around a mid that moves, so that sides hold a few window levels and leave
older levels behind in the far store. It draws ``+books`` distinct books at
random, each with a base between -40,000 and 40,000 and a mid at least 1,000
ticks inside its range, and sends ``+events`` beats with the output ready at
random in ``+ready`` percent of the cycles (60 unless given). Each event goes
to the book of the event before in ``+same_percent`` percent of cases.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Share of the events
     - Event
   * - 45%
     - ADD on a random side, a bid below the mid or an ask at or above it,
       within ``+near_ticks`` (200) of it, or anywhere in the range in
       ``+far_percent`` (5) percent of cases. A book holds at most
       ``+book_cap`` (24) orders, and an ADD at the cap is sent as a DELETE.
   * - 30%
     - DELETE
   * - 8% each
     - CANCEL and EXECUTE, of the whole order or part of it
   * - 7%
     - REPLACE, priced as an ADD on the order's side
   * - 1.5%
     - Rejected events (unknown order ID, price out of range, bad type)
   * - 0.5%
     - ADD on an untracked locate

A removal, CANCEL, EXECUTE or REPLACE takes the best or second best order of
a random side in ``+best_percent`` (30) percent of cases, and otherwise a
random live order. The event's book moves its mid by one 64-tick bucket, up
or down, on ``+move_permille`` (30) beats in a thousand. Nothing resets and
no book is rebuilt. With the output ready at random the latency monitor
stays disarmed, so the test checks the published views and their order. A
view with fewer levels than the model holds at the update's
``seq`` fails in the update checker, which prints the level counts of both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result on this release
   * - ``short_view_random_s3501``
     - Passes
   * - ``short_view_random_s3504``
     - Passes
   * - ``short_view_random_tob_s3501``
     - Passes, at top of book
   * - ``short_view_random_tob_s3504``
     - Passes, at top of book
   * - ``case_short_view_three_books``
     - Passes
   * - ``case_far_tail_ask_exec``, ``case_far_tail_bid_delete``,
       ``case_far_tail_two_books``
     - Pass

Seeds 3502, 3503, 3505 and 3507 to 3509 pass. Seed 3506 fails
``a_short_pulls`` at cycle 18,959 and passes without the bound checkers,
so it shows no short view at the ports and is not kept. These seeds draw
their traffic as ``make test`` runs them, on one compile of the build.
Compiled and run at once, the random stream differs, and seed 3501 then
passes.

The case ``short_view_three_books`` holds 981 events of three books from a
run of this traffic (seed 3601 with ``+books=3 +ready=100``), in the slots
in which that run took them. Untracked ADDs fill the slots of the events
left out, so that the input is busy in the same cycles, because an idle
cycle goes to the engines and moves the far pulls. The case depends on this
timing, and taking out further events makes it pass or fail on another
side.

Three directed cases give a side whose view ends in a far level, with the
next far levels one and two 64-tick far buckets further out, and remove
levels at the top of it with back-to-back EXECUTEs and DELETEs while another
book's events take every other cycle, with the output ready in 60% of the
cycles. ``far_tail_ask_exec`` deletes the window levels behind the best ask
and then executes the best two levels, ``far_tail_bid_delete`` removes bids
from the best until the window has emptied, and ``far_tail_two_books`` does
the first on an ask side and the same on a bid side of a second book, in
turns. Every level left is then deleted from the best.

Far levels above the window
---------------------------

The ``above_random`` test (``+test=above_random``) gives both sides of
``+books`` books (12 unless given) far levels on their better side and drains
them. Each side in turn fills five to twelve window levels spaced 1, 3, 16 or
17 ticks apart, adds one to fourteen levels beyond the better end of its
window, and then removes levels from the best by DELETE, whole and partial
CANCEL and EXECUTE, and REPLACE into the window and back out, until at most two
levels are left. A side's events go back to back, woven with those of other
books, or one every 20 to 60 cycles, and the output is ready in every cycle or
at random in 60% to 99% of them, in turns of about ``+turn`` beats (1,000)
that each end with the output drained, so that the updates are checked as
described under `Direct-path latency`_.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result on this release
   * - ``above_random_s4301``, ``above_random_tob_s4401``,
       ``above_random_pnr_s4501``
     - Pass, with 12,000 events over 12 books in the default build, at top
       of book and at the make pnr size
   * - ``above_random_s4318``, ``above_random_tob_s4407``
     - Pass, with 15,000 events over 12 books in the default build and at
       top of book, each with a side emptied and placed again in the next
       cycle
   * - ``case_above_refill_gap``, ``case_above_replace_place``,
       ``case_above_replace_place_tob``, ``case_above_place_alias``,
       ``case_above_place_alias_tob``
     - Pass, with the events of those two runs alone and with the shapes of
       ``above_place_alias``
   * - ``above_random_s4603``, ``above_random_s4608``
     - Pass. In the first an EXECUTE takes off a level that a REPLACE moved
       beyond the better end of the ask window two cycles before, and in the
       second a DELETE takes off the one bid above the window four cycles
       after a REPLACE put it there, each with five window levels 17 ticks
       apart behind it

Seeds 4318, 4407, 4409, 4410 and 4518, with 15,000 events each in the
default build, at top of book and at the make pnr size, empty a side by a
removal and give it its first level again in the next cycle. They pass, and
the other seeds from 4301 to 4320, 4401 to 4420 and 4501 to 4520 were not
run on this release. The case ``above_refill_gap`` empties an ask side whose
window was placed around 15074 and then adds four asks 16 ticks apart from
15298 in the next four cycles, outside that window. The third of them lies
on the ring position of the removed level. The case ``above_replace_place``
moves the one bid of a side above its window by a REPLACE, executes it two
cycles later and adds three bids one tick apart in the next three cycles,
the first on the ring position that the REPLACE left. The case
``above_place_alias`` adds on the ring position of a removed level in four
more books. A full CANCEL empties an ask side with that ADD two slots behind
it, a DELETE empties a bid side with that ADD three slots behind it, a
REPLACE and a DELETE of an ask are followed right away by that ADD, and a
REPLACE moves a bid onto the ring position that it leaves. At the make pnr
size a view held for the far pulls of every book can wait some thousands of
cycles after the last event, so the test allows 20,000 cycles for the output
to drain at the end of a turn (``+drain_limit``).

Directory writes under traffic
------------------------------

The ``dir_churn`` test (``+test=dir_churn``) runs the mix of the random test
with rebuilds over ``+books`` books while a second process writes the
directory beside the traffic. Another ``+spare`` books (6 unless given) have
a base but no locate at the start. The writes choose from the books' own
locates and 16 more, from 3000 up at the default size and above the books'
locates at the make pnr size. After a random pause of about ``+write_gap``
cycles (150 unless given) the process reads back a ``DIR_ENTRY`` and a
``BOOK_BASE`` and compares them with the model in ``+read_percent`` of its
turns (15 unless given), and otherwise does one of the following:

* unmaps the locate of a mapped book,
* maps an unmapped book to its last locate, to an unmapped locate or to the
  locate of another book, which that book then loses,
* gives a mapped book a second locate, or at the make pnr size writes a book
  beyond the build, and expects SLVERR,
* writes the entry of a mapped locate again and expects OKAY,
* waits until an unmapped book is quiet, as described below.

A write that maps a book to a locate other than its last one marks the book
STALE, or sets its rebuild's stale flag. The generator then forgets the
book's orders, which are stranded under the old locate, and in three cases
out of four the book's next event is a CLEAR. Rebuilds start on 8 beats in
a thousand (``+rebuild``) as in the random test, and 2% of the beats go to
unmapped locates and must be untracked. A book gets no CLEAR once it has had
13 in the last ``+epoch_window`` cycles (6 times ``ORD_ENTRIES`` / 8 unless
given, 49,152 at the default size), which keeps every book below the epoch
limit of 15 changes in two sweeper passes. ``+epoch_window=0`` sends every
CLEAR, so that CLEARs of busy books reach the limit.

On about 5 beats in a thousand (``+burst``) the generator sends CLEARs of
five to seven books on consecutive beats, and in one burst out of four an
untracked CLEAR after them, so that the last CLEARs find every park queue
bound and wait. When the register process is idle, it selects the entry of
the burst's last CLEAR, waits until that CLEAR is taken and writes the entry
at once. It unmaps the locate, or maps it to an unmapped book that the write
does not mark or that is quiet. Before the write it gives the waiting
CLEAR's book a second locate in one burst out of three, which must be
refused. After the write it reads the entry back, and in half of the bursts
it unmaps the locate of another book of the burst, whose events are parked
behind its CLEAR.

The specification fixes the outcome of every write in this test, because
the test keeps to the rules below (interface specification, section
Concurrent requests).

* Before a write that can change the entry of a locate, the generator stops
  making beats of that locate and waits until none is left in the feed or on
  the port. It makes them again after the write response, so no event of the
  locate is taken between the write's handshakes and ``s_axil_bvalid``.
  Events taken before the write resolved through the old entry, so the model
  takes the write at its response. A refused write and a write of an
  unchanged entry let the events of their locate flow.
* A write that marks a book is made only while the book is quiet. The book
  has no locate then, so no new event can reach it, and the process reads
  ``BOOK_APPLIED`` and ``BOOK_REJECTED`` every 64 cycles until they equal the
  model's counts. Every event of the book, parked or not, has then read its
  state, because an event is counted one cycle after its state is read. The
  mark takes effect on a book with nothing in flight, and the next event of
  the book is taken after the write response and carries the mark. Once a
  book is quiet, its ``BOOK_STATE`` (state, epoch and ``REBUILD_STALE``) is
  also compared with the model, because no event can change it until the
  book is mapped again.
* A CLEAR that waits for a park queue resolves through the entry that stood
  when it was taken, since a write of that entry takes effect only after the
  CLEAR reads it. The model took the CLEAR at its handshake, before the
  write, and the write's later response changes nothing else.

Updates and exceptions are checked throughout as in the random test, and the
latency monitor checks the direct path where it is armed. The exception queue
is drained whenever it holds entries, and the few entries that still overflow
it under the register traffic are counted against ``CNT_EXCQ_DROP`` as in
every test. The output is ready in every cycle for the first 1,500 beats.
In each later turn of 1,500 beats it is ready in every cycle three times in
ten, ready at random in 80% to 99% of the cycles five times, in 50% once, and
held once. At the
end the test waits until the counters of every book in use equal the
model's, compares ``BOOK_STATE`` of each of them (state, epoch and
``REBUILD_STALE``) with the model, and then runs the end checks of every
test (see `Counter check`_). It prints how many writes of each kind it made,
how many met a beat of their locate taken in the 16 cycles before the write
handshake or a book that was rebuilding, and how many writes of a waiting
CLEAR's entry were handshaken while that CLEAR waited, that is, with
``s_axis_tready`` low in every cycle from the CLEAR's handshake to the
write's.

The test leaves out the following. It writes no base, sends no stale command
and makes no reset, and every write has all byte strobes set. A book is
marked only while it is quiet, so the free order of a mark and the events of
its book in flight is not tried, and no event of a written locate is taken
in the free window of its write. At the default size the prices stay inside
the window, so no book recenters and no view waits for a far pull. At the
make pnr size the windows slide, so some writes meet events parked behind a
recentering.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result on this release
   * - ``dir_churn_s5101``, ``dir_churn_s5102``, ``dir_churn_s5103``
     - Pass, with 60,000 events over 24, 16 and 40 books and 6, 6 and 10
       spare books in the default build
   * - ``dir_churn_nofar_s5104``
     - Pass, with 60,000 events over 24 books in the no-far build
   * - ``dir_churn_pnr_s5105``
     - Pass, with 60,000 events over 10 books and 6 spare books at the make
       pnr size
   * - ``dir_churn_dense_s7814``
     - Pass, with 6 books
       and 3 spare books, a register access every 12 cycles on average and
       read-backs in 60% of them, bursts on 14 beats in a thousand and
       rebuilds on 20
   * - ``dir_churn_epoch_s7501``, ``dir_churn_epoch_nofar_s7401``
     - Pass, with
       8 books and 6 spare books, a register access every 12 cycles on
       average, bursts on 20 beats in a thousand, rebuilds on 20 and
       ``+epoch_window=0``, in the default and no-far builds

The lines were run with the test runner, two at a time, on the RTL of
5de5591, in 16 s to 34 s each, and again on the RTL that asks for the base
read's free slot three refusals early, where ``dir_churn_dense_s7814``
passes, the other passing lines pass again and the epoch lines still fail
on the epoch of a settled book. In the five passing lines 37 to 147 writes
moved a book to a new locate, 12 to 71 writes met a beat of their locate
taken in the 16 cycles before their handshake, 45 to 156 met a book that was
rebuilding, and 11 to 28 writes of a waiting CLEAR's entry were handshaken
while that CLEAR waited. Up to 123 of about 2,400 exception entries
overflowed the queue in one line and were counted.

Seeds that are not in the test list were run once on the same RTL. Seeds
6001 to 6008, 6101 to 6104, 6201 to 6203, 6301, 6302, 7001 to 7005, 7101 to
7103, 7201 and 7202, with 40,000 events, 6 to 32 books and register accesses
every 12 to 200 cycles in the default and no-far builds and at the make pnr
size, all passed. With the settings of ``dir_churn_dense_s7814``, seeds 7801
to 7840 failed once on 5de5591, on ``a_base_read_bound`` (7814), and all
passed on the RTL with the earlier base read request. With the settings of
the ``dir_churn_epoch_`` lines, seeds 7401 to 7408 (no-far build) and 7501
to 7506 (default build) failed on the epoch of a settled book in 7 of the 14
runs with every CLEAR sent, and passed in all 14 with the CLEARs capped.
On the RTL that applies a CLEAR with the first engine slot of its rebuild,
both epoch lines and all 14 of those seeds pass.

On the RTL before 5de5591, where a CLEAR that waited for a park queue read its
entry only when it was issued, ``dir_churn_s5101`` to ``dir_churn_s5103`` fail
because the views of a book are never published, and ``dir_churn_pnr_s5105``
because a book counts an event that the model gave to another. On the RTL
before 55bef9a, where replayed events resolved their locate again, all four
fail on the ingress unit's assertion ``a_replay_no_dir``.

Recentering with the release fill
---------------------------------

Before a recentering releases its book, the block fills each side's cache
with the window levels past its tail, and a far pull of the book that was
pending when the book was parked is dropped and posted again after the
release. The interface specification states the outcome at the ports (section
Latency): a view waits only when the best level missing from it lies outside
the side's window, also right after a recentering of its book. The tests
below check that rule update by update, on top of the model's check of every
view.

Each test places its windows by the placement and slide rules of the
specification, so it knows the window that a side holds when each of its
events is applied. For every DELETE that it sends on the recentered side, it
notes from its own record of the orders whether every level of the view after
the event lies inside that window. Such a view cannot wait, so its update must carry the
event's own ``seq``, and it must leave exactly 14 cycles after the handshake
when the event is not parked. A parked event has no fixed latency, because it
is applied when it is replayed. Its update must still be its own, and
consecutive replayed updates must leave at most 8 cycles apart, where a view
held for a far pull waits for tens of cycles. A view that may wait ends the
check of its side until the output has drained, because later views of the
side may wait with it. The tests also fail when the park queue fills
(``CNT_STALL_PARK_FULL`` moves), when a beat waits for ``s_axis_tready`` for
more than 16 cycles in a row, or when the slide and jump counts or the longest
times (``RC_SLIDE_MAX``, ``RC_JUMP_MAX``) miss the specification.

``rc_fill`` runs one shape a line (``+kind=``), at the default and make pnr
sizes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - What it does
   * - ``jump_short``
     - An ask window of three levels in bucket 1, two levels in the next far
       bucket and 30 levels past the window that a jump to them places. Three
       EXECUTEs empty the window and jump it. Cancels of the book follow at a
       rate of half the park queue per jump limit, with other books' events
       between them. After the release six levels are added inside the new
       window, and four deletes of the best follow, of which three leave a
       view inside the window.
   * - ``jump_wide``
     - A bid window of its anchor alone, with 12 far levels below it that all
       lie inside the window that a jump to the best of them places, and six
       beyond that window. Deleting the anchor jumps the window, and four
       deletes of the best are parked behind it. After the release the best
       levels are deleted back to back while the view stays inside the
       window, then the six levels beyond it, then the rest.
   * - ``slide_replay``
     - A bid window of an anchor in bucket 2 and two levels in bucket 0, with
       the whole bucket below the window far and ten more levels beyond.
       Four deletes shrink the cache and post a pull, and deleting the anchor
       slides the window down, so that the levels behind the short cache move
       into it. Eight deletes behind the best are parked and replayed at the
       release. Deletes behind the best follow back to back once the output
       has drained.
   * - ``slide_replay_ask``
     - The same on the ask side, with the anchor in bucket 1, two levels in
       bucket 3 and the whole bucket above the window far, so that deleting
       the anchor slides the window up
   * - ``pull_slide``
     - Rounds on a bid side of eight window levels, two far levels in the
       bucket below the window and six beyond it. Four deletes shrink the
       cache to its four window levels, which posts the pull of the two far
       levels, and three more deletes leave the best in bucket 0, which slides
       the window down over both. A DELETE of the first pulled level is
       parked behind the slide. Every level is then deleted worst first, so
       that the deleted level would show if the pull brought it back.
   * - ``pull_clear``
     - The same rounds with a CLEAR in place of the slide, followed by a
       rebuild that adds a level at the second pulled level's price with a new
       quantity and none at the first, and a LIVE

A first round of ``pull_slide`` and ``pull_clear`` does not park the book. It
measures when the pull merges, from the first update of the side after the
last shrinking delete, because the view of that delete waits for the pulled
levels. The other rounds park the book right behind the shrinking deletes and
then at every 4 cycles over the last 80 cycles before that merge, so that the
claims fall while the pull scans and once its buffer has filled. The ports
cannot show when the buffer fills, so the test reports for each round how far
the claim came before the first update, and fails when no round parked the
book while its pull was pending.

The case files whose names begin with ``rc4_`` hold the same shapes at the
default size, with fixed prices. ``rc4_jump_short``, ``rc4_jump_wide`` and
``rc4_slide_short_cache`` run with the latency check, which pauses the feed
after each recentering, so they park nothing and leave the views after the
release to the latency monitor. ``rc4_slide_pull_pending`` and
``rc4_clear_pull_pending`` park the book 120 cycles after the pull is posted,
close to its merge at this size, and run without the latency check, so that
the DELETE of the pulled level is parked.

The ``rc_random_`` and ``rc_drain_jump_`` lines with seeds 171 to 174, 176
and 177 run the random recentering mixes on more seeds and book counts, at
both sizes, with fewer events so that each stays short.

The ``rc_random_rebuild_`` lines run 20,000 events of that mix on 16 books
with a CLEAR on 5 beats in a thousand and a gap on 10, so that CLEARs meet
views that wait for a far pull with the output ready, ready at random and
held. Every view
from before a CLEAR must leave before the rebuilt book's update (see `Late far
pulls`_). The known-issues list names those that fail.

These lines were run on commit 43342a5, which does not yet fill the cache at
a release, with the results below. The four ``rc_fill_slide_replay`` lines,
which failed there, were run again on the last commit of this release and
pass.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Result on 43342a5
   * - ``rc_fill_jump_short``, ``rc_fill_jump_short_pnr``
     - Pass. The jump takes 161 and 132 cycles, the park queue never fills,
       the longest input stall is 2 and 1 cycles, and the three views inside
       the new window leave at 14 cycles.
   * - ``rc_fill_jump_wide``, ``rc_fill_jump_wide_pnr``
     - Pass. The jump takes 184 and 99 cycles, the four parked views each
       have their own update, the first 20 cycles after the release and the
       others 2 cycles apart, and the eight views inside the window leave at
       14 cycles.
   * - ``rc_fill_slide_replay``, ``rc_fill_slide_replay_pnr``,
       ``rc_fill_slide_replay_ask``, ``rc_fill_slide_replay_ask_pnr``
     - Fail. The slide takes 118, 66, 118 and 65 cycles, but seven of the
       eight replayed views are held with the view that waited for a far pull
       before the slide, and the side's next update leaves 53, 69, 53 and 65
       cycles after the release. The views sent after the output has drained
       (54 at the default size and 6 at the make pnr size) leave at 14
       cycles.
   * - ``rc_fill_pull_slide``, ``rc_fill_pull_slide_pnr``
     - Pass. The pull merges 149 and 104 cycles after it is posted, 22 and 21
       of the 22 rounds parked the book while it was pending, and the deleted
       level never came back.
   * - ``rc_fill_pull_clear``, ``rc_fill_pull_clear_pnr``
     - Pass, with the same merge times and 22 of 22 rounds parked while the
       pull was pending
   * - ``case_rc4_`` lines
     - Pass
   * - ``rc_random_s171``, ``rc_random_s172``, ``rc_random_pnr_s173``,
       ``rc_random_pnr_s174``, ``rc_drain_jump_s176``,
       ``rc_drain_jump_pnr_s177``
     - Pass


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
       ``rc_clear_other_book``, ``rc_fill_jump_short``, ``rc_fill_jump_wide``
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
   * - Views of sides drained from the best show
       ``min(TOPN_LEVELS, n)`` levels on time
     - ``refill_`` cases and tests, ``rc_dense_drain``, ``exec_top_six``
   * - No ADD rejected below 85% load, with the fill curve reported
     - ``fill_s41`` to ``fill_s43``, ``fill_pnr_s44``, ``fill_formal_s45``
   * - One-bucket slide within 400 cycles, jump within 1,200, other books at
       0.9 slots per cycle meanwhile
     - ``rc_slide_``, ``rc_jump_``, ``rc_two_jumps_``, ``rc_two_slides_`` and
       ``rc_pull_queue_`` tests, and the recentering timer in every test of
       the far builds
   * - A level inside the window never makes an update wait, also right after
       a recentering
     - ``rc_fill_`` tests and ``rc4_`` cases
   * - A held side never holds the other side, and a pull pending at a CLEAR
       never brings back its levels, also behind a slide or a jump
     - ``va_held_other_side_add``, ``va_clear_pull_pending``,
       ``va_clear_pull_slide``, ``va_clear_pull_jump``
   * - A view held for a far pull when its book is cleared leaves before
       the rebuilt book's update
     - ``held_clear_ask_N`` and ``held_clear_bid_N`` cases,
       ``rc_random_rebuild_`` tests
   * - Views keep their fixed latency under long runs of deletes of the best,
       new levels behind the tail and REPLACEs across the best
     - ``refill_alternate_`` tests
   * - A flush meeting new entries of the exception queue
     - ``va_excq_flush_traffic``
   * - Every exception and its effect
     - ``exc_`` cases, ``repl_rejected``, ``excq_overflow``, ``exc_same_cycle``
   * - Untracked locates and sequence gaps
     - ``untracked_locate``, ``seq_gap``, ``gap_every_side``,
       ``gap_held_update``, ``gap_clear_wait``, ``gap_issue_waits``,
       ``gap_park_full``
   * - Per-book configuration and the stale command
     - ``dir_remap``, ``dir_two_locates``, ``dir_locate_change``,
       ``park_dir_remap``, ``park_dir_unmap``, ``park_dir_unmap_back``,
       ``park_dir_wait_`` cases, ``base_change``, ``base_odd``,
       ``stale_register``
   * - Counters
     - ``counters``, ``book_counters``, and the counter check at the end of
       every test
   * - Register accesses during the initialization walk, the head reads,
       ``CNT_CLEAR`` and the accesses to a RAM answered only after it ends
       and the others at once
     - ``csr``, ``csr_pnr`` and ``csr_asap7`` (unit list)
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
   * - A CLEAR meeting a recentering of its book, a full park queue of its
       book, or three bound queues, and triggers waiting behind CLEARs
     - ``probe_clear_meets_slide``, ``probe_clear_park_full``,
       ``probe_clear_park_full_pnr``, ``probe_clear_fourth_queue``,
       ``probe_trigger_wait_clear``
   * - The two halves of a REPLACE are never split, also at a jump and at a
       release
     - ``park_replace_split``, ``probe_replace_at_jump``,
       ``probe_replace_at_release``
   * - Stale entries of cleared books count as free, also in the stash
     - ``probe_stash_clear_pnr``
   * - The output held for 10,000 cycles during recenterings and CLEARs
     - ``probe_hold_recenter_clear``
   * - Reset while queues are bound, a CLEAR waits and a slide runs
     - ``rc_reset_mid_jump``, ``probe_reset_clear_wait``,
       ``probe_reset_clear_wait_pnr``
   * - A gap on any beat flags every side, also on a waiting CLEAR
     - ``probe_gap_clear``, ``probe_gap_clear_nofar``,
       ``probe_gap_epoch_limit_pnr``
   * - Register writes and reads of a book in the same cycles as its events
     - ``csr_meet_s401``, ``csr_meet_pnr_s402``
   * - Directory writes while events of the locate are in flight, parked
       behind a CLEAR or waiting as a CLEAR that found every queue bound
     - ``dir_churn_`` tests, ``park_dir_remap``, ``park_dir_unmap``,
       ``park_dir_unmap_back``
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
     - ``rc_slide_``, ``rc_jump_``, ``rc_two_jumps_`` and ``rc_two_slides_``
       tests, the recentering timer in every test of the far builds, and
       the unit tests ``recenter_default`` and ``recenter_largest``
     - Longest slide or jump, other books' slots per cycle, replay time
   * - Coverage
     - 90% of lines and branches, and every cover point below
     - ``make coverage``
     - Lines and branches per unit and in total

Cover points
------------

The cover points below are the events that the test plan must see at least
once. Each names the case that is written to hit it, and the samples are
those of the coverage run described in `Coverage results`_, summed over every
test and build.

The covergroups are in ``dv/cover/`` and are bound into ``gob_top``,
``gob_csr_excq``, ``gob_csr_dir``, ``gob_conflate`` and ``gob_far``. They
sample only ports and interface signals, such as the slots of
``gob_pipe_if``, the views, the level results, the stall pulses and the
register accesses, and a slot counts only while it is valid, tracked and
not parked. A cover point is hit when every one of its bins is. Where an
event needs a rule, it is sampled as follows:

* A removal empties the best (CP1, CP4) when its level's new count is 0 at
  S11 and its offset is the best of the side's last published view. CP1
  also needs the next slot to add to that level. CP4 counts consecutive
  slots that each empty the best of one side, and runs of 8 or more share
  one bin.
* CP2 compares the slot in S4 with the slots 1 to 8 stages ahead by book and
  order ID, for ADD to REPLACE events. CP3 reads ``pipe.lvl_fwd_sel`` in
  S10.
* CP5 compares both halves of a REPLACE with the best of the last published
  view. The new price must lie on the other side of the best from the old
  one, or the old price is the best and the new one is not. CP6 needs both
  halves on one level with one quantity, at the best.
* CP17 has two bins: an update with the gap flag of a book other than the
  one whose beat revealed the last gap, and a gap found at S3 while an
  update with the flag waits for ``m_axis_tready``.
* CP19 needs a directory write of a locate that has had an event, followed
  by another event of that locate.
* CP21 has two bins: a reset that starts with a valid slot in any stage,
  and one that starts while ``m_axis_tvalid`` waits for ``m_axis_tready``.
* CP22 counts the books in the dirty-book FIFO from its pushes and pops, and
  needs all ``NUM_BOOKS`` books in it at once.
* CP24 samples, at a LIVE that leaves a BUILDING book STALE, each cause seen
  since the CLEAR: PRICE_RANGE, LEVEL_OVERFLOW, FAR_FULL and the stale
  command, each a bin. A locate change and an evicted level that was lost
  are not bins, because no case ends a rebuild with them.
* CP25 samples a CLEAR of a book that has had at least 15 CLEARs since the
  last pass of the order-table sweeper but one. This follows the epoch
  budget of the specification from the ports, with the sweeper's pass pulses
  standing in for the pass boundaries.
* CP27 needs main-path writes of the far store on four or more
  back-to-back cycles to one bank and row, which between them write all four
  ways. CP28 needs an engine insert into a row that a main-path insert read
  among its candidate rows at S10, within 4 cycles of each other.
* CP29 samples FAR_FULL at S12 on a book that is BUILDING after the slot.
  CP30 samples a cycle of ``stall_clear_wait`` in which the recentering
  engines hold two park queues, counted from their granted claims and
  releases.

.. list-table::
   :header-rows: 1
   :widths: 8 46 34 12

   * - Id
     - Event
     - Case written to hit it
     - Samples
   * - CP1
     - The best level of a side empties and the next slot adds to it, per side
     - ``del_refill_best_bid``, ``del_refill_best_ask``
     - 26,274
   * - CP2
     - Two slots on one order at every distance from 1 to 8 slots
     - ``forward_distance``
     - 150,054
   * - CP3
     - Two slots on one level at a distance of 1, 2 and 3 slots
     - ``forward_distance``, ``burst_one_level``
     - 172,282
   * - CP4
     - Back-to-back removals at the top of a side, runs of 1 to 8
     - ``exec_top_six``, ``deep_side``
     - 133,982
   * - CP5
     - A REPLACE that crosses the best, per side
     - ``repl_cross_best_bid``, ``repl_cross_best_ask``
     - 29,305
   * - CP6
     - A REPLACE whose halves change the view and end where they began
     - ``repl_same_price``
     - 1
   * - CP7
     - A rejected REPLACE, per reason
     - ``repl_rejected``
     - 4,475
   * - CP8
     - Every exception reason
     - ``exc_`` cases, TABLE_FULL in ``fill``, FAR_FULL in ``exc_far_full``
     - 21,406
   * - CP9
     - An exception queue that is full and drops an entry
     - ``excq_overflow``
     - 7,545
   * - CP10
     - A reject and a LEVEL_OVERFLOW queued in one cycle
     - ``exc_same_cycle``
     - 3
   * - CP11
     - A level with a positive count and quantity 0 after a saturation
     - ``exc_level_overflow``
     - 2
   * - CP12
     - An event that publishes both sides
     - ``exc_price_range``, ``exc_level_overflow``
     - 2,142
   * - CP13
     - Every ``nlevels`` value from 0 to 5, per side
     - ``del_refill_best_bid``, ``exec_top_six``
     - 664,685
   * - CP14
     - An update on the direct path and one on the conflation path
     - ``output_capacity``, ``hold_output``
     - 623,516
   * - CP15
     - A pop of a book in the same cycle as a change of that book
     - ``pop_meets_change``
     - 579
   * - CP16
     - The output held for 10,000 cycles with dirty books
     - ``hold_output``
     - 4
   * - CP17
     - A gap flag carried by an update of another book than the one whose
       beat revealed the gap, and a second gap found while a flagged update
       waits
     - ``gap_every_side``, ``gap_held_update``
     - 29,351
   * - CP18
     - An untracked event, by an invalid entry
     - ``untracked_locate``
     - 866
   * - CP19
     - A directory write between two events of its locate
     - ``dir_remap``
     - 12
   * - CP20
     - A stale mark by register
     - ``stale_register``
     - 11
   * - CP21
     - A reset with slots in flight and with the output held
     - ``reset_mid_traffic``
     - 20
   * - CP22
     - Every book dirty at once, with the dirty-book queue full
     - ``hold_all_books``
     - 1,927
   * - CP23
     - A CLEAR that waits for a free park queue
     - ``snap_clear_burst``
     - 13,398
   * - CP24
     - A LIVE that ends a rebuild in STALE, per stale cause
     - ``snap_stale_flag``
     - 121
   * - CP25
     - A CLEAR beyond the epoch limit
     - ``snap_epoch_limit``
     - 2
   * - CP26
     - A directory write refused for a second locate
     - ``dir_two_locates``, ``dir_remap``
     - 3
   * - CP27
     - Four levels in one far row, changed on back-to-back beats
     - ``far_row_four``
     - 11
   * - CP28
     - An engine insert and a main far insert on one far row within a few
       cycles
     - ``rc_evict_main_insert``
     - 17
   * - CP29
     - A FAR_FULL during a rebuild
     - ``snap_far_full_building``
     - 1
   * - CP30
     - A CLEAR that waits while recentering engines hold two park queues
     - ``rc_clear_other_book``
     - 2

Coverage
--------

``make coverage`` measures line, branch and cover point coverage of the RTL
in Verilator. It builds each testbench once for every combination of file
list, top module and defines in the two test lists, and then runs every test
on the binary of its build, with the test's seed and plusargs choosing the
test at run time. ``rinit`` becomes a random two-state start of the whole
model (``+verilator+rand+reset+2``), testbench included. Every build that
reads the top level also reads ``dv/cover/files.f``, which binds the
covergroups of the cover points into the design.

The run is a make file, ``dv/cover/coverage.mk``, so builds, their C++
compiles and the tests share one job limit. You can set these variables:

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Variable
     - Default
     - Meaning
   * - ``JOBS``
     - the number of cores
     - Jobs of the whole run, C++ compiles included
   * - ``COVER_LISTS``
     - both test lists
     - The list files to run
   * - ``COVER_BUILDS``
     - every build
     - Build names to keep, where ``%`` matches any text, with their tests
   * - ``COVER_TESTS``
     - every test
     - Test names to keep, where ``%`` matches any text, with their builds
   * - ``COVER_SKIP``
     - none
     - Test names to leave out, where ``%`` matches any text
   * - ``COVER_OPT``
     - ``-O1``
     - Optimisation of the C++ compile
   * - ``TEST_TIMEOUT``
     - 1200
     - Wall-clock limit of one test in seconds
   * - ``COVER_GOAL``
     - 90
     - Percentage that lines and branches must each reach

``dv/cover/plan.sh`` turns the lists into ``plan.mk``, one build per
combination and one run per test, and names each build from its file list,
top module and defines (``tb_tb_tb_GOB_SIZE_PNR``, for example). Builds with
more tests are queued first. Verilator leaves its output alone when no
input has changed, so a second run compiles only what changed, and it runs
again only the tests that failed or whose binary or plan changed. The
Verilator runtime objects of the first finished build are copied into later
builds, because every build compiles them with the same options. The C++
compiles of the builds take the free job slots ahead of the tests, so in a
run with many builds the tests start only when most builds are done.

A test passes when its binary exits with 0 and its log has a line that
begins with ``PASS``. A wall-clock limit, a crash, a failed build or a
passing test without coverage data is a failure. A failing test whose first
failure contains the text that its entry in the known-issues list names is
reported and not counted, by the rule of ``make test`` (see `Running
tests`_), and its data is not merged. The data
of every passing test is merged by ``verilator_coverage``.

The run ends with ``N passed, N failed``, the exclusions, the figures of
every unit, each file below the goal, Verilator's own summary of the RTL
points and one line per cover point, and then ``coverage: target met`` or
``coverage: target not met`` with the reasons. It exits with a non-zero
status unless every test passed, lines and branches each reach the goal,
every exclusion removed at least one point and every cover point is hit.
These files are left in ``$(BUILD_DIR)/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``tests/NAME/``
     - The log, result, processor time and coverage data of one test
   * - ``builds/NAME/``
     - The Verilator output, build log and processor time of one build
   * - ``all.dat``
     - The merged data of every passing test
   * - ``rtl.dat``
     - The line and branch points of the RTL that no exclusion removes,
       folded by source
   * - ``annotated/``
     - The RTL annotated by ``verilator_coverage``, with ``%00`` on points
       that were never hit

Verilator places a line point on each block of statements and a branch
point on each arm of an if, case or conditional operator, only in
procedural code and only in the builds that were run. The figures count
points. Verilator keys a point by instance and by the parameter set of its
module, so the copies of one point from every build and instance are folded
into one, which is hit when any copy was hit. The totals are then Verilator's
own summary of ``rtl.dat``.

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.tsv`` lists every exclusion, one a line, with a file
pattern, the text of the source line on which the point starts (or ``*``
for the whole file) and the reason, separated by tabs. The text is compared
with the whole line, without its leading and trailing blanks, so an
exclusion stays on its line when the code around it changes. The run fails
when the text no longer names a line of its files or when an exclusion
removes no point.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - File
     - Line text
     - Reason
   * - ``rtl/chk/*``
     - Every line
     - The checkers hold the bound assertions and cover statements, which are simulation-only and are not taped out.
   * - ``rtl/csr/gob_csr.sv``
     - ``default: state_q <= CSR_IDLE;``
     - The six states of the register state machine are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/csr/gob_csr_dir.sv``
     - ``default:     state_q <= D_IDLE;``
     - The eleven states of the directory write sequence are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/ingress/gob_ingress_access.sv``
     - ``default:  state_q <= ACC_IDLE;``
     - The five states of the register access are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/recenter/gob_rc_engine.sv``
     - ``default: state <= E_IDLE;``
     - The ten engine states are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/recenter/gob_rc_rows.sv``
     - ``default: ;``
     - The six job states are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/recenter/gob_rc_pull.sv``
     - ``default: state <= P_IDLE;``
     - The seven pull states are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/snap/gob_snap.sv``
     - ``default: rebuild_q[queue] <= RB_IDLE;``
     - The six rebuild states are all decoded, so only an encoding that reset never leaves reaches this arm.
   * - ``rtl/far/gob_far_eng.sv``
     - ``default:     ready[port] = 1'b0;``
     - The case decodes all four far operations of the two-bit code, so this arm cannot be taken.
   * - ``rtl/far/gob_far_eng.sv``
     - ``default:     replay_ready = 1'b0;``
     - The case decodes all four far operations of the two-bit code, so this arm cannot be taken.

Cover point report
~~~~~~~~~~~~~~~~~~

The cover point ids are taken from the table under `Cover points`_. A cover
point is hit when every bin of its covergroup, crosses included, has at
least one sample, and a cover point without a covergroup counts as missed.
Verilator records each bin as a coverage point, but its ``get_coverage()``
returns 0 and it ignores ``binsof``, so the covergroups use plain bins and
crosses only, and the summary script counts the bins itself.

Coverage in CI
~~~~~~~~~~~~~~

CI runs ``make coverage-ci``, because the whole run needs several times the
processor time that CI can give it (see `Coverage run time`_). It keeps the
three builds of the default top-level testbench (``tb_tb_tb``,
``tb_tb_tb_GOB_SIZE_PNR`` and ``tb_tb_tb_GOB_SIZE_FORMAL``) and runs the 31
tests that ``dv/cover/ci_tests.list`` names. The targets are the same as for
the whole run.

The 31 tests were picked from a run of every test of the three builds but
the eleven long measurement tests (``throughput``, ``throughput_ready50``,
``throughput_inside``, the two ``rc_random_latency_`` tests and the six
``rc_drain_jump_`` tests), 266 tests in all, which is what CI ran before.
``dv/cover/pick_tests.py`` reads the data of each test that passed and picks
tests by the points they add per second of processor time, until every RTL
line and branch point that the 265 passing tests reached is reached once,
and every cover point bin twice where two tests reach it. It then drops each
pick whose points the others reach. The report script over the data of the
31 tests gives the same figures as over all 265: 98.7% of the line points
(1,250 of 1,266), 97.0% of the branch points (1,729 of 1,782) and 30 of 30
cover points.

A test that is added to the test lists runs in ``make test`` and ``make
coverage``, but not in ``make coverage-ci`` until it is named in
``dv/cover/ci_tests.list``. Add a test there when it reaches a point that
the listed tests miss, such as a new cover point. A name in the list that
no test list holds fails the run. To pick again, run every
test of the three builds and then the script on the run's folder:

.. code-block:: sh

   make coverage-ci COVER_CI_TESTS=% BUILD_DIR=build/pick
   python3 dv/cover/pick_tests.py build/pick/coverage \
     $(cat build/pick/coverage/tests.txt) >dv/cover/ci_tests.list

Only ``make coverage`` runs the other 235 tests of these builds, the eleven
measurement tests, the unit list and the top-level tests of the no-far,
top-of-book and proof-checker builds, and it must be run before a release.

Unit testbenches
----------------

Besides the recentering unit and the order table, whose testbenches are
described below, these units have a testbench of their own in ``dv/unit``:
the conflation unit (``tb_conflate``), the register unit (``gob_csr_tb``),
the ingress (``gob_ingress_tb``), ``gob_snap`` (``gob_snap_tb``), the side
stage (``tb_side``), the far store alone and with the level store
(``tb_far``, ``tb_far_level``) and ``gob_hazard`` with the level store
(``gob_hazard_tb``). The RAM wrapper's testbench (``tb_ram``) checks the
tiled arrays against the behavioural model of the wrapper, and
``gob_ram_tiled_tb`` tests the tiled form. The ``formal_`` lines of the unit
list run the top-level testbench with the checkers of the proofs bound. The
unit tests run from the unit list, and each prints ``PASS`` or ``FAIL`` as
the top-level tests do.

The side stage testbench also drives caches that wait behind far levels
above the window (bids above the bid window, asks below the ask window), on
both sides and at level spacings of 1, ``LVL_PER_ROW`` and ``LVL_PER_ROW`` + 1
ticks. Besides comparing every published view with its model, it fails any
held view whose first level past ``pull_from`` lies inside the window, even
when the view was owed already. Every far line runs the release fill
scenario, and the others run alone from the ``side_above`` lines with
``+above=N``, where ``+above_trace`` prints each slot at S12. Scenarios 8 to
10 (``side_above_added``, ``side_above_orders`` and ``side_above_runs``) add
orders at cached and uncached far levels above the window, and runs of new
levels ahead of the tail, among removals of the first window levels, as the
design guide (section Completeness) lists them. ``side_above_orders_s79`` is
scenario 9 on a seed that fails (see the known-issues list).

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
     - An empty window with and without a cached best (at the layout size
       with the best far level inside its far bucket), an ADD above the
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
   * - Pulls under recentering
     - A slide and two jumps at once while pulls of their books are
       queued, held and in the backlog behind slow pulls of other books,
       each against its limit, with every held view merged after the
       release, and a backlog side held again by a change of book state on
       the other side, whose merge must carry that event's header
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

Order table unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_ordtab`` drives ``gob_ordtab`` alone. Its harness issues one slot a
cycle from a short queue, and the second slot of a REPLACE in the cycle
after its first. It resolves the book at S3 from a random locate per book,
captures the order outcome at S5 and computes the order forwarding selects
from the keys of S4 to S8. Each book's epoch is kept in the testbench and
changes only while none of the book's slots is in flight. The model
``ordtab_ref_pkg`` keeps the live orders in an associative array and gives
the exception and level operation of every slot, which are checked at S6.
A TABLE_FULL is taken as the design's answer, and the model then drops the
ADD and records the load.

The testbench also checks where the table puts entries, from the banks and
the stash as it reads them. An entry is free to an ADD when it is not valid
or belongs to the ADD's book with an old epoch. An entry of another book is
taken whatever its epoch. A slot is claimable when it is free and no writer
(main slot, engine or sweeper) wrote it in the four cycles before the ADD's
write. The candidate rows come from the order-table hash module, because
the specification does not give that hash.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ADD placement
     - An accepted ADD takes a claimable candidate slot when one exists.
       Otherwise it displaces the entry of a candidate slot that nothing
       wrote in the last four cycles, or it goes to the stash itself. A
       TABLE_FULL is allowed only when no candidate slot is claimable
   * - Displaced entry
     - The stash receives exactly the entry that the displaced slot holds
       in the cycle of the write, so an entry that the sweeper has just
       cleared never comes back. The main slot writes the stash only with
       its own order or with that entry
   * - Bank writes
     - Every valid entry written by the main slot or the engine lies in its
       candidate row of that bank. Only a write of its own order may change
       or clear a live entry, unless the same cycle writes the entry into
       the stash, so neither the sweeper nor a move loses one
   * - Engine moves
     - No engine write places or displaces an entry whose low 16 order ID
       bits match those of an event slot in S2 to S5
   * - Findable
     - After each fill, the stash hammer and the sweep test, every live
       order of the model is held exactly once in the banks or the stash
       with its side, price and quantity, and a cancel of zero of each is
       answered with QTY_MISMATCH, not UNKNOWN_ID
   * - Kicks
     - ``stat.kick`` equals the kicks seen on the bank and stash writes of
       the cycle before
   * - Sweeper
     - No stale entry is left after two passes, the longest pass stays
       within its limit, and the engine drops stale entries

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Cases
   * - Directed
     - One order back to back and at every forwarding distance,
       duplicates, unknown IDs, bad quantities and prices, bad types, CLEAR
       and LIVE, untracked locates, one ID in several books
   * - Random mix
     - Adds, cancels, executes, deletes and replaces at a target load, with
       30% of the events on the previous order
   * - Fills
     - Burst, sequential IDs, 40% ADDs, and half the IDs shared between
       books, each to 95% load with the fill curve printed, and order ID 1
       added in every book of an empty table
   * - Stash hammer
     - New orders hit while they sit in the stash or in motion, near full
       load
   * - Reset
     - A reset under traffic, then the directed cases again
   * - Epochs
     - Stale entries after a book moves on, every book moved on with the
       table nearly full and the sweeper held, then released, and sixteen
       epoch changes of one book with its old orders looked up again

The ``ordtab_fill_`` lines run only the fills (``+fill_only=1``).

Results
-------

The whole suite (``make test``: unit tests and top-level tests, assertions
on) was run by CI on fea9c75, on e62223b and on 0670ff6, and on the RTL of
this release on a84c7db. On a84c7db the runner counted 570 passing tests
and two known failures, ``case_deep_side_far`` and
``side_above_orders_s79``, which have their lines and reasons in the
known-issues list. Coverage was
measured on the part of the top-level list that CI runs, as described in
`Coverage results`_.

The runs below were made on earlier RTL, and the failures that they name
had lines in the known-issues list of their time. The directed cases added
then were run on their own with the test runner, together with every case
of the test list and every simulation test that the design review record
names. The record's proofs and synthesis were not run. The new cases passed
except ``case_far_pull_many_sides``, and the other results matched the
known-issues list.

The stricter case runner, latency monitor and end checks were then run on
the whole top-level test list (not the unit list). It counted 131 passing
tests, 18 failing ones and the 2 known failures. Thirteen of the failures came
from the checks themselves (the far replay and fill tests handing over their
model, and the recentering time limits under trigger waits). They were fixed
in the testbench, and the far replay tests, the fill tests, the
``rc_random_`` tests of the default build, ``rc_two_jumps_pnr``,
``case_rc_third_trigger`` and both throughput tests were run again and pass.
Five still failed. Because the new counter reads move the reset under
traffic in the random tests, ``rc_random_pnr_s74`` then passed although its
line was kept.

The exact excuse for late far pulls (see `Late far pulls`_), the chain and
far-tail refill tests and the refill cases of this release were run on the
RTL of commit 43342a5, not with the whole suite. The first list held the 93
top-level lines whose names contain ``refill``, ``latency``, ``deep_side``,
``exec_top``, ``del_refill``, ``held``, ``far_pull`` or ``rc_drain_jump``,
and the 37 new refill lines. It counted 128 passing tests and the 2 known
failures. ``case_deep_side_far`` failed before. ``rc_random_latency_pnr_s77``
failed only under the exact excuse, because the block held views of a side
whose levels all lay in its window. A second list of 64 far, recentering, park and random lines that
hold or pull far levels, with ``checker_probes``, passed whole. The other
lines of the test list were not run with the exact excuse.

The measurement lines below were run again on commit 43342a5 with the test
runner, three at a time, and printed these figures, each beside its target.
Every line passed. The rates in the table are over every cycle of the
interval. ``rc_two_slides_fill_pnr`` gives 0.861 that way and 0.925 over the
cycles that its own parked beats leave, which is the figure that the test
judges.

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - Figure (test lines)
     - Target
     - Result
   * - Latency (``latency``, ``latency_tob``, ``latency_pnr``)
     - 14 cycles, 15 for a REPLACE
     - Minimum 14, maximum 15 in each
   * - Throughput (``throughput``, ``throughput_ready50``)
     - 0.97 slots per cycle
     - 1.0000 and 1.0000
   * - Throughput with no recentering (``throughput_inside``)
     - 0.97 slots per cycle
     - 1.0000, with no slide or jump
   * - Order table fill (``fill_s41`` to ``fill_s43``)
     - No TABLE_FULL below 85% load
     - First TABLE_FULL at 87.6%, 88.3% and 88.6%
   * - One-bucket slide (``rc_slide_up_far50``, ``rc_slide_up_far100``,
       ``rc_slide_down_far50``, ``rc_slide_down_far100``)
     - 400 cycles
     - 146, 174, 160 and 168
   * - Jump (``rc_jump_empty_far50``, ``rc_jump_empty_far100``,
       ``rc_jump_above_far50``, ``rc_jump_above_far100``)
     - 1,200 cycles
     - 308, 381, 382 and 409
   * - Two jumps at once (``rc_two_jumps_far50``, ``rc_two_jumps_far100``,
       ``rc_two_jumps_pnr``)
     - 1,200 cycles
     - 521, 600 and 199
   * - Two slides at once with the fill (``rc_two_slides_fill_far50``,
       ``rc_two_slides_fill_far100``, ``rc_two_slides_fill_pnr``)
     - 400 cycles
     - 236, 245 and 114
   * - Two jumps at once with the fill (``rc_two_jumps_fill_far50``,
       ``rc_two_jumps_fill_far100``, ``rc_two_jumps_fill_pnr``)
     - 1,200 cycles
     - 211, 228 and 194
   * - Slides and jumps behind queued far pulls (``rc_pull_queue_*``)
     - 400 and 1,200 cycles
     - Slides 76 to 149, jumps 135 to 359, no trigger wait
   * - Other books during one recentering (``rc_slide_*``, ``rc_jump_*``)
     - 0.9 slots per cycle
     - 0.911 to 0.946
   * - Other books during two at once (``rc_two_jumps_*``,
       ``rc_two_slides_fill_*``, ``rc_two_jumps_fill_*``)
     - 0.9 slots per cycle
     - 0.927, 0.935 and 0.900, then 0.907, 0.911 and 0.861 (0.925 judged), then
       0.920, 0.926 and 0.908, each in the order of the lines above
   * - Other books behind queued far pulls (``rc_pull_queue_*``)
     - 0.9 slots per cycle
     - 0.967 to 0.987
   * - Last parked event published after the last release (``rc_slide_*``,
       ``rc_jump_*``, ``rc_two_*``)
     - Reported only
     - 34 to 36 cycles after one recentering. With two, 9 to 11 cycles for
       the first book and 26 to 28 for the second, and -5 for the first at
       the make pnr size, whose jump ends first.

Recentering times of the rc lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every ``rc_`` line of the test list was run with the recentering timer on
the RTL of dbc13c0, two at a time, with ``case_deep_side_far``,
``case_nofar_window_edge`` and ``random_nofar_s17``. Every line passed but
the four ``rc_random`` seeds of the known-issues list, which failed first on
``a_view_full`` as before, and ``case_deep_side_far``. No move passed a
limit. The longest times are given below as claim to release, then trigger
to release over the moves during which no trigger waited. The last column
gives the most trigger-wait cycles counted within the time of one move.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Lines
     - Slides (cycles)
     - Jumps (cycles)
     - Trigger wait (cycles)
   * - ``rc_slide_*``, ``rc_jump_*``, ``rc_two_*``
     - 239 and 248
     - 600 and 609
     - 116
   * - ``rc_pull_queue_*``
     - 143 and 149
     - 348 and 356
     - 81
   * - ``rc_fill_*``
     - 119 and 125
     - 178 and 184
     - 0
   * - ``rc_drain_jump_*``
     - 148 and 154
     - 333 and 339
     - 0
   * - ``rc_evict_race``
     - 176 and 182
     - 336, none without a wait
     - 152
   * - ``rc_random_*``, the 11 that pass
     - 246 and 117
     - 520 and 253
     - 12,342

In the ``rc_random`` lines most moves overlap a trigger wait, and in 8 of
them every move does, so their trigger figure is checked on few moves or
none. Over the moves that overlap a wait it reaches 7,465 cycles for a slide
and 13,024 for a jump (``rc_random_s72``), and 12,342 of the cycles of that
jump were counted as trigger waits.

Rare meetings and alternating bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases and refill lines below were written from the interface
specification (sections Publication, Latency, Rebuild and Concurrent requests)
and run with the test runner in the simulator, two at a time, on the RTL of
commit b32de91. Every line passed except
``case_va_refill_replace_past_tail_nofar``, and the lines below printed these
figures.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Result
   * - ``case_va_held_other_side_add``
     - Passes. 48 views were held for a far pull, one in each round, and each
       held run was excused. All 441 updates left on the direct path. The
       other side's updates and every update after a merge left at 14 cycles,
       and no side was published twice for one event.
   * - ``case_va_clear_pull_pending``, ``case_va_clear_pull_pending_latency``
     - Pass. One view was held in each of the 17 rounds, and with the latency
       check all 327 other direct-path updates left at 14 cycles. No level of
       the dropped pulls came back after the CLEAR.
   * - ``case_va_clear_pull_slide``
     - Passes, with 8 slides in its 13 rounds. The case bounds the count from
       above only, because a CLEAR applied before an engine claims the book
       leaves the engine nothing to move.
   * - ``case_va_clear_pull_jump``
     - Passes, with 7 jumps in its 12 rounds, bounded in the same way
   * - ``refill_alternate_`` lines without far levels in the view
     - Pass. Each of the seven lines sent 2,714 to 4,060 DELETEs of the
       best, 1,260 to 3,816 REPLACEs across the best and 123 to 515 new
       levels behind a full cache (31 to 649 more behind the fifth level),
       in four or six turns of backpressure. Every one of the 5,331 to 5,805
       checked direct-path updates of each line left at 14 or 15 cycles, and
       no view was held.
   * - ``refill_alternate_far_drain_sparse17_s288``
     - Passes. Views reached the far levels, and 82 late far pulls held 103
       view changes, each excused. The other 5,897 direct-path updates left at
       14 or 15 cycles.
   * - ``case_va_refill_replace_past_tail``,
       ``case_va_refill_replace_past_tail_nofar``
     - The default build passes. The no-far build failed ``a_view_full`` and
       ``a_refill_full`` on b32de91 and published the last view with four
       levels. It passes since the refill prediction counts an added order as
       a new level only when its tick was empty. The case was written from the events
       around the failure of ``refill_nofar_replace_drain_sparse16_s235`` in
       Verilator (see `Full coverage run`_).
   * - ``case_va_excq_flush_traffic``
     - Passes. Of 342 entries, 185 were flushed and 157 popped. In 14 of the
       17 rounds the flush fell among the queued entries, with up to four
       entries queued between its handshake and its response, and the kept
       ones were always the younger. With the queue cycle of a reject taken
       as 9 cycles instead of 6, the same case fails, so the check notices an
       error of three cycles in either the block or the specification's
       figure.

Removal runs
~~~~~~~~~~~~

The ``refill_run_`` cases and lines were written from the interface
specification (sections Latency and Levels and views) and run with the test
runner in the simulator, two at a time, on the RTL of commit ee3a3f2, whose
RTL is that of baa08d5. All 56 lines passed. The 54 lines other than
``case_refill_run_far_merge`` and ``case_refill_run_far_merge_tob`` were also
run in Verilator with ``make coverage`` and ``COVER_LISTS`` naming them, and
all of them passed there too. The 56 lines were run again in the simulator
on the RTL of commit bb12607, which searches the held rows at S12 from the
filled cache's tail, and all of them passed. A case takes 3 to 20 seconds in
the simulator and a random line 13 to 32 seconds, with the machine shared.
The figures below are those of the first run.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Tests
     - Result
   * - Cases without far levels in the view
     - Pass. Each of the 29 lines checked 28 to 95 direct-path updates, every
       one at 14 cycles, or 15 for a REPLACE, and no view was held.
   * - ``case_refill_run_far_pull``, ``case_refill_run_far_pull_pnr``,
       ``case_refill_run_far_merge``
     - Pass. Only views whose first missing level was far waited, in 6, 3 and
       1 excused late pulls, and every other direct-path update left at its
       fixed latency. In ``case_refill_run_far_merge`` the one late pull held
       168 view changes, and its 129 checked direct-path updates left at 14 or
       15 cycles. The top-of-book lines of these cases held no view.
   * - Random lines without far levels
     - Pass. Each of the 18 lines sent 429 to 594 runs and checked 7,611 to
       11,405 direct-path updates, all at 14 or 15 cycles. Every line sent 390
       to 572 same-tick pairs and took 161 to 651 orders off levels that stay.
       The dense lanes made 17 to 76 new ninth levels and 156 to 252 REPLACEs
       of the best behind the eighth. The default-build lanes at spacing 16
       and 17, which hold at most 10 levels, sent no REPLACE of the best
       behind the eighth and almost no new level behind it, so the directed
       cases stand for those mixes on such sides.
   * - ``refill_run_far_sparse16_s306``, ``refill_run_far_dense_s307``,
       ``refill_run_pnr_far_sparse3_s315``
     - Pass. 637, 4 and 12 late far pulls were excused, and the other
       direct-path updates left at 14 or 15 cycles.

Register accesses under load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``csr_meet`` mode runs register accesses of a book in the same cycles as
the events of that book, which the directed cases cannot do, because every
register command of a case file other than ``dir_now`` and ``undir_now``
first drains the pipeline. Only accesses
whose outcome the interface specification fixes under traffic are made, so
the model needs no change. A base is never written, because a base write
with events in flight is undefined. The checks are the following:

* The busy book's own directory entry, written again, answers OKAY, and a
  second locate for it answers SLVERR. Both entries read back unchanged.
* ``BOOK_STATE`` reads LIVE for the busy book and STALE for the other,
  which is marked again on every round.
* ``BOOK_APPLIED`` lies between the busy book's beats taken 15 cycles or more
  before the read's address handshake and those taken 12 cycles or more
  before its data. An event is counted 13 cycles after it is taken, so each
  bound has one cycle of slack. It never falls, and after the drain it
  equals the beats taken.
* ``CNT_ACC_ADD``, read low half first, never exceeds the ADDs taken by the
  cycle of its data and never falls.
* A ``DIR_ENTRY`` or ``BOOK_BASE`` read takes at most 18 cycles more from its
  address handshake to its data than the longest of four reads on a quiet
  input, because the specification grants it the RAM at most 18 cycles
  after its first refusal. No REPLACE is sent, so the extra cycle after a
  REPLACE does not apply.

The latency monitor checks every update of both books on the direct path
meanwhile, and the end check compares every counter and book counter.

RAM reads beside replays
~~~~~~~~~~~~~~~~~~~~~~~~

The ``read_bound`` mode checks the grant limit of the directory and base
RAMs where replay and engine slots take them. The specification fixes no
time for a read on a quiet input, only that a refused read is granted at most
18 cycles after its first refusal. A read on a quiet input is never refused,
and under load its first refusal cannot come before the cycle in which it
would have been granted on a quiet input. A ``DIR_ENTRY`` or ``BOOK_BASE``
read may therefore take at most 18 cycles more from its address handshake to
``s_axil_rvalid`` than on a quiet input. The same holds for the read of the
old entry that a ``DIR_ENTRY`` write makes, counted from the write's last
handshake to ``s_axil_bvalid``. No REPLACE is taken at the input, so the
extra cycle after one does not apply. With ``+parked_replace`` a third of
the parked snapshot beats are REPLACEs, whose second slots, replayed, put a
base read's free slot off by a cycle.

The test first times each access on a quiet input for each of its seven
books. Book 0 then gets a CLEAR, 450 snapshot ADDs on consecutive beats and
a LIVE, four times, so that its queue replays every other cycle while books
1 to 5 take the other input cycles with valid events. In the default build
book 6 then holds 200 bid levels at the bottom of its range, and an ADD 700
ticks above them, followed 1,300 beats later by its DELETE, jumps the
window up and back 12 times. Meanwhile a second process reads ``DIR_ENTRY``
and ``BOOK_BASE`` of each book in turn, with a ``DIR_SEL`` or ``BOOK_SEL``
write before each read, and on every other turn writes the book's own entry
again, which answers OKAY and changes nothing. Every access that takes longer
than its quiet time plus 18 cycles fails the test at its end, and the test
prints the count and the longest time of each kind in each part.

The quiet times are 10 cycles for a ``DIR_ENTRY`` read, 8 for a ``BOOK_BASE``
read and 18 for a ``DIR_ENTRY`` write, so the limits are 28, 26 and 36.

Meetings under bursts
~~~~~~~~~~~~~~~~~~~~~

The cases and tests below were written from the interface specification
(sections Park queues, Rebuild, Sequence gaps, Clock and reset, Directory
window, Input flow control and Concurrent requests) and run with the test
runner in the simulator, two at a time, on the RTL of commit baa08d5. The
failing ones are in the known-issues list. Times are wall times of one such
run on a shared machine and add up to 279 s. A failing line stops at its
first failure.

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - Test
     - Time
     - Result
   * - ``case_probe_clear_meets_slide``
     - 12 s
     - Passes, with 18 UNKNOWN_ID entries for the orders of the old epochs
   * - ``case_probe_clear_park_full``, ``case_probe_clear_park_full_pnr``
     - 11 s, 3 s
     - Pass. The default size stalled 128 cycles on the full queue.
   * - ``case_probe_clear_fourth_queue``
     - 8 s
     - Passes. The fourth CLEAR took the last queue without a stall, and the
       two CLEARs that found every queue bound stalled 62 cycles.
   * - ``case_probe_replace_at_release``
     - 17 s
     - Passes, with 16 REPLACEs out of range
   * - ``case_probe_gap_epoch_limit_pnr``
     - 3 s
     - Passes. The gap on the CLEAR that waits at the epoch limit is carried.
   * - ``case_probe_trigger_wait_clear``
     - 8 s
     - Passes. ``CNT_TRIG_WAIT`` counted 201 cycles, so triggers waited
       behind the CLEARs.
   * - ``case_probe_replace_at_jump``
     - 7 s
     - Passes, with 24 jumps and 8 REPLACEs out of range
   * - ``case_probe_stash_clear_pnr``
     - 5 s
     - Passes. 24 ADDs past the stash were TABLE_FULL, each at 85% load or
       more, and none after the CLEARs.
   * - ``case_probe_hold_recenter_clear``
     - 11 s
     - Passes, with exactly one update for every dirty side after each hold
   * - ``case_probe_reset_clear_wait``, ``case_probe_reset_clear_wait_pnr``
     - 12 s, 4 s
     - Pass
   * - ``case_probe_gap_clear``, ``case_probe_gap_clear_nofar``
     - 5 s, 3 s
     - Failed in the last round on the RTL before the ingress raised the gap
       whatever slot S3 holds, when the gap on the CLEAR that waits for a
       queue was not counted in ``CNT_SEQ_GAP``. Pass since.
   * - ``csr_meet_s401``, ``csr_meet_pnr_s402``
     - 6 s, 3 s
     - Pass. The longest ``BOOK_BASE`` read under load takes 26 cycles
       against 8 on a quiet input, and the longest ``DIR_ENTRY`` read 28
       against 10, at both sizes.
   * - ``random_nofar_s3017``
     - 45 s
     - Failed on a gap flag missing after a CLEAR that carries a gap, the
       fault of ``case_probe_gap_clear``. Passes since it was fixed.
   * - ``rc_random_s3071``, ``rc_random_pnr_s3074``, ``rc_random_s3171``,
       ``rc_random_s3172``
     - 54 s, 17 s, 24 s, 21 s
     - Failed ``a_view_full`` and ``a_short_pulls`` during runs of DELETEs on
       one book, before the model saw a short update. All four pass since
       the cache reserves places for uncached far levels above the window
       (design guide, section Refill)

The five random lines are seeds that failed among 61 probe runs of the
random, rebuild, hold, recentering, latency, drain-and-jump (also with its
reset in mid-recentering), release-fill, park-queue, far-full, eviction and
fill tests of the list, on seeds 3011 to 3276. The random, rebuild and
recentering runs used 40,000 or 60,000 events where the list uses 20,000,
the hold runs 12,000 where it uses 4,000, with other book counts and rebuild
rates, in the default, no-far, top-of-book, make pnr and formal builds and
sizes, with a random initial state on most of them. 56 passed. The failing seeds are kept with fewer events where the
failure still falls in the same part of the run, and the seeds that passed
are not kept in the list. Every failure of ``rc_random`` came from the
short-view assertions. Apart from ``random_nofar_s3017``, no probe seed of
the rebuild, hold, park-queue or far-full tests failed.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage-ci`` was run with ``JOBS=3`` on the RTL and testbench of
commit 43342a5, with the cover points and exclusions of this release. The
machine ran other work at the same time, at a load of 24 to 36 on its 8
cores. It ran the 193 tests that CI runs, of which 190 passed and 3 failed.
The failures are ``case_deep_side_far``, which also fails in the simulator,
and ``refill_sparse16_s203`` and ``rc_two_jumps_pnr``, which pass in the
simulator but not with Verilator's random stream. All three have lines in
the known-issues list, so they are reported and not counted, and their data
is not merged. The figures below come from the 190 passing tests. The nine
measurement tests that CI leaves out were run too, and they add no point to
these figures.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Line points
     - Branch points
   * - common
     - 100.0% (4 of 4)
     - 100.0% (8 of 8)
   * - conflate
     - 100.0% (53 of 53)
     - 98.7% (75 of 76)
   * - csr
     - 91.6% (152 of 166)
     - 88.5% (154 of 174)
   * - far
     - 99.3% (146 of 147)
     - 94.3% (149 of 158)
   * - hazard
     - 100.0% (91 of 91)
     - 100.0% (84 of 84)
   * - ingress
     - 100.0% (25 of 25)
     - 92.1% (35 of 38)
   * - level
     - 100.0% (26 of 26)
     - 94.6% (53 of 56)
   * - ordtab
     - 100.0% (187 of 187)
     - 98.8% (162 of 164)
   * - recenter
     - 97.1% (165 of 170)
     - 97.2% (418 of 430)
   * - side
     - 100.0% (265 of 265)
     - 98.6% (363 of 368)
   * - snap
     - 100.0% (33 of 33)
     - 100.0% (50 of 50)
   * - Total
     - 98.3% (1,147 of 1,167)
     - 96.6% (1,551 of 1,606)

Lines and branches reach 90% in total. Every one of the 30 cover points was
hit, CP28 among them (17 samples). The samples of each are given under `Cover
points`_. Every exclusion removed its point, and the checkers of
``rtl/chk/`` removed 144.

Five files stay below 90% in lines or branches, because the top-level tests
do not reach these paths. The unit tests of the csr, ingress and far units
may reach some of them, but they are not part of this run.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - File
     - Lines
     - Branches
     - Paths not reached
   * - ``rtl/csr/gob_csr.sv``
     - 88.9%
     - 77.8%
     - Accesses to the VERSION, SCRATCH, CTRL and IRQ_STATUS registers,
       and the SLVERR of an unmapped address
   * - ``rtl/csr/gob_csr_dir.sv``
     - 95.0%
     - 86.4%
     - A directory read, since the top-level tests only write it
   * - ``rtl/far/gob_far_eng.sv``
     - 100%
     - 87.0%
     - A far operation sent round again, with the younger operations
       squashed behind it
   * - ``rtl/far/gob_far_sweep.sv``
     - 91.7%
     - 75.0%
     - A sweep write that finds its bank's buffer full and retries
   * - ``rtl/ingress/gob_ingress_access.sv``
     - 100%
     - 70.0%
     - A directory read of the register access that is refused the second
       read port and counts its tries

Full coverage run
~~~~~~~~~~~~~~~~~

``make coverage BUILD_DIR=build/verify JOBS=3`` was started on commit b32de91
(RTL, testbench and test lists), while other work held the load of the 8
cores at 20 to 30. Its plan holds 365 tests in 54 builds. Under that load a
top-level build took 28 to 34 minutes of wall time (465 s of processor time
for ``tb_tb_tb``), and builds take the job slots ahead of tests, so after 45
minutes four builds had finished and no test had started. At that rate the
54 builds alone would have needed several hours, so the run was stopped and
started again with ``COVER_BUILDS`` naming the four finished builds
(``tb_tb_tb``, ``tb_tb_tb_GOB_SIZE_PNR``, ``tb_tb_tb_nofar`` and
``conflate_tb_conflate``). That second run kept the builds and ran their 283
tests: the 277 top-level tests of the default build at the default and make
pnr sizes and of the no-far build, the nine long measurement tests among
them, and the 6 conflation unit tests. A third run added
``tb_tb_tb_GOB_SIZE_FORMAL``, whose build the first run had started, kept
the 281 tests that had passed, and ran the 8 formal-size tests and the 2
known failures again. The figures below are those of the third run's report,
over 291 tests in 5 builds.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Tests
     - 289 passed, 0 failed, 2 known failing (``case_deep_side_far`` and
       ``refill_nofar_replace_drain_sparse16_s235``, see the known-issues
       list), neither counted nor merged
   * - Line points of the RTL
     - 98.6% (1,203 of 1,220)
   * - Branch points of the RTL
     - 97.0% (1,657 of 1,708)
   * - Cover points
     - 30 of 30. The second run, without the formal-size build, hit 28,
       because the cases written for CP24's FAR_FULL bin and for CP29 run
       at the formal size.
   * - Exclusions
     - Every exclusion removed its point, and ``rtl/chk/`` removed 157
   * - Report
     - ``coverage: target met`` over these 291 tests, which is not the
       target of the whole run
   * - Wall time
     - 45 minutes for the stopped run, in builds only, 71 minutes for the
       second run and 7 minutes for the third
   * - Processor time
     - 1,522 s for the three top-level builds of the first run (the other
       builds' share of it was not kept), 3,459 s for the second run and
       417 s for the third. The report counts 3,615 s in the 291 tests.

The second run's report gave 98.5% of the line points (1,202) and the same
branch figure. The formal-size tests add one line and one branch point of
the order table.

Two tests failed under Verilator, and both have their lines in the
known-issues list. ``case_deep_side_far`` fails in the simulator as well.
``refill_nofar_replace_drain_sparse16_s235`` passes in the simulator, but
Verilator's random stream gives it other traffic, and at seq 3520 the no-far
build published a bid view of four levels where the model has five. The
events before it were written as ``va_refill_replace_past_tail``, which fails
in the no-far build in the simulator too, so the fault lies in the design and
not in the testbench under Verilator.

Five files stay below 90% in lines or branches. The points not reached are
given by line from ``rtl.dat``, with the paths that the earlier CI run found
for them.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 48

   * - File
     - Lines
     - Branches
     - Points not reached
   * - ``rtl/csr/gob_csr.sv``
     - 88.9%
     - 77.8%
     - Lines 293 to 295, 298, 339, 340, 343, 525, 548, 555 and 595, and
       branches at 535, 544, 556, 564, 571, 578, 588, 611, 621, 627 and 633
       (accesses to ``VERSION``, ``SCRATCH``, ``CTRL`` and ``IRQ_STATUS``,
       and the SLVERR of an unmapped address)
   * - ``rtl/csr/gob_csr_dir.sv``
     - 95.0%
     - 86.4%
     - Line 94 and branches at 91 and 95 (a directory read)
   * - ``rtl/far/gob_far_eng.sv``
     - 100%
     - 87.0%
     - Branches at 298, 299, 445, 448 and 452 (a far operation sent round
       again, with the younger ones squashed behind it)
   * - ``rtl/far/gob_far_sweep.sv``
     - 100%
     - 87.5%
     - The branch at 140 (a sweep write that finds its bank's buffer full)
   * - ``rtl/ingress/gob_ingress_access.sv``
     - 100%
     - 70.0%
     - Branches at 52 and 70 (a directory read refused the second read
       port)

Once the load had fallen, a fourth run built ``tb_tb_tb_tob`` and
``tb_tb_tb_nofar_GOB_SIZE_PNR`` on the testbench of this release, with the
RTL unchanged, and ran their 14 tests, which all passed (5 minutes of wall
time, 781 s of processor time). Its report covers those 14 tests alone.

A fifth run built the ten csr, ingress and far unit testbenches and ran
their 10 tests, and a sixth was stopped after 6 of the remaining 37 builds,
whose 15 order table, hazard, recentering and proof-checker tests a seventh
run then passed. Every one of these 25 unit tests passed.

The data of every test that passed in these runs, 328 tests, was then merged
by the same report script over a folder that lists them (the RTL is the same
in every run):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Tests
     - 328 passed, 0 failed, 2 known failing, of the 365 in the plan
   * - Line points of the RTL
     - 100.0% (1,225 of 1,225)
   * - Branch points of the RTL
     - 99.2% (1,699 of 1,712)
   * - Cover points
     - 30 of 30
   * - Files below 90%
     - ``rtl/common/gob_ram_tiled.sv`` (branches 75.0%, the branch at line
       102) and ``rtl/far/gob_far_sweep.sv`` (branches 87.5%, the branch at
       line 140)

The unit tests reach every point that the five files listed above missed in
the top-level tests, except the one of the far sweeper. The tiled RAM is read
only by the csr unit's ASAP7 build in this set.

Both points below 90% can be reached in a shipped build, so neither is
excluded:

- ``gob_ram_tiled`` line 102 takes the second port's address to a tile row
  when the RAM is banked and the main read does not use that row. The csr
  unit's RAMs are not banked, so its ASAP7 build never takes that arm. At
  the full size the level store and the order table are banked macro RAMs
  in the ASAP7 build. The tiled RAM unit test (``ram_tiled``), which has a
  banked form, takes both arms, but it was not in the merged set. A run of
  ``ram_tiled`` and ``csr_asap7`` alone on this release reaches all 12
  branch points of ``gob_ram_tiled``.
- ``gob_far_sweep`` line 140 picks the next row while the sweeper is
  stalled. The arm after a refused push (no retry of the row) is taken when
  an engine write holds the write buffers in the cycle of a stale row's
  push, and no test made that happen. The far unit test now gives a book a
  new epoch and runs the engines alone for one sweep length while the
  sweeper clears it (``tb_far: stale epochs with engine traffic``). In
  Verilator ``far_default`` took that arm 51 times. The top-level tests of
  the CI set never stall the sweeper, so neither arm of line 140 is reached
  there.

The other 31 builds and their 35 tests were not run in Verilator: 31 unit
tests (of the side, snap, far level, RAM and tiled RAM builds, the conflation
unit at the reduced sizes, the hazard and order table units at the formal
size, the recentering unit at the make pnr size and the proof-checker builds)
and 4 top-level tests (the top-of-book build at the
make pnr size with and without the far store, the no-far build at the formal
size and a proof-checker build). Their failures, if any, and their share of
the figures are not known, so the whole target is not shown to be met.

The whole run was started again on the RTL of baa08d5, with the far unit
test of cc5cfa2 and 395 tests in 54 builds, as ``make coverage
BUILD_DIR=DIR JOBS=3`` in the folder of the ``make coverage-ci`` run of
`Coverage run time`_, so it kept that run's 3 builds and 31 passing tests.
It was stopped after 14 of its 54 builds, before any of its other tests
had run, because the builds take the job slots ahead of the tests. A run on
30a8f27 with ``JOBS=4``, beside a layout and the full proof set, was
stopped after 20 minutes with 12 builds started. Neither gives a result.

The new tests of this release were run in Verilator on their own, in
a run of the two default-build binaries built from the testbench that holds
them. All 17 of its lines passed: the 14 lines written before
``va_refill_replace_past_tail`` and three older ``va_`` cases.

The recentering measurements (``rc_slide_``, ``rc_jump_`` and
``rc_two_jumps_`` tests) now run in Verilator, and all but
``rc_two_jumps_pnr`` pass. They once ended in ``free()``
with a corrupted heap, because Verilator 5.052 frees an invalid pointer
when a task that waits is passed a conditional expression of two string
parameters. The testbench assigns the string to a variable before the call.

Coverage run time
~~~~~~~~~~~~~~~~~

The C++ compile of the top-level testbench takes most of the time of a
build, and it was measured at three optimisation levels on one build of
``tb_tb_tb``, compiled with three jobs at a load of about 28. The tests were
run on each binary. The figures are processor time in seconds.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Level
     - Build (C++)
     - ``case_exec_top_six``
     - ``random_s12``
   * - ``-O0``
     - 388
     - 64.7
     - not run
   * - ``-O1``
     - 474
     - 9.2
     - 21.8
   * - ``-Os``
     - 639
     - 6.5
     - 18.8

``-O0`` runs the tests about seven times slower. ``-Os`` takes 165 s more
per build and saves 15% to 30% of a test. In the CI set, whose tests take
about 1,800 s at ``-O1``, that costs about 500 s and saves at most about
500 s, and in the whole run most builds have only a few tests, so ``-O1`` is
the default. ``-O2`` was not measured. The build column is the C++ compile
alone, and Verilator's own step adds about 13 s.

``make coverage-ci`` was then run from scratch on a clean clone of commit
8d4e72a, with an empty ``HOME`` and ``JOBS=3``, at a load of 8 to 21 on the
8 cores. It gave the same figures and samples as above, and
``/usr/bin/time`` measured:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Processor time
     - Wall time
   * - Three builds
     - 1,451 s
     - run in parallel
   * - 193 tests, the longest 32 s (``fill_s41``)
     - 1,841 s
     - run in parallel
   * - Whole run
     - 3,305 s (55 minutes)
     - 1,570 s (26 minutes)

That is within the 60 minutes of processor time that CI gives coverage.
In ``.ci/run`` on a clean clone of fea9c75, with 7 jobs on 8 cores, the
proofs beside it and one layout run of two threads on the same machine, the
CI part ran 265 tests in 704 s of wall time and 71 minutes of processor time
(1,545 s in builds and 2,665 s in tests), and reached 98.7% of the line
points, 97.0% of the branch points and all 30 cover points. That is 11
minutes over the 60 minutes of processor time that CI gives coverage, since
the tests added on this release joined the CI part. The whole ``.ci/run``
took 28.5 minutes of wall time and 163 minutes of processor time there,
within the limit of 180, and the README gives every stage. The whole ``make coverage`` has 14 top-level builds of
about 450 to 500 s each and 38 unit builds, so it needs several times the
processor time of the CI part.

On this release ``make coverage-ci BUILD_DIR=DIR JOBS=3`` was run alone from
an empty folder, at a load of about 15 to 25 on the 8 cores, before and
after the pick of its tests:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run
     - Builds
     - Tests
     - Processor time
     - Wall time
   * - 266 tests of the three builds
     - 1,546 s
     - 2,608 s
     - 4,179 s (69.7 minutes)
     - 33.7 minutes
   * - 31 picked tests
     - 1,401 s
     - 242 s
     - 1,652 s (27.5 minutes)
     - 9.8 minutes

The processor time of a whole run, as ``/usr/bin/time`` gives it, also holds
Verilator's own steps and the report, which the build and test columns do
not.

Mutants
-------

A mutant is a one-line fault put into a copy of the RTL to show that the
tests notice it. The table ``dv/mutants/mutants.tsv`` holds 30 of them, one
a row, and says that every row is a deliberate test bug. Its columns are
separated by tabs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Contents
   * - ``id``
     - ``m01`` to ``m30``
   * - ``file``
     - The RTL file, from the top of the repository. Its folder under
       ``rtl/`` names the unit of the row.
   * - ``old``, ``new``
     - The text that is replaced and its replacement, with their leading
       spaces. The old text must occur exactly once in its file, and the
       file must stay formatted with the new text.
   * - ``kind``
     - ``control`` or ``data``, 15 of each
   * - ``test``
     - The test line that kills the mutant, named as in the test lists, or
       ``eqy:CONFIG`` for a mutant that the eqy configuration
       ``dv/mutants/CONFIG`` proves equivalent. It is the fastest killing
       test found, and a test of the row's own unit wherever one kills it.
   * - ``drawn``
     - The commit whose RTL the line was drawn from
   * - ``waiver``
     - The reason why a surviving mutant is accepted. At most two rows may
       carry one.

Drawing the lines
~~~~~~~~~~~~~~~~~

The 30 lines were drawn once, from the RTL of commit 56896e6. This command
draws them again and prints the same 30 lines:

.. code-block:: sh

   make mutants-draw

It extracts ``rtl/`` of the commit that ``DRAW_FROM`` names (56896e6 unless
set) into the build folder and lists the candidate lines of the unit
folders with ``dv/mutants/candidates.awk``. The unit folders are all folders
of ``rtl/`` except ``chk``, ``if``, ``pkg`` and ``top``. Comments,
declarations, blank lines, block structure, port connections and lines
whose text occurs more than once in their file are left out. A candidate is
a control line when it holds a condition (an if, a case or case label, a
loop, a ``?:`` select, or a logical or relational operator) or assigns a
signal named as a valid, ready, enable, state, select, request, grant or
flag, and a data line otherwise. Of the 4,065 candidates, 2,179 were control
lines and 1,886 data lines, and ``shuf -n 15 --random-source=<(yes
gairdner-obe)`` took 15 of each. The fault on each drawn line was then
written by hand.

Rows ``m02``, ``m24`` and ``m30`` were drawn again from commit d5644ca. The
compare of ``m02`` had moved into a function, and the lines of ``m24`` and
``m30`` had lost the alignment that made their text unique in the file.

After the tree was formatted with Verible, the old text of every row was
checked to occur exactly once in its file, and every row was applied to a
copy whose changed file was checked with ``verible-verilog-format
--verify``. All 30 rows passed both checks as they stood, so no old or new
text was changed. ``make mutants`` repeats both checks on every run.

The share of each unit is the number of its rows. The draw took its lines
from all units at once, so each unit could expect a share in proportion
to its candidate lines, which roughly follow its size.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 16 18 18

   * - Unit
     - RTL lines at 56896e6
     - RTL lines now
     - Candidates
     - Share by lines
     - Rows (control)
   * - ``common``
     - 250
     - 252
     - 49
     - 0.5
     - 0
   * - ``conflate``
     - 669
     - 780
     - 202
     - 1.5
     - 0
   * - ``csr``
     - 1,662
     - 1,762
     - 481
     - 3.7
     - 2 (1)
   * - ``far``
     - 2,027
     - 2,085
     - 609
     - 4.5
     - 5 (3)
   * - ``hazard``
     - 1,030
     - 1,057
     - 345
     - 2.3
     - 3 (1)
   * - ``ingress``
     - 442
     - 480
     - 114
     - 1.0
     - 3 (2)
   * - ``level``
     - 332
     - 403
     - 114
     - 0.7
     - 0
   * - ``ordtab``
     - 1,991
     - 2,120
     - 571
     - 4.4
     - 10 (5)
   * - ``recenter``
     - 2,276
     - 3,642
     - 666
     - 5.0
     - 3 (1)
   * - ``side``
     - 2,592
     - 4,252
     - 767
     - 5.7
     - 2 (1)
   * - ``snap``
     - 387
     - 460
     - 147
     - 0.9
     - 2 (1)
   * - All
     - 13,658
     - 17,293
     - 4,065
     - 30
     - 30 (15)

The share by lines is 30 times the unit's part of the RTL lines at
56896e6. The draw left the shares uneven. The order table has 10 rows
against 4.4, the side stage 2 against 5.7 and the recentering engines 3
against 5.0, and ``conflate``, ``level`` and ``common`` drew no line. The
table is kept as drawn, because a line is drawn again only when it has gone
from the RTL.

Running mutants
~~~~~~~~~~~~~~~

``make mutants`` runs the rows of the units in ``MUTANT_UNITS``, which are
all units of the table except those in ``MUTANT_PENDING``. ``JOBS`` sets
the number of jobs (2 unless set). ``MUTANT_UNITS=far`` runs one unit's
rows, ``MUTANT_ROWS="m04 m25"`` runs only the rows named, and
``MUTANT_TABLE=FILE`` runs another table of the same form. Make runs the
rules of ``dv/mutants/mutants.mk``, with one target for each row and one
for each distinct test, so that each test runs once on an unmutated copy
of the sources before the rows that name it. Proof rows start first,
because they take longest. Every job works in its own copy of ``rtl/``,
``dv/``, ``include/`` and ``tools/`` under ``$(BUILD_DIR)/mutants``, and the
repository itself is never changed.

For each row, ``dv/mutants/mutant.sh`` replaces the old text in the copy,
checks that it occurred exactly once, that the file changed and that it is
still formatted. For a test row it then checks that the clean run of the
test passed, runs the test line in the copy with the test runner, and reads
a failed log with the verdict script, both in ``tools/``. For a proof row
it writes the repository in place of ``@GOLD@`` and the copy in place of
``@GATE@`` in the configuration and runs eqy on it. Each row ends with one
of these verdicts:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - When
   * - ``KILLED``
     - The test failed on a testbench check, a bound assertion or the
       testbench's cycle watchdog
   * - ``EQUIVALENT``
     - eqy proved every partition equivalent
   * - ``WAIVED``
     - The test passed, and the row carries a waiver
   * - ``SURVIVED``
     - The test passed and the row carries no waiver, or eqy found a
       partition not equivalent
   * - ``ERROR``
     - The old text did not occur exactly once (a line that has gone
       shows as ``the old text occurs 0 times in FILE``), the new text left
       the file unchanged or unformatted, the test is not named exactly
       once in the test lists, the clean run of the test did not pass, the
       build failed, the simulator crashed, the log holds no verdict, the
       test reached ``MUTANT_TEST_TIMEOUT`` (600 s unless set), or eqy gave
       no verdict within ``MUTANT_PROOF_TIMEOUT`` (1,200 s unless set)

A build error or a wall-clock time-out is never a kill. Each job prints a
line as it ends, ``BASE TEST pass (N s)`` for a clean run and ``VERDICT ID
TIME DETAIL`` for a row (for example ``KILLED m05 1s snap_pnr: assertion
a_eng_zero_only``). The run then prints a line of counts for each unit and
ends with a summary such as ``mutants: 27 killed, 3 equivalent, 0 waived,
0 survived, 0 errors``. It exits with a non-zero status if a row survived
without a waiver, if any row ended in an error or left no result, or if
the table carries more than two waivers.

Mutants in CI
~~~~~~~~~~~~~

CI runs ``make mutants`` after lint, test and elab, with one job per core,
and fails if it exits with a non-zero status or prints no summary. A unit's
rows join CI as soon as its own tests pass. Until then the unit is named in
``MUTANT_PENDING`` in ``dv/mutants/mutants.mk``, its rows are left out, and
the run prints it as a unit still to come. On this release the unit tests
of every unit that has a row pass, and so do the tests that the rows name,
so ``MUTANT_PENDING`` is empty and CI runs all 30 rows. ``conflate``,
``level`` and ``common`` have no rows to come, because the draw gave them
none.

Drawing a line again
~~~~~~~~~~~~~~~~~~~~

A change to the RTL can remove a drawn line. If the line still exists with
other spacing or in another file of the same unit, update the row's file
and old text to it and keep its fault and test. Otherwise draw the row
again from the committed RTL of its unit, on a commit that holds the RTL
change:

.. code-block:: sh

   make mutants-redraw ROW=m04

It extracts ``rtl/UNIT`` of ``HEAD`` for the unit of the row, lists the
candidate lines of that unit with ``candidates.awk``, keeps those of the
row's kind, leaves out lines that hold the old text of another row, and
takes one with ``shuf -n 1 --random-source=<(yes gairdner-obe-m04)``. The
same commit and row therefore always give the same line. It prints the line
with its file, line number and the commit. Then update the row:

#. Write the fault on the drawn line by hand, as for the first draw, so
   that the file stays formatted.
#. Put the file, old text and new text into the row, keep its kind, and
   put the commit into the drawn column.
#. Find the fastest test that kills it, a test of the unit's own where one
   does. To compare tests, write the row once for each test into a scratch
   table, with ids such as ``m041`` and ``m042``, and run it with
   ``make mutants MUTANT_TABLE=FILE``.
#. If no test kills it, write a test for it from the specification or prove
   it equivalent with an eqy configuration. Only a row that neither can
   settle may carry a waiver with its reason, and at most two rows may.

Never draw a row again because its mutant survives.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Three mutants are proved equivalent by eqy at the default size, ``m01``
and ``m24`` on their unit and ``m30`` on the order resolve with the
pipeline register that carries its outcome to S6. The gold design is the
unit as it is and the gate design is the mutant's copy. Partitions are proved by induction of depth 2 and, where that
gives no answer, by PDR.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Mutant
     - Configuration
     - Why it is equivalent
   * - ``m01``
     - ``m01_far_sweep.eqy``
     - It sets the reset value of the far sweeper's ``clear_dirty_q``, which
       is read only while ``clear_q`` is set. ``clear_q`` resets in the same
       cycles, and the first cycle after reset loads ``clear_dirty_q``
       before ``clear_q`` can rise. The configuration leaves these two
       registers and the stall terms unmatched, so they stay in the
       partitions that read them.
   * - ``m24``
     - ``m24_ordtab_resolve.eqy``
     - It sets the reset value of the order resolve's ``rows_q``, which is
       read only through a free slot in ``free_q`` or a valid victim in
       ``victim_entry_q``, and both reset to none in the same cycles. The
       proof runs on ``gob_ordtab_resolve_eqy.sv``, a wrapper with flat
       ports, and takes the module as one partition.
   * - ``m30``
     - ``m30_ordtab_resolve.eqy``
     - It inverts the order location that the second slot of a REPLACE
       passes on to S6. No unit reads a slot's location except the order
       resolve, which passes the location in S6 on to the second slot, so
       the location only goes round its own loop. The proof runs on
       ``gob_ordtab_resolve_s6_eqy.sv``, which adds the S6 register as the
       pipeline has it and leaves the location off its ports, and takes
       the module as one partition. That no other unit reads the location
       is read from the RTL and is not part of the proof.

To show that the configurations can fail, four mutants that are not
equivalent were run with them, and eqy found a partition of each not
equivalent: the reset value of the sweeper's ``clear_q`` set to one with
``m01_far_sweep.eqy``, with ``m24_ordtab_resolve.eqy`` the reset value
of ``free_q`` set to all ones and the bad-type check ``etype > EV_LIVE``
turned into ``etype >= EV_LIVE``, and with ``m30_ordtab_resolve.eqy`` the
side that the second slot of a REPLACE takes from S6 inverted. The last
took 527 s on a loaded machine, and PDR found a trace of two steps.

Mutant results
~~~~~~~~~~~~~~

``make mutants`` was run on commit e3c9a9f with ``JOBS=3``, while other
work held the load average of the machine's 8 cores at about 28. It decided
every row: 27 killed, 3 proved equivalent, none waived, none survived and
no errors. The run used 340 s of processor time (316 s user and 24 s
system) in 345 s of wall time. The 17 clean runs took 65 s and the 27
killed rows 95 s in all, and the proofs took 70 s (``m01``), 245 s
(``m30``) and 320 s (``m24``). The ``m24`` proof starts first and sets the
wall time, so with one job per core a run takes about as long as that
proof. An earlier run on commit b24a212 gave it 136 s. A second run on
commit fcebd95, under the same load and with the same runner, gave the same
verdicts in 329 s of processor time and 369 s of wall time.

The time of a row runs from its copy to the end of its test or proof, and
the clean run of its test comes before it. ``Killed`` names the assertion,
the testbench check or the watchdog that failed first.

.. list-table::
   :header-rows: 1
   :widths: 9 9 28 24 20 10

   * - Mutant
     - Kind
     - File
     - Test
     - Verdict
     - Time (s)
   * - ``m01``
     - Control
     - ``far/gob_far_sweep.sv``
     - eqy ``m01_far_sweep.eqy``
     - Equivalent
     - 70
   * - ``m02``
     - Control
     - ``ordtab/gob_ordtab_resolve.sv``
     - ``ordtab_formal``
     - Killed, exception check
     - 0
   * - ``m03``
     - Control
     - ``csr/gob_csr_dir.sv``
     - ``random_pnr_s62``
     - Killed, directory check
     - 5
   * - ``m04``
     - Control
     - ``side/gob_topn_refill.sv``
     - ``side_level``
     - Killed, ``a_view_full``
     - 7
   * - ``m05``
     - Control
     - ``snap/gob_snap.sv``
     - ``snap_pnr``
     - Killed, ``a_eng_zero_only``
     - 1
   * - ``m06``
     - Control
     - ``ordtab/gob_ordtab_engine.sv``
     - ``ordtab_formal``
     - Killed, placement check
     - 0
   * - ``m07``
     - Control
     - ``far/gob_far_eng.sv``
     - ``far_pnr``
     - Killed, nearest bucket check
     - 4
   * - ``m08``
     - Control
     - ``ingress/gob_ingress.sv``
     - ``ingress_pnr``
     - Killed, S3 tracked check
     - 1
   * - ``m09``
     - Control
     - ``ordtab/gob_ordtab_sweep.sv``
     - ``ordtab_fill_pnr_s6``
     - Killed, ``a_ctrl_known``
     - 2
   * - ``m10``
     - Control
     - ``hazard/gob_hazard_issue.sv``
     - ``hazard_pnr``
     - Killed, watchdog
     - 5
   * - ``m11``
     - Control
     - ``ordtab/gob_ordtab_engine.sv``
     - ``ordtab_formal``
     - Killed, placement check
     - 1
   * - ``m12``
     - Control
     - ``far/gob_far_wbuf.sv``
     - ``far_formal``
     - Killed, ``a_waddr``
     - 5
   * - ``m13``
     - Control
     - ``recenter/gob_rc_engine.sv``
     - ``recenter_largest_pnr``
     - Killed, ``a_claim_released``
     - 3
   * - ``m14``
     - Control
     - ``ingress/gob_ingress.sv``
     - ``ingress``
     - Killed, ``a_ctrl_known``
     - 1
   * - ``m15``
     - Control
     - ``ordtab/gob_ordtab_engine.sv``
     - ``ordtab_formal``
     - Killed, placement check
     - 3
   * - ``m16``
     - Data
     - ``hazard/gob_hazard_issue.sv``
     - ``hazard_pnr``
     - Killed, ``a_gnt_cmd``
     - 1
   * - ``m17``
     - Data
     - ``recenter/gob_rc_engine.sv``
     - ``recenter_largest_pnr``
     - Killed, ``a_slot_row_pairs``
     - 1
   * - ``m18``
     - Data
     - ``ingress/gob_ingress.sv``
     - ``ingress_nofar``
     - Killed, S5 base check
     - 1
   * - ``m19``
     - Data
     - ``far/gob_far_eng.sv``
     - ``far_pnr``
     - Killed, ``a_quiet_in_init``
     - 1
   * - ``m20``
     - Data
     - ``csr/gob_csr_excq.sv``
     - ``csr_pnr``
     - Killed, counter check
     - 1
   * - ``m21``
     - Data
     - ``recenter/gob_rc_pull_queue.sv``
     - ``recenter_default``
     - Killed, pull merge check
     - 29
   * - ``m22``
     - Data
     - ``side/gob_bitmap.sv``
     - ``side_formal``
     - Killed, ``a_cache_sorted``
     - 3
   * - ``m23``
     - Data
     - ``far/gob_far_eng.sv``
     - ``far_pnr``
     - Killed, nearest bucket check
     - 2
   * - ``m24``
     - Data
     - ``ordtab/gob_ordtab_resolve.sv``
     - eqy ``m24_ordtab_resolve.eqy``
     - Equivalent
     - 320
   * - ``m25``
     - Data
     - ``snap/gob_snap.sv``
     - ``snap_pnr``
     - Killed, epoch check
     - 2
   * - ``m26``
     - Data
     - ``ordtab/gob_ordtab_engine.sv``
     - ``ordtab_pnr_s1``
     - Killed, sweep pass check
     - 5
   * - ``m27``
     - Data
     - ``ordtab/gob_ordtab_stash.sv``
     - ``ordtab_pnr_s1``
     - Killed, placement check
     - 2
   * - ``m28``
     - Data
     - ``ordtab/gob_ordtab_engine.sv``
     - ``ordtab_formal``
     - Killed, placement check
     - 2
   * - ``m29``
     - Data
     - ``hazard/gob_hazard_park.sv``
     - ``hazard_formal``
     - Killed, ``a_claim_gnt``
     - 7
   * - ``m30``
     - Data
     - ``ordtab/gob_ordtab_resolve.sv``
     - eqy ``m30_ordtab_resolve.eqy``
     - Equivalent
     - 245

Each test was chosen as the fastest kill among the tests of the row's unit
and the top-level tests that earlier runs had used. Three rows were moved
to faster tests on this release. ``m13`` and ``m17`` now die in the
recentering unit test ``recenter_largest_pnr``, which takes about a second
clean, where ``m13`` ran the top-level case ``far_jump_midflight``. No CSR
unit test kills ``m03``, whose directory table is zeroed only by the init
walk, so only a test that starts from a random state can notice it. It
moved from ``random_s11`` to ``random_pnr_s62``, which kills it in about
5 s and takes half the processor time of ``random_s11`` clean (12 s against
26 s). The CSR unit test fails its own checks when it starts from a random
state, so it cannot take that role. Note also that the directory range
check (``m08``) cannot fail at the default size, because a 16-bit locate
never reaches 65,536, so only a reduced size such as ``ingress_pnr`` kills
it.

No mutant is waived.

Before ``m02`` was drawn again, it inverted the row compare of the order
table's sweep log. The same fault in the current RTL, the row compare in
the resolve's ``sweep_touches`` function, refuses free slots of other rows
and lets a victim that the sweeper has just freed back into the stash. The
placement checks of the order-table testbench catch it in ``ordtab_pnr_s1``,
``ordtab_pnr_s2`` and ``ordtab_full``, in their sweep test, while
``ordtab_formal`` and the three fill-only lines pass with it.

Formal proofs
-------------

Six SymbiYosys proofs at the formal size check what simulation misses most
easily: the level update against a one-at-a-time model, the best bid and ask
search, the level sums against the order table, the conflation unit's order,
loss and publication bound, the replay order of the park queues, and the
side stage's rules that a view is held only for a far level and that a view
that is not held is full. Each property of these claims is also written as concurrent SVA in a checker that runs in
``make test``. Only the invariants that help the level update and park order
inductions close have no such twin. The guide *Formal proofs*, beside the proofs, gives every
property, its depth, its time budget and its run time.

``make formal`` runs the full set of proof tasks and ``make formal
FORMAL_SET=ci`` the CI set, in parallel up to the machine's cores. Both print
one PASS or FAIL line per task and the totals, and a task stopped at its
budget or left undecided fails. The CI set holds every proof but the held
view proof, two of them at a lower depth, and leaves out the slower covers:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Proof
     - Full set
     - CI set
   * - ``level_rmw``
     - Full, k-induction at k=4, and its cover (all 5 covers by step 33)
     - The same proof, without the cover
   * - ``encoders``
     - Full, every input free, and its cover
     - The same
   * - ``no_loss_order``
     - Bounded at depths 9 and 23, and its cover
     - The same, without the cover
   * - ``level_sum``
     - Bounded at depths 18 (order) and 14 (table, join), at 17 (table, join)
       on early-colliding keys, at 13 (table) and 8 (join) from a filled table,
       at 21 (table) after an opening of eight ADDs, the start conditions at
       16, its cover and the colliding-key, early-key, filled-start and
       opening covers
     - Bounded at depths 16 (order), 14 (table) and 12 (join), and its cover
   * - ``park_order``
     - Unbounded, by k-induction at k=2, bounded at depth 20, its cover and the
       cover of a second release
     - Unbounded, by k-induction at k=2, and its cover
   * - ``side_view``
     - Bounded at depth 25 (held views) and 23 (full views)
     - Not run

The full set of 28 tasks passed on a clean clone of ffd7391 with
``FORMAL_JOBS=4``, in 46.6 minutes of wall time and 114.5 minutes of CPU
time, beside a layout run. Before that, both sets were run on commit 5ce345d, side by side on three cores of a
shared machine. The full set's 21 tasks passed in 48.9 minutes of CPU time
(``make formal``), and the CI set's 12 tasks in 9.5 minutes of CPU time
(``make formal FORMAL_SET=ci``). Every cover task reached all of its
covers, among them the five covers of the level update proof (by step 33)
and, on colliding and on early-colliding order keys, a stash write, a kick
and a move of the displacement engine (by step 24). The park order proof is
unbounded. A k-induction at k=2 proves the replay order together with eight
invariants of the park queues and the issue plan, and a cover shows a second
release after a replayed CLEAR at step 26 and a replay after it at step 36.
The bounded proofs stop short of some behaviour, which the known-issues list
names. From reset the level sum table and join checks end at depth 17 on the
early keys, before the first stash write at step 19, and the held view check
ends before the first held view. Two further starts bring the order table's
stash and displacement engine inside the level sum checks. A start from a
filled table, constrained on its first cycle, moves the stash write to step 6
and the engine's first move to step 11, and the table check at depth 13
contains both, while the join check at depth 8 contains the stash write only.
An opening of eight ADDs from reset keeps the stash write at step 19 but makes
each step cheaper, and its table check at depth 21 contains the stash write.
These tasks run in the full set only, and each was run on its own. The CI
set, which they leave unchanged, passed again on fcd85ce in 9.1 minutes of
CPU time. Neither
part has an unbounded proof, and the guide *Formal proofs* (section
level_sum) gives the start conditions and what the filled start leaves
unshown. The full view task of the held view proof
(``make formal.side_view.full``) was added on another branch and passed in a
run of its own, so the full set now has 22 tasks. It checks that a view that
is not held shows ``min(TOPN_LEVELS, levels of the side)`` levels, but only
for the first three slots, where no removal meets a full cache, so it says
nothing about the refill gap that ``case_refill_added_orders`` shows.

CI
--

``.ci/run`` checks that every tool is present and runs six stages on one
machine: lint, elab, test, coverage, formal and mutants. The formal stage
runs beside the test and coverage stages, which then take one job less. The
script prints the wall and processor time of every stage and ends with
``N passed, N failed``. The target is 180 minutes of processor time for the
whole run. The stages are sized to stay under 150 minutes on the present
suite, so that the tests still being added fit under the target.

Every stage runs in full except two, which run a subset of their full
target:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Stage
     - CI runs
     - Only the full target runs
   * - Test
     - ``make test``: every test of both lists in the simulator
     - Nothing more
   * - Coverage
     - ``make coverage-ci``: the 31 tests of ``dv/cover/ci_tests.list``,
       in the three builds of the default top-level testbench at the default,
       make pnr and formal sizes (see `Coverage in CI`_)
     - ``make coverage``: every test of both lists in Verilator, in 54 builds
   * - Formal
     - ``make formal FORMAL_SET=ci``: the CI set of 12 tasks
     - ``make formal``: the full set of 30 tasks
   * - Mutants
     - ``make mutants``: all 30 rows
     - Nothing more

Stage times
~~~~~~~~~~~

``bash .ci/run`` was run on a clean clone of c9b074c with an empty ``HOME``
on 8 cores, which a layout run of three units with two threads each
(``make pnr PNR_JOBS=3``) shared for the whole run. It passed with ``533
passed, 0 failed`` in 33.1 minutes of wall time. The process tree took
124.6 minutes of processor time by ``/usr/bin/time``, and the stages' own
figures below add up to 135.8 minutes, because the formal stage runs beside
the others. Both are under the target of 180 minutes and the aim of 150.
The wall time is over the aim of 30 minutes on a machine that the layout
run shared, and it was not measured on an idle machine.

.. list-table::
   :header-rows: 1
   :widths: 22 42 12 12

   * - Stage
     - Result
     - Wall
     - Processor
   * - ``make lint``
     - 9 of 9
     - 40 s
     - 0.6 min
   * - ``make elab``
     - Pass
     - 2 s
     - 0 min
   * - ``make test``
     - 478 passed, 4 known failing
     - 1,336 s
     - 84.8 min
   * - ``make coverage-ci``
     - 31 passed, 98.7% of lines, 97.0% of branches, 30 of 30 cover points
     - 443 s
     - 32.5 min
   * - ``make mutants``
     - 27 killed, 3 proved equivalent, none surviving
     - 166 s
     - 6.7 min
   * - ``make formal FORMAL_SET=ci``
     - 12 of 12, beside the test and coverage stages
     - 571 s
     - 11.2 min

Before the test stage compiled each build once, the same script took 163 and
180.4 minutes of processor time on fea9c75 and e62223b, with 86 and 106
minutes in ``make test`` and 71 in ``make coverage-ci``.

The test stage gained most from compiling each build once (see `Running
tests`_). A top-level test that is compiled and run at once spends about 3 s
of processor time in the compile, and the compiled binary also runs faster:
``fill_s42`` took 22.1 s of user time on the binary and 52.1 s when compiled
and run at once. The coverage stage gained from the pick of its tests. No
test was shortened for CI, so every test of ``make test`` runs as in the
full target.

The 482 tests of ``make test`` took 10.6 s of processor time each on
average in that run. A new test adds
nothing to ``make coverage-ci`` until it is added to its list.
