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
- test ``case_far_jump_midflight``: window jumps and the park queues are not built.
- test ``case_far_row_share``: the far store is not built.
- test ``case_far_slide_park``: recentering slides and the park queues are not built.
- test ``case_snap_clear_rebuild``: CLEAR and LIVE do nothing until the rebuild in the snapshot unit is
  built.
- test ``case_snap_epoch_wrap``: epochs stay at zero until the rebuild is built, so the wrap is not
  exercised.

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
- The side stage with far levels (``FAR_LEVELS`` = 1) runs only in the side testbench and has not been
  synthesized, because ``gob_top`` builds the side stage without far levels until the far store and
  recentering are connected. Its S11 loop now compares 14-bit price keys and holds the window
  placement and the pull merge, so its timing is not known.
- At most 40 live orders of different books can share one order ID, because the candidate slots
  depend on the order ID alone.
- The displacement-kick counter pulses once a cycle, while up to five kicks can happen in a cycle;
  the excess is queued in a saturating count and can be lost in a long burst.

Features not yet built
----------------------

- The far store (``gob_far``), recentering (``gob_recenter``), window placement and jumps, and the
  FAR_FULL exception. The default build therefore behaves as the no-far build, and a price outside
  the book's fixed window is PRICE_RANGE.
- The park queues and replay in ``gob_hazard``, and engine slots with the one-in-16 reservation.
- CLEAR and LIVE rebuild in ``gob_snap``: book epochs stay at zero and BUILDING is never entered.
  The order table's sweeper of stale epochs is not needed until then.
- The no-far build option as a parameter (it is the only behaviour built), so only the default,
  top-of-book and make pnr builds are linted and tested.
- Two of the required proofs: that per side the level quantities sum to the quantities of the live
  orders (it needs an abstraction of the order table), and that parked events replay in order (the
  park queues are not built). The conflation proof is bounded at depths 9 and 23, which reach
  neither long holds nor the full publication bound.
- Line and branch coverage, the mutant runs, make pnr, the equivalence check of a routed netlist and
  the gate-level test. The testbench builds in Verilator for coverage, but no coverage run is made.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
