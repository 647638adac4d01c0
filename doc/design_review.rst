Design review record
====================

The architecture of Gairdner-OBE was reviewed before design work began,
and again after the book pipeline was built. The reviewers had only the
requirements and the architecture, and they reported only faults that
they could show with a concrete case. Each finding below gives that case,
its severity, the change made to the architecture, and the test that
would have failed without the change.

The ids in the first column are local to this record. The last column
names each covering test as the test list or the unit list names it, and
each proof by its harness. The verification guide describes them. Where a
covering test fails on this release, the row says so, and the known-issues
list gives the reason.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A book is claimed by an engine while its ADD of order X is in S2 and
       the CANCEL of X is still before issue. The park queue then holds the
       CANCEL ahead of the ADD, and the replay rejects the CANCEL as
       UNKNOWN_ID and leaves a ghost order. A replayed event that is caught
       again also lost its place.
     - high
     - Events are parked at one point, in issue order. The read pointer of a
       queue advances only when a replayed slot passes S3.
     - Unit tests ``hazard_default``, ``hazard_pnr`` and ``hazard_formal`` (a
       claim with the ADD in S2 and its CANCEL behind it, and a replayed CLEAR
       that binds its queue again) and the park order proof, which is bounded
       at depth 18 and does not reach a second release after a replayed CLEAR.
       At the top level, ``case_far_slide_park`` sends an ADD and a CANCEL of
       one order right behind a slide trigger.
   * - R2
     - The first slot of a REPLACE passes S3 just before its book is claimed
       and the second slot is parked. The first slot then fails PRICE_RANGE
       and has no way to cancel the parked second slot.
     - high
     - The second slot of a REPLACE always follows the park decision of the
       first.
     - Unit tests ``hazard_default``, ``hazard_pnr`` and ``hazard_formal`` (a
       REPLACE split by a claim in S3 and in S2), and
       ``case_park_replace_split``, which sends 40 REPLACEs behind slide
       triggers, each one cycle later than the last and every other one out of
       range.
   * - R3
     - An ADD above the bid window, or a DELETE that empties the window while
       far levels remain, published a view without the real best level. A
       sparse book whose fifth level sat in the far store published four
       levels for good.
     - high
     - The top-N cache holds the best levels of a side wherever they are
       stored. Far levels enter it by ADD or by a pull of the next far
       bucket.
     - ``case_far_add_above_window``, ``case_far_add_best_now`` (an ADD above
       the bid window, a bid window emptied above far levels and a sparse side
       whose fifth level is far) and ``case_far_jump_midflight``.
       ``case_rc2_jump_empty_cache_pnr`` and ``case_rc2_jump_empty_cache_formal``
       empty a window with far levels left at the make pnr and formal sizes
       and check every view of 28 and 24 such sides.
       ``rc_drain_jump_pnr_s131``, ``rc_drain_jump_reset_pnr_s133``,
       ``rc_drain_jump_formal_s132`` and ``rc_drain_jump_s134`` do so at
       random behind queued far pulls of other books, and
       ``case_rc3_jump_behind_pulls_pnr`` for two sides at once behind four
       queued pulls. They pass.
   * - R4
     - With one-entry buckets and one entry in motion, the stash overflowed
       at about 77% load under back-to-back ADDs, and it was already 96% busy
       at 75% load in the throughput mix.
     - high
     - Buckets hold two entries, four entries can be in motion, and the
       displacement engine has priority over the sweeper on the second read
       port.
     - ``fill_s41`` to ``fill_s43`` (back-to-back ADDs up to the first
       TABLE_FULL) and ``throughput``. ``case_stash_overflow_formal`` goes on
       past the overflow at the formal size, then frees entries and fills the
       table again.
   * - R5
     - After a CLEAR, an ADD at 5000 is followed by an ADD at 4600 in the
       next slot. The second sees an empty side at S7 and reads ring row 248,
       but the first places the window so that 4600 is a far level.
     - high
     - When S7 sees the side empty, or an older slot in flight that may place
       the window, it reads both the level row and the far row, and S11 uses
       the one that the exact window selects.
     - ``case_far_window_place`` (ADD at 5000 and ADD at 4600 on the next beat,
       on both sides and after a CLEAR). ``case_rc2_jump_empty_cache_pnr`` and
       ``case_rc2_jump_empty_cache_formal`` follow the first ADD of a side with
       far ADDs on the next beats at the smaller sizes.
   * - R6
     - Two new far levels in consecutive slots pick the same free entry of one
       far row, and the second overwrites the first. Unmasked far writes also
       lost changes to the other levels of the row.
     - high
     - Far forwarding works by bank and row, every far write is masked per
       entry, and a slot claimed by an older insert is refused.
     - ``case_far_row_four_pnr``. Its far ADDs are ordered with the far hash of
       the design description, so that 13 pairs on back-to-back beats would
       take one slot without forwarding and four levels end in one far row.
       Those four are then changed on back-to-back beats, and every far level
       is published. The older ``case_far_row_share`` adds adjacent ticks,
       which that hash puts in different rows, so it does not show this case.
   * - R7
     - The formatter pops book A in the cycle in which an event on A writes
       the publish store. The old view goes out and A is neither dirty nor
       queued, or A stays dirty with no queue entry and is never published
       again.
     - high
     - A change in the cycle of its book's pop counts as after the pop, so the
       book is queued again. A popped update that has not left yet keeps the
       direct path closed.
     - ``case_pop_meets_change``, ``case_hold_output`` and the unit test
       ``conflate_pop_change``
   * - R8
     - The displacement engine writes entry E into a slot that an ADD read as
       free one cycle earlier. Or a CANCEL reads the banks in the cycle in
       which E leaves the engine and misses it.
     - high
     - Engine writes of the last four cycles count as older writers at S4,
       and the engine reads a bucket again when a main slot has claimed it.
     - ``fill_s41`` to ``fill_s43``, ``random_s11`` to ``random_s13``,
       ``case_stash_overflow_formal`` (CANCELs and REPLACEs while the stash is
       full), and the order table unit tests ``ordtab_pnr_s1``,
       ``ordtab_pnr_s2``, ``ordtab_formal`` and ``ordtab_full``, which hit new
       orders while they sit in the stash or in motion
   * - R9
     - A displacement chain stops after eight kicks and finds that an ADD has
       taken the last stash entry, so its entry has nowhere to go.
     - high
     - Every entry in motion keeps one stash entry reserved.
     - ``fill_s41`` to ``fill_s43`` and ``case_stash_overflow_formal``, which
       keeps adding past the full stash
   * - R10
     - An ADD is already in the order table when S10 finds that its level
       would pass 2\ :sup:`32` - 1. A later DELETE of the order then corrupts
       the level.
     - high
     - LEVEL_OVERFLOW applies the event, saturates the level and marks the
       book STALE. Level subtraction stops at zero.
     - ``case_exc_level_overflow`` (a level saturated by two ADDs, then both
       orders deleted, and an overflow on the second half of a REPLACE) and
       ``case_exc_same_cycle``
   * - R11
     - The first slot of a REPLACE empties the best level and publishes
       nothing, and the second slot adds a level below the top five and sees
       no change, so no update leaves at all.
     - high
     - The change flag of the first slot is carried to the second, which
       publishes if either slot changed the view.
     - ``case_repl_best_to_deep`` and ``case_repl_same_price``
   * - R12
     - Two beats per update carried only half an update per cycle, so the
       fourth back-to-back event that changes a view missed 16 cycles with
       the output ready.
     - high
     - One beat carries one side of one book, with the deeper prices sent as
       14-bit distances.
     - ``case_output_capacity`` (480 back-to-back view changes over 16 books
       with the output ready) and ``latency``
   * - R13
     - After three back-to-back REPLACEs the third waited two cycles in the
       skid buffer and reached 17 cycles. Engine and replay slots also made
       the latency vary.
     - high
     - ``s_axis_tready`` is registered from the next cycle's issue plan, so an
       accepted beat never waits.
     - ``case_repl_back_to_back``, ``latency``, and the unit tests
       ``hazard_default``, ``hazard_pnr`` and ``hazard_formal`` (three REPLACEs
       beside engine and replay slots)
   * - R14
     - The side stage did the bitmap update, the cache insert, the next-set
       search, the ranking and the merge of a refill row in one cycle, which
       came to 2.3 to 2.5 ns against 2,350 ps.
     - high
     - Only the bitmap bit and one cache insert, remove or update stay in the
       one-cycle loop. The refill search and merge move to S12.
     - ``case_exec_top_six`` shows the behaviour. The loop delay is a result of
       ``make synth-nofar`` and ``make synth-default``. The loop still misses
       the clock on the ideal-clock timing on this release (known-issues list,
       Targets).
   * - R15
     - Six back-to-back EXECUTEs on the top six levels all read the same
       refill rows and drained the cache to four levels while the window held
       more.
     - high
     - Refill rows are chained over the slots in flight, and a second read
       port on the level store lets every slot read one refill row.
     - ``case_exec_top_six``
   * - R16
     - Two jumps at once took about 1,090 of their 1,200 cycles, so any other
       user of the far port or of the reserved slots pushes a jump over its
       limit.
     - medium
     - Recentering has priority over the sweeper and the far refill pulls on
       the far port. The recentering test runs two jumps at once.
     - ``rc_two_jumps_far50``, ``rc_two_jumps_far100`` and ``rc_two_jumps_pnr``
       against the 1,200-cycle limit, and ``case_rc_two_jumps``,
       ``case_rc_third_trigger`` and ``case_rc_many_jumps`` for the views.
       ``rc_pull_queue_two_jumps``, ``rc_pull_queue_slide_jump`` and
       ``rc_pull_queue_slide_jump_pnr`` run two recenterings at once while far
       pulls of other books are queued and hold views. They pass on this
       release, with 359, 299 and 148 cycles for the longest jump.
   * - R17
     - The replay after a recenter alternates with new input, so other books
       get about half the slots while a busy book's queue drains.
     - medium
     - None. The figure for other books is measured from the trigger to the
       engine's release, which the requirement names, and the replay
       interval is measured and reported beside it.
     - The ``rc_measure`` tests (``rc_slide_up_far50`` to
       ``rc_two_jumps_pnr``), which print the replay interval beside the rate
       of the other books.


