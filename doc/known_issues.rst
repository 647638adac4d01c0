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
  previous one. Before that rule was checked, the test failed as follows. When the feed resumes
  after a possible slide of book 22, the
  counters show two slides where the book's windows allow one. The second is a bid slide of book 8
  (bucket 94 to 93), released 534 cycles after its trigger while no trigger waited for an engine.
  Its engine waited 414 of those cycles for a far pull of book 8, queued behind a pull of book 0
  (see the weakness on far pulls below), and the testbench counts the late slide against book 22.
  The longest times of 3,638 cycles (slide) and 3,768 (jump) belong to runs that waited for an
  engine behind a burst of about 30 triggers, while engines were held by such pulls for up to 658
  cycles, and their own runs took at most 310 cycles.
- test ``rc_pull_queue_slide_up``: the slide of book 0 is released 1,375 cycles after its trigger,
  against 400, with no trigger waiting for an engine. Its engine waits for the book's own far pull,
  queued fourth behind pulls of books 2 to 4, each of which scans several far buckets (see the
  weakness on far pulls below). The other books keep 0.996 slots per cycle.
- test ``rc_pull_queue_slide_down``: as ``rc_pull_queue_slide_up``, for a slide down whose trigger
  also asks for the pull, released after 1,451 cycles.
- test ``rc_pull_queue_jump_above``: an ADD above the window of book 0, whose pull is queued fourth,
  jumps in 1,450 cycles against 1,200, for the same reason.
- test ``rc_pull_queue_jump_held``: the window of book 6 empties while its view is held by a pull
  that waits in the backlog behind four queued pulls, and its jump is released after 1,904 cycles.
- test ``rc_pull_queue_two_jumps``: the two jumps of ``rc_pull_queue_jump_above`` and
  ``rc_pull_queue_jump_held`` at once, the longest released after 2,300 cycles.
- test ``rc_pull_queue_slide_jump``: the slide of ``rc_pull_queue_slide_up`` and the jump of
  ``rc_pull_queue_jump_held`` at once take 1,365 and 2,227 cycles.
- test ``rc_pull_queue_slide_up_pnr``: ``rc_pull_queue_slide_up`` at the make pnr size, 1,366 cycles.
- test ``rc_pull_queue_jump_held_pnr``: ``rc_pull_queue_jump_held`` at the make pnr size, 1,739
  cycles.
- test ``rc_pull_queue_slide_jump_pnr``: ``rc_pull_queue_slide_jump`` at the make pnr size, 1,360
  and 2,066 cycles.
- test ``rc_pull_queue_slide_held``: an ADD in bucket 3 of book 6, whose view is held by a pull
  that waits in the backlog, slides its window 1,689 cycles after the trigger.
- test ``rc_pull_queue_slide_held_pnr``: ``rc_pull_queue_slide_held`` at the make pnr size, 1,688
  cycles.
- test ``case_rc2_held_price_range_other_side``: the bid view of book 4 waits in the pull backlog
  when an ask ADD out of range (seq 99) marks the book STALE. The merged bid update carries STALE
  with the seq of the last bid delete (98) instead of 99 (see the weakness on held state changes
  below).
- test ``case_rc2_held_stale_mark``: the bid view of book 4 waits for a pull when the stale command
  marks the book. The merged update carries STALE with the header of the last bid delete (seq 98),
  which was applied to the LIVE book, where the update must carry the state as of the event whose
  header it carries.
- test ``case_rc2_held_live``: a LIVE ends the rebuild of book 5 while its bid cache is short of far
  levels. The empty ask view leaves at once and the bid view 242 cycles later, when its pull
  merges, although both updates of one event must leave bid first.
- test ``case_rc2_held_live_backlog``: as ``case_rc2_held_live``, with the held pull of book 4 in
  the backlog behind four queued pulls.

- test ``case_refill_add_burst_drain``: a sparse bid side (one level per level row) is filled by
  seven back-to-back ADDs ahead of the cache tail, two of them second orders on cached levels, and
  six removals of the best follow right behind them. The view after the fifth removal (best 111,
  then 95, 79, 63 and 47) is never sent, and the view after the sixth leaves 36 cycles after its
  beat, held as for a late far pull although the side has never held a far level. With the refill
  by levels of the specification, level 47 would be in the cache by then.
