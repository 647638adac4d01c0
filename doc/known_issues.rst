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

Targets
-------

- Clock: two attempts at closing 2,350 ps were made on this release. The default build misses
  the clock by synthesis's layout estimate after the side stage's held refill rows and the far
  pull changes: ``make synth-default`` on 77269d0, whose RTL is that of 43342a5, gives -49.6 ps
  on the side stage's refill prediction (``written_tail_rank`` to ``pred_rrow_s8``) and -337.9 ps
  ideal-clock, worst at the read address of the order table's macros. Before those changes every
  shipped build met the clock only by the estimate, with +4.6 ps in the default build (``make
  synth-default`` on 39f9ae8), +6.7 ps without the far store, +5.5 ps at top of book and +9.5 ps
  at the make pnr size (each on 5041cb6). The ideal-clock timing before repair misses in every build,
  with best figures of -364.2 ps (default), -352.2 ps (no far store), -316.8 ps (top of book) and
  -248.0 ps (make pnr size, on 822941f). The worst paths are the side stage's S11 loop and refill
  prediction (-364 ps), the conflation unit's dirty-flag write behind ``m_axis_tready`` (-188 ps),
  the order-table stash write (-129 ps), the far pull engine's found list and nearest-bucket search
  (-120 ps) and the level update (-21 ps). After the side stage's held refill rows and the far
  pull changes of this release, ``make synth-pnr`` on 713d437 and again on fc94620 gives +1.6 ps
  by the estimate and -264.5 ps ideal-clock, worst in the S11 loop's update of the cache tail,
  and the no-far and top-of-book builds were not synthesized again. After layout at the make pnr size, each of the eight units laid out
  on fc94620 meets the clock at both corners (worst setup slack +68.7 ps, order table).
- Layout: the side stage (``gob_side``) and the recentering unit (``gob_recenter``) have not
  been laid out on the RTL of this release, so a single ``make pnr`` of all ten units has not
  been run. The other eight units pass ``make pnr`` on fc94620. The level store and the far
  store route only with their macros in bands, and in columns they kept hundreds of router
  violations.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.
- Coverage: ``make coverage`` was run on d5644ca with the cover points of this release, with
  ``JOBS=2`` on a loaded machine, and was stopped before it finished. 195 of its 211 tests ran in
  38 of its 52 builds and measured 99.4% of the RTL's lines and 99.0% of its branches, with the
  exclusions listed in the verification guide, and 29 of the 30 cover points were hit. The target
  is not met, because the other 16 tests were not run, CP28 was not hit in the run, and the 11
  recentering measurements (``rc_slide_``, ``rc_jump_`` and ``rc_two_jumps_`` tests) crash in
  Verilator 5.052, which mishandles a conditional string argument of a timed task. The
  testbench avoids the fault by assigning the string to a variable first. CP28 was first sampled
  as an engine write and a main write of one far row within 4 cycles, which the engine's choice
  of bank avoids, and it now pairs an engine insert with a main insert that read its row. The
  whole run needs 25 to 40 minutes on 8 cores, which is too long for CI beside the other
  targets, so the verification guide proposes running only the top-level list in CI.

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
