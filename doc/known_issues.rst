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
- test ``rc_random_latency_pnr_s77``: the latency monitor reports the far pull update of book 11
  side 0 with ``seq`` 16,323, taken at cycle 811,650, as sent 2 cycles after its event. The beat of
  that event was taken 15 cycles before the update, which carries its header because the event
  passed S12 just ahead of the pull's merge slot. The 2 cycles are counted from the beat with
  ``seq`` 16,335, twelve beats later, so the monitor's event index appears to be off by 12 after
  the reset under traffic at cycle 263,568.
- test ``rc_random_latency_s76``: when the feed resumes after a possible slide of book 22, the
  counters show two slides where the book's windows allow one. The second is a bid slide of book 8
  (bucket 94 to 93), released 534 cycles after its trigger while no trigger waited for an engine.
  Its engine waited 414 of those cycles for a far pull of book 8, queued behind a pull of book 0
  (see the weakness on far pulls below), and the testbench counts the late slide against book 22.
  The longest times of 3,638 cycles (slide) and 3,768 (jump) belong to runs that waited for an
  engine behind a burst of about 30 triggers, while engines were held by such pulls for up to 658
  cycles, and their own runs took at most 310 cycles.
- test ``rc_random_pnr_s73``: the bid update of book 2 at ``seq`` 10,831, an event that marks the
  book STALE, shows its fifth level 9 ticks below the fourth (423/1) where the model has a level 4
  ticks below (996/1), so a level is missing from the view. The testbench's counter reads moved the
  reset under traffic, and the earlier schedule did not reach this order.
- test ``rc_random_pnr_s74``: the side stage's assertion ``a_cache_best`` fires at cycle 50,155,
  because the number of window levels ahead of the cache tail and the number of cached window
  levels differ after a slot, at the make pnr size under recentering with far traffic.

Targets
-------

- Clock: every shipped build meets 2,350 ps only by synthesis's layout estimate, with a worst
  slack of +4.2 ps at worst (``make synth-tob``) and +31.4 ps at best (``make synth-nofar``). The
  ideal-clock timing before repair misses in every build, with a worst slack of -255.2 ps at best
  (``make synth-pnr``) and -390.6 ps at worst (``make synth-nofar``). The misses are in the side
  stage (refill-row prediction and the S11 loop), the rebuild's epoch counters, the order-table
  stash writes, the far store's write buffer, engine port and recentering pull queue, the level
  update and the conflation FIFO's dirty-side lookup. Layout has not been run.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.

Weaknesses
----------

- The side stage predicts its refill row at S7 from the slots in flight, instead of keeping the
  refill rows of the older slots and choosing the next row by levels, and every slot appends from
  its own row only. The dense-book cases of five removals of the best (``case_rc_dense_drain``,
  ``case_refill_dense_chain``) publish five levels, but one row can bring in too few levels, most
  often after a recenter has moved far levels behind a short cache into the window. The view is
  then held until pull slots have appended the missing rows, and those events publish late.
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
  behind every other held pull, and a recenter of its book waits for it too.
- When a change of book state holds a side that already waits in the pull backlog, the backlog
  keeps the header of that side's own latest event, so the merge can publish the new state under
  an older sequence number.
- A merge slot of a far pull that was requested before a CLEAR of its book passed S12 carries no
  levels and publishes nothing, but the issue stage can grant it fewer than nine slots after the
  CLEAR's ``side_zero`` slot. The side stage keeps only one side of a ``side_zero`` slot in its
  record of written rows, and none at the first age, so such a merge can start from the row before
  the zeroing and write it back. No test reaches this order.
- ``gob_hazard`` keeps a parameter ``PARK_ON_CLEAR`` that no build or harness changes any more.
  It is to be removed once the level update proof, which no longer needs it, is decided.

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
  CSR unit (85.2% of lines, 83.5% of branches) and the far store (93.9%, 91.5%) are the least
  covered.
- The level sum proof is machine-checked in four parts, but its table and join parts are bounded
  (depths 18 and 14) and reach no stash write, kick or displacement move. The conflation proof is
  bounded at depths 9 and 23. The park order proof is bounded at depth 20, which reaches one release
  and replay but not a second release after a replayed CLEAR, because that takes about 37 steps.
  The level update proof leaves out engine slots, and its prove task is undecided on the merged
  design, because it was stopped after 50 minutes on a loaded machine with the base case through
  step 12 of 16. Its cover task was not run on the merged design.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