- test ``case_refill_add_burst_drain_nofar``: the same case in the no-far build, where the side
  checker's ``a_refill_full`` fails during the removals.
- test ``refill_sparse16_s203``: the random refill test on sides with one level every 16 ticks
  sends a bid view 22 cycles after its beat, after a burst of ADDs ahead of the cache tail
  followed by removals of the best, the case that ``case_refill_add_burst_drain`` reduces it to.
- test ``case_refill_replace_then_drain``: eleven asks 16 ticks apart, five back-to-back REPLACEs
  that move the best behind the tail and back to a new best and move three more levels across the
  tail, then six DELETEs of the best and two ADDs right behind them. The views after the fourth,
  fifth and sixth DELETE and after the first ADD are never sent, and the view after the second ADD
  leaves 33 cycles after its beat, although the side has never held a far level.
- test ``case_refill_replace_then_drain_nofar``: the same case in the no-far build, where the side
  checker's ``a_refill_full`` fails.
- test ``refill_nofar_sparse17_s215``: the random refill test on sides with one level every 17
  ticks in the no-far build, where the side checker's ``a_refill_full`` fails after a REPLACE of a
  deep order to a new best, its CANCEL, a REPLACE of the best to behind the tail and removals of
  the best. ``case_refill_sparse_seven_removals`` is the reduced case.
- test ``case_refill_sparse_seven_removals``: eleven bids 17 ticks apart from 174 down. Back to
  back, a REPLACE moves the order at 38 to a new best at 191 and a CANCEL removes it, a REPLACE
  moves the best (174) to 38, and five DELETEs and EXECUTEs remove 157, 140, 123, 106 and 89, and
  four ADDs follow. The view after the removal of 123 (106, 89, 72, 55 and the moved order at 38)
  and the five views after it are never sent, and the view of the last ADD leaves 31 cycles after
  its beat, with no far level held. Level 38 is written by the second half of the REPLACE after
  the slots ahead of the removals have read their refill rows.
- test ``case_refill_sparse_seven_removals_nofar``: the same case in the no-far build, where the
  side checker's ``a_refill_full`` fails.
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
- test ``refill_replace_drain_sparse16_s227``: REPLACE runs across the cache tail of a side with
  one level every 16 ticks, each followed by removals of the best, make a bid view leave 21 cycles
  after its beat, with no far level held.
- test ``refill_replace_drain_sparse17_s228``: the same traffic with one level every 17 ticks. No
  update of book 0's bid side leaves in cycles 9183 to 9200, while the views of seq 584 to 600
  (ADDs ahead of the tail and removals of the best) fall due, and the view of seq 601 then leaves
  15 cycles after its beat.
- test ``refill_add_drain_s229``: on a dense bid side whose levels span several level-store rows,
  bursts of ADDs ahead of the tail and removals of the best are followed by no update of book 0's
  bid side in cycles 28440 to 28487, while its views fall due, and the view of seq 19291 then
  leaves 15 cycles after its beat, with no far level held.
- test ``refill_nofar_sparse16_s231``: the side checker's ``a_view_full`` and ``a_refill_full``
  fail on mixed refill traffic with one level every 16 ticks in the no-far build.
- test ``refill_nofar_replace_drain_sparse17_s234``: ``a_view_full`` and ``a_refill_full`` fail
  after REPLACE runs and removals of the best with one level every 17 ticks in the no-far build.
- test ``refill_nofar_replace_drain_sparse16_s235``: as ``refill_nofar_replace_drain_sparse17_s234``,
  with one level every 16 ticks.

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

- Each slot reads one refill row and fills its cache at S12 from that row and from the refill
  rows of the four slots ahead of it that belong to its book side. Back-to-back removals of the best in dense and sparse books
  publish five levels (``case_rc_dense_drain``, ``case_refill_dense_chain`` and the side
  testbench), but a slot that needs levels from a row that none of those slots read, most often
  after a recenter has moved far levels behind a short cache into the window, holds its view
  until pull slots have appended them. The slot right behind a writer of its side starts its
  loop from the row before the fill, so in a long run on one side the cached levels beyond the
  published five can stay short.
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
  normally holds the true best. ``case_rc2_jump_empty_cache_pnr`` and
  ``case_rc2_jump_empty_cache_formal`` empty a window while the pull of its far levels is in
  flight, with the best far level at 12 places of its far bucket, and pass on this release because
  of that wait. The default size is not affected.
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
