Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason. The test
runner reads the lines that begin with ``- test`` and reports those tests without counting them.

Tests
-----

- test ``case_far_add_above_window``: the far store and recentering are not built, so an ADD above the
  window is rejected with PRICE_RANGE instead of entering the far store.
- test ``case_far_window_place``: window placement on an empty side belongs to the far build, which is
  not built; the no-far build keeps each window at the book's base.
- test ``case_far_jump_midflight``: window jumps are not built.
- test ``case_far_row_share``: the far store is not built.
- test ``case_far_slide_park``: recentering slides and the park queues are not built.
- test ``case_far_add_best_now``: the far store is not built, so the ADDs outside the window are
  rejected with PRICE_RANGE and the far levels never reach the view.
- test ``case_far_pull_add_race``: far levels and the pull of far levels into the cache are not
- test ``case_far_slide_park``: recentering slides are not built.
- test ``case_snap_clear_rebuild``: CLEAR and LIVE do nothing until the rebuild in the snapshot unit is
  built.
- test ``case_far_pull_window_tail``: far levels and the pull of far levels into the cache are not
  built.
- test ``case_park_replace_split``: recentering slides and the park queues are not built, so no
  claim can split the REPLACE.
- test ``case_rc_jump_busy_book``: window jumps, the far store and the park queues are not built.
- test ``case_rc_reset_mid_jump``: window jumps and slides are not built, so the reset meets no
  recentering.
- test ``case_rc_third_trigger``: the recentering engines and their trigger queue are not built.
- test ``case_rc_two_jumps``: window jumps and the park queues are not built.
- test ``case_rc_clear_mid_jump``: window jumps, the park queues and the CLEAR and LIVE rebuild
  are not built.
- test ``case_rc_range_edges``: the far store is not built, so prices beyond the fixed window are
  rejected with PRICE_RANGE.
- test ``case_rc_trigger_corners``: window jumps, the far store and the park queues are not built.
- test ``park_full``: the park queues are not built, so the stall counter of a full queue stays at 0.
- test ``park_full_pnr``: the park queues are not built, so the stall counter of a full queue stays
  at 0.
- test ``far_full_pnr``: the far store is not built, so no FAR_FULL is raised, and the reference
  model takes no FAR_FULL decision yet.
- test ``rc_evict_race``: recentering slides and the far store are not built.
- test ``rc_random_s71``: recentering is not built, and the slide and jump counters are not in the
  register header yet.
- test ``rc_random_s72``: recentering is not built, and the slide and jump counters are not in the
  register header yet.
- test ``rc_random_tob_s75``: recentering is not built, and the slide and jump counters are not in
  the register header yet.
- test ``rc_random_pnr_s73``: recentering is not built, and the slide and jump counters are not in
  the register header yet.
- test ``rc_random_pnr_s74``: recentering is not built, and the slide and jump counters are not in
  the register header yet.
- test ``rc_slide_up_far50``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_slide_up_far100``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_slide_down_far50``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_slide_down_far100``: recentering is not built, and its registers are not in the
  register header yet.
- test ``rc_jump_empty_far50``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_jump_empty_far100``: recentering is not built, and its registers are not in the
  register header yet.
- test ``rc_jump_above_far50``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_jump_above_far100``: recentering is not built, and its registers are not in the
  register header yet.
- test ``rc_two_jumps_far50``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_two_jumps_far100``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_two_jumps_pnr``: recentering is not built, and its registers are not in the register
  header yet.
- test ``rc_far_latency``: the far store is not built, so the far levels are rejected with
  PRICE_RANGE, and the slide and jump counters are not in the register header yet.
- test ``rc_far_latency_pnr``: the far store is not built, so the far levels are rejected with
  PRICE_RANGE, and the slide and jump counters are not in the register header yet.
- test ``case_snap_clear_rebuild``: CLEAR and LIVE do nothing until the rebuild in the snapshot unit is
  integrated, so the snapshot ADDs publish.
- test ``case_snap_epoch_wrap``: epochs stay at zero until the rebuild is integrated, so the wrap is not
  exercised.
- test ``case_snap_building_events``: the rebuild is built in this round and integrated later, so events
  of a building book still publish.
- test ``case_snap_clear_burst``: the rebuild and the park queues are integrated later, so the CLEARs do
  nothing and their snapshots publish.
- test ``case_snap_stale_flag``: the rebuild's stale flag is integrated later, so a lost snapshot order
  publishes at once.