Second review
-------------

The rows below are the cases of the second reading that the architecture
took in, and the further reading of the revised architecture that
followed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R18
     - Back-to-back removals in a dense book publish fewer than five levels.
       Bids sit at every tick from 143 down to 64 with the cache holding 143
       to 136, and five back-to-back EXECUTEs each empty the best. The second
       slot chains to row 112-127, but the next level, 134, is in row
       128-143, so nothing is appended and the fifth update shows four
       levels.
     - high
     - A slot keeps the refill rows of the older slots of its book side that
       are still in flight, patched by later level writes, and S12 appends
       from all of them.
     - ``case_refill_dense_chain``, ``case_rc_dense_drain``,
       ``case_refill_dense_ask``, ``case_refill_sparse_rows`` and the side
       testbench's cases of five removals of the best, which pass. The side
       stage keeps the refill rows of the five slots ahead of a slot and
       fills the cache from them at S12. The bound assertion ``a_view_full``
       checks every published view in the side testbench and the formal-size
       tests, and ``case_refill_dense_chain_latency`` runs the case with the
       latency monitor armed. A slot that needs a row that none of those
       slots read publishes a short view at its fixed latency and fails
       ``a_view_full``. No test has shown one on this release.
   * - R19
     - A fifth CLEAR in a burst. After a feed restart five CLEARs arrive on
       consecutive beats. Four bind the park queues, and the fifth reaches S3
       with no queue and is either dropped or runs while its rows are being
       zeroed.
     - high
     - A CLEAR reserves a queue before issue. Without one it waits at the
       input with ``s_axis_tready`` low while engine and replay slots go on.
     - ``case_snap_clear_burst``, and ``case_rc_clear_other_book``, where a
       CLEAR waits while two jumps and two CLEARs hold the four queues. While
       no queue is free, ``s_axis_tready`` is also low on every other cycle
       without a CLEAR (known-issues list, Weaknesses).
   * - R20
     - The order hash without the book. Order ID 1 is added in 41 books. All
       41 share eight slots, 32 fill the stash, the displacement engine
       cannot help, and the 41st ADD is TABLE_FULL at 0.06% load, which also
       blocks the stash for every book.
     - high
     - The hash takes the locate with the order ID at S1, a book has one
       locate, and a book-to-locate copy serves the engine's rehash. A new
       locate marks the book STALE until a rebuild.
     - ``case_ordtab_shared_id``, ``case_dir_two_locates`` and
       ``case_dir_locate_change``
   * - R21
     - A book that loses a snapshot order is declared LIVE. A snapshot ADD
       during BUILDING is PRICE_RANGE, the state goes STALE and the half-built
       book starts publishing. LIVE then declares it LIVE with an order
       missing. FAR_FULL and LEVEL_OVERFLOW do the same.
     - high
     - A stale cause during BUILDING sets a flag, publication stays
       suppressed until LIVE, and LIVE ends in STALE if the flag is set.
     - ``case_snap_stale_flag`` (PRICE_RANGE, LEVEL_OVERFLOW and the stale
       mark), ``case_snap_far_full_building_formal`` (FAR_FULL on a snapshot
       order, with the far replay) and ``case_snap_building_events``
   * - R22
     - A gap is not flagged on the damaged book. Event 101, a DELETE of book
       B's best bid, is lost, and event 102 for an untracked locate, or for
       book A, reveals the gap. No update of B ever carries the flag, and B
       publishes the deleted bid as LIVE.
     - high
     - A gap sets a pending flag on every book side, each cleared once an
       update carrying it is taken at the output.
     - ``case_gap_every_side`` and ``case_seq_gap``
   * - R23
     - Recentering misses its limits when other books use far levels. With
       other books at 0.9 slots per cycle, all on far levels, recentering
       gets 0.1 far reads per cycle, so a slide's 128 far operations take
       about 1,280 cycles and two jumps about 1,860.
     - high
     - A second copy of the far banks is read only by the engines, every far
       write goes to both copies, and engine inserts use a bank that the main
       slot is not writing.
     - ``rc_slide_up_far100``, ``rc_slide_down_far100``,
       ``rc_jump_empty_far100``, ``rc_jump_above_far100`` and
       ``rc_two_jumps_far100``. The ``rc_pull_queue`` tests add far pulls of
       five books, queued and holding views, behind other books at full rate
       with half of their events on far levels. They pass on this release,
       and the other books keep at least 0.967 slots per cycle.
   * - R24
     - The refill chain runs ahead. In the book of R18, twelve back-to-back
       bid slots are seven ADDs to level 70, which move the chain down to row
       64-79, and then five EXECUTEs that each empty the best. From the
       second EXECUTE on no held row contains 134, and the fifth update shows
       four levels.
     - high
     - The refill row is chosen by levels: the row of the (n+1)-th occupied
       level past the cache tail, where n is the number of older slots in
       flight that may remove a cached level.
     - ``case_refill_dense_chain`` (seven ADDs to level 70, then five EXECUTEs
       of the best), ``case_rc_dense_drain``, ``case_refill_add_burst_drain``,
       ``case_refill_replace_then_drain``,
       ``case_refill_sparse_seven_removals`` and the ``refill`` random tests
       with ``+shape=add_drain``, ``+shape=replace_drain`` and
       ``+shape=chain``, which pass. ``case_refill_dense_far_tail`` repeats
       both cases with far bids below the window. That the chain covers every
       mix of older slots is checked in simulation, not proved
       (known-issues list, Weaknesses).
   * - R25
     - A second gap is lost. Gap G1 flags every side, and book B's update U
       is formatted with the flag and held at the output. Meanwhile another
       event is lost and a gap found. The acceptance of U clears the flag,
       and no later update of B carries it.
     - high
     - A global gap count is captured in each formatted update, and the
       acceptance clears the flag only if the count has not moved.
     - ``case_gap_held_update``
   * - R26
     - An engine insert lands on a main insert. The engine reads far row 77
       of bank 2 from its copy, book A's ADD then claims the row's only free
       slot and writes it, and the engine, which saw the slot free and bank 2
       not written in that cycle, writes its evicted level there. A's level
       is lost.
     - high
     - An engine treats as taken every slot claimed by a main slot at S10 or
       S11, written since its own read, or claimed by the other engine, and
       chooses again.
     - ``case_rc_evict_main_insert`` and ``case_rc_evict_main_insert_pnr``,
       which pass. In each of 160 rounds two
       slides evict one level each, and a far ADD of a third book follows the
       triggers after 0 to 159 idle cycles. By the far hash of the design
       description the ADD's level shares its bank 0 row with an evicted level,
       and in 80 rounds the two evicted levels share it too. Every level is
       then read back by a partial EXECUTE. ``rc_evict_race`` evicts full
       buckets under far ADDs of 29 books and passes.
       ``rc_pull_queue_jump_above`` and ``rc_pull_queue_two_jumps`` evict the
       window of book 0 while 57 other books put half of their events on far
       levels, and every level of the side is then deleted from the best.
   * - R27
     - No pull starts past a window tail. The cache holds 1200 to 1193, all
       in the window, with far levels at 900 and 800. Deletes and executes
       shrink it to four levels, and because no window level lies past the
       tail and the tail is not a far level, no pull starts and the view
       stays short.
     - high
     - A pull starts whenever the cache holds fewer than eight levels, no
       window level lies past its tail and the side has more far levels than
       the cache holds.
     - ``case_far_pull_window_tail``, with ``rc_random_s72`` (a refill append
       behind far levels above the window) and ``case_far_pull_many_sides``
       (four sides that need far levels at once), which pass. In four rounds
       of ``case_rc2_jump_empty_cache_pnr`` a cache of eight window levels with
       far levels behind it is deleted best first, so that the pull has to
       start behind a window tail, and it passes.
   * - R28
     - A pulled level goes stale. A pull reads far level 2950 with quantity
       100, an ADD of 50 at 2950 then writes 150 to the far store only, the
       pull merges 100, and the next EXECUTE writes back a level 50 short.
     - high
     - Pulled levels wait in a buffer per book side, patched by main far
       writes until the merge.
     - ``case_far_pull_add_race`` (the ADD 0 to 30 cycles after the DELETE that
       starts the pull, then EXECUTEs on the level). In
       ``case_rc2_held_stale_then_event`` a CANCEL changes a far level that a
       held pull brings in while the pull waits behind four others, and it
       passes.

