Design review record
====================

The architecture of Gairdner-OBE was reviewed before design work began. The
reviewers had only the requirements and the architecture, and they reported
only faults that they could show with a concrete case. Each finding below
gives that case, its severity, the change made to the architecture, and the
test that would have failed without the change.

The ids in the first column are local to this record. A test named in the
last column is either a directed case file, which you run with the case
runner, or a top-level test of the test list. Both are described in the
verification guide.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A book is claimed by an engine while its ADD of order X is in S2 and
       the CANCEL of X is still before issue. The park queue then holds the
       CANCEL ahead of the ADD, and the replay rejects the CANCEL as
       UNKNOWN_ID and leaves a ghost order. A replayed event that is caught
       again also lost its place.
     - high
     - Events are parked at one point, in issue order. The read pointer of a
       queue advances only when a replayed slot passes S3.
     - Unit tests ``hazard_default``, ``hazard_pnr`` and ``hazard_formal``
       (claim with an ADD in S2, replayed CLEAR that binds its queue again),
       and the park order proof. Case ``far_slide_park`` waits for
       recentering.
   * - DR-02
     - The first slot of a REPLACE passes S3 just before its book is claimed
       and the second slot is parked. The first slot then fails PRICE_RANGE
       and has no way to cancel the parked second slot.
     - high
     - The second slot of a REPLACE always follows the park decision of the
       first.
     - Unit tests ``hazard_default``, ``hazard_pnr`` and ``hazard_formal``
       (REPLACE split by a claim in S3 and in S2). Case ``far_slide_park``
       waits for recentering.
   * - DR-03
     - An ADD above the bid window, or a DELETE that empties the window while
       far levels remain, published a view without the real best level. A
       sparse book whose fifth level sat in the far store published four
       levels for good.
     - high
     - The top-N cache holds the best levels of a side wherever they are
       stored. Far levels enter it by ADD or by a pull of the next far
       bucket.
     - Cases ``far_add_above_window`` and ``far_jump_midflight``. Not yet
       covered, because the far store is not built.
   * - DR-04
     - With one-entry buckets and one entry in motion, the stash overflowed
       at about 77% load under back-to-back ADDs, and it was already 96% busy
       at 75% load in the throughput mix.
     - high
     - Buckets hold two entries, four entries can be in motion, and the
       displacement engine has priority over the sweeper on the second read
       port.
     - Top-level tests ``fill`` and ``throughput``.
   * - DR-05
     - After a CLEAR, an ADD at 5000 is followed by an ADD at 4600 in the
       next slot. The second sees an empty side at S7 and reads ring row 248,
       but the first places the window so that 4600 is a far level.
     - high
     - When S7 sees the side empty, or an older slot in flight that may place
       the window, it reads both the level row and the far row, and S11 uses
       the one that the exact window selects.
     - Case ``far_window_place``. Not yet covered, because the far store and
       the rebuild are not built.
   * - DR-06
     - Two new far levels in consecutive slots pick the same free entry of one
       far row, and the second overwrites the first. Unmasked far writes also
       lost changes to the other levels of the row.
     - high
     - Far forwarding works by bank and row, every far write is masked per
       entry, and a slot claimed by an older insert is refused.
     - Case ``far_row_share``. Not yet covered, because the far store is not
       built.
   * - DR-07
     - The formatter pops book A in the cycle in which an event on A writes
       the publish store. The old view goes out and A is neither dirty nor
       queued, or A stays dirty with no queue entry and is never published
       again.
     - high
     - A change in the cycle of its book's pop counts as after the pop, so the
       book is queued again. A popped update that has not left yet keeps the
       direct path closed.
     - Cases ``pop_meets_change`` and ``hold_output``.
   * - DR-08
     - The displacement engine writes entry E into a slot that an ADD read as
       free one cycle earlier. Or a CANCEL reads the banks in the cycle in
       which E leaves the engine and misses it.
     - high
     - Engine writes of the last four cycles count as older writers at S4,
       and the engine reads a bucket again when a main slot has claimed it.
     - Top-level tests ``fill`` and ``random_s11`` to ``random_s13``.
   * - DR-09
     - A displacement chain stops after eight kicks and finds that an ADD has
       taken the last stash entry, so its entry has nowhere to go.
     - high
     - Every entry in motion keeps one stash entry reserved.
     - Top-level test ``fill``.
   * - DR-10
     - An ADD is already in the order table when S10 finds that its level
       would pass 2\ :sup:`32` - 1. A later DELETE of the order then corrupts
       the level.
     - high
     - LEVEL_OVERFLOW applies the event, saturates the level and marks the
       book STALE. Level subtraction stops at zero.
     - Cases ``exc_level_overflow`` and ``exc_same_cycle``.
   * - DR-11
     - The first slot of a REPLACE empties the best level and publishes
       nothing, and the second slot adds a level below the top five and sees
       no change, so no update leaves at all.
     - high
     - The change flag of the first slot is carried to the second, which
       publishes if either slot changed the view.
     - Cases ``repl_best_to_deep`` and ``repl_same_price``.
   * - DR-12
     - Two beats per update carried only half an update per cycle, so the
       fourth back-to-back event that changes a view missed 16 cycles with
       the output ready.
     - high
     - One beat carries one side of one book, with the deeper prices sent as
       14-bit distances.
     - Case ``output_capacity`` and top-level test ``latency``.
   * - DR-13
     - After three back-to-back REPLACEs the third waited two cycles in the
       skid buffer and reached 17 cycles. Engine and replay slots also made
       the latency vary.
     - high
     - ``s_axis_tready`` is registered from the next cycle's issue plan, so an
       accepted beat never waits.
     - Case ``repl_back_to_back``, top-level test ``latency`` and the hazard
       unit tests (three REPLACEs beside engine and replay slots).
   * - DR-14
     - The side stage did the bitmap update, the cache insert, the next-set
       search, the ranking and the merge of a refill row in one cycle, which
       came to 2.3 to 2.5 ns against 2,350 ps.
     - high
     - Only the bitmap bit, one cache insert, remove or update and the
       append of refill levels stay in the one-cycle loop. The refill search
       moves to S6 and S7 with a registered request at S8, and every rank the
       loop needs is computed at S10, so the loop starts from registers.
     - Case ``exec_top_six`` for the behaviour. The loop delay is checked by
       ``make synth-default`` (+2.5 ps by synthesis's layout estimate), not by
       a test, and no layout has been run.
   * - DR-15
     - Six back-to-back EXECUTEs on the top six levels all read the same
       refill rows and drained the cache to four levels while the window held
       more.
     - high
     - Refill rows are chained over the slots in flight, and a second read
       port on the level store lets every slot read one refill row.
     - Case ``exec_top_six``.
   * - DR-16
     - Two jumps at once took about 1,090 of their 1,200 cycles, so any other
       user of the far port or of the reserved slots pushes a jump over its
       limit.
     - medium
     - Recentering has priority over the sweeper and the far refill pulls on
       the far port. The recentering test runs two jumps at once.
     - Recentering test. Not yet covered, because recentering is not built.
   * - DR-17
     - The replay after a recenter alternates with new input, so other books
       get about half the slots while a busy book's queue drains.
     - medium
     - None. The figure for other books is measured from the trigger to the
       engine's release, which the requirement names, and the replay
       interval is measured and reported beside it.
     - Recentering test. Not yet covered, because recentering is not built.

Open rows
---------

Rows DR-03, DR-05, DR-06, DR-16 and DR-17 depend on the far store,
recentering or the rebuild, none of which is built in this release. Their
case files are in the suite already and fail until those units exist. The
park queues of DR-01 and DR-02 are covered in the hazard unit tests, and
their top-level case waits for recentering.
