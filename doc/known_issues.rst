Known issues
============

Every failing test, missed target, weakness and feature not yet built is listed here with its
reason. The test runner reads the lines that begin with ``- test`` and reports those tests without
counting them.

Tests
-----

- test ``far_full``: after the far replay has matched every update and FAR_FULL entry, the final
  views of many book sides never arrive once every level is deleted from the best (as
  ``far_full_pnr``). The cause has not been found.
- test ``far_full_pnr``: after every level has been deleted from the best, 28 book sides (books 2
  to 15) are not published with their final view within the 100,000-cycle quiesce limit, at the
  make pnr size. The last update of book 2's bid side carries ``seq`` 816, although events up to
  ``seq`` 842 change its view.
- test ``case_deep_side_far``: the window-only deep-side case, run in the far build, sends 692
  updates instead of 717. The book recenters there, and late far pulls hold up to 26 views into one
  update, which the specification allows, while the case counts every update. The same case passes
  in the no-far build (``case_deep_side``).
- test ``case_snap_epoch_wrap``: the sixteenth epoch change waits for a sweep-pass boundary, and one
  pass of the order-table sweeper takes about 200,000 cycles at full size, longer than the
  testbench's 100,000-cycle quiesce limit.
- test ``case_snap_epoch_limit``: as ``case_snap_epoch_wrap``.
- test ``random_rebuild_s16``: ``s_axis_tready`` stays low for 100,000 cycles with a beat offered,
  in random traffic with rebuilds at the default size. The cause has not been found.
- test ``random_rebuild_pnr_s65``: a direct-path update of book 7 comes 56 cycles after its event
  instead of 14, at the make pnr size with rebuilds and recentering. The cause has not been found.
- test ``random_rebuild_formal_s66``: an update of book 0's bid side matches no view of the model,
  at the formal size with rebuilds and recentering.
- test ``random_far_pnr_s61``: the random traffic of ``random_pnr_s61`` in the far build, where the
  64-tick window recenters often. A direct-path update comes 58 cycles after its event instead of
  14. The cause has not been found.
- test ``random_far_pnr_s62``: as ``random_far_pnr_s61`` (47 cycles).
- test ``random_far_tob_pnr_s64``: as ``random_far_pnr_s61``, in the top-of-book build (37 cycles
  instead of 15 for a REPLACE).
- test ``random_far_formal_s63``: as ``random_far_pnr_s61``, at the formal size (56 cycles).
- test ``rc_random_s71``: the side stage's bound assertion ``a_view_full`` fires. A view runs short
  of window levels that lie past the cache tail while books recenter and other books trade on far
  levels, because the refill row is predicted and not chained by levels (see Weaknesses).
- test ``rc_random_tob_s75``: as ``rc_random_s71``.
- test ``rc_random_pnr_s74``: as ``rc_random_s71``.
- test ``rc_slide_up_far50``: as ``rc_random_s71``, after the slide has met its time limit.
- test ``rc_jump_above_far50``: as ``rc_random_s71``, after the jump has met its time limit.
- test ``rc_random_s72``: book 18 publishes four bid levels while it holds six. Its cache ends in
  far levels above the window, so the refill append is refused, and the window level past the tail
  keeps the side from asking for a pull or holding the view.
- test ``rc_random_pnr_s73``: an update of book 12's bid side matches no view of the model, at the
  make pnr size.
- test ``rc_evict_race``: 48 book sides are never published with their final view after three
  slides that each evict a full bucket while 29 other books add far levels.
- test ``rc_far_latency_pnr``: an ADD of book 6 is rejected with TABLE_FULL at ``seq`` 2305, at the
  make pnr size under far traffic, which the model does not expect.

Targets
-------

- Clock, area and layout: synthesis and timing have not been run on this release, which adds the
  far store, recentering, park queues and rebuild. The previous release, without them, met 2,350 ps
  only by synthesis's own layout estimate (+2.5 ps, ``make synth-default``) while its ideal-clock
  timing before repair showed -322 ps on the side stage's S11 loop and the conflation queue. A
  one-off synthesis of the far store alone at the make pnr size (not a make target) left -109 ps in
  its engine port and up to -1,197 ps on unbuffered fan-out into its count RAM tiles.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.

Weaknesses
----------

- The side stage predicts its refill row at S7 from the slots in flight, instead of keeping the
  refill rows of the older slots and choosing the next row by levels. The dense-book cases of five
  removals of the best (``case_rc_dense_drain``, ``case_refill_dense_chain``) publish five levels,
  but the bound assertion ``a_view_full`` fails under recentering with far traffic (see
  ``rc_random_s71``).
- While no park queue is free, ``s_axis_tready`` is held low on every other cycle, because the
  registered ready cannot see whether the next beat is a CLEAR. Other books then run at one beat in
  two until a queue frees, and those cycles are counted in ``CNT_STALL_CLEAR_WAIT`` although no
  CLEAR waits. The specification lowers ready only while a CLEAR waits.
- A CLEAR beyond the epoch budget can wait up to two passes of the order-table sweeper, about
  400,000 cycles at full size, with its snapshot events in the park queue.
- A late far pull can hold a side's view for many events (26 in ``case_deep_side_far``), so those
  events publish one update between them.
- The far store refuses a new level once the 16 candidate slots of its key are taken, which in the
  fill tests first happened at 84% to 89% of the store.
- The level store forwards the new value of a far level that the far store refused to the younger
  slots of the same level, as if it had been stored, until a later write. The side stage drops the
  refused level from its cache, but a younger slot on the same price then sees a level that does
  not exist.
- A merge of a far pull requested before a CLEAR of its book can be granted just after the CLEAR's
  zeroing slot. The merge then carries no levels, because its list is emptied on the epoch change.

Features not yet built
----------------------

- Line and branch coverage, the mutant runs, make pnr, the equivalence check of a routed netlist and
  the gate-level test. The testbench builds in Verilator for coverage, but no coverage run is made.
- The level sum proof is machine-checked in four parts, but its table and join parts are bounded
  (depths 18 and 14) and reach no stash write, kick or displacement move. The conflation proof is
  bounded at depths 9 and 23. The park order proof is bounded at depth 20, which reaches one release
  and replay but not a second release after a replayed CLEAR, because that takes about 37 steps.
  The level update proof leaves out engine slots, and its prove task is undecided on the merged
  design, because it was stopped after 50 minutes on a loaded machine with the base case through
  step 12 of 16. Its cover task was not run on the merged design.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