- test ``case_snap_epoch_limit``: the rebuild and the sweeper's epoch limit are integrated later.
- test ``case_dir_locate_change``: the directory's one-locate rule and the stale mark of a locate change are
  integrated later.
- test ``case_dir_two_locates``: the directory still takes a second locate for a book, which the
  specification now refuses. The refusal is integrated later.
- test ``case_dir_remap``: as ``case_dir_two_locates``, its last step expects the refusal of a second
  locate.
- test ``case_seq_gap``: the gap flag still goes to the book of the beat that revealed it, while the
  specification now flags every book side. The new flags are integrated later.
- test ``case_exc_far_full_formal``: the far store is integrated later, so its far levels are rejected
  as PRICE_RANGE.
- test ``case_gap_every_side``: as ``case_seq_gap``, the gap flags of every book side are integrated
  later.
- test ``case_gap_held_update``: the gap count captured at formatting is integrated later, with the flags
  of every book side.
- test ``case_ordtab_shared_id``: the order hash still ignores the locate, so the 41st ADD of one order ID
  is TABLE_FULL. The hash of the locate with the order ID is integrated later.
- test ``random_s11``: the random mix sends CLEAR and LIVE and has sequence gaps, so it needs the rebuild
  and the gap flags of every book side, both integrated later.
- test ``random_s12``: as ``random_s11``.
- test ``random_s13``: as ``random_s11``.
- test ``random_tob_s14``: as ``random_s11``.
- test ``random_pnr_s61``: as ``random_s11``.
- test ``random_pnr_s62``: as ``random_s11``.
- test ``random_tob_pnr_s64``: as ``random_s11``.
- test ``random_formal_s63``: as ``random_s11``.
- test ``random_rebuild_s15``: as ``random_s11``, with rebuilds on every few hundred beats.
- test ``random_rebuild_s16``: as ``random_rebuild_s15``.
- test ``random_nofar_s17``: as ``random_rebuild_s15``, and the top does not yet pass ``FAR_LEVELS`` to the
  design.
- test ``random_rebuild_pnr_s65``: as ``random_rebuild_s15``.
- test ``random_rebuild_formal_s66``: as ``random_rebuild_s15``.
- test ``hold_s51``: its traffic has sequence gaps, whose flags on every book side are integrated later.
- test ``hold_pnr_s52``: as ``hold_s51``.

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
  five removals of the best publish five levels in the side testbench, and a bound assertion fires if
  a view runs short while the window holds levels past the cache tail, but it is not proven
  impossible.
- At the layout size a window bucket is 16 ticks, so the 8-bit window field of a side reaches only
  offset 4,095. Recentering clamps the window start at bucket 252, and a best price above that stays
  a far level above its window.

Features not yet built
----------------------

- The far store (``gob_far``), recentering (``gob_recenter``), window placement and jumps, and the
  FAR_FULL exception. The default build therefore behaves as the no-far build, and a price outside
  the book's fixed window is PRICE_RANGE.
- The park queues and replay in ``gob_hazard``, and engine slots with the one-in-16 reservation.
- The park-queue end of the CLEAR and LIVE rebuild: ``gob_snap`` sets a cleared book BUILDING, but
  without the queue binding, the quiet signal and the engine slots of ``gob_hazard`` the rebuild
  never advances the epoch or releases the book, so book epochs stay at zero. The order table's
  sweeper does not yet pulse the end of its passes.
- The engines that request slots and claim park queues (``gob_recenter``, and the rebuild in
  ``gob_snap``) are not connected, so ``gob_top`` holds their requests and releases idle and sets
  ``PARK_ON_CLEAR`` of ``gob_hazard`` to 0. The park queues, replay and engine slots are tested
  in the hazard unit testbench only.
- CLEAR and LIVE rebuild in ``gob_snap``: book epochs stay at zero and BUILDING is never entered.
- The no-far build option as a parameter (it is the only behaviour built), so only the default,
  top-of-book and make pnr builds are linted and tested.
- One of the required proofs: that per side the level quantities sum to the quantities of the live
  orders (it needs an abstraction of the order table). The conflation proof is bounded at depths 9
  and 23, which reach neither long holds nor the full publication bound, and the park order proof
  at depth 20, which reaches one release and replay but not a second release after a replayed
  CLEAR.
- Line and branch coverage, the mutant runs, make pnr, the equivalence check of a routed netlist and
  the gate-level test. The testbench builds in Verilator for coverage, but no coverage run is made.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
