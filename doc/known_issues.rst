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
- test ``rc_random_pnr_s74``: the side stage's assertion ``a_cache_best`` fires on book 4's asks,
  whose cache skips the far levels 6298, 6304 and 6305. A far pull asked for from 6305 waited about
  490 cycles in the queue, and a request of the side from 6295 replaced its ``pull_from`` after its
  merge slot had been granted. The merge then carried the levels past 6305 under
  ``merge_from`` 6295, so the side stage appended them behind 6295. The pull engine must keep the
  offset that its list follows on ``merge_from``.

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

- The refill row is not chosen by levels. Each slot predicts one row at S7 from the next levels
  past the cache tail that its S6 search sees and the older slots of its side in flight, and
  appends from that row only. Back-to-back removals of the best read successive rows, so the dense-book cases of five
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
- A held far pull that finds the pull queue full waits in the backlog behind every other held
  pull, and a recenter of its book waits for it too, so under many held views a recenter can miss
  its time limit.
- When a change of book state holds a side that already waits in the pull backlog, the backlog
  keeps the header of that side's own latest event, so the merge can publish the new state under
  an older sequence number.
- A slot that holds both sides of a book raises a second pull request (``pull_second_req``) for
  the other side, but the pull engine does not take it yet. Until it does, that view is published
  only by a merge that its own side asks for later.

Features not yet built
----------------------

- Line and branch coverage, the mutant runs, make pnr, the equivalence check of a routed netlist and
  the gate-level test. The testbench builds in Verilator for coverage, but no coverage run is made.
- The proofs were run on the units before their last merge and not again on the merged design. The
  level sum proof is bounded (depths 19 and 14) and joined to the level update proof by an argument
  that is not machine-checked, the conflation proof is bounded at depths 9 and 23, and the park
  order proof at depth 20, which reaches one release and replay but not a second release after a
  replayed CLEAR.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
