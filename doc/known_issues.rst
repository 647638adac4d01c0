Known issues
============

Every failing test, missed target, weakness and feature not yet built is listed here with its
reason. The test runner reads the lines that begin with ``- test`` and reports those tests without
counting them.

Tests
-----

- test ``case_deep_side_far``: the window-only deep-side case, run in the far build, sends 692
  updates instead of 717, which the specification allows for a late far pull, while the case counts
  every update. A slide moves book 1's bids below offset 64 to the far store, and the case then
  deletes them back to back. The one pull of the side is asked for when the cache tail reaches the
  last window level, and its merge slot is granted 151 cycles later, after those deletes, so their
  views are held into one update. The pull looks up each offset of the 64-tick far bucket (112 lookups
  with one rescan), and the deletes keep removing the levels it finds, so its list never fills
  early. Publishing every view would need far levels to reach the cache at one per slot, where a
  pull merges in one engine slot. The same case passes in the no-far build (``case_deep_side``).
- test ``rc_random_latency_s76``: when the feed resumes after a possible slide of book 22, the
  counters show two slides where the book's windows allow one. The second is a bid slide of book 8
  (bucket 94 to 93), released 534 cycles after its trigger while no trigger waited for an engine.
  Its engine waited 414 of those cycles for a far pull of book 8, queued behind a pull of book 0
  (see the weakness on far pulls below), and the testbench counts the late slide against book 22.
  The longest times of 3,638 cycles (slide) and 3,768 (jump) belong to runs that waited for an
  engine behind a burst of about 30 triggers, while engines were held by such pulls for up to 658
  cycles, and their own runs took at most 310 cycles.

Targets
-------

- Clock: two attempts at closing 2,350 ps were made on this release. Every shipped build meets the
  clock only by synthesis's layout estimate, with +4.6 ps in the default build (``make
  synth-default`` on 39f9ae8), +6.7 ps without the far store, +5.5 ps at top of book and +9.5 ps at
  the make pnr size (each on 5041cb6). The ideal-clock timing before repair misses in every build,
  with best figures of -364.2 ps (default), -352.2 ps (no far store), -316.8 ps (top of book) and
  -248.0 ps (make pnr size, on 822941f). The worst paths are the side stage's S11 loop and refill
  prediction (-364 ps), the conflation unit's dirty-flag write behind ``m_axis_tready`` (-188 ps),
  the order-table stash write (-129 ps), the far pull engine's found list and nearest-bucket search
  (-120 ps) and the level update (-21 ps). After layout at the make pnr size, each unit laid out
  alone meets the clock at both corners (worst setup slack +34.2 ps, far store).
- Layout: at the make pnr size the level store (``gob_level``) does not finish routing. The router
  leaves 500 violations (242 shorts), most on M6 over its 48 macro columns, where the wires that
  cross the columns meet the power straps, and the final extraction refuses the layout. The other
  nine units route with no violation. A single ``make pnr`` of all units has not been run.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.

Weaknesses
----------

- The refill row is not chosen by levels. Each slot predicts one row at S7 from the next levels
  past the cache tail that its searches see and the older slots of its side in flight, and
  appends from that row only. Back-to-back removals of the best read successive rows, so the
  dense-book cases of five
  removals (``case_rc_dense_drain``, ``case_refill_dense_chain``) publish five levels, but a slot
  that needs levels from more than one row, most often after a recenter has moved far levels
  behind a short cache into the window, holds its view until pull slots have appended them.
- A CLEAR beyond the epoch budget can wait up to two pass boundaries of the sweepers, about 20,000
  cycles at full size in the random rebuild test, with its snapshot events in the park queue. A
  fifth CLEAR that finds every queue held by such a wait keeps the input stopped as long.
- A late far pull can hold a side's view for many events (26 in ``case_deep_side_far``), so those
  events publish one update between them.
- The far store refuses a new level once the 16 candidate slots of its key are taken, which in the
  fill tests first happened at 84% to 89% of the store.
