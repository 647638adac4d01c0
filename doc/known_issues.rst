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

- test ``case_va_refill_replace_past_tail_nofar``: in the no-far build a bid side with cached
  levels 5191, 5175, 5159, 5127, 5095, 5079, 5063 and 5047 and a ninth level at 5015 gets, on
  back-to-back slots, a REPLACE of the 5175 order to 5031 (quantity 709), an ADD to 5047 and
  removals of 5191, 5159 and 5127. The model's view after the last removal is 5095, 5079, 5063,
  5047 and 5031, and the block publishes it with four levels, without 5031, at its fixed
  latency. ``a_view_full`` and ``a_refill_full`` fail. The default build passes the same case.
- test ``refill_nofar_replace_drain_sparse16_s235``: passes in the simulator, but in Verilator,
  whose random stream gives other traffic, it meets the fault of
  ``case_va_refill_replace_past_tail_nofar`` at seq 3520 (``a_view_full`` at cycle 122,475), so
  ``make coverage`` reports it as failing.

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
- Clock after the refill and release fill changes: ``make synth-pnr`` on 18a89ae gives -480.7 ps
  by the layout estimate and -799.5 ps ideal-clock, with 495,020 cells, where the same target gave
  +1.6 ps and -264.5 ps before them (fc94620). The worst estimated path runs from the side stage's
  S12 publish register through the pull request into the pull engine's ``renew`` register, and
  the worst ideal-clock paths end in the order-table stash and the side stage's refill
  prediction. These paths must be pipelined before a release, without a stall or a cycle beyond
  the latency limit. The other builds were not synthesized on this RTL.
- Side stage timing: ``gob_side`` synthesized alone at the make pnr size, with the command and
  constraints that ``make pnr`` uses for a unit, gives -1485.8 ps on the ideal clock and -1237.0
  ps by the layout estimate on 64f3e23, against -614.7 ps and -287.7 ps for the same unit on the
  side stage RTL that this work started from. The worst paths are the S7 refill prediction and
  the S6 bitmap search, from slot fields at the 705 ps port budget, and the S10 pick of the row
  that S12 fills, which now runs through the carry of the filled cache. After the change that
  stops pulls for window levels (dfac70c) the unit gave -1083.4 ps and -775.6 ps. These are
  single runs, and the whole design was not synthesized again.
- Layout: the side stage (``gob_side``) and the recentering unit (``gob_recenter``) have not
  been laid out on the RTL of this release, so a single ``make pnr`` of all ten units has not
  been run. The other eight units pass ``make pnr`` on fc94620. The level store and the far
  store route only with their macros in bands, and in columns they kept hundreds of router
  violations.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.
- Coverage: the whole ``make coverage`` has not been completed on this release. It was started
  on b32de91 with ``JOBS=3`` and stopped after 45 minutes, when 4 of its 54 builds had finished
  under the machine's load, and its tests were then run build by build (``COVER_BUILDS``) in
  runs of 4, 5, 2, 10 and 6 builds. The run of 5, the default, no-far and formal-size
  top-level builds with the conflation unit, passed 289 of 291 tests with 2 known failing
  (``case_deep_side_far`` and ``refill_nofar_replace_drain_sparse16_s235``), 98.6% of the RTL's
  line points, 97.0% of its branch points and all 30 cover points. Merged over the 328 tests
  that passed in all runs, the RTL reaches 100.0% of its line points and 99.2% of its branch
  points, with ``gob_ram_tiled`` and ``gob_far_sweep`` below 90% in branches. The other 31
  builds (31 unit tests and 4 top-level tests) were not run in Verilator, so the target of the
  whole run is not shown to be met.

Weaknesses
----------

- The refill is not proved complete. Each slot reads one refill row, chosen at S7 by a
  prediction over the up to four older slots of its side in flight, and fills its cache at S12
  from that row and from the refill rows of the four slots ahead of it. At S7 the prediction
  cannot know whether an older removal of one order empties an uncached level, so one row per
  slot cannot be shown to cover every mix. No view ever waits for a window level, because a
  view is held only when a far level is missing, but a slot that misses a window level publishes
  a short view at its fixed latency. The side checker flags that in simulation (``a_view_full``
  and, in the no-far build, ``a_refill_full``). The no-far build shows it in
  ``case_va_refill_replace_past_tail_nofar`` (section Tests), where the second half of a
  REPLACE creates the level just behind the tail. The side testbench's mixes of every kind of
  older slot at five level spacings, its directed cases behind the tail of a full sparse cache,
  its drains of levels of several orders, and the other ``case_refill``, ``refill`` and
  ``rc_random`` tests had not shown it.
- A CLEAR beyond the epoch budget can wait up to two pass boundaries of the sweepers, about 20,000
  cycles at full size in the random rebuild test, with its snapshot events in the park queue. A
  fifth CLEAR that finds every queue held by such a wait keeps the input stopped as long.
- On the RTL before this release's side stage changes, ``refill_sparse16_s203`` in Verilator sent
  one update on the direct path 16 cycles after its event, against the fixed 14. The test passes
  on this release's RTL in both simulators, and the cause was not found.
- A late far pull can hold a side's view for many events (26 in ``case_deep_side_far``), so those
  events publish one update between them.
- The far store refuses a new level once the 16 candidate slots of its key are taken, which in the
  fill tests first happened at 84% to 89% of the store.
- The release fill reads the rows of the buckets that stay in the move's own row slots. A move
  whose row slots cannot carry those reads adds a slot for each read left, up to eight, which
  happens in sparse windows and in slides whose leaving bucket is empty. Two such slides at once
  with busy input took 332 and 347 cycles in the recenter unit testbench, against the limit of
  400. A slot with fill reads alone could also read a row on the main port and halve the added
  slots. That change was left out, because with it ``rc_random_tob_s75`` fails the side stage's
  ``a_merge_later_event``: a pull merge publishes a side again that an ADD of the other side had
  already published with both sides, since that ADD leaves the side's owed bit set.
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
- The 30 mutant lines were drawn from all units at once, so the share of each unit follows the
  draw and not its size. The order table has 10 rows against a share of 4.4 by lines, the side
  stage 2 against 5.7 and the recentering engines 3 against 5.0, and ``conflate``, ``level`` and
  ``common`` have none. The table is kept as drawn.

Features not yet built
----------------------

- The level sum proof is machine-checked in four parts, but its table and join parts are bounded
  (depths 18 and 14 in ``make formal``, 16 and 12 in the CI set) and reach no stash write, kick or
  displacement move. A cover on colliding keys reaches the first stash write and kick at step 19
  and the engine's first move at step 24, but the sum and join checks on those keys finished only
  steps 15 and 14 and were stopped about 10 minutes later, still in the next step. The conflation proof is bounded at depths 9 and 23.
- The park order proof is bounded at depth 20 (18 in the CI set), which reaches one release, its
  replay and a replay caught by its rebound queue, but not a second release after a replayed
  CLEAR, which takes about 37 steps. Each step costs two to three times the one before, abc pdr
  stops at frame 7, and a k-induction proof would need invariants over the queue contents that
  are not written.
- The held view proof of the side stage is bounded at depth 25, where no view is held yet. Its first
  published view of five levels is at step 24, and a run of its cover reached no held view by step
  27. Depth 26 did not finish within 16 minutes of CPU time. It therefore reaches no held view
  yet. The level update proof leaves out engine slots.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
