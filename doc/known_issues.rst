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
- test ``refill_sparse16_s203``: fails in Verilator under ``make coverage`` and passes in the
  simulator. Verilator draws another random stream from the same seed, and in it one update of
  book 0's bid side on the direct path left 16 cycles after its event, against the fixed 14
  (``latency 16, expected 14 on the direct path``, cycle 240,875). The latency is specified as
  fixed, so this may be a fault of the design that the simulator's stream does not reach. The
  cause has not been found.
- test ``rc_two_jumps_pnr``: fails in Verilator under ``make coverage`` and passes in the
  simulator. With Verilator's random stream the other books took 183 slots in the 204 cycles of
  the two jumps, 0.897 per cycle against the target of 0.9. The jumps took 203 cycles, against
  1,200.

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
  (-120 ps) and the level update (-21 ps). After the side stage's held refill rows and the far
  pull changes of this release, ``make synth-pnr`` on 713d437 gives +1.6 ps by the estimate and
  -264.5 ps ideal-clock, worst in the S11 loop's update of the cache tail, and the other builds
  were not synthesized again. After layout at the make pnr size, each unit laid out alone meets
  the clock at both corners (worst setup slack +34.2 ps, far store), on RTL from before those
  changes.
- Layout: at the make pnr size the level store (``gob_level``) does not finish routing. The router
  leaves 500 violations (242 shorts), most on M6 over its 48 macro columns, where the wires that
  cross the columns meet the power straps, and the final extraction refuses the layout. The other
  nine units route with no violation. A single ``make pnr`` of all units has not been run.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.
- Coverage: the whole ``make coverage`` has not been run on this release. Its CI part (``make
  coverage-ci``, 193 top-level tests in 3 builds, on the RTL of 43342a5) reaches 98.3% of the
  RTL's line points and 96.6% of its branch points and hits all 30 cover points, with three known
  failing tests not counted. The nine long measurement tests that it leaves out passed in
  Verilator and add no point. The 59 unit tests and the 35 top-level tests of the no-far,
  top-of-book and proof-checker builds (49 of the 52 builds) have not been run in Verilator, so
  the whole target is not shown to be met. Five files stay below 90% in the CI part
  (``gob_csr``, ``gob_csr_dir``, ``gob_far_eng``, ``gob_far_sweep`` and ``gob_ingress_access``),
  which the verification guide lists with the paths not reached.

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

- Mutants: ``make mutants`` on commit fc8d104, with seven jobs on an idle machine, killed 27 of
  its 30 mutants and proved ``m01``, ``m24`` and ``m30`` equivalent with eqy, with none waived, in
  112 s. The run is not part of CI, because the block is not yet feature complete.
- The level sum proof is machine-checked in four parts, but its table and join parts are bounded
  (depths 18 and 14) and reach no stash write, kick or displacement move. The conflation proof is
  bounded at depths 9 and 23. The park order proof is bounded at depth 18, which reaches one
  release, its replay and a replay caught by its rebound queue, but not a second release after a
  replayed CLEAR, which takes about 37 steps. Its depth was 20 on an earlier hazard unit, but on
  the current one step 19 alone had not finished after an hour. The level update proof leaves out
  engine slots.
- ``make formal`` does not fit the half hour of CI on a shared machine. Its default tasks take 32
  minutes of CPU time, 22 of them in the level sum proof and 8 in the park order proof, and about
  55 minutes of wall time at a load of 25 to 33 on 8 cores, one proof after another.
- The cover task of the level update proof reached none of its covers, so the proof is not shown
  to be non-vacuous on this release. Its search at step 30, the first step at which a cover
  can be reached, was stopped after 55 minutes of wall time (30 minutes of CPU time).
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
