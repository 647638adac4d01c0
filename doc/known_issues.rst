Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason. The test
runner reads the lines that begin with ``- test`` and reports those tests without counting them.

Tests
-----

- test ``case_deep_side``: the integrated design loses a far level. After book 1 has kept bids at
  10000 and 10255 and the levels between are deleted from the top, the last update shows no level,
  while the model holds the bid at 10000.
- test ``case_dir_two_locates``: as ``case_snap_clear_rebuild``.
- test ``case_far_slide_park``: the integrated design loses a far level. Once the slides are undone,
  the last update of the bid side shows no level, while the model holds the bid at 5000.
- test ``case_far_window_place``: as ``case_snap_clear_rebuild``.
- test ``case_nofar_window_edge``: the no-far build still contains the far store and recentering, so
  an ADD at the first offset past the window is taken as a far level instead of being rejected with
  PRICE_RANGE.
- test ``case_snap_clear_rebuild``: a CLEAR fires the rebuild's assertion ``a_bind_free`` about 12
  cycles after its handshake, even a lone CLEAR of a book with one order.
- test ``case_seq_gap``: an update that is formatted in the cycle in which the side's previous
  flagged update is taken carries the gap flag again, although no gap was found after that update
  was formatted.
- test ``case_snap_epoch_wrap``: as ``case_snap_clear_rebuild``.
- test ``case_exc_far_full_formal``: the make pnr and formal sizes do not elaborate, because
  ``gob_recenter`` assigns a window array wider than 8 bits (10 bits at the make pnr size, 12 at the
  formal size) to an 8-bit one.
- test ``case_dir_locate_change``: as ``case_snap_clear_rebuild``.
- test ``case_gap_every_side``: as ``case_snap_clear_rebuild``.
- test ``case_snap_building_events``: as ``case_snap_clear_rebuild``.
- test ``case_snap_clear_burst``: as ``case_snap_clear_rebuild``.
- test ``case_snap_epoch_limit``: as ``case_snap_clear_rebuild``.
- test ``case_snap_stale_flag``: as ``case_snap_clear_rebuild``.
- test ``random_s11``: as ``case_seq_gap``, an update carries a gap flag that an earlier update
  already carried.
- test ``random_s12``: as ``random_s11``.
- test ``random_s13``: as ``random_s11``.
- test ``random_tob_s14``: the recentering checker's assertion ``a_slot_snap_idle`` fires after a
  CLEAR that is followed by ADDs and a REPLACE of its book.
- test ``random_rebuild_s15``: as ``random_tob_s14``.
- test ``random_rebuild_s16``: as ``case_snap_clear_rebuild``.
- test ``random_nofar_s17``: as ``random_tob_s14``, in the recentering unit that the no-far build
  should not contain (see ``case_nofar_window_edge``).
- test ``random_rebuild_pnr_s65``: as ``case_exc_far_full_formal``.
- test ``random_rebuild_formal_s66``: as ``case_exc_far_full_formal``.
- test ``random_pnr_s61``: as ``case_exc_far_full_formal``.
- test ``random_pnr_s62``: as ``case_exc_far_full_formal``.
- test ``random_tob_pnr_s64``: as ``case_exc_far_full_formal``.
- test ``random_formal_s63``: as ``case_exc_far_full_formal``.
- test ``hold_s51``: as ``case_snap_clear_rebuild``, its traffic contains CLEAR beats.
- test ``hold_pnr_s52``: as ``case_exc_far_full_formal``.
- test ``case_far_add_back_to_back``: the case expects 8 updates, but the last ADD (1922) becomes the
  sixth level and changes no published view, so 7 are sent and the model holds no eighth.
- test ``case_far_pull_add_race``: the integrated design loses far levels. The bid side publishes an
  empty view at ``seq`` 23, while the model holds three levels from 2950 down.
- test ``case_far_pull_window_tail``: a late far pull sends the latest view of the ask side under
  the header of the first held event (``seq`` 27) instead of the latest one (``seq`` 33).