- A recenter waits for every far pull of its book that is queued or running, and the pull engine
  serves its queue one request at a time, each taking about 100 to 300 cycles. A slide can
  therefore miss its limit behind a single pull of another book (534 cycles in
  ``rc_random_latency_s76``). A held far pull that finds the pull queue full waits in the backlog
  behind every other held pull, and a recenter of its book waits for it too. Dropping a claimed
  book's pulls that hold no view and running its held pulls first was tried and not kept, because
  the waits then came from held pulls in the backlog (the longest engine wait of the same seed
  grew from 1,413 to 3,952 cycles). Held backlog entries of a claimed book would have to move
  ahead as well.
- When a change of book state holds a side that already waits in the pull backlog, the backlog
  keeps the header of that side's own latest event, so the merge can publish the new state under
  an older sequence number.
- ``gob_hazard`` keeps a parameter ``PARK_ON_CLEAR`` that no build or harness changes any more.
  It is to be removed once the level update proof, which no longer needs it, is decided.
- At the make pnr and formal sizes a far bucket (64 ticks) is wider than a window bucket (16 and 4
  ticks). When a side's cache is empty but far levels remain, the engine places the window from the
  edge of the nearest far bucket, so the best can land in bucket 3 or outside the window and the
  move can be counted as the wrong kind. The engine waits for the book's pulls, so the cache
  normally holds the true best, and no test reaches this case. The default size is not affected.
- The specification leaves some counts open, so the testbench checks them by bounds only: whether
  a cause that meets a STALE book is recorded in ``BOOK_CAUSES``, what ``CNT_PULL_LATE`` counts
  for a run of held views, whether held views count in ``BOOK_UPDATES``, whether a change merged
  into a popped update counts in ``UPD_CONFLATED``, which counter takes a cycle with two stall
  causes, and whether entries of an old epoch count in ``STASH_USED`` before the sweeper frees
  them. An update header has no flag for an update that waited for a late far pull, so the
  testbench excuses late runs of views from the counters rather than update by update.
- The throughput tests run the stated mix with the window free to recenter, and perform about 250
  slides, although the stated mix has no recentering. They measure 1.00 slots per cycle with it.

Features not yet built
----------------------

- ``make pnr``, the equivalence check of a routed netlist and the gate-level test.
- Mutants: ``make mutants`` kills 28 of its 30 mutants and waives the other two. The equivalence
  of ``m01`` is argued from the RTL, not proved with eqy or mcy, and no test kills ``m02``, whose
  fault changes only where the order table places an ADD. The run is not part of CI.
- Coverage: ``make coverage`` was run on 118 of the 169 tests that are not known to fail, those of
  the default size set, and measured 96.3% of the RTL's lines and 96.2% of its branches. It misses
  the target all the same, because 28 of those tests fail in Verilator (26 on a Verilator fault in
  the hazard checker's ``a_req_held``, one crash and the ``csr`` unit test's watchdog), the 51 tests
  of the other size sets were not run, and the test plan's cover points have no covergroups. The
  checker now compares with a register of its own, which Verilator handles, and the ``csr``
  watchdog was a race in its testbench at the reset release, which is now fixed, but coverage has
  not been measured again. The CSR unit (85.2% of lines, 83.5% of branches) and the far store
  (93.9%, 91.5%) are the least covered.
- The level sum proof is machine-checked in four parts, but its table and join parts are bounded
  (depths 18 and 14) and reach no stash write, kick or displacement move. The conflation proof is
  bounded at depths 9 and 23. The park order proof is bounded at depth 20, which reaches one release
  and replay but not a second release after a replayed CLEAR, because that takes about 37 steps.
  The level update proof leaves out engine slots, and its prove task is undecided on the merged
  design, because it was stopped after 50 minutes on a loaded machine with the base case through
  step 12 of 16. Its cover task was not run on the merged design. The proofs were not run again
  after the timing changes of the level store, which now prepares every candidate level value at
  once; one run of the level update proof on those changes had not finished after 15 minutes.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