Refill invariant and release fill
---------------------------------

The architecture later stated that a view waits only for a far pull, never
for a window row, and that a recentering fills the caches of its book before
the release. One reviewer read that revision, and the rows below are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R29
     - A pushed-out tail is never refilled. The bid cache is full with L1 to
       L8, and L8 and L9 sit in different rows. Slot 0 adds a level between
       L3 and L4, which pushes L8 past the tail, and slots 1 to 4 each delete
       the best. Counting older removals, slot 1 reads the row of L9 and
       slots 2 to 4 rows further out, so no slot reads the row of L8. The
       cache ends at L4 to L7 with L8 still in the window. A new level just
       past the tail of a full cache fails the same way.
     - high
     - A slot that pushes the tail out of a full cache, or creates a level
       just past it, moves the refill chain back to that level, and each
       slot fills its cache from its own refill row, the held rows of the
       five slots ahead and the filled cache of the slot right ahead.
       Uncached far levels above the window keep reserved places in the
       cache, so its window part always holds the best window levels that
       fit behind them and no slot needs more than one window level. A view
       short of window levels is never held. It is published at its fixed
       latency, and the side checker flags it.
     - ``case_refill_pushed_tail``, ``case_refill_past_tail`` and
       ``case_refill_two_behind``, each also in the no-far build and with far
       levels behind the window (``_nofar``, ``_far_tail``), the
       ``refill_chain_`` random lines in every build, and the side
       testbench's mixes of every kind of older slot and its pushes ahead of
       a run of removals, the ``side_above_`` lines, the ``above_random``
       lines and ``rc_random_s3071``, which pass. The side checker asserts
       ``a_view_full``, ``a_held_far`` and ``a_window_part`` in every build.
   * - R30
     - The release fill never ends. The ask window holds A1 to A3, with F1
       and F2 in the next far bucket and 30 levels further out. After three
       EXECUTEs a jump brings F1 and F2 into the window, and a fill that
       waits for eight levels or for every level of the side never releases
       the book. Its park queue fills and the input stops.
     - critical
     - The engine lists the levels of the new window past the cache tail, up
       to eight, and the side appends them at the window write. A far pull
       is posted for what lies beyond.
     - ``rc_fill_jump_short``, ``rc_fill_jump_short_pnr`` and
       ``case_rc4_jump_short``, and the recentering unit tests, which pass.
   * - R31
     - A pull goes stale across a move. A pull of F1 and F2 has filled its
       buffer when a slide is claimed. The slide moves them into the window,
       a replayed DELETE empties F1 with a window write, which does not patch
       the pull buffer, and the merge brings F1 back. A pull pending at a
       CLEAR brings back levels from before the clear.
     - high
     - A pull of a book that is parked for a recentering or a CLEAR is set
       aside with its buffer and scanned again from the latest state after
       the release. A request made after a CLEAR takes an entry of its own.
     - ``rc_fill_pull_slide``, ``rc_fill_pull_clear`` and their ``_pnr``
       twins, ``case_rc4_slide_pull_pending``, ``case_rc4_clear_pull_pending``
       and the recentering unit tests of a slide and a CLEAR over a listed
       pull, which pass.
   * - R32
     - The fill slots pass the budget. With the architecture's estimates two
       slides take about 350 cycles and two jumps about 1,090, and two or
       four more engine slots per book for the fill take them to about 414
       and 1,218 cycles against 400 and 1,200.
     - medium
     - The fill reads rows that stay in the window on the level store's
       second port during the move's own slots, and takes moved rows from
       the data the engine writes. A sparse window whose rows cannot carry
       the reads adds up to eight slots.
     - ``rc_two_slides_fill_far50``, ``_far100`` and ``_pnr``, and
       ``rc_two_jumps_fill_far50``, ``_far100`` and ``_pnr``, which pass
       within the limits. In the recentering unit testbench two sparse
       slides at once take 332 and 347 cycles.

Open rows
---------

Every row names a covering test that exists and reaches its failing case.
Four findings are not closed on this release:

* R14 has its timing run, but the side stage's loop misses the clock on the
  ideal-clock timing, and the refill changes of this release made the side
  stage's paths longer (known-issues list, Targets).
* R18, R24 and R29 are fixed as the table says, and no view waits for a
  window level. That one refill row per slot, the held rows and the carried
  cache hold every window level that a view needs is checked in simulation
  by ``a_view_full`` and not proved.