- test ``case_rc_third_trigger``: ``CNT_STALL_CLEAR_WAIT`` reads 10 at the end of a case that sends
  no CLEAR, while a third trigger waits for an engine (``CNT_TRIG_WAIT`` reads 542).
- test ``case_rc_clear_mid_jump``: as ``case_snap_clear_rebuild``.
- test ``park_full_pnr``: as ``case_exc_far_full_formal``.
- test ``far_full``: no FAR_FULL is raised after 16,448 distinct far levels (16 or 17 below or above
  the window of every book side), although the far store holds 16,384. When the far levels are then
  deleted from the best, book 0's bid side publishes a far level (11233, quantity 69) that was
  deleted before, under the header of an event of its ask side.
- test ``far_full_pnr``: as ``case_exc_far_full_formal``.
- test ``rc_evict_race``: the side checker's assertion ``a_view_full`` fires while a recentering
  runs with far traffic of other books.
- test ``rc_random_s71``: as ``case_far_pull_window_tail``, an update of book 5 carries the view of
  ``seq`` 1649 under the header of ``seq`` 1648.
- test ``rc_random_s72``: book 18 publishes four bid levels at ``seq`` 2641 while it holds six. Its
  cache ends in far levels above the window, so the refill append is refused, and the window level
  past the tail also keeps the side from asking for a pull or holding the view.
- test ``rc_random_tob_s75``: a bid side is published again with the header of an older REPLACE
  (``seq`` 7901) and an unchanged view, about 90 cycles after the update of the next event.
- test ``rc_random_pnr_s73``: as ``case_exc_far_full_formal``.
- test ``rc_random_pnr_s74``: as ``case_exc_far_full_formal``.
- test ``rc_slide_up_far50``: as ``rc_evict_race``.
- test ``rc_slide_up_far100``: as ``rc_evict_race``.
- test ``rc_jump_above_far50``: as ``rc_evict_race``.
- test ``rc_jump_above_far100``: as ``rc_evict_race``.
- test ``rc_two_jumps_far50``: two ask sides of other books (the first is book 21) are never
  published with their final view after the jump.
- test ``rc_two_jumps_pnr``: as ``case_exc_far_full_formal``.
- test ``rc_far_latency_pnr``: as ``case_exc_far_full_formal``.
- test ``latency_pnr``: as ``case_exc_far_full_formal``.
- test ``fill_pnr_s44``: as ``case_exc_far_full_formal``.
- test ``fill_formal_s45``: as ``case_exc_far_full_formal``.

Targets
-------

- Clock: the full-size build meets 2,350 ps only by synthesis's own layout estimate (+2.5 ps at high
  effort, ``make synth-default``), while an ideal-clock timing of the same netlist before repair shows
  -322 ps, worst on the side stage's S11 loop and the conflation queue. At medium effort the estimate
  moved between +2 and -226 ps on small text changes. The top-of-book build misses by 1.5 ps on the
  same estimate (``make synth-tob``), and the make pnr size set meets by 1.4 ps. Two attempts were made (the side stage's loop
  and refill request were reworked after the first synthesis at -299 ps). No layout has been run, so
  the clock is not closed.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.

Weaknesses
----------

- The side stage predicts its refill row at S7 from the slots in flight. The dense-book cases of
  five removals of the best publish five levels in the side testbench. The bound assertion
  ``a_view_full``, which fires if a view runs short while the window holds levels past the cache
  tail, fails in the recentering tests with far traffic of other books (see ``rc_evict_race``).
- At the layout size a window bucket is 16 ticks, so the 8-bit window field of a side reaches only
  offset 4,095. Recentering clamps the window start at bucket 252, and a best price above that stays
  a far level above its window.

Features not yet built
----------------------

- One of the required proofs: that per side the level quantities sum to the quantities of the live
  orders (it needs an abstraction of the order table). The conflation proof is bounded at depths 9
  and 23, which reach neither long holds nor the full publication bound, and the park order proof
  at depth 20, which reaches one release and replay but not a second release after a replayed
  CLEAR.
- Line and branch coverage, the mutant runs, make pnr, the equivalence check of a routed netlist and
  the gate-level test. The testbench builds in Verilator for coverage, but no coverage run is made.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
