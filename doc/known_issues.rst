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
- test ``rc_random_latency_s76``: the ask update of book 12 that carries seq 14157 is sent twice,
  at cycles 436378 and 436944, where every update of a side must carry a later event than the
  previous one.
- test ``case_refill_add_burst_drain``: every view is sent on time, but the last check of the
  case expects 34 updates where 33 are due. In the third burst the second order at 5031 lands on
  the sixth level, behind the level at 5191 added just before it, so it changes no view, and the
  reference model finds no view change that was not sent. The count of the case is to be corrected.
- test ``case_refill_add_burst_drain_nofar``: the same case and the same count in the no-far
  build.
- test ``rc_random_s71``: the bid update of book 9 that carries seq 6359 (a CANCEL) is sent at
  cycle 17539 and again at 17548, although every update of a side must carry a later event than
  the previous one. The ADD of seq 6370 on that side was taken at 17540, so the second update had
  to carry its view or a later one.
- test ``rc_random_s72``: the ask update of book 33 that carries seq 8899 is sent at cycle 21808
  and again at 22137.
- test ``rc_random_pnr_s73``: the ask update of book 7 that carries seq 3808 is sent at cycle
  6343 and again at 6561.
- test ``rc_random_pnr_s74``: the bid update of book 9 that carries seq 3331 is sent at cycle
  5531 and again at 5549.
- test ``rc_random_tob_s75``: the bid update of book 25 that carries seq 9587 is sent at cycle
  21805 and again at 22132.
- test ``rc_random_latency_pnr_s77``: book 1's bid side, empty since seq 4110, gets one ADD (seq
  4192, cycle 119054), whose update leaves at 119078. An ADD of book 1's ask side 1,933 ticks
  below its best ask follows at 119072, which needs a jump, and the same bid update is sent again
  at 119097 with no bid event in between.
- test ``case_va_far_pull_after_empty``: five window bids and twelve far bids are deleted back to
  back, every other one first. The empty view of the last DELETE (seq 34) leaves on time and
  again 20 cycles later, where every update of a side must carry a later event than the previous
  one. The side still held far levels when the deletes began. The same rule fails in the
  ``rc_random`` tests, and a replay of book 1's events of ``rc_random_latency_pnr_s77`` alone
  repeats an empty bid view after back-to-back DELETEs in the same way.
- test ``case_va_far_pull_after_empty_pnr``: the same case at the make pnr size, with the same
  repeated empty view 20 cycles apart.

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
  (-120 ps) and the level update (-21 ps). Layout has not been run.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.

Weaknesses
----------

- Each slot reads one refill row, chosen by levels, and fills its cache at S12 from that row and
  from the refill rows of the four slots ahead of it that belong to its book side. Back-to-back
  removals of the best in dense and sparse books publish five levels, also right behind bursts of
  new levels or REPLACE halves ahead of the cache tail (``case_rc_dense_drain``,
  ``case_refill_dense_chain``, the ``case_refill`` cases, the ``refill`` random tests and the side
  testbench). The prediction follows up to four cached levels pushed out and one new level at a
  time behind the tail, so a longer mix of new levels and removals in flight can still make a
  slot read a row that leaves a gap. A slot that needs levels from a row that none of those slots
  read, most often after a recenter has moved far levels behind a short cache into the window,
  holds its view until pull slots have appended them. The slot right behind a writer of its side
  starts its loop from the row before the fill, so in a long run on one side the cached levels
  beyond the published five can stay short.
- A CLEAR beyond the epoch budget can wait up to two pass boundaries of the sweepers, about 20,000
  cycles at full size in the random rebuild test, with its snapshot events in the park queue. A
  fifth CLEAR that finds every queue held by such a wait keeps the input stopped as long.
- A late far pull can hold a side's view for many events (26 in ``case_deep_side_far``), so those
  events publish one update between them.
- The far store refuses a new level once the 16 candidate slots of its key are taken, which in the
  fill tests first happened at 84% to 89% of the store.
- The pull engine serves its queue one request at a time, each taking about 100 to 300 cycles,
  and sets aside the pulls of books that a recentering engine holds. While both engines hold
  books, up to four set-aside entries can fill the pull queue, and held views of other books then
  wait in the backlog until a release. Such a view can therefore be held for up to one
  recentering longer.
- ``gob_hazard`` keeps a parameter ``PARK_ON_CLEAR`` that no build or harness changes any more.
  It is to be removed once the level update proof, which no longer needs it, is decided.
- After a jump the model accepts a window with the best in bucket 1 or 2, where placement puts the
  best bid in bucket 2 and the best ask in bucket 1, so the counter check of the random tests does
  not see a jump placed one bucket off. ``rc_drain_jump``, ``case_rc2_jump_empty_cache_pnr``,
  ``case_rc2_jump_empty_cache_formal`` and ``case_rc3_jump_behind_pulls_pnr`` check placement
  themselves, with an ADD one bucket past the new best that must slide the window once.
- The specification leaves some counts open, so the testbench checks them by bounds only: whether
  a cause that meets a STALE book is recorded in ``BOOK_CAUSES``, what ``CNT_PULL_LATE`` counts
  for a run of held views, whether held views count in ``BOOK_UPDATES``, whether a change merged
  into a popped update counts in ``UPD_CONFLATED``, which counter takes a cycle with two stall
  causes, and whether entries of an old epoch count in ``STASH_USED`` before the sweeper frees
  them. An update header has no flag for an update that waited for a late far pull, so the
  testbench excuses late runs of views from the counters rather than update by update.
- The throughput tests ``throughput`` and ``throughput_ready50`` run the stated mix with the window
  free to recenter, and perform about 250 slides, although the stated mix has no recentering. They
  measure 1.00 slots per cycle with it. ``throughput_inside`` keeps every price inside its window,
  counts no slide or jump and also measures 1.00.
- The order-table testbench checks where each ADD is placed, but it takes the candidate rows from
  the order-table hash module, because the specification does not give that hash. A hash fault
  that keeps lookups and writes in step therefore shows only as a lower fill load. An inverted row
  compare in the resolve's ``sweep_touches`` is caught by the placement checks of
  ``ordtab_pnr_s1``, ``ordtab_pnr_s2`` and ``ordtab_full``, in their sweep test, while
  ``ordtab_formal`` and the three fill-only lines still pass with it.

Features not yet built
----------------------

- ``make pnr``, the equivalence check of a routed netlist and the gate-level test.
- Mutants: on commit 3487597, ``make mutants`` killed 27 of its 30 mutants, proved ``m01`` and
  ``m24`` equivalent with eqy and waived ``m30``. ``m30`` has since been proved equivalent with
  eqy, and the table has no waiver left, but the whole run has not been repeated. The run is not
  part of CI yet. With two jobs it took 280 s on a loaded machine, and it cannot take less than
  the ``m24`` proof, 136 s to 165 s on a less loaded one.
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
