Gairdner-OBE design
===================

Gairdner-OBE is one fixed pipeline of 14 stages. Every cycle the issue
stage starts one slot, and a slot carries one event from the input beat to
its update beat. The units along the pipeline each hold a piece of state
(the directory, the order table, the level store, the side rows, the
publish store, the book states and the registers) and read and write it at
fixed stages. Nothing sorts. Best prices come from priority encoders over
occupancy bitmaps, and deeper levels from next-set searches.

Events on the same order, level or book side can follow each other in
consecutive cycles. Instead of stalling, each unit forwards the newest
value written by an older slot still in flight, using selects that
``gob_hazard`` computes from the keys of every slot. The ports and
registers are specified in the Gairdner-OBE interface document. This page
tells you how the inside is built.

Units
-----

The top module ``gob_top`` has flat ports. The units inside it connect
through the interfaces in ``rtl/if``, each with one modport per side.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Unit
     - Work
     - Interfaces (modport)
   * - ``gob_ingress``
     - Takes the input beat, decodes it, checks the sequence, reads the
       locate directory and the book base, computes the price offset and
       the range check
     - ``gob_evt_if`` (ingress), ``gob_book_if`` (ingress),
       ``gob_cfg_if`` (ingress), ``gob_pipe_if`` (unit)
   * - ``gob_hazard``
     - Issues slots, grants engine slots, parks and replays the events of
       bound books, holds the slot pipeline, captures every unit result
       into the next stage and computes the forwarding selects
     - ``gob_evt_if``, ``gob_eng_if``, ``gob_claim_if``, ``gob_clear_if``,
       ``gob_pipe_if`` and ``gob_stat_if`` (hazard), readers of
       ``gob_book_if``, ``gob_bookst_if``, ``gob_ord_if`` and
       ``gob_level_if``
   * - ``gob_ordtab``
     - Order table with cuckoo hashing and stash, order resolve,
       exceptions and the level operation of each slot
     - ``gob_ord_if`` (ordtab), ``gob_bookst_if`` (ordtab),
       ``gob_book_if`` (reader), ``gob_stat_if`` (ordtab)
   * - ``gob_level``
     - Level store, read-modify-write with forwarding, refill row reads
     - ``gob_level_if`` (level), ``gob_refill_if`` (level),
       ``gob_lvleng_if`` (level), ``gob_far_if`` (level), ``gob_win_if``
       (reader)
   * - ``gob_side``
     - Occupancy bitmaps, windows and top-N cache of each book side,
       change detection, the published views, recentering triggers and far
       pulls
     - ``gob_level_if`` (reader), ``gob_refill_if`` (topn),
       ``gob_book_if`` (reader), ``gob_bookst_if`` (reader), ``gob_view_if``
       (topn), ``gob_win_if`` (side), ``gob_rc_if`` (side), ``gob_stat_if``
       (side)
   * - ``gob_far``
     - Far store, its engine copy and ports, bucket counts and sweeper
     - ``gob_far_if`` (far), ``gob_fareng_if`` (far, three),
       ``gob_bookst_if`` (far)
   * - ``gob_recenter``
     - Trigger queue, the two recentering engines and the far pull engine
     - ``gob_rc_if`` (recenter), ``gob_eng_if`` (engine), ``gob_claim_if``
       (engine), ``gob_lvleng_if`` (engine), ``gob_fareng_if`` (engine),
       ``gob_far_if`` (monitor), ``gob_bookst_if`` (recenter),
       ``gob_stat_if`` (recenter), ``gob_pipe_if`` (unit)
   * - ``gob_conflate``
     - Direct path, dirty bits, dirty-book FIFO, publish store, pending
       gap flags and the update formatter
     - ``gob_view_if`` (conflate), ``gob_book_if`` (reader),
       ``gob_stat_if`` (conflate)
   * - ``gob_snap``
     - Book states, epochs and their budget, state marks, the CLEAR and
       LIVE rebuild and its engine slots
     - ``gob_bookst_if`` (snap), ``gob_bookctl_if`` (snap),
       ``gob_clear_if`` (snap), ``gob_eng_if`` (engine), ``gob_book_if``
       (reader)
   * - ``gob_csr``
     - AXI4-Lite slave, registers, global and per-book counters, the
       one-locate rule of the directory and the exception queue
     - ``gob_cfg_if`` (csr), ``gob_bookctl_if`` (csr), ``gob_stat_if``
       (csr), ``gob_book_if`` (reader), ``gob_view_if`` (reader),
       ``gob_bookst_if`` (csr), ``gob_pipe_if`` (unit)

Every unit but ``gob_conflate`` reads the slot pipeline through
``gob_pipe_if.unit`` and acts only on slots that are valid and tracked.
``gob_hazard`` is the only unit that writes the pipeline. In the no-far build (``FAR_LEVELS`` = 0)
``gob_far`` and ``gob_recenter`` are not instantiated, and the units that
read their outputs take the same parameter and read none of them.

Slots
-----

A slot is a ``gob_slot_t``. Its fields are filled in groups, and a group
is valid from the stage after the one that resolves it.

.. list-table::
   :header-rows: 1
   :widths: 20 45 15 20

   * - Group
     - Fields
     - Resolved in
     - Valid from
   * - Issue
     - ``valid``, ``kind``, ``replay``, ``park_queue``, ``engine``, ``eng``,
       ``evt``
     - S1
     - ``s[1]``
   * - Book
     - ``tracked``, ``book``, ``gap``, ``epoch``, ``parked``
     - S3 (``tracked`` and ``book`` of a replay slot in S1)
     - ``s[4]`` (``s[1]`` for a replay slot)
   * - Order and level operation
     - ``exc``, ``ord_hit``, ``ord_loc``, ``repl_ok``, ``lvl_valid``,
       ``side``, ``offset``, ``lvl_add``, ``lvl_qty``, ``lvl_cnt``
     - S5
     - ``s[6]``
   * - Level result
     - ``lvl_overflow``, ``far_full``
     - S11
     - ``s[12]``

``pipe.s[1]`` is the combinational output of the issue mux and every later
stage is a register. A unit that needs a group in the stage that resolves
it reads the result interface directly (``gob_book_if`` in S3, for
example). Only the valid bit of each stage is reset.

A slot has one of four kinds. ``SLOT_EVENT`` carries an input event and
``SLOT_REPLACE_ADD`` the second half of a REPLACE. ``SLOT_ENGINE`` is kept
for engine slots and ``SLOT_IDLE`` is an empty cycle.

A REPLACE takes two consecutive slots. The first (``SLOT_EVENT``) looks up
the order, checks the new price and quantity, and removes the order from
its old level. The second (``SLOT_REPLACE_ADD``) is issued in the next
cycle with the same event, takes its book, tracked bit and epoch from the
first slot, and adds the new quantity at the new level. Its gap bit is 0.
``gob_ordtab`` gives it a level operation only when the first slot, then
in ``s[6]``, has ``repl_ok`` set, so a rejected REPLACE changes nothing.
The first slot's view change is carried to the second, which publishes the
REPLACE once.

Every event slot other than a REPLACE's second copies ``gob_book_if.gap``
of its S3 cycle into its gap bit, which behind a waiting CLEAR can be that
CLEAR's gap. No unit reads the bit, and the counters and the gap flags take
the gap from ``gob_book_if``.

Pipeline
--------

A beat handshaken in cycle ``t`` is in stage ``n`` in cycle ``t + n``.

.. list-table::
   :header-rows: 1
   :widths: 8 70 22

   * - Stage
     - Work
     - Units
   * - S0
     - Beat handshaken and registered
     - ingress
   * - S1
     - Issue. Directory read presented. Order-table bank reads presented
       from the hash of the locate and order ID (the book is not known yet). Sequence
       check.
     - hazard, ingress, ordtab
   * - S2
     - RAM reads in flight
     -
   * - S3
     - Book and tracked bit from the directory, or from the slot for a
       replay. Epoch of the book. Base read presented. Bank entries and
       stash compared with book and epoch. Order keys matched against older
       slots.
     - ingress, snap, ordtab, hazard
   * - S4
     - Order resolve with forwarding from S5 to S8. New order state.
       Bitmap and top-N rows of both sides of the book read.
     - ordtab, side
   * - S5
     - Price offset and range check. Exception decided. Order-table
       write. Level operation out.
     - ingress, ordtab
   * - S6
     - Rejects queued. Book-side keys matched against older slots. Side
       rows back, refill search on the older row.
     - csr, hazard, side
   * - S7
     - Window check and cache membership. Refill row predicted from the S6
       search, the S7 search of the row just written and the older slots,
       refill request registered.
     - side
   * - S8
     - Level row read presented. Refill row read on the second port.
     - level, side
   * - S9
     - Level keys matched against older slots
     - hazard
   * - S10
     - Level read-modify-write, forwarded from S11 to S13. Refill row
       back.
     - level
   * - S11
     - Level written. Side loop with the bitmap bit, one cache insert,
       remove or update, and the append of the slot's own refill row. Beside
       it, the next levels past the tail found in the held refill rows.
     - level, side
   * - S12
     - Cache filled from the held refill rows. Change detection. Bitmap and top-N rows written back. Recenter
       triggers and far pulls raised. Views out on ``gob_view_if``. State marks applied. LEVEL_OVERFLOW and FAR_FULL queued. Dirty bit, FIFO or direct
       path. Publish store written.
     - side, snap, csr, conflate
   * - S13
     - Update formatted, the base added back to the best offset
     - conflate
   * - S14
     - ``m_axis_tvalid``
     - conflate

The latency is therefore 14 cycles from handshake to update for a
single-slot event and 15 for a REPLACE. ``s_axis_tready`` is registered
from the issue plan of the next cycle (``evt.accept_next``), so an accepted
beat never waits in the ingress register (see `Issue stage`_).

Register reads of the directory and the book bases use the second read port
of their RAM, which is refused whenever a slot reads the same sub-bank. To
keep such a read from starving under full input load, ``gob_ingress`` asks
the issue plan for a free slot after a run of refusals (``evt.steal``). The
plan then gives the slot two cycles ahead to no beat, replay or waiting
CLEAR, only to an engine if one requests, and reports it on
``evt.steal_placed``. Engine slots read neither RAM, so the slot leaves
both main ports free, and ``s_axis_tready`` falls for that one cycle when
the slot would have taken a beat. The directory is read at S1, and its
read asks after 16 refusals in a row. The base RAM is read at S3, two
cycles later, and the second slot of a REPLACE can put a base read's slot
off by one more cycle (below), so the base read asks after 13 refusals.
Either read is then granted at most 18 cycles after its first refusal. The refusal count
starts again only when the slot is placed, and the ingress checker asserts
the bound.

The second slot of a REPLACE cannot move, so it keeps its place in the
plan (``evt.add_planned``). It reads a base but no directory row. A
directory read that reaches its limit then is served by that slot, and no
further slot is taken. A base read is placed in the next plan instead,
which its earlier request allows for. This holds for the second slot of a
replayed REPLACE as for a new one. Register writes take the write port at once,
because slots do not write these RAMs.

Forwarding
----------

Every unit that reads state in one stage and writes it in a later one
forwards from the older slots in between. ``gob_hazard`` computes the
selects one stage early from registered keys and registers them, so no wide
key compare shares a cycle with the data mux it drives.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 50

   * - Select
     - Used in
     - Covers
     - Meaning
   * - ``pipe.ord_fwd_sel``
     - S4
     - S5 to S8
     - Match mask. Bit ``k`` is set when ``s[5+k]`` is a valid, tracked
       ``SLOT_EVENT`` on the same book and order ID as ``s[4]``.
       ``gob_ordtab`` picks the newest of them that changed the order,
       from a record it keeps of what each older slot wrote.
   * - ``pipe.lvl_fwd_sel``
     - S10
     - S11 to S13
     - One-hot. The newest of ``s[11]`` to ``s[13]`` that is valid,
       tracked, has a level operation and is on the same book, side and
       offset as ``s[10]``.
   * - ``pipe.side_older``
     - S7
     - S8 to S10
     - Bit ``k`` is set when ``s[8+k]`` is valid, tracked, has a level
       operation and is on the same book side as ``s[7]``

The order table is written in S5 and read in S1, so a lookup misses the
writes of up to four older slots. Those are S5 to S8 when the slot is in
S4. The level store is written in S11 and read in S8, and its forwarding
from S11, S12 and S13 covers the whole read-to-write distance, by tick and,
for the level row, by ring position (see `Level store`_). The side
rows are read in S4 and changed in S11, and the side stage keeps the
newest row of each book side it holds in flight, using ``side_older`` to
know which rows are out of date.

Issue stage
-----------

``gob_hazard_issue`` starts one slot a cycle from the first of these
sources that has one:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Order
     - Source
     - Issued when
   * - 1
     - Second slot of a REPLACE
     - The REPLACE, new or replayed, is in ``s[2]``
   * - 2
     - Reserved engine slot
     - The plan reserved the slot, one in 16 while any engine requests
   * - 3
     - Replay slot
     - The plan reserved the slot for the next prefetched entry of a
       draining park queue
   * - 4
     - Waiting CLEAR
     - A CLEAR waits in the input stage, a queue is free and the slot is
       not left for a register read
   * - 5
     - Input beat
     - The beat was handshaken in the cycle before and is not a CLEAR
       that found no free queue
   * - 6
     - Engine slot
     - Any engine requests and no source above has a slot

The plan decides, two cycles ahead, what each slot is for: the second slot
of a REPLACE, a free slot for a register read, an engine, a replay or the
input, with that priority. ``evt.accept_next`` is high
only for an input slot, and ``gob_ingress`` registers it as
``s_axis_tready``, so tready falls in the cycle after a REPLACE is accepted
and in the cycle before a reserved engine slot or a replay slot. An
accepted beat is therefore issued in the next cycle, and the latency stays
fixed whatever engines and replays do. A replayed REPLACE books its second
slot in the plan as a new one does, because its type is known from the
prefetched entry.

A waiting CLEAR reads its directory entry at S1 of the slot that it is
finally issued in. While it waits, ``evt.clear_wait`` and
``evt.clear_wait_locate`` tell ``gob_ingress`` its locate, and a register
write of that locate's entry does not start until the slot has read it.
The CLEAR thus resolves through the entry that stood when it was taken.

With no engine requesting and every queue free, the plan is an input slot
in every cycle except the one after a REPLACE, so the issue behaviour is the
same as with no park queues at all (1.00 slots per cycle in ``make test``'s
throughput test).

The reservation counter counts planned slots while any engine requests and
reserves the 16th. When that slot is due for a REPLACE's second slot, the
reservation moves to the next one. An engine request therefore waits at
most 18 cycles for a slot, and each engine at most four such waits.

Engine slots
~~~~~~~~~~~~

Four engines share the slots through ``gob_eng_if``. An engine holds
``req[e]`` and ``cmd[e]`` until ``gnt[e]``, which is high in the cycle its
slot is ``s[1]``, so the slot is in ``s[k]`` exactly ``k - 1`` cycles after
the grant. The grant goes to the requesting engine next in turn after the
last one granted.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Engine slot value
   * - ``kind``
     - ``SLOT_ENGINE``
   * - ``engine``, ``eng``
     - The granted engine and its command
   * - ``tracked``
     - 0, so no unit does event work for the slot
   * - ``book``
     - ``eng.book`` from S3 on

Stall counters
~~~~~~~~~~~~~~

Each cycle in which the plan lowers ``s_axis_tready`` pulses exactly one
``gob_stat_if`` signal, except a cycle before a slot left for a register
read. That cycle is counted only when a full queue or a waiting CLEAR
holds the input as well.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Cycle with tready low because
   * - ``stall_replace``
     - A REPLACE was accepted in the cycle before
   * - ``stall_engine``
     - The next slot is reserved for an engine
   * - ``stall_replay``
     - The next slot is a replay or the second slot of a replayed REPLACE
   * - ``stall_park_full``
     - A bound queue has no room for the events still in flight
   * - ``stall_clear_wait``
     - A CLEAR waits in the input stage for a free queue, or was
       handshaken in the cycle before with none free

Park queues
-----------

``gob_hazard_park`` has four queues of ``PARK_DEPTH`` events (512 at the
default size, 32 at the layout size and 8 at the formal size) in one
``gob_ram_1r1w`` of ``4 x PARK_DEPTH`` rows of one event. A queue is bound
to one book while that book is recentered or rebuilt, and a book has at
most one queue.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - FREE
     - Holds nothing and can be reserved or claimed
   * - RESERVED
     - Taken by a CLEAR from its handshake, or from its issue after a wait,
       until it reaches S3
   * - BOUND
     - Parks every event of its book. The owner releases it with
       ``release_queue[q]``.
   * - DRAIN
     - Replays its events in order. New events of the book still join the
       back. The queue is FREE once it is empty.

A recentering engine binds a queue with a claim on ``gob_claim_if``: it
holds ``claim_req[c]`` and ``claim_book[c]`` until ``claim_gnt[c]``, which
comes with ``claim_queue[c]``. One claim is granted a cycle, the two
claimants in turn. A claim waits while its book has a queue, while no queue
is free and in a cycle in which a CLEAR binds in S3. The queue is BOUND
from the next cycle, so an event of the book in S3 in the grant cycle still
passes.

A CLEAR takes the lowest free queue in the cycle it is handshaken and
carries it in ``park_queue``. In S3 it binds that queue to its book and
goes on down the pipeline, and ``gob_snap`` releases the queue through
``gob_clear_if`` when the rebuild is done. A CLEAR that is untracked, or
whose book already has a queue, returns its reservation in S3.

A CLEAR handshaken while no queue is free is taken but not issued. It
waits in the input stage of ``gob_hazard_issue`` (``hold_q``), and
``evt.accept_next`` is low from its handshake cycle on, so the beat behind
it stays on the port and the snapshot cannot overtake it. The wait is
decided from the handshake itself (``evt.clear_accept``), which is why
tready falls in the cycle right after the CLEAR. Engine and replay slots go
on meanwhile. In the first slot in which a queue is free and no REPLACE
half, planned engine slot or replay takes the slot, the CLEAR is issued
with the lowest free queue, which it reserves in that cycle, and tready
rises again two cycles later. Every other beat is issued in the cycle after
its handshake whether queues are free or not, so beats of other books flow
at full rate while every queue is bound, and only a CLEAR that has no
queue holds the input.

``quiet[q]``, on both ``gob_claim_if`` and ``gob_clear_if``, is high while
queue ``q`` is BOUND and no tracked slot of its book is in S4 to S14.
Engine slots are not counted, and the CLEAR that bound the queue is, so a
rebuild starts after its CLEAR has left the pipeline. An owner must
release a queue only while it is quiet.

Park decision
~~~~~~~~~~~~~

Every event is checked once, in S3, where its book is known, and every
write to a queue is made there, one a cycle in issue order. A parked slot
is invalid from S4 on, so no unit sees it. The rules for an event slot are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Slot in S3
     - Result
   * - Replayed, and its own queue is BOUND again
     - Parked, not written. It keeps its place in the queue.
   * - Tracked, and its book has a queue that is not the one it was
       replayed from
     - Parked, written at the back of that queue
   * - Replayed from the DRAIN queue of its book, or any other case
     - Passes. A replayed slot advances its queue's read pointer.
   * - Second slot of a REPLACE
     - Follows the park decision of its first slot, and is never written
       (the replay issues it again)

A CLEAR of a book that already has a queue is parked like any event of the
book and its reservation is returned. When it is replayed and passes, it
binds the queue it came from again, with no reservation of its own, and
the events behind it that are already replayed in S1 and S2 are caught
again and keep their places. ``gob_snap`` sees the CLEAR with that queue in
``park_queue`` and releases it as for a new CLEAR.

A queue's events are written only while it has room for every new event
that may still reach S3: the slots in S1 to S3, a waiting CLEAR, the beat
handshaken in this cycle and the one that tready would let in next. When a bound queue has
no room for them, tready falls until replays make room, so a queue never
overflows. The check counts every new event in flight whatever its book.

Replay
~~~~~~

A DRAIN queue is read ahead into a four-entry prefetch buffer, up to four
entries read or in flight, from its own fetch pointer. The read pointer
moves only when a replayed slot passes S3, so the fetch pointer is reset
to it when the queue is bound again, and the buffer and the reads in flight
are dropped. One queue is read at a time. After 16 reads, or when it has
nothing more to read, the next DRAIN queue in turn takes over once the
buffer is empty.

A replay slot is planned only after an input slot has been planned since
the last one, so replays take at most one slot in two. A book whose queue
is draining and that takes half of the input or more keeps its queue
busy, because its new events join the back as fast as the replays leave.

A replay slot carries the book its queue is bound to, set at issue with
``tracked``, and ``gob_ingress`` reads no directory row for it. Its base,
its epoch, its park decision and its counters therefore follow that book
even when a directory write has mapped the locate to another book, or to
none, while the event waited. The base is still read when the slot is in
S3, so an event that waits while its book's base is written uses the new
base. The park checker asserts that every replayed slot resolves to
its queue's book.

After reset every queue is FREE and the buffer is empty.

Order table
-----------

The order table has four banks of two-entry buckets, so every order has
eight candidate slots, one bucket in each bank. Each bank has its own hash
of the event's locate and order ID: a per-bank salt, two non-linear rounds
of rotations, XORs and AND-NOT terms, and an XOR fold to the row width, so
no multiplier is needed. The locate enters after the first round, rotated
to a different offset in each bank, so two keys that share every bucket in
one bank are apart in the other three. The banks are read in S1 with the
locate from the beat, because the book is not known until S3. This is
exact because a book has one locate, which the directory enforces. In S3
every entry is compared with the order ID, the book and the book's epoch,
and the 32-entry stash CAM and the engine's recent writes are searched at
the same time. S4 forwards the newest older slot on the same order from S6
to S8, and S5 takes the result of the slot one ahead from its own record.
An entry whose epoch differs from its book's current epoch matches nothing
and counts as free to its own book.

Because the locate is part of the hash, one order ID live in many books
spreads over different buckets. Order ID 1 added in all 512 books of an
empty table is accepted, and a fill in which half the ADDs reuse the
order IDs of other books reaches the same load as one with random IDs
(unit tests ``ordtab_full`` and ``ordtab_pnr_s1``).

An ADD that finds none of its eight slots free takes one of them and moves
the entry it displaces to the stash. A background displacement engine keeps
up to four stash entries in motion, each in its own reserved stash entry,
so lookups and pipeline updates find them there and a chain that gives up
after eight kicks always has a place to return to. It reads buckets on the
second read ports and makes at most one write a cycle in each bank that the
main slot leaves free. The engine never moves an entry whose order ID (low
16 bits) is in a slot between S2 and S5, a slot in S1 finds a moved entry in
a two-cycle write history at S3, and the engine reads a bucket again after
any write to its row. An ADD never takes, and never displaces, a slot
written by an older slot, by the engine or by the sweeper in the last four
cycles. An ADD is rejected as TABLE_FULL only when all eight slots and
every unreserved stash entry are taken. The claim check compares the
older writes that are already logged while the slot is in S4, and S5
compares only the newest write of each kind.

The stash write of the S5 slot is held in a register and lands in the
stash a cycle later. The S3 compare, the free-entry choice, the engine
and the sweeper all see the stash with the held write merged in, which is
exactly the content an immediate write would have left. An engine write
or a sweeper clear of the same entry in the cycle the held write lands is
newer, because it was decided on the merged content, and it wins.

The engine rehashes a displaced entry from its book, so ``gob_ordtab``
keeps the locate and epoch of every book (512 x 20 bits in flops), written
from each tracked slot at S3. Every entry was written by a slot that passed
S3 first, so the copy always holds the locate the entry was hashed with. An
entry whose epoch differs from the copy is stale for certain, and the
engine drops it instead of placing it. The copy can lag the book's epoch
until the book's next slot, so the engine drops only what the copy shows
to be stale and leaves the rest to the sweeper.

At most three kicks are made in a cycle, the main slot's included. A
fourth is held for a cycle, which needs three or four motion slots to kick
in the same cycle. ``stat.kick`` carries the number of kicks of
each cycle, one cycle later, and ``CNT_KICK`` adds it, so every kick is
counted exactly.

The sweeper has one lane per bank, and the four lanes run at the same
time. A lane reads its next row on the bank's second port in every cycle
in which the engine leaves that port free and the port is granted. The
data returns two cycles later and is registered, and in the next cycle the
epochs of both entries are compared with their books' current epochs
through the lane's own lookups on ``gob_bookst_if`` (``sweep_book`` and
``sweep_epoch``, one pair per bank entry and one for the stash). A row
with stale entries is then cleared with a masked write in a cycle when
neither the main slot nor the engine writes that bank. Rows pass through
the lane one a cycle, so a lane checks a row a cycle while its port and
write port allow.

A row that has been written by the main slot or the engine since its read
is read again, so a new entry is never cleared. A row without a stale
entry is done whatever was written since, because every such write placed
a current entry. When the oldest row of a lane cannot be settled (its bank
is busy, or it must be read again), the lane drops its younger reads and
reads them again afterwards, so rows are settled in order and read data
never waits for the write port.

The stash is checked one entry a cycle, and a stash entry in motion is
left to the engine. A pass ends when every lane has settled its last row
and the stash has then had one whole round, and ``bookst.sweep_pass``
pulses for one cycle. Each lane waits at its last row until then. A pass
at full size takes about 8,200 cycles when the ports are free. The engine
has the second ports first, so while the table fills a pass can take
longer (up to 35,000 cycles in the order-table unit test). ``gob_snap`` counts
epoch changes against the pulse. A stale entry can escape a pass only if
it is moved into a row that the sweeper has already visited while its
book has had no slot since the epoch changed.

Level store
-----------

``gob_level`` holds every window level in two stores, one per side, with
up to 16 levels per row. The side stage tells it at S7, on ``gob_win_if``,
which stores to read for the slot in ``s[7]``. ``gob_level`` registers
``rd_level`` and reads the level row at S8 only when it was set, and it
drives ``gob_far_if.rd`` from ``rd_far``. Both are set while the side is
empty or an older slot in flight may still place the window.

At S10 the old value of the level is the forwarded value when
``pipe.lvl_fwd_sel`` selects an older slot. Otherwise it is the OR of the
level-row value (when only the row was read) or ``gob_far_if.value`` (when
only the far store was read). When both were read, the side stage picks one
with ``gob_win_if.pick_far`` at S10, from the window before the slot in
S11, because the level row can hold a window level at the same ring
position as a far level. That slot moves the window only when it places it
on an empty side, and then both stores hold zero for the level.

The level-row value is the value that ``s[13]`` wrote to the level store
when that slot is on the same book side and ring position. When ``s[12]``
has placed the window of a side that ``s[13]`` emptied, the slot in S10 can
meet the ring position of the tick that ``s[13]`` emptied in the old window.
That write met the S8 read of the row, and ``pipe.lvl_fwd_sel`` does not
select it because the ticks differ. ``gob_level`` matches the ring positions
at S9 and registers the match. Writes of ``s[11]`` and ``s[12]`` need no such
forward. The store choice is made in the window that they leave, so a slot
on the ring position of their level reads the far store, unless ``s[11]``
places the window, and then the row read is right. The side checker asserts
that a window level is marked in the bitmap exactly while it holds an order
(``a_bit_follows_level``).

The change is applied to every candidate old value at once: the level-row
value, the far value, the three forwarded values and an empty level. The
forwarding selects and the store choice then pick one result, so no adder
waits for ``pick_far`` or for a forward mux. The new value goes to the level store at
S11 when ``gob_win_if.in_far`` is low, and to the far store through
``gob_far_if.wr`` when it is high. ``gob_far_if.full`` is passed on as
``gob_level_if.far_full``.

A level that the far store refuses does not exist for any later slot. The
refusal arrives late in S11, so the slot right behind it on the same level
computes its result both from the forwarded value and from an empty level,
and the refusal picks one at the S11 register. The values kept for
forwarding from S12 and S13 are zero after a refusal.

Engine slots use the same ports. ``lvl_re`` reads row ``{rrow, book}`` of
``eng.side`` at S8 and returns it on ``gob_lvleng_if.rdata`` with
``rvalid`` when the slot is in ``s[10]``. ``lvl_we`` writes row
``{wrow, book}`` of ``eng.side`` at S11 with ``gob_lvleng_if.wdata``, and
``lvl_zero`` with ``lvl_we`` writes zero to that row of both sides. The
book is parked for these slots, so they are not forwarded.

The parameter ``FAR_LEVELS`` (default 1) leaves the far path out when it
is 0. The level row is then read for every level operation, nothing is
driven on ``gob_far_if`` and ``far_full`` stays low, which is the
behaviour of the window-only build.

Far store
---------

``gob_far`` holds the levels that lie outside their side's window. It
has four banks of ``FAR_ROWS`` rows (1,024 at the default size, 64 at the
layout size, 4 at the formal size), and each row holds four entries.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Interface
     - Modport
     - Use
   * - ``gob_pipe_if``
     - unit
     - Keys of the slots in S7 to S12, ``side_zero`` engine slots at S12
   * - ``gob_far_if``
     - far
     - Main path read at S7, value at S10, write and full at S11
   * - ``gob_fareng_if`` (three)
     - far
     - ``ENG_RECENTER0``, ``ENG_RECENTER1`` and ``ENG_FAR_PULL``
   * - ``gob_bookst_if``
     - far
     - Epoch lookup and pass end of the sweeper

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Entry field
     - Bits
     - Meaning
   * - valid
     - 1
     - The entry holds a level
   * - epoch
     - 4
     - Epoch of the book when the level was written
   * - book
     - ``BOOK_W``
     - Book of the level (9 at the default size)
   * - side
     - 1
     - Side of the level
   * - offset
     - 14
     - Offset of the level from the book base
   * - qty, count
     - 32, 16
     - Aggregate quantity and order count

An entry matches a key when it is valid and its book, side, offset and
epoch equal the key's book, side, offset and current epoch. An entry is
free for a key when it is not valid, or when it belongs to the key's book
with another epoch. An entry of another book with a stale epoch stays
taken until the sweeper frees it. The main slot and the engines read
different copies of the four banks, and every write goes to both.

Hash
~~~~

Each key has one candidate row in each bank, so it has 16 candidate
slots. The key is 24 bits wide, with the offset in bits 13 to 0, the side
in bit 14 and the book from bit 15 up, zero-extended. ``rotl(x, n)``
rotates a 24-bit value left by ``n``. The row in bank ``b`` is computed
as follows.

1. ``x = key XOR SALT[b]``
2. ``x = x XOR (NOT rotl(x, 1) AND rotl(x, 2))``
3. ``y = x XOR rotl(x, A[b]) XOR rotl(x, B[b])``
4. Bit ``i`` of the row is the XOR of every bit ``j`` of ``y`` (0 to 23)
   with ``j mod FAR_ROW_AW = i``, where ``FAR_ROW_AW`` is the row address
   width (10, 6 or 2).

Note that when ``FAR_ROW_AW`` divides 24, a rotation by ``n`` before the
fold equals a rotation by ``n mod FAR_ROW_AW`` after it. The rotation
amounts are chosen so that step 3 stays invertible after the fold at
every size, so every row of every bank can be reached.

.. list-table::
   :header-rows: 1

   * - Bank
     - SALT
     - A
     - B
   * - 0
     - 0x9E3779
     - 5
     - 9
   * - 1
     - 0x7F4A7C
     - 7
     - 15
   * - 2
     - 0xC2B2AE
     - 11
     - 17
   * - 3
     - 0x27D4EB
     - 13
     - 19

Main path
~~~~~~~~~

The key of the slot in ``s[7]`` is hashed at S7 and registered. When
``gob_far_if.rd`` was set, the four candidate rows of the main copy are
read at S8 and return at S10. At S10 every candidate entry is brought up
to date with the writes that the read could not see: the writes of the
two cycles before, the plan of the slot in S11 and the engine writes that
are chosen or waiting. The slot then finds its level or chooses a slot
for it, and ``gob_far_if.value`` carries the level (zero when absent).
The value is the AND-OR of the levels of the matching entries, because a
key is held in one slot at most (``a_one_match`` checks it), so the level
does not wait for the encoded slot number. This forwarding is by bank and row, not by level, so two new levels of
one row in consecutive slots take different ways.

A slot that finds no match chooses a free slot as follows. The candidate
row with the most free ways is taken, the lowest bank when rows tie, and
in it the lowest free way. A slot is not free when the slot in S11 plans
to write it or an engine write is chosen or waiting for it.

The slot in S11 plans to write the entry it found, or the slot it chose
when the new level is not zero. ``gob_far_if.wr`` comes late in S11, so
the slot behind it treats the plan as done whether the write happens or
not. At S11 the entry is written under a one-way mask when ``wr`` is set:
the level with its key and epoch, or an invalid entry when the new level
is zero. ``gob_far_if.full`` is raised at S11 when ``wr`` is set, the
level is new and not zero, and no candidate slot was free. The level is
then dropped. The main slot writes at most one bank per cycle.

Engine port
~~~~~~~~~~~

The three ``gob_fareng_if`` ports (``ENG_RECENTER0``, ``ENG_RECENTER1``,
``ENG_FAR_PULL``) share one operation per cycle on the engine copy. The
two recentering engines take turns, the pull engine comes next and the
sweeper takes the cycles left over. An operation is granted in the cycle
its request is held, and its response normally arrives three cycles later
with ``rsp_valid``. Responses always follow request order. An operation
that reads its rows in cycle ``g`` sees every far write made up to cycle
``g + 1``, so an engine that keeps far levels (the pull buffer) patches
them with the main writes on ``gob_far_if.monitor`` from cycle ``g + 2``
on.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Response
   * - ``FAR_LOOKUP``
     - ``rsp_hit`` and ``rsp_level`` of the key
   * - ``FAR_INSERT``
     - Writes the level. An existing entry of the key is replaced
       (``rsp_hit``), a new one takes a free slot, and ``rsp_full`` is
       set when none was free
   * - ``FAR_DELETE``
     - Removes the key. ``rsp_hit`` and ``rsp_level`` give what was there
   * - ``FAR_NEAREST``
     - ``rsp_found``, ``rsp_bucket`` and ``rsp_count`` of the nearest
       coarse bucket at or beyond the bucket of ``offset``, toward higher
       buckets when ``toward_high`` is set

An engine insert treats as taken every slot that the main slot in S11
plans to write, every slot that another engine operation has chosen or
is waiting to write, and every way of the rows that the main slot in S10
is reading, because that slot may claim one of them in the same cycle.
Entries written since the engine's own read are brought up to date as on
the main path. Among the free slots left, the insert uses the rule of
the main path over the banks that have no write waiting and that the
slot in S11 is not writing, and over all banks when none of those has a
free slot.

When the only free slots of an engine insert lie in rows that the main
slot in S10 is reading, the insert chooses again. It goes back to the
grant stage together with the younger operations of its port already in
flight, which are dropped and sent again in order, and no new request is
granted until they have left. The next attempt sees the main slot's
claim, so ``rsp_full`` is set only when all 16 candidate slots are taken
or claimed.

Engine and sweeper writes wait in a buffer of eight writes per bank and
are written in cycles in which the slot in S11 does not plan to write the
bank. The buffer yields to the plan and not to the write, because
``gob_far_if.wr`` comes late in S11 and a pop shifts the whole buffer. A
plan that ends without a write therefore leaves its bank idle for a cycle. An
operation that writes is granted only while every buffer has room for it
and for the writes in flight. Because engine inserts avoid busy banks, an
engine delete is the only write that can wait for a bank that the main
path keeps writing, and one slot in 16 is an engine slot, which writes no
far entry.

Bucket counts
~~~~~~~~~~~~~

For each book side a row holds a 7-bit count of far levels in each of the
256 coarse buckets of 64 ticks. A main insert or delete changes its count
from S12 through a read-modify-write pipeline. The new count is computed
two cycles after the read and registered before it is written, because it
fans out to every bucket of the row, and the pipeline forwards the three
writes that its read cannot see. Engine changes of one bucket are merged per port and queued
when the port moves to another bucket, asks for ``FAR_NEAREST`` or goes
idle. The queue (eight entries) is written in cycles without a main
change, and an operation that writes is granted only while it has room,
so an engine that moves many buckets in a row can wait for main far
inserts and deletes. A ``side_zero`` engine slot zeroes both rows of its
book from S12. ``FAR_NEAREST`` is granted only when its
port has no change left to write, reads the row, and finds the bucket with
a two-level priority search over 16 groups of 16 buckets.

Sweeper
~~~~~~~

The sweeper walks every row of every bank on the engine copy, one bank
after the other. It reads a row in every cycle in which the engine port
has no other operation. When the row returns, it looks up the epochs of
the books of all four ways at once on ``gob_bookst_if``
(``far_sweep_book`` and ``far_sweep_epoch``, one pair per way), and in
the next cycle it frees the entries whose epoch is not their book's
current epoch with one masked write through the bank buffer. A row with
stale ways is read again instead when any write or claim touched it
meanwhile, or when the main slot in S10 reads it in the cycle of the
write. When the oldest row cannot be settled, the younger reads are
dropped and made again, so rows are settled in order. All rows of a bank
leave the pipeline before the next bank starts, because the sweeper's bank
output also selects the buffer of its clear. A pass takes about one cycle
a row (4,100 cycles at full size) when the engine port is idle, and
``far_sweep_pass`` pulses at the end of each pass.

After reset ``gob_far`` writes zero to every far row of both copies and
every count row, one row per cycle, and then raises ``init_done``. That
takes ``FAR_ROWS`` cycles, within the initialization of the level store.

Side stage and refill
---------------------

Each side of a book has an occupancy bitmap of its window, indexed by ring
position, and a top-N row. The row holds the window bucket, the number of
levels of the side, how many of them live in the far store and how many of
those lie on the better side of the window, the book base of the side's last
event, and a cache of up to eight levels in price order, five of them
published. The owed flag of a held view is kept beside the rows in flops.
The cache holds the best levels of the side wherever they live. Cached
levels are ordered by a 14-bit price key (the offset for asks, its
complement for bids), so far levels and window levels sort together. The
bid side finds its highest set bit and the ask side its lowest.

``gob_side`` holds the bitmaps (``gob_bitmap``) and the caches
(``gob_topn``), and ``gob_topn`` is built from the modules below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Work
   * - ``gob_topn``
     - Top-N RAMs, the record of written rows, the forwarding selects and
       the held refill rows
   * - ``gob_topn_refill``
     - Refill search setup at S6, prediction at S7 (``gob_topn_predict``,
       with the older slots' level operations from ``gob_topn_classify``),
       request at S8 and patch at S10
   * - ``gob_topn_loop``
     - Preparation at S10 and the S11 loop (``gob_topn_update``)
   * - ``gob_topn_held``
     - Held refill rows and the next levels they show, searched at S12
   * - ``gob_topn_publish``
     - S12 fill (``gob_topn_fill``) from the carried cache of the slot ahead
       (``gob_topn_carry``), release fill with the trigger and pull of a
       window write, change detection, far decisions of level operations
       (``gob_topn_far``) and views (``gob_topn_view``)

Windows
~~~~~~~

A window is four buckets placed on a bucket boundary. A level inside it
lives at ring position ``offset mod WIN_TICKS``, and the bitmap is searched
in window order, which is the ring rotated by whole buckets. When a side
holds no level at all, its first ADD places the window in the S11 loop at no
cost, with the best bid in bucket 2 and the best ask in bucket 1, clamped so
that the window stays inside the 16,384-tick range. Otherwise only an
engine's ``side_we`` slot moves a window. With ``FAR_LEVELS`` = 0 every
window stays at the book's base, no level is far, and the side stage raises
no trigger and no pull.

At S7 the side stage tells the level path on ``gob_win_if`` which store
holds the slot's level. It asks for both the level row and the far row while
the side is empty, or while it holds no more levels than the older slots in
flight could remove, because one of them or the slot itself may then place
the window. At S11 ``in_far`` is exact, and the row's far count follows the
level's count change.

Per book-side state changes in one stage, S11, in a one-cycle loop that
holds the bitmap bit, a single cache insert, remove or update, the window
placement, the append of refilled levels behind the cache tail and the merge
of a far pull. A new level past the tail of a partial cache is normally left
to the refill or the pull. With far levels, a new window level right behind
a window tail is appended at once, because far levels lie behind the window
and the cache holds every level ahead of its tail. That test reads the bitmap from before
the operation, so the level's own bit stays off the path.

A refill row is appended behind a cache that is empty or ends above the
window (bids above it, asks below it) only while the cache holds every far
level above the window, because any other such level comes first. Every
cached level is then above the window, so the loop compares the count of far
levels above the window with the cache size the operation leaves, one
compare per prepared cache size. A recenter leaves no far level above the
window, so an engine's ``side_we`` clears the count.

A new far level that the far store refuses (``gob_level_if.far_full``) is
left out of the side. The loop builds the row that the refusal leaves, with
the refill append alone and the level and far counts unchanged, beside the
row of the operation, and the refusal only selects between the two. It
arrives late in S11, so it passes through one multiplexer and not through
the cache insert.

Recentering and far pulls
~~~~~~~~~~~~~~~~~~~~~~~~~

At S12 a slot with a level operation, and every ``side_we`` slot, compares
the side's need before and after the slot and raises ``trig`` on
``gob_rc_if`` when the need changes to one of those below, and after every
``side_we`` that leaves a need.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Need
     - Condition
   * - Jump (``trig_jump``)
     - The window holds no level while far levels are left, or the best
       level of the side lies beyond the better end of the window
   * - Slide up
     - The best window level is in the window's top bucket and the window
       does not touch the top of the range
   * - Slide down
     - The best window level is in the window's bottom bucket and the window
       does not start at the book's base

The best level of a side lies beyond the better end of the window exactly
when far levels lie above the window, so a level operation takes that part
of the need from ``far_above`` and not from the cache, which may hold none
of them. A window write takes it from the best level it leaves.

A slot raises ``pull_req`` at S12 when one of the following holds:

* The cache reserves places for uncached far levels above the window (see
  `Refill`_).
* No place is reserved, the cache holds fewer than eight levels, no window
  level lies past the cache tail and the side has more far levels than the
  cache holds.

Both cases name a far level as the first level missing from the cache. A
cache that is short of window levels asks for no pull, and its view is
published as it is, so a window level never starts a wait. The refill must
therefore keep every view full of window levels (see `Refill`_).

A recentering fills the caches of its book before it releases it. Its
``side_we`` slot carries ``merge_fill`` at S11, and ``merge_level`` then
lists the levels of the new window past the cache tail, best first, with
``merge_from`` set to the tail, or to the better end of the range for an
empty cache. While places are reserved, the tail that the engine reads is
the last cached far level above the window, and the window write cuts the
cache back to it. The list is shorter than ``PULL_LEVELS`` only when no further
window level exists. At S12 the slot appends the listed levels that follow
the tail inside the new window, as many as the cache has room for, and
posts a pull when the filled cache holds fewer than eight levels and the
side has more far levels than the cache holds. Because the S12 bitmap is the
one from before the window write, a fill that leaves the cache short is
taken to have reached the last window level. The window write's bucket and
bitmap arrive at S12, so this decision and the slot's trigger are taken
apart from the far decisions of level operations, from the length of the
list and the far levels of the unfilled cache. Every listed level lies in
the new window past the tail, so none of them is far and none is skipped.
A window write publishes nothing, and the views take only the fill of level
operations and merges. The side checker asserts that ``merge_from`` is the
tail that the row gives at S11 (``a_release_from``). Whether the list follows
it is checked only through the counts of ``a_release_part``.

``pull_from`` is the last cached far level above the window while places are
reserved and the cache tail otherwise, or the end of the range on the better
side (16,383 for bids, 0 for asks) when there is no such level. The pull engine
presents up to eight far levels past ``pull_from``, best first, on
``merge_level`` while its ``pull_merge`` slot is in S11, and gives on
``merge_from`` the ``pull_from`` that its scan started from, which is the
offset the list follows. While places are reserved, the merge puts the
listed far levels above the window that follow the last cached one into
those places, in order and no more than are reserved, and moves the window
levels back. Otherwise it appends the levels that follow the current tail
and lie outside the window, and a level below the window stops at the first
window level past the tail. The whole list is dropped when the level it
must follow lies ahead of ``merge_from``, because an insert may have pushed
out a level in between, and the next slot asks again. A far level created
ahead of the last cached one after the pull was asked for is inserted by
its own slot, and one created past ``pull_from`` is taken in order by the
pull buffer, so a merge never skips a level.

A ``pull_merge`` slot also reads the refill row of the first level past its
tail at S8. When no place is reserved and window levels follow the tail,
the slot appends that row as a level operation would and ignores the pulled
levels, which cannot follow a window level then.

A merge that would publish a held or owed view that is still short holds it
again and asks for a new pull, whichever level is missing first, for
example when a pull list ended before the reserved places were filled. The
side checker asserts the rule at the merge (``a_merge_holds_short``).

When a view would publish fewer than ``TOPN_LEVELS`` levels while the side
has more, the side is left out of the update, ``pull_wait`` is raised with
the pull, and ``stat.pull_late`` counts the held view. A slot that publishes
a side it leaves alone, as a change of book state does, holds that side in
the same way when its view is short. A held view sets the owed flag of its
side, and a published view clears it. While the flag is set, every level
operation of the side asks for the pull again, and one that would publish
the side holds it too. The merge therefore sends the side once, and a
request that found the pull queue full is repeated. The merge slot
publishes the side only when ``merge_held`` or the flag is set, with
``merge_locate``, ``merge_seq`` and ``merge_timestamp`` as the header and
the base kept in the row. A merge that changes the view of a side that owes
nothing publishes nothing, because the view of the side's latest event has
been sent already.

At S12 the side stage gives the pull engine ``pull_published``, the sides
of ``pull_book`` that the slot publishes without holding them. A held
view can be published this way before its merge, for example when the
last deletes empty the side or when a later event of a side held by a
change of book state finds its view full. The pull engine then clears the
held flag of the side's queued request, and the backlog drops a request
of that side, so the merge does not send that view a second time. The
publication checker asserts that a merge publishes a side only after an
event of that side has passed S12
since the side's previous update (``a_merge_later_event``), and that a
merge that changes a view owes it (``a_merge_change_owed``).

A slot can hold both sides of its book, for example a change of book state
while both caches are short of far levels. ``pull_req`` then names one side,
and ``pull_second_req`` with ``pull_second_from`` names the other side of
``pull_book`` in the same cycle, so that every held view has a request of
its own. The second request is always held, and the pull engine takes both
in that cycle. The side checker asserts that every held side is named by one
of the two requests (``a_hold_named``).

The owed flags are one pair of bits per book in flops, outside the top-N
rows, because a slot must be able to change the flag of a side whose row it
does not write. The rule is:

* A level operation or merge that holds the view of its own side sets that
  side's flag.
* Any slot that publishes a side clears that side's flag, whether it writes
  the side's row or not. An ADD or any other event that publishes both sides
  through a change of book state clears both, and a zeroing slot clears both.
* Nothing else changes a flag. A window write and its release fill leave it
  as it was, and a side held by a slot that leaves it alone keeps its flag,
  because its request is held by the pull engine.

The flags of the slot's book are read at S11 and written at S12. A slot
right behind another slot of the same book takes the bits that this slot
writes, kept in a register. Without the second rule an ADD that publishes
both sides leaves the other side's flag set when that side's view has
become full, for example after a release fill or while the book was
building, and the pull merge then publishes the side again although no event
of it has passed since (``a_merge_later_event``). The side testbench reaches
that case: it holds an ask view for a late pull, fills the view in a
building book, publishes it by a change of state on the bid side and then
lets the pull merge, which must publish nothing.

Engine slots
~~~~~~~~~~~~

Engine slots pass through the side stage's record of written rows like any
other slot, so a later slot of the book side sees their writes.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Command
     - Stage
     - Work
   * - ``side_re``
     - S4, S6
     - Reads both sides of ``cmd.book`` at S4 and presents them on ``st_*``
       at S6: window bucket, bitmap in ring order with one summary bit per
       16-bit word above it, and the cache's best and tail offsets with
       their valid bits
   * - ``side_we``
     - S11, S12
     - Writes the window bucket and bitmap of ``cmd.side`` from ``wr_*``.
       The far count becomes the side's level count less the levels of the
       new bitmap. With ``merge_fill`` high at S11 the cache is filled from
       ``merge_level`` and a far pull may be raised, and otherwise the cache
       is left as it is
   * - ``side_zero``
     - S11, S12
     - Empties both sides' bitmap and top-N rows of ``cmd.book``. The S11
       loop passes on empty rows, and the record of written rows takes the
       slot for both sides, so a slot of either side right behind it starts
       from empty rows. The rows are written at S12
   * - ``pull_merge``
     - S8, S11
     - Reads a refill row at S8, merges the pulled levels or appends the
       refill row into the cache of ``cmd.side`` at S11, and publishes a
       held view at S12

A window write reaches the rows at S12, after the next slot's S11 loop has
started. The slot right behind a ``side_we`` must therefore not belong to
the same book side, and a ``side_re`` must follow a ``side_we`` or
``side_zero`` of its book by at least nine slots. Parked books and the engines' wait
for quiet give this to every slot except a pull merge, so the pull engine
must not issue a merge for a book that a recentering engine is working on.
A pull must also not scan a book while a recentering engine holds it,
because the engine's far writes do not patch the pull buffer. The pull
engine therefore sets such a pull aside and scans it again after the
release (see `Far pulls`_). For the same reason the pull buffer must take in
order a far level created past ``pull_from`` after its read, or end its list
before that level.

Refill
~~~~~~

The cache of a book side holds its levels in price order in three groups.
First come the far levels above the window that it has cached (c of them,
``cached_above`` in the row). The other far levels above the window keep
places of their own behind them, ``r = min(8, far_above) - c``. A reserved
place holds no data and is only counted. Next come the window levels, at
most ``K = 8 - min(8, far_above)`` of them, which are always the best
``min(K, W)`` window levels of the side, where W counts the levels in the
window. Far levels below the window follow only once the cache holds every
window level and has room left. The cache is full when its entries and its
reserved places make eight, and it holds every level of the side when they
make the side's total.

A view shows no entry that lies behind a reserved place. While places are
reserved it shows only the cached far levels above the window, and when
there are fewer than ``TOPN_LEVELS`` of them it is held for a far pull (see
`Recentering and far pulls`_). The recentering engines read the last cached
far level above the window as the cache tail while places are reserved,
and the first cached level is taken as the best of the side only when c is
above zero or no far level lies above the window.

The S11 loop keeps the three groups as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Operation
     - Cache
   * - New far level above the window
     - Inserted in price order when it lies ahead of the last cached far
       level above the window, or when no place is reserved and c is below
       eight. Otherwise it is only counted. While ``far_above`` was below
       eight, either way takes one window place, and the last entry of a
       full cache leaves
   * - Removal of a far level above the window
     - A cached one is removed and an uncached one is only counted. While
       ``far_above`` was at most eight, either way gives the window part
       one more place, which takes the next window level past the window
       tail, or the window's first level when the part is empty
   * - Window level
     - As for any cache, with full meaning that the entries and the reserved
       places make eight. A new window level right behind the window tail,
       or ahead of every window level when the part is empty, is inserted
       while the cache is not full
   * - Pull merge
     - While places are reserved, the pulled far levels above the window
       that follow the last cached one go in behind it, up to the number of
       reserved places, and the window levels move back. Otherwise as
       described under `Recentering and far pulls`_
   * - Window write
     - A window write with places reserved cuts the cache back to its
       cached far levels above the old window. The write clears
       ``far_above``, so no place is reserved after it, and the old window
       part would no longer follow the cached levels without a gap, because
       the uncached levels of the reserved places lie between them. Its
       release fill then follows the cached levels

One slot changes ``far_above`` or W by at most one, so it changes the window
part by at most one level. A pull merge only turns reserved places into
entries, so it moves no window level out and does not change K.

Every slot reads one refill row on the level store's second port. The refill
search runs at S6 and S7 from registered state, and the request is a
register at S8. The row is chosen by levels. It holds the (n+1)-th occupied
level past the window tail that the search sees, or past the window's start
when the window part is empty, where n counts the older slots of the same
book side in flight that give the window part a place and read the row of
the level they need. The table below gives what each kind of older slot does
to this chain. Back-to-back removals at the top therefore read successive
rows.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Older slot of the side
     - Chain
   * - Removal of a cached window level, the tail included
     - Moves one level on when its own refill row holds the next level
   * - Removal of a far level above the window, cached or not
     - The same, while the running count of far levels above the window
       is at most eight at that slot, and stays otherwise
   * - Removal of the uncached window level that the chain points at
     - Moves past it, and a later insert does not move it back there
   * - Removal of a level further back, or of a far level below the window
     - Stays
   * - New level ahead of the tail of a full cache, in the window or above it
     - Moves back by one, to the last level appended by an older removal or
       to the cached tail that the insert pushes out. A far level above the
       window does so only while the running count of such levels was below
       eight. The rows of up to four pushed-out levels come from the last
       four cache entries of the row that the search starts from, last one
       first. An entry past the window part is a cached far level above the
       window, whose ring bits name an unrelated row
   * - New level past the tail and ahead of the next level
     - Takes that level's place
   * - New level further back
     - Takes the place of the level after it once the chain has reached the
       level ahead of it
   * - Update, partial CANCEL or partial EXECUTE
     - Stays, because the order count does not change
   * - REPLACE
     - Its first slot is a removal and its second a new level, each as above
   * - Engine slot, slot of another book side
     - Not counted. An engine slot other than a pull merge drops the held
       rows of its book

The running count starts from ``far_above`` of the row searched, kept up to
``TOPN_CACHE + 4``, and each older slot's new far level or removal above the
window moves it by one. A row searched that holds no window level has every
window level past its tail, and every far level above the window ahead of
it, whether or not it holds any level. Whether the row searched is full is registered at S6
for that row, and taken from the register of the row written in the last
cycle for a slot right behind its writer.

Each slot classifies its own operation where it is searched, and the older
slots hand their classification to the S7 prediction as registered bits
(``gob_topn_classify``). A slot takes its own tick's bit from the bitmap row
that its S6 or S7 search reads, compares its offset with the cached levels
of the row that its S7 prediction starts from, and then applies the count
changes of the slots ahead of it on the same tick, which are matched at S6.
An ADD then counts as a new level only when its tick is neither set nor
cached, and an order added to an existing level is not counted, as an update
is not. A far tick has no bit. The cached far levels above the window are
the best of them, so an ADD at an uncached far tick above the window is a
new level when it lies ahead of the last cached one or when the row caches
every far level above the window. Behind the last cached one, while the row
keeps uncached ones, its outcome is open (an open ADD). The younger slots
take an open ADD for an order added to an existing level, and the ADD reads
the row of the level that it pushes out if it makes a new one, found as a
push in the chain would move it, one step further back for each open ADD
ahead of it. A slot ahead of an ADD at the same tick decides its outcome in
every case. Only the slot in S11 knows whether its removal empties its
level, so a removal further up the pipeline is taken to empty it. One bit
for an ADD taken to make a new level and one for an open ADD are carried
from S8 to S10. The oldest of the four older slots, in S11, is classified
from its level's old and new count. `Completeness`_ gives each case and its
tests.

The prediction places an older level outside the window by its window, not
by its ring position, which says nothing for a far level. With far levels, a
slot that creates a window level and finds nothing else to read takes its
own row, chosen at S8 so that the prediction's path is left as it was. This
includes a level that is read from both stores because an older slot in
flight may still empty the side and place its window. The second slot of a
REPLACE that moves the only cached level of a side to a window tick, while
far levels are left, makes the first level of an emptied cache in this way.

The row is patched at S10 with the window level writes of the three slots
ahead of it, and far writes never patch it. A slot removes at most one
cached level, and the three levels kept beyond the five published absorb the
one-cycle delay of the refill. The side stage keeps its own record of the
last eight rows written and picks the older ones a stage early. The S11 loop
starts from its own register, loaded with the last result when the slot
ahead wrote the same side, and the places it needs (the cache tail, the
slot's own level and the refill lanes) are computed at S10. Beside the row
the loop keeps the cache tail and a mask of the entries in use, so it
decodes no count. The bitmap before the operation, ranked at S10, gives the
refill lanes, the gap check and the window levels past the tail, and only
the slot's own bit is patched in at S11. The entries that an insert, a
removal and an update would leave are prepared before the operation is
known and picked by it, and the room that the reserved places leave after
the operation selects the number of lanes appended late.

The S6 search cannot see the row that the slot right ahead of it writes in
the same cycle, so a slot right behind the writer of its side searches that
row again at S7. The prediction places the rows of the older slots in the
running level counts of the search and follows the next level one-hot.

The latency rule holds by construction. A slot asks for a far pull, and
starts to hold a view, only when a far level is the first level missing from
its view, so no view starts to wait for a window level, also right after a
recentering, whose release fill leaves the cache holding the window levels
past its tail. When the last uncached far level above the window goes, the
window part already holds the levels that the view needs.
That every view is also full of window levels does not hold for every mix of
older slots (see `Completeness`_). It rests on the chain above, on the held
rows and on the carry of the filled cache from slot to slot described below,
and it is checked in simulation in every build and at every size. The side
checker asserts that every published view shows ``min(TOPN_LEVELS, levels of
the side)`` levels (``a_view_full``), that a slot that leaves its view short
raises ``pull_req`` (``a_short_pulls``), that a view that starts to wait has
a far level as its first missing level (``a_held_far``), that no view waits
in the no-far build (``a_never_held``), and that the filled cache holds its
cached far levels above the window first and then the next window levels of
the side in order, with its reserved places inside the side's total
(``a_fill_best``). It also asserts that the window part never holds more
than ``min(K, W)`` levels and holds all of them while its entries and
reserved places make fewer than ``TOPN_LEVELS`` (``a_window_part``), and that a
release fill leaves ``min(8, W)`` window levels of the new window
(``a_release_part``). In the no-far build every level operation must also
leave the filled cache full enough to publish (``a_refill_full``). A slot
that misses a window level therefore publishes a short view at its fixed
latency and fails these checks.

Held refill rows
^^^^^^^^^^^^^^^^

The side stage keeps the refill rows read by the last five slots, each
tagged with its book, side and ring row. Every window level write reaches
the held rows in the cycle after its S11, and the search of the slot in S12
patches its own write into the levels it finds, so the held rows show the
current levels of their ticks, as the refill row does after its patch at
S10. A slot therefore sees its own refill row and the rows of those of the
five slots ahead of it that belong to its book side, six rows or 96 levels
at full size. Any other engine slot
than a pull merge drops the held rows of its book, because it can move the
window or rewrite level rows.

At S12, and only from registers, the side stage finds the next levels of the
side in these rows. The search starts from the tail of the cache that the
slot carries. That is the filled row of the slot right ahead when that slot
wrote the same side and the slot is a level operation or a pull merge, and
the row that the loop started from otherwise. It takes the bitmap before the
operation, marks the ranks past that tail, and stops at the first occupied
level-store row past the tail that no held row covers, because a level it
cannot see lies there. The levels before that row are placed in rank order, up to eight, and
the slot's own level is then applied to them. The search is left out for a
zeroing slot and for a slot that places the window of an empty side.

The slot then appends the found levels that follow the tail of the cache it
fills, until its entries and reserved places make eight. Levels at or ahead
of that tail, which the loop or the carry already holds, are skipped. The
fill applies behind a window tail, and from the window's start behind a
cache that holds no window level. Nothing is appended behind a tail below
the window. The filled row is what S12 writes back, publishes and passes to
the pull logic, and the slots two or more behind take it from the record of
written rows.

The slot right behind starts its loop from the row before the fill, because
the fill ends too late in the cycle for the loop. The filled row of the slot
ahead is registered by S12, so at S12 the slot applies its own level
operation to that filled cache as well (``gob_topn_carry``) and fills from
whichever of the two caches is longer. The carry inserts a far level above
the window by the same rule as the loop, from the cached far levels and the
reserved places before the operation, and then leaves the places that stay
reserved after it. A pull merge right behind a writer of its side puts the
far levels that its loop merged into reserved places into the writer's
filled cache as well, behind the cached ones. Both caches then hold the same
far levels above the window and
the best window levels in order, so the longer one holds the other, and a
level that a fill has appended stays in the caches of the slots behind it
whether or not its row is still held. In a long run of slots on one side the
loop result alone can therefore run short while the filled caches stay full.
The view that such a slot compares its own against, and the view of the
other side that it publishes without changing it, are also taken from the
filled row of the slot ahead. The S6 search of the slot six behind takes the
S12 row before the fill, as the S7 search of the row just written does, so
that the fill stays off the search path. Its prediction can then start from
a shorter cache than the one its loop will see.

The side testbench runs the dense-book cases of five removals of the best,
with and without seven earlier ADDs deep in the book, sparse sides with one
level every 16 or 17 ticks, drained at the top and refilled behind the tail,
sparse sides on which new levels or REPLACE halves ahead of the tail push
cached levels out right before removals of the best, and directed cases of
two and three new levels behind a full cache's tail, a push ahead of the
tail, the tail removed among removals and REPLACEs to behind the tail. Its
mix scenarios run back-to-back bursts of three to seven slots drawn from
every kind in the table above, at level spacings of 1, 3, 9, 16 and 17 ticks
and in a weighted form that favours removals of the best and new levels near
the tail, with the other side in between. It also removes cached far levels
above the window ahead of sparse window levels, and its recentering model
drives the release fill of every window write. A further scenario drains
sides whose levels hold several orders one order at a time, so that only some
removals empty their level, and six more rounds of weighted mixes follow
(``side_mix_nofar`` runs them at the seed on which a view showed four levels
before the carry of the filled cache). Further directed mixes remove orders
from the first levels past the tail among removals of the best, empty a
level and add it again at one tick, put added orders and pushes out of a
full cache ahead of long runs of removals, create levels past the tail in
rows that nobody reads, and remove uncached far levels above the window
among removals of the best, once after three removals and once in a burst
of sixteen removals while the jump waits, with one window level a row and
dense. Another case removes the best bid one to six slots behind a late pull
merge that caches the last far level above the window, with one window level
a row. In the last, nine far bids above window bids one a row are removed
from the best down to one uncached far level while the pull is held back,
that level is removed with no other slot of the side in flight, and
removals of the best follow one to six slots after partial CANCELs deep in
the book. None of these scenarios publishes a short view or holds a view for
a window level.

Level store rows are addressed ring row first (``{ring row, book}``), so
two rows of one book side always sit in different sub-banks and the second
port is always granted.

Completeness
^^^^^^^^^^^^

The refill is complete if one invariant holds at the S12 of every level
operation and merge: the window part of the filled cache holds
``min(K, W')`` levels, where W' counts the cached window levels and the
window levels past the window tail. Far levels above the window are left to
the reserved places and the far pull, and far levels below the window to
the far pull. With the invariant a view shows ``min(TOPN_LEVELS, levels of
the side)`` levels unless its first missing level is far, which is what
``a_view_full`` checks.

The argument is an induction over the slots of one side in slot order.

*Base.* The first slot of a side after reset, after a ``side_zero`` or after
a release fill starts from a row that meets the invariant. The first two
leave an empty side, and a release fill stops only at eight levels or at
the last window level, with no place reserved.

*Step.* Every later slot applies its own operation to the filled cache of
the last slot of its side (C, with window tail t), through the carry when
that slot is right ahead and from the record of written rows otherwise, and
C meets the invariant by the induction. Call the window part full when it
holds K levels. One operation changes the window part by one level at most.
An update keeps it. An insert ahead of t keeps a full part full and makes the
pushed-out level the first one past the tail, and a new far level above the
window that takes a window place does the same with K one smaller. A new
level behind t of a full part only changes which level that is. Behind a
part that is not full it enters through the carry, or through the loop's
append of a window level right behind the window tail, and the argument
takes that path as given. A pull merge changes neither K nor the part. So
only a removal of a cached window level from a full part, or a removal of a
far level above the window that makes K one larger, needs a level from
outside the cache, and it needs exactly the first window level past t, or
the window's first level when the part is empty (the next level of the
slot). The invariant then holds for the slot if both of these hold:

#. The next level lies in the slot's own refill row or in a held row of one
   of the five slots ahead.
#. Every occupied level row between the tail that the held search starts
   from and the next level is one of those rows, because the search stops
   at the first occupied row that no row covers.

Condition 2 holds by construction. The held search starts at the tail of C
itself, the filled cache that the slot carries, so the next level is the
first level past that tail and lies in the first occupied row past it.
Condition 2 is then condition 1. A level that the slot ahead appended from
the held row of an older slot is in C, and the search never has to pass its
row.

Condition 1 rests on the prediction. It follows the four older slots from
the tail of the row it searched, by the chain table above, and it hits the
next level when it classifies each older slot as that slot's operation turns
out and when the row it searched ends at t. A removal of a cached level that
leaves an order moves the chain one level ahead of the outcome, but the
chain passes that level only where the removal's own refill row holds it
(see the chain table), so the level that a younger slot needs lies in a row
that it holds, and the error lasts only while the removal is in S8 to S10.
That error costs nothing. A chain that runs one level behind makes the
younger slot read a row that C already holds, and the level it needs can lie
in no row that the chain read, so that error can cost one level.

The window part follows this step whatever the far levels above the window
do, so no slot ever needs more than one window level, and the slot that
removes the last uncached far level above the window finds its view's
levels already cached. The levels held for far levels above the window
follow from the reserved places alone: a view whose cache holds fewer than
``TOPN_LEVELS`` of them is held and asks for a pull from the last one, and
a pull merge fills the places in order without moving a window level out.

Classification
""""""""""""""

Each older slot in S8 to S10 is taken at S7 as one of the kinds below, and
the slot in S11 is classified from its level's old and new count.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Older slot of the side
     - Taken at S7 as
     - Result
   * - ADD at a window tick with no slot ahead at the same tick
     - A new level when the tick's bit is clear in the row searched, and an
       order added to an existing level otherwise
     - Exact. ``case_refill_added_orders`` and ``case_refill_added_uncached``
       add orders at existing cached and uncached levels ahead of removals
   * - ADD at a cached level, in the window or above it
     - An order added to an existing level
     - Exact, because the row searched holds the level and only a slot at
       the same tick changes its count. ``side_above_added`` adds second
       orders at five cached far bids among removals of the first window
       levels
   * - ADD at an uncached far level above the window, ahead of the last
       cached one or while the row searched caches every far level above
       the window
     - A new level
     - Exact, because every uncached far level above the window lies behind
       the cached ones
   * - ADD at an uncached far level above the window behind the last cached
       one, while the row searched keeps uncached ones (an open ADD)
     - An order added to an existing level, and the ADD reads the row of
       the level that it pushes out if it makes a new level
     - Holds, see below, except where another push follows it in flight.
       ``side_above_added`` adds second orders at the two far asks that keep
       reserved places among removals of the first window levels
   * - ADD behind a slot at the same tick in S8 to S10
     - A new level when that slot is a removal, which is taken to empty the
       level, and an order added otherwise
     - Open when the removal leaves an order, see below.
       ``case_refill_same_tick_order`` and ``case_refill_same_tick_level``
       add orders right behind a removal at the same tick, once where the
       level keeps an order and once where it empties
   * - Removal of a cached window level, the tail included
     - A removal, which moves the chain one level on when the older slot's
       own refill row holds the next level
     - Exact when the level empties. One order of several moves the chain
       one level ahead, which costs nothing
   * - Removal of a far level above the window
     - A removal, moving the chain as above while the running count of such
       levels is at most eight
     - Exact when the level empties. One order of several moves the chain
       ahead and the running count one low, see below
   * - Removal of the uncached window level that the chain points at
     - A removal past the tail, which moves the chain past that level when
       the level's own row holds the next level
     - Exact when the level empties. Open when one order of several is
       removed, see below. ``case_refill_partial_uncached`` removes one
       order of two at the first level past the tail ahead of removals of
       the best
   * - Removal of a level further back, or of a far level below the window
     - A removal past the tail that leaves the chain where it is, or not
       counted
     - Exact, because the next level does not change
   * - New level ahead of the tail of a full cache
     - A push, which moves the chain back to the pushed-out level, for a far
       level above the window only while the running count was below eight
     - Exact while the window part of the row searched holds at least as
       many levels as the pushes in flight. Open past that, see below
   * - New level past the tail, ahead of the next level or further back
     - A new level, which takes the place of the next level or of the one
       after it
     - Exact
   * - Update, partial CANCEL or partial EXECUTE
     - Not counted, because the order count does not change
     - Exact
   * - REPLACE
     - A removal for its first slot and an ADD for its second
     - As the rows above. A REPLACE to a price that already has a cached
       level makes its second slot an added order
       (``case_refill_replace_cached``)
   * - Pull merge
     - Not counted
     - Exact. A merge fills only reserved places or appends far levels
       below the window behind a complete window part, so the window part
       and the next window level stay as they were. A merge that leaves a
       held view short holds it again. A merge right behind a writer of its
       side carries the writer's filled cache
   * - ``side_we`` or ``side_zero``
     - Not counted, and the held rows of the book are dropped
     - Exact. Both come only while the book is parked with no slot in
       flight, so they start a new run (see *Base*)
   * - Slot of the other side
     - Not counted, and its held rows are skipped by their tags
     - Exact. It takes a place among the four slots ahead, so fewer slots
       of the side are in flight

*Open ADD.* Take an open ADD A with the younger slots in S7 while it is in
S8 to S10. When A adds to an existing level, the chain that the younger
slots follow is the outcome, so they read their levels as with no ADD in
flight. When A makes a new level, it pushes out the level P that a push in
the chain would move back to, and A itself has read P's row. The first
younger slot that needs a level past the tail needs P, which is in A's row,
and every later removal needs the level that the slot of the chain ahead of
it read, so the chain runs one level ahead, which costs nothing. When A
reaches S11 it is classified from its counts. With several open ADDs in
flight, the k-th of them reads the row k steps back, and the k-th of them
to make a new level pushes out the level k steps back, whose row the k-th
open ADD has read, that ADD or one ahead of it.

The remaining open cases are these. Each leaves a younger slot that sees
the older slot in S8 to S10 without a row that holds its next level, so it
can cost one window level, and a view falls short only after four such
misses without a new level or a fill in between, because the cache keeps
three levels beyond the five published.

* An open ADD that makes a new level, with another push behind it in
  flight, leaves the level that the second push pushes out in no row that a
  slot read, because the younger slots take the second push from a cache
  that the open ADD did not change. It also leaves the running count of far
  levels above the window one low.
* An ADD right behind a removal at the same tick that leaves an order is
  taken for a new level, so where it lies ahead of the tail of a full cache
  it moves the chain back.
* A removal of one order of several at the uncached window level that the
  chain points at moves the chain past a level that stays, and the younger
  slot finds it only where a held row is that level's row.
* A removal of one order of several at a far level above the window leaves
  the running count one low, so a new far level above the window behind it,
  while the true count is eight, is taken to push. An open ADD that makes a
  new level does the same.
* More new levels ahead of the tail of a full cache in flight than the
  window part of the row searched holds make the chain take the rows of
  cached far levels above the window, whose ring bits name unrelated rows,
  for pushed-out levels.
* The row searched is the newest row written for the side, and while its
  writer is in S12 it is that writer's loop row, built before the fill, so
  the chain can start behind t, the slot may read a level that C holds
  already, and one removal goes without its level.

The directed cases above, ``case_refill_long_drain`` (nine back-to-back
DELETEs of the best on a side of twelve sparse levels) and the side
testbench's scenarios 8 to 10 (``side_above_added``, ``side_above_orders``
and ``side_above_runs``) pass, and so do 100 further seeds of scenario 8,
249 of scenario 9 and 60 of scenario 10. Seed 79 of scenario 9
(``side_above_orders_s79``) fails on the last case: five new levels ahead of
the tail of a full bid cache, three of them far levels above the window,
leave the loop rows of the writers several levels shorter than their filled
rows, and three removals of those far levels right behind their writers read
rows that the cache already holds, so the fourth removal publishes four
levels.
Scenario 10 removes and adds again single orders at cached levels of two
orders among removals of single-order levels, pushes more new window levels
out of a full cache than its window part holds, behind five cached far
levels, and runs removals of the best with gaps of one to five slots of the
other side, so that the writer of the side is in S12 at the next removal's
S7.

The window part does fall one level short of ``min(K, W)`` in window-only
bursts of the side testbench (a removal burst across rows leaves seven of
eight levels), with the view still full, which is why ``a_window_part``
asserts the exact count only while the entries and reserved places of the
cache make fewer than ``TOPN_LEVELS``.

The count of a cached level is known at S7, so a removal from a cached level
could be classified exactly, and with it an ADD right behind it at the same
tick. It is not built, because the removal's own error costs nothing and no
case run shows the ADD behind it miss a level. The uncached cases would
stay open. Reading a second refill row for a slot whose older slot leaves
the outcome open would cover both outcomes, at the cost of a third read of a
768-bit level row per cycle, a second S10 patch and more held rows.

Conflation
----------

``gob_conflate`` has a dirty bit and a two-bit side mask per book, a FIFO
of dirty books and a publish store with every book side's latest view.
When the output is idle, no popped update is still on its way out, the
FIFO is empty and the book is not dirty, a view change goes straight to
the formatter (the direct path). Otherwise it writes the publish store and
sets the dirty bit, and the book joins the FIFO unless it is already
dirty. The formatter pops a book and sends each dirty side from the
publish store. A change in the pop cycle counts as after the pop. The flags
take a marking a cycle after it is decided, from a held copy, because the
decision waits on ``m_axis_tready``, and every reader of the flags merges
the held marking, so it sees exactly the flags a direct write would have
left. A change
to a side whose beat is queued, being read from the publish store or not
yet formatted replaces that beat's view, so the publish store's old word is
overridden by views kept in two registered stages when a read lands during
the change. A change to a side that is not on its way out queues the book
again.

Both paths feed a five-beat output queue ahead of the beat register. A
pop is made only when the queue has room for two beats beyond those
already claimed, and a direct update is taken only when at most one beat
is ahead of it. The publication bound is 2 x NUM_BOOKS + 6 beats.
When both sides of a book go out, the bid beat goes
first.

A sequence gap may have lost an event of any book, so each book side has a
pending gap flag (1,024 flops at full size), and every gap sets all of
them. ``gob_ingress`` checks the sequence on the registered beat in the
cycle after its handshake and raises ``book.gap`` two cycles later, for
every beat, tracked or not and parked or not, whatever slot S3 then holds.
That is the cycle in which the flags are set. The gap is not tied to the
beat's slot, because a CLEAR that waits for a park queue is issued later
than its handshake and its gap would otherwise find no slot in S3. An
update's ``gap`` bit is its side's flag in the cycle it is formatted. When
an update is taken at the output and carried the flag, the flag is cleared,
unless a gap was found after the update was formatted. One update waits at
the output at a time, so a single bit that every gap sets and every format
clears stands for a gap count captured at the format and compared at
acceptance, and it cannot wrap. A gap in the cycle of an acceptance wins
over the clear.

Book states and rebuild
-----------------------

``gob_snap`` keeps each book's state (LIVE, BUILDING or STALE), the stale
flag of its rebuild, its 4-bit epoch and two 4-bit counts of epoch changes,
all in flops. The state of the book in ``s[11]`` is registered for S12, so
the S12 outputs (``state_s12``, ``quiet_s12`` and ``state_changed_s12``)
come from a register and the effect of the slot itself. A stale command
or a dropped engine eviction in the same cycle lands after the slot.

The table gives the effect of a slot at S12 on its book.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Slot
     - LIVE
     - BUILDING
     - STALE
   * - CLEAR
     - no change
     - no change
     - no change
   * - first ``ENG_SNAP`` slot of a rebuild
     - BUILDING, flag 0
     - BUILDING, flag 0
     - BUILDING, flag 0
   * - LIVE
     - no change
     - LIVE, or STALE if the flag is set
     - no change
   * - PRICE_RANGE, LEVEL_OVERFLOW or FAR_FULL
     - STALE
     - flag set
     - no change
   * - any other
     - no change
     - no change
     - no change

A stale command, a locate change and an engine's dropped eviction act as
the stale causes in the fourth row. CLEAR of a STALE book therefore starts
a normal rebuild, and a clean LIVE makes it LIVE again. LIVE on a book that
is not BUILDING changes nothing and publishes nothing. A change of state
that leaves the book LIVE or STALE publishes both sides. A BUILDING book
publishes nothing, and neither does a CLEAR, which raises ``quiet_s12``
for its own slot.

A CLEAR reaches S12 with the park queue that ``gob_hazard`` bound to its
book at S3 (``slot.park_queue``). Each of the four queues has a rebuild
sequencer that steps through these states:

#. Wait for ``gob_clear_if.quiet`` of the queue, so no older slot of the
   book is still between S4 and S14, and for ``clear_hold`` of the queue
   to be low, so no view of the book is held for a far pull.
#. Wait for the epoch budget.
#. Take the ``ENG_SNAP`` engine port, which serves one rebuild at a time,
   and request ``LVL_ROWS_PER_WIN`` engine slots. The first carries
   ``side_zero`` and every one carries ``lvl_we`` and ``lvl_zero`` for its
   row. Each request is held until granted. The first slot applies the
   CLEAR at its S12: the book becomes BUILDING with flag 0 and its epoch
   advances in that cycle, and ``gob_csr_book`` counts the slot as the
   CLEAR. Only one slot is in S12 at a time, so at most one epoch advances
   per cycle.
#. Count 11 cycles after the last grant, so the last slot has passed S12,
   and pulse ``release_queue``. The queue then replays the book's parked
   events into the BUILDING book.

A book's epoch may change at most 15 times within the current and the
previous sweep pass, so a reused epoch value never meets an entry that the
sweepers have not yet freed. ``changes_now`` counts the changes since the
last pass boundary and ``changes_prev`` those of the interval before. At a
boundary every book moves its current count to the previous one at once.
A boundary falls when the order table's sweeper and, in the far build, the
far store's sweeper have each ended a pass that began at or after the last
boundary. A pass that was already under way at the boundary does not
count, because it may have read an entry before the entry's epoch became
stale. Each sequencer keeps the two counts of its own book in a register,
read from the per-book counts a cycle ahead and corrected for that
cycle's boundary and advance. The book of a sequencer is set at its bind,
at least two cycles before step 2, so the budget check reads only these
registers and the 512-entry select stays off the epoch write.
The check comes some cycles before the advance. A boundary between them
only drops the older of the two counts from the sum, so the advance still
stays within the budget.
A CLEAR beyond the budget keeps its queue bound and waits in step 2,
so its snapshot events wait in the queue and the book keeps its state and
epoch. The wait can span two boundaries
when all 15 changes fell in the current interval. At full size a boundary
falls every 8,200 to 10,000 cycles in the random rebuild test, so such a
CLEAR waits up to about 20,000 cycles.

The engine slots and the quiet and release signals belong to the park
queues in ``gob_hazard``, so a rebuild completes only where those are
connected.

Registers and counters
----------------------

``gob_csr`` serves one AXI4-Lite access at a time. Registers that reach
another unit go through a request held until acknowledged. Until
``init_done_all`` is high, those requests are not raised, and a read of an
exception queue head register or a ``CTRL`` write with ``CNT_CLEAR`` set
waits in the decode step. The head read waits also when the queue is empty,
and the clear also when the book counters' own walk has ended, because the
interface lists both among the accesses that wait for the whole walk.

A directory write goes through ``gob_csr_dir``, which reads the old entry
of the locate, reads the new book's row of a table with one entry per book
(mapped bit, known bit and last locate, in a RAM walked to zero after
reset), refuses a second locate, marks the book stale through ``gob_bookctl_if``
when its locate changes, writes the directory, and then updates the rows of
the old and the new book. The stale mark comes before the directory write,
so no event resolves through the new locate before the mark.

``gob_csr_book`` keeps the per-book counters (applied, rejected and
published side views, 32 bits each) in one RAM row per book with a
generation bit. The row of the book in ``s[10]`` is read, registered at
S12 with the slot's counts, and written back at S13, forwarded from the
three writes before it. The published sides arrive late in S12, which is
why the add waits for S13. A
far pull's engine slot counts its published views under ``eng.book``, and
the first ``ENG_SNAP`` slot of a rebuild counts one applied event under
``eng.book``, which is the count of the CLEAR. The CLEAR's own slot counts
nothing. A
row whose generation differs from the current one reads as zero, so
``CNT_CLEAR`` flips the generation and clears every book at once. A
background walk then rewrites every row in cycles with no counted slot in
``s[10]``, and the next clear waits for it, because a row left with the old
generation would otherwise read as current after a second flip. Register
reads use the RAM's second port and take the two writes made while their
read was in flight. The stale causes
sit in flops, six bits a book, because several causes of different books
can arrive in one cycle.

The global counters count new beats at S2 by type, because a parked slot
is no longer valid from S4, and sequence gaps in the cycle in which
``gob_book_if.gap`` is high. Untracked beats are never parked and are
counted at S4. A replayed slot has ``replay`` set and is never counted
again. LEVEL_OVERFLOW and FAR_FULL
are taken from ``s[12]`` and queued ahead of an S6 exception of the same
cycle.
Recentering
-----------

``gob_recenter`` keeps each book side's window around its best price. It
holds a trigger queue, two recentering engines (``ENG_RECENTER0`` and
``ENG_RECENTER1``) and the far pull engine (``ENG_FAR_PULL``). Each engine
works through engine slots and its own far store port. A recentering engine
changes a top-N cache only through the release fill, which appends the window
levels that follow the cache tail, so a recenter never changes the levels that
a view already shows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Work
   * - ``gob_rc_trigq``
     - Trigger queue
   * - ``gob_rc_engine``
     - Control of one recentering engine, its slots and its far requests
   * - ``gob_rc_plan``
     - Side read, best price, new window start and the probes of entering
       buckets
   * - ``gob_rc_rows``
     - Row jobs: far takes, row writes, inserts of leaving levels and the new
       bitmap
   * - ``gob_rc_fill``
     - The release fill list
   * - ``gob_rc_pull``
     - Far pull scan, pull buffer and merge slot
   * - ``gob_rc_pull_queue``
     - Pull requests, event headers and the set-aside of claimed books
   * - ``gob_rc_backlog``
     - Held pull requests that found the queue full
   * - ``gob_rc_inflight``
     - Far requests in flight, in grant order
   * - ``gob_rc_side_fifo``
     - Book-side FIFO of the trigger queue and the backlog

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port (modport)
     - Use
   * - ``gob_pipe_if`` (unit)
     - Finds the engine's own slots at S6, S10, S11 and S12 by
       ``kind == SLOT_ENGINE`` and ``engine``, and takes event headers and
       main far writes at S11 and S12
   * - ``gob_rc_if`` (recenter)
     - Triggers, side state, window and bitmap writes, pull requests and
       merges
   * - ``gob_eng_if`` (engine)
     - Slot requests on ``ENG_RECENTER0``, ``ENG_RECENTER1`` and
       ``ENG_FAR_PULL``. The ``ENG_SNAP`` entry is left to ``gob_snap``.
   * - ``gob_claim_if`` (engine)
     - Book claims, quiet and queue releases
   * - ``gob_lvleng_if`` (engine)
     - Level rows read by ``lvl_re`` slots and written by ``lvl_we`` slots,
       and rows read on the second port by ``fill_re`` slots
   * - ``gob_fareng_if`` (engine), three ports
     - ``far_rc0``, ``far_rc1`` and ``far_pull``
   * - ``gob_far_if`` (monitor)
     - Main far writes at S11, which patch the pull buffer
   * - ``gob_bookst_if`` (recenter)
     - Epoch lookup, the stale mark of a dropped eviction and the hold of a
       CLEAR (``clear_hold``)
   * - ``gob_stat_if`` (recenter)
     - ``trig_wait``, ``slide_done``, ``jump_done`` and ``rc_cycles``

``gob_recenter`` and ``gob_snap`` share one ``gob_eng_if`` instance, and
each drives only its own entries of ``req`` and ``cmd``.

Trigger queue
~~~~~~~~~~~~~

A trigger from S12 is registered with its arrival cycle and stored once
per book side. A second trigger for a side that is still queued is
dropped, and the first arrival time is kept. A trigger for a side that an
engine has claimed but not yet read is dropped too, because every slot that
can raise it passes S12 before the book is quiet. The entries sit in a RAM of
2 x NUM_BOOKS words, one for every book side, so the queue cannot
overflow. The head goes to an idle engine unless the other engine holds
its book. Such a head goes to the back of the queue when other entries
wait, so that both sides of one book triggered together do not hold up
other books, and otherwise it waits at the head. ``stat.trig_wait`` is high
in every cycle in which the head waits or an engine's claim is not yet
granted.

Engine flow
~~~~~~~~~~~

An engine claims its book and waits for the queue to be quiet and for the
book's epoch. It takes ``quiet`` from the second cycle after the grant, so
that a slot which passed S3 in the grant cycle is counted even where
``quiet`` is a register. It also waits while a merge slot of a pull of the
book has been requested and has not yet passed S12, and while a
``side_we``, ``side_zero`` or ``pull_merge`` slot of the book is fewer than
nine slots ahead in the pipeline, because the side stage reads at S4 and
writes at S12. Pulls of the book that are queued, scanning or in the
backlog do not hold it up, because the pull engine sets them aside (see
`Far pulls`_). It then requests one ``side_re`` slot and at the same time
asks ``FAR_NEAREST`` for the best far bucket of the side, searching down
from the top of the range for a bid and up from offset 0 for an ask. The
side read also gives the cache tail (``st_tail`` with ``st_tail_valid``),
which the release fill follows.

The best price is ``st_best`` when the cache is not empty, and otherwise
the best far level. At the default size a far bucket is one window bucket,
so the edge of the nearest far bucket on the better side lies in the same
window bucket as the best far level and is used in its place. Where a far
bucket spans several window buckets (the layout and formal sizes), the
engine looks up the offsets of the nearest far bucket from its better edge
with one ``FAR_LOOKUP`` each, up to eight in flight, and takes the first
one that holds a level. This costs at most 64 far operations, and it places
a jump from an empty cache exactly as the first ADD of an empty side would.
With ``p`` the window bucket (0 to 3, in price order) that holds the best
price, the new window start is chosen as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Best price
     - New window start
   * - ``p`` is 1 or 2, the side has no level, or the cache is empty while
       the window holds levels
     - Unchanged, and the engine releases the book at once
   * - ``p`` is 0
     - One bucket lower
   * - ``p`` is 3
     - One bucket higher
   * - Outside the window
     - The best bid in bucket 2 or the best ask in bucket 1
   * - Any start
     - Clamped to buckets 0 to RANGE_TICKS / BUCKET_TICKS - 4, the last
       start whose window ends inside the range

The window start is WIN_POS_W bits wide (8 at the default size, 10 at the
layout size and 12 at the formal size), so windows reach the whole
16,384-tick range at every size.

Each of the four ring buckets holds one window bucket. A ring bucket
changes when its window bucket differs between the old and the new window.
For each changing ring bucket the engine asks ``FAR_NEAREST`` whether the
far bucket of the entering window bucket has levels. It then works through
the ring rows of the changing buckets in order, one row job per row, with
four jobs in flight. A row whose old bits in the bitmap are zero and whose
entering bucket has no far levels is skipped. Otherwise the job takes
the row's entering offsets with one ``FAR_DELETE`` each (only when the far
bucket has levels), which returns the level it removes, and requests one slot with ``lvl_we`` on the row and
``lvl_re`` on the same row when the row held levels. The row read at S10 is
the old content, and the row written at S11 is the pulled content. The job
then inserts every old level at its offset in the old window. A row with
no old levels and nothing pulled asks for no slot.

The slot of the last row also carries ``side_we``, with the new window
start and the bitmap, in which the buckets that stay keep their bits and
each changed row gets the bits of its pulled levels. When no row changes,
the engine sends a slot with ``side_we`` alone. ``wr_bitmap`` carries the
ring bits in its low ``WIN_TICKS`` bits and the word summary above them,
as ``st_bitmap`` does. The ``side_we`` slot also carries the release fill
list, and it leaves only after every fill read has been sent.

Far requests leave in the order planning searches, takes and inserts, one
a cycle, with up to eight in flight per port. The engine
releases its queue only when the ``side_we`` slot has passed S12 and every
far request has been answered, because a replayed slot must find an
evicted level in the far store. Only one engine releases in a cycle, and
the other waits one cycle. The release pulses ``jump_done`` when the best
price that the engine read lay outside the old window, and ``slide_done``
for any other move, with ``rc_cycles`` counted from the trigger's arrival
and saturated at 65,535. A run that moves nothing pulses neither. The kind
is taken from the state read and not from ``trig_jump``, which can be out
of date by then. For example, the first half of a REPLACE can empty the
window and raise a jump, while its second half adds a level in an outer
bucket, which needs only a slide.

An insert answered with ``rsp_full`` drops its level. The engine then
pulses ``rc_stale`` with its book at least once before its release.

The engines and the pull engine share the ``rc_book`` lookup in turn, one
cycle each, so an engine waits at most three cycles for its epoch.

Release fill
~~~~~~~~~~~~

Before the release, the ``side_we`` slot of the moved side lists the levels
of the new window that follow the cache tail. While that slot is in S11,
``merge_fill`` is high, ``merge_level`` holds up to PULL_LEVELS levels, best
first, and ``merge_from`` holds the tail that the side read gave, or 16,383
for a bid and 0 for an ask when the cache was empty. The list is shorter
than PULL_LEVELS only when no further window level exists, and it is empty
when the tail lies on the worse side of the new window. The side stage
appends as many levels as its cache has room for, and it posts a far pull
from S12 when far levels remain beyond, as it does for any short cache. The
other side of the book keeps its window and its cache, so it gets no list.

The book is parked from the claim, so the rows of the buckets that stay are
final then. At the plan the engine walks the old bitmap of those buckets in
price order from the tail, one level a cycle, and keeps the first
PULL_LEVELS positions. Their rows are read on the level store's second
port, which serves refills of main slots and is idle in recentering engine
slots. Each row slot carries one read in ``fill_re`` and ``fill_row``, and
the row comes back on ``gob_lvleng_if.fill_data`` at S10 of that slot. A
fill read never names a row that the move writes, so it never meets the
slot's own row read and is always granted. The levels of the entering
buckets come from the answers of the far takes, which the engine registers
and keeps in price order. The buckets that stay and those that enter each
lie together at one end of the new window. The list is therefore the levels that stay
followed by the entering ones when the window moved toward the worse
prices, and the other way round when it moved toward the better ones. It is
joined into a register before the ``side_we`` slot leaves.

When the rows left to move cannot carry the reads left, the engine adds a
slot with a fill read alone. This happens in sparse windows and in moves
that change few rows, for example a slide whose leaving bucket is empty,
and it costs at most PULL_LEVELS slots for one move. A move of a dense book
needs none, because its row slots carry the reads.

The recentering checker asserts that a fill lists only levels past
``merge_from`` inside the new window, in price order, that ``merge_from`` is
the tail of the engine's side read, and that no main slot, merge or other
engine's side write of the book reaches S11 between that read and the
``side_we`` slot. The level checker asserts that every fill read is granted.

Far pulls
~~~~~~~~~

The pull engine keeps up to four requests, one per book side. The side
stage's requests, held views and published sides (``pull_req`` to
``pull_published``) are registered where they enter the pull engine, so
no path runs from the side stage's S12 logic into the queue or the scan.
The queue therefore works on the slot in S13, and takes its event header
and CLEAR from ``s[13]``, so that the request, the event and the CLEAR of
one slot still meet in one cycle and every rule below keeps its order.
Only the merge header also looks at S12 (see the end of this section).

A request that finds the queue full is dropped, and the side stage raises it again
on a later slot. A request whose view is held (``pull_wait``) waits in a
backlog instead, because only its merge publishes that view. The queue takes
two requests in one cycle, so a slot's ``pull_second_req`` enters right
behind its ``pull_req``. A second request that finds no room goes to the
backlog, together with the first one when that goes there too.

A request for a side that is already queued updates its ``pull_from``, and
when it holds the view it also marks the entry held and takes the slot's
header. An entry that a CLEAR has dropped takes no request, because it
only waits to leave the queue. A later request takes an entry of its own.
The scan keeps the offset that it started from, and the merge gives that offset on
``merge_from`` whatever requests came since. When the new
offset is better than the one the head request is scanning, the engine
drains its answers and scans again, because the merge drops the whole list
when the cache tail lies ahead of ``merge_from``. Once the merge slot has
been requested it cannot be withdrawn, so a better offset that comes later
leaves the request queued. The merge then goes out with the old offset, and
the head scans again from the new one and merges a second time. A request
of the head side that reaches the queue in the merge slot's own S11 cycle
does the same whatever its offset, so that no offset compare sits on the
pop path. A request from the slot right ahead of the merge reaches the
queue after the merge has popped the head, and takes a new entry. The renewed
request is no longer marked held, because its first merge published what
was held.

The backlog is a FIFO of 2 x NUM_BOOKS words that takes each book side at
most once, so it cannot overflow, beside a table of NUM_BOOKS rows with the
header of the latest event of each side that waits in it, one lane per
side. An event writes the lane of its side, and a LIVE writes both. A
held request for a side that already waits writes its slot's header to
that side's lane too, because a change of book state holds a side that
its event does not name and whose update must carry that event. The event
and the request of one slot share a book, so one masked write serves both.
While the backlog holds a request, new held requests join it and other new
requests are dropped, so a side is never both queued and in the backlog. A word holds
one side, or both sides of a book from one slot. The oldest backlog entry
moves to the queue whenever the queue has room, marked held. A word with
both sides then turns into its second side, which reads its own header from
the table, and moves on the same way.
A backlog entry keeps the ``pull_from`` of its first request. When the cache tail has
moved since, the merge shortens or drops the list, and the merge slot raises
the pull again while the view is still short. A request for the side that
moves from the backlog to the queue in the same cycle updates the moved
entry, as it would update a queued one, because neither the backlog nor the
queue shows that side in that cycle.

The backlog registers its inputs from the queue (held requests, event headers and
CLEARs of the slot in S13) before they change its tables, because each one writes the flag of
one of 1,024 book sides. Its outputs take the registered inputs into
account (the empty flag, the head's header and cancel state, and the sides
that wait), so the extra cycle is not seen outside it.

For the head request the engine searches with ``FAR_NEAREST`` from the
offset past ``pull_from`` toward the worse prices, looks up every offset of
the bucket found in price order, and repeats with the next bucket until it
holds PULL_LEVELS levels or no far level is left. A ``pull_from`` of 16,383
for a bid or 0 for an ask marks an empty cache, and the search then starts
at that offset itself.

The buffer holds exactly the far levels between ``pull_from`` and the last
offset it knows. A main far write at S11 to an offset in that range
updates the level, inserts it in price order, or removes it. A write to an
offset whose lookup is still in flight replaces the lookup's answer. A
write that makes a level in a bucket that an unanswered search skipped
makes the engine search again. Once the buffer is full, later answers are
dropped, and an insert that would make nine levels drops the worst one.
The merge slot is requested when every answer is in, and the buffer goes
out on ``merge_level`` while the slot is in S11.

For every queued side the engine keeps the header of the side's latest
event at S13 and whether ``pull_wait`` was raised for it. An ADD belongs to
the side of its beat and any other event to the slot's ``side``, except an
event rejected as UNKNOWN_ID or BAD_TYPE, which names no side, and the second
slot of a rejected REPLACE. A LIVE belongs to both sides and a CLEAR to
neither, because the held views it meets are those of the events before
it. A
``pull_wait`` that comes with a request marks the side that ``pull_side``
names as held, and one without a request marks the side of the slot's
event, unless the slot publishes that side itself. A side in
``pull_published`` clears the held flag. The slot just ahead of the merge
counts as the latest event, and so does one that holds the side with a
request. A pull that
a merge slot raises at S12 takes the header of that merge, because an
engine slot has no event header. A pull that holds no view is dropped when
a CLEAR of its book reaches S13, and any pull is dropped when the book's
epoch changes, before its merge slot is requested. A merge slot that was
requested earlier cannot be withdrawn, so it carries no levels and
publishes nothing. A backlog entry whose side a slot has published since is
dropped when it reaches the head of the backlog.

A held pull keeps the view of events taken before the CLEAR, so the CLEAR
tags it with its park queue (``s[13].park_queue``) instead, and the pull
scans, merges and publishes as usual. Every held request of the book takes
the tag:

* A queue entry when the CLEAR reaches S13, and one that moves in from the
  backlog in that cycle.
* A backlog side when the registered CLEAR reaches the backlog's tables.
* A merge slot in S11 while the CLEAR is in S12 or S13 ahead of it, when the
  merge holds its view.
* A request that a tagged merge raises again at S12 because the view is
  still short. It reaches the queue with the merge slot in S13.

The backlog keeps no tag per word. For each park queue it keeps the book of
the CLEAR and a count of that book's waiting sides, started from both flags
of the book, so a word that moves on is matched by its book alone.
``bookst.clear_hold`` is high for a park queue while any tagged entry,
backlog side or merge of it exists, and ``gob_snap`` applies the CLEAR only
once the hold is low and the queue is quiet (see `Book states and
rebuild`_). Every source of the hold is a register, so the hold is high two
cycles after the CLEAR is in S13. That is the first cycle in which
``gob_clear_if.quiet`` can be high, because the CLEAR itself keeps its book
busy in S13 and S14. No epoch therefore changes under a tagged pull, no
zeroing slot passes ahead of its merge, and the merge publishes with the
book state from before the CLEAR. The recentering checker asserts that the
hold is high in every cycle from the CLEAR's S13 in which no tracked slot
of the book is in S4 to S14 and a held view of the book remains
(``a_clear_held``).

A pull of a book that a recentering engine holds, from the grant of its
claim to its release, is set aside, so a recenter never waits for a pull
that has not reached its merge. While the engine waits for its claim, pulls
of the book go on as usual. A scan of such a book stops before its merge slot is
requested, and its answers are drained and dropped, because its reads
change nothing. The entry stays queued with its ``pull_from``, held flag and
header, and a claimed head moves to the back of the queue in a cycle in
which nothing else writes the queue or the head, so the pulls of other books
go on. Once the book is released the entry scans again from the start, from
the side's state after the recenter, which has not changed the cache. A
merge slot that is already requested cannot be withdrawn, so the engine
waits for it to pass S12. Backlog entries of a claimed book move to the
queue as any other, where they are set aside in the same way. While both engines hold books, up to four queue
entries can be set aside, and pulls of other books then wait in the backlog
until a release.

A pull of a book that is pending when a recentering claims the book is
therefore dropped with its buffer, and no merge brings back a level from
before the move. The set-aside entry scans again from its latest
``pull_from``, which the pull that the release fill posts renews, and the
side stage drops a merge that no longer follows its tail. A pull dropped by
a CLEAR merges nothing, and the rebuild posts its own pulls.

While a merge slot is in S11, the queue has taken the requests of the slots
up to S13, so the merge header (``merge_held``, ``merge_locate``,
``merge_seq`` and ``merge_timestamp``) takes the slot in S12 from the side
stage directly. That slot's hold, publication and CLEAR act on the header
as they would in the queue, and its event header is used when it belongs to
the merge's side or holds it. The slots in S12 and S13 are compared with the
head entry from S11, a cycle before they reach S12, because the head entry
cannot move while its merge slot is in flight. Only ``pull_req``,
``pull_second_req``, ``pull_side``, ``pull_wait`` and ``pull_published``
then reach the header in the same cycle, through a few gates.

Boundary assumptions
~~~~~~~~~~~~~~~~~~~~

The unit relies on the points below, which its unit testbench models.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Neighbour
     - Behaviour relied on
   * - ``gob_hazard``
     - An engine slot has ``valid`` set and ``kind == SLOT_ENGINE``,
       ``quiet`` is exact from the second cycle after a claim grant, and
       ``s[11]`` to ``s[13]`` each hold the slot of the stage before from
       one cycle earlier, with the same fields that the unit reads
   * - ``gob_far``
     - Answers come in order, 3 cycles after the grant or later. A read
       granted in cycle g sees main far writes up to g+1, and the pull
       buffer patches from the monitor from the grant on. ``FAR_DELETE``
       returns the removed level in ``rsp_level``, and an insert or delete
       is done when it is answered
   * - ``gob_side``
     - ``st_bitmap`` carries the ring bits in its low ``WIN_TICKS`` bits,
       ``st_best`` is the side's best level wherever it lives, ``st_tail``
       is the last cached level, the side's far count after a ``side_we`` is
       its level count less the ring bits of ``wr_bitmap``, and ``pull_req``
       is raised on every slot where the pull is needed. The cache of a book
       that an engine holds does not change between the engine's
       ``side_re`` and its ``side_we``, because the book is parked and its
       merges are set aside
   * - ``gob_level``
     - A ``fill_re`` slot reads row ``{fill_row, book}`` of ``eng.side`` on
       the second port at S8 and returns it at S10, and no refill uses that
       port in the slot
   * - ``gob_snap``
     - ``rc_epoch`` answers ``rc_book`` in the same cycle, and a CLEAR
       changes its book's epoch, state and levels only once its park queue
       is quiet and ``clear_hold`` is low for it

Recentering figures
~~~~~~~~~~~~~~~~~~~

``make test`` runs the unit tests ``recenter_default`` and ``recenter_pnr``,
whose models grant one slot in 16 to the engines under busy input and
serve one far request a cycle for all three ports, recentering first. The
figures below are cycles from the trigger to the release at the default
and the layout size, release fill included, from the ``recenter_default``,
``recenter_pnr``, ``recenter_largest`` and ``recenter_largest_pnr`` lines
of ``make test`` on 58b9037. The models draw claim and quiet delays
of up to 26 cycles from the test's seed, so the figures move a little
when the RTL changes.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Case, input busy
     - Default
     - Layout
     - Limit
   * - Slide up, a full bucket leaves
     - 151
     - 103
     - 400
   * - Slide down, a full bucket enters
     - 137
     - 89
     - 400
   * - Two slides down at once
     - 236 and 219
     - 124 and 107
     - 400
   * - Slide that moves no row, with one level in every row past a cache of
       one level, so that its fill reads come in slots of their own
     - 218
     - 138
     - 400
   * - Two such slides at once
     - 332 and 347
     - 188 and 171
     - 400
   * - Two jumps at once, one pulling three full buckets into an empty
       window and one evicting a full window
     - 428 and 590
     - 170 and 238
     - 1,200
   * - Two jumps at once, each pulling three full buckets into an empty
       window
     - 457 and 472
     - 183 and 198
     - 1,200
   * - Slide, input idle, with pulls of its book queued and in the backlog
       behind three slow pulls of other books
     - 138
     - 82
     - 400
   * - Two jumps at once, input idle, each with a held pull of its book
       behind three slow pulls of other books
     - 444 and 602
     - 173 and 223
     - 1,200
   * - One jump evicting a full window and pulling three full buckets
       (``recenter_largest``)
     - 526
     - 184
     - 1,200
   * - Two such jumps at once (``recenter_largest``)
     - 956 and 940
     - 289 and 302
     - 1,200

Every case meets its limit. Each entering level costs one far request and
each leaving level one, on the engine copy that serves both engines and the
pull engine. The fill reads ride on the row slots of every case but the
slides that move no row, which add eight slots at the default size and
three at the layout size. The top-level measurements (``rc_slide_``, ``rc_jump_``
and ``rc_two_jumps_`` tests) gave the same durations and the same share of
slots for other books with the fill as without it.

RAMs
----

Every RAM is a ``gob_ram_1r1w``, with an optional write mask and an
optional second read port. A read presented in cycle ``n`` returns data in
cycle ``n + 2``. A write in cycle ``n`` is seen by reads presented after
``n``, and a read in the same cycle returns the old word. The second port
is granted in the same cycle when the main port is idle or addresses a
different sub-bank (the top address bits). The rule is one function in
``gob_pkg`` (``ram_read2_grant``), used by the behavioural and the tiled
forms. Content is not reset.

.. list-table::
   :header-rows: 1
   :widths: 24 12 40 24

   * - RAM
     - Unit
     - Geometry, default size
     - Ports
   * - Locate directory
     - ingress
     - 8,192 x 80, 8 entries of 10 bits per row
     - Masked by entry, second read port in 8 sub-banks
   * - Book base
     - ingress
     - 512 x 32
     - Second read port in 8 sub-banks
   * - Order table
     - ordtab
     - 4 banks x 8,192 x 286, 2 entries of 143 bits per row
     - Masked by entry, second read port in 64 sub-banks
   * - Level store
     - level
     - 2 sides x 8,192 x 768, 16 levels of 48 bits per row
     - Masked by level, second read port in 16 sub-banks
   * - Bitmap
     - side
     - 2 sides x 512 x 256
     -
   * - Top-N and side state
     - side
     - 2 sides x 512 x 585
     -
   * - Publish store
     - conflate
     - 2 sides x 512 x 445
     -
   * - Dirty-book FIFO
     - conflate
     - 512 x 9
     -
   * - Recenter trigger queue
     - recenter
     - 1,024 x 34, one book side and arrival cycle per word
     -
   * - Held pull backlog
     - recenter
     - 1,024 x 151, one book side, ``pull_from`` and event header per word
     -
   * - Held pull headers
     - recenter
     - 512 x 224, the latest event header of each waiting side of a book,
       one 112-bit lane per side
     -
   * - Park queues
     - hazard
     - 2,048 x 256, four queues of 512 events
     -
   * - Far store
     - far
     - 2 copies x 4 banks x 1,024 x 308, 4 entries of 77 bits per row
     - Masked by entry
   * - Far bucket counts
     - far
     - 2 sides x 512 x 1,792, 256 counts of 7 bits per row
     - Masked by count
   * - Book locates and epochs
     - ordtab
     - 512 x 20, in flops
     -
   * - Book locate table
     - csr
     - 512 x 18, mapped bit, known bit and last locate
     -
   * - Book counters
     - csr
     - 512 x 97, three 32-bit counters and a generation bit
     - Second read port
   * - Exception queue
     - csr
     - 2 banks x 32 x 125, one entry of reason, locate, book, order ID
       and sequence per row
     - Even entries in one bank, odd in the other, so two entries can be
       written in one cycle

An order-table entry holds valid, epoch (4 bits), book (9), side, price
(32), quantity (32) and order ID (64). A level holds quantity (32) and
count (16). A directory entry holds a valid bit and the book (9). A top-N
row holds the book base (32 bits), the window bucket (8), the
side's level count (15), far level count (15) and count of far levels above
the window (15), the number of cached levels (4) and eight cached levels of
offset (14), quantity (32) and count (16). A publish store word holds locate, state,
sequence, timestamp and the view of one side.

The stash (32 entries) and the book states and epochs are kept in flops.
The publish store and the dirty-book FIFO are not walked, because no word
of them is read before it has been written.

Synthesis for ASAP7 tiles every array over 4,096 bits from 128 x 64
register-file macros (``fakeregfile_128x64``) in ``gob_ram_tiled`` and
keeps smaller arrays in flops, with the same two-cycle latency. A second
read port is built by sub-bank where each sub-bank spans whole macro rows,
and from a duplicate array where it does not, with the same grant rule.

Reset and initialization
------------------------

``rst_n`` is synchronous and active low, and every control register is
reset. After reset each unit walks its RAMs, writing one row per cycle
with zeros (or the reset value of the row), and then raises its
``init_done``. ``gob_top`` ANDs them into one ``init_done``. The walk
takes as many cycles as the deepest RAM has rows, which is 8,192 at the
default size, 128 at the layout size and 16 at the formal size.

``s_axis_tready`` stays low until the walk ends. Register accesses that
reach a RAM are held until then. Because there is one clock domain, a
reset always resets the whole block.

Builds and sizes
----------------

The size set is chosen by a compile-time define in ``gob_pkg``
(``GOB_SIZE_PNR`` or ``GOB_SIZE_FORMAL``, default otherwise), and the
published depth by the ``TOPN_LEVELS`` parameter of ``gob_top``.

.. list-table::
   :header-rows: 1

   * - Size
     - Books
     - Window (ticks)
     - Order rows per bank
     - Stash
     - Directory locates
     - Level rows
   * - Default
     - 512
     - 256
     - 8,192
     - 32
     - 65,536
     - 8,192
   * - Layout
     - 16
     - 64
     - 128
     - 32
     - 256
     - 64
   * - Formal
     - 4
     - 16
     - 2
     - 4
     - 64
     - 16

A bucket is always a quarter of the window, and a level row holds the
smaller of 16 levels and one bucket. The top-of-book build
(``TOPN_LEVELS`` = 1) publishes one level per update and keeps the same
cache, so only its change detection and formatting differ.

Timing plan
-----------

The clock period is 2,350 ps (425 MHz), and timing is closed at the slow
corner, where a 32-bit add takes about 1.1 ns. Each stage holds at most
one RAM access, one 32-bit add or compare and the muxes around it. The
rules below keep every path inside one cycle.

* Wide key compares (64-bit order ID, level key, book side) are made one
  stage early in ``gob_hazard`` and registered as selects.
* Hash functions end in XOR folds of the order ID and locate. There is no multiplier
  and no divide anywhere.
* The only loop on per book-side state is the S11 side loop, which holds
  one bitmap bit, one cache insert, remove or update, the append of the
  slot's own refill row, the window placement and the merge of a far pull.
  The search of the held refill rows runs at S12 from its registered
  inputs, ahead of the fill, because it starts from the filled cache that
  the slot carries. It registers its own copy of the slot's book side,
  offset and kind a cycle ahead, so that it adds no load to the loop's
  nets. The refill search sits
  at S6 and S7 outside the loop, and triggers, pulls and held views are
  decided at S12 from registered state.
* The side stage registers a stage ahead every slot field that its S11
  loop, the held rows search and S12 read (offset, side, kind, the far test
  and the placed window), so that none of those paths starts at the
  pipeline port. The old and new level values still arrive from the level
  store at S11, so the held rows search runs on the bitmap from before the
  slot's own level and applies that level to the levels found only at the
  end: a new level is put in at its place or cuts the list at an uncovered
  row, an emptied one is closed up and a changed one is patched. The loop
  takes the refill lanes past the tail from the place of the refill row
  against the tail's row, because the lanes of one row hold consecutive
  ranks, rather than from one rank compare per lane. A window write, whose
  bucket and bitmap arrive at S12, has a fill of its own and takes its
  trigger and pull from the length of its release list, so that those ports
  reach neither the views nor the held view outputs.
* The level read-modify-write in S10 applies one saturating 32-bit add or
  subtract and one 16-bit count update to each of its six candidate old
  values in parallel, and the forward and store selects pick the result.
  The quantity add is written as four carry-select blocks of eight bits,
  because synthesis otherwise built it as a ripple chain.
* The pull engine registers the side stage's pull requests on entry and
  queues them a cycle later, because the S12 logic that raises them fills
  most of its cycle. Only the header of a merge slot in S11 takes the slot
  in S12 directly, through a few gates.
* A select that arrives late in a cycle drives only a final mux or a RAM
  enable. The far write buffers yield to the planned far write of the slot
  in S11, not to its late write enable.
* RAM outputs are registered inside the wrapper, so no RAM access path
  shares a cycle with logic on either side.
* The epoch that the order table compares at S3 is looked up for the book
  of every lane of the directory row, and the lane pick selects among the
  results, so neither the lane select nor the fan-out of the resolved book
  lies ahead of the 512-way epoch select. A hit takes its compared fields
  (order ID, book, epoch) from the slot, and the match selects carry only
  side, price and quantity.
* The S5 price range check never subtracts the full width. The range is a
  power of two, so a price is in range exactly when the high parts of price
  and base are equal, or the price's is one more and the low parts borrow.
* Logic behind ``m_axis_tready`` or behind the side stage's S12 view stays
  narrow. The conflation unit lands a dirty marking a cycle late from its
  held copy, and the per-book counters add the published sides at S13.
* Priority picks over the 32 stash entries are written as trees, because a
  loop with found flags was built as a chain.
* Each unit is laid out alone, and a port between two units is budgeted
  rather than timed across both. The budget of every port comes from the
  tightest register-to-register path through it across the units, shared
  by its levels of logic after 10% for each register end and each crossing
  (Layout and sign-off, section Port budgets). A path that crosses several
  units in one cycle leaves each of them little time, so such paths must
  be short or registered in one of the units.

Synthesis figures
~~~~~~~~~~~~~~~~~

Each shipped build was synthesized with ``make synth-BUILD`` on e4b4e06,
and again on e986706, whose RTL is that of 5de5591. The second adds the
side stage's back half, the pull request register, the held rows search at
S12, the ADD classification of the refill prediction, the reserved cache
places, the level-row forwarding by ring position and the hold of a
waiting CLEAR's directory entry. The third, on 7f3581d, adds the held far
pulls kept across a CLEAR, the CLEAR applied with its rebuild's first engine
slot and the refill prediction's compare of an ADD with the cached levels.
The second ran with two synthesis threads, four for the top of book build,
and the third with two for every build, two builds at a time. The layout estimate
times wires, the clock tree and port buffers, and the clock is judged by
it. The ideal-clock figure is the worst path before repair, timed with an
ideal clock. Every figure comes from a single run. Between b32de91 and
e4b4e06 the figures of units whose RTL had not changed moved by up to
216 ps, so a small change of one unit's figure is not significant. The
RAMs gave the same macros in both runs, except that the build without the
far store has 3,200 macros on e986706 against 3,208 on e4b4e06, because
its top-N rows take 72 macros there instead of 80.

On e986706 and on 7f3581d the worst estimated path of every build starts
in the side stage's S12 logic (the held rows search and its registers, or
the written rows) and ends in the conflation unit's output queue. On
e986706 the worst ideal-clock path runs into the side stage's S8 refill
prediction in the default and top of book builds, and from the held rows
search's register into the conflation unit's queue in the other two. On
7f3581d it runs from the side stage's S12 registers into the conflation
unit's queue in the default, no-far and top of book builds, and into the S8
refill prediction at the make pnr size.

.. list-table::
   :header-rows: 1

   * - Build
     - Target
     - Commit
     - Layout estimate (ps)
     - Ideal clock (ps)
     - Cells
     - Area (um2)
     - Macros
   * - Default
     - ``make synth-default``
     - e4b4e06
     - -727.4
     - -1,018.0
     - 934,687
     - 1,180,393
     - 3,800
   * - No far store
     - ``make synth-nofar``
     - e4b4e06
     - -188.9
     - -530.2
     - 713,845
     - 985,514
     - 3,208
   * - Top of book
     - ``make synth-tob``
     - e4b4e06
     - -882.9
     - -1,120.5
     - 914,053
     - 1,177,930
     - 3,800
   * - make pnr size
     - ``make synth-pnr``
     - e4b4e06
     - -465.3
     - -747.6
     - 498,913
     - 134,538
     - 225
   * - Default
     - ``make synth-default``
     - e986706
     - -1,465.7
     - -1,979.5
     - 1,001,443
     - 1,188,440
     - 3,800
   * - No far store
     - ``make synth-nofar``
     - e986706
     - -1,191.4
     - -1,537.5
     - 748,399
     - 987,664
     - 3,200
   * - Top of book
     - ``make synth-tob``
     - e986706
     - -1,630.9
     - -2,048.7
     - 988,746
     - 1,186,656
     - 3,800
   * - make pnr size
     - ``make synth-pnr``
     - e986706
     - -1,342.2
     - -1,706.6
     - 539,743
     - 139,247
     - 225
   * - Default
     - ``make synth-default``
     - 7f3581d
     - -1,498.4
     - -1,895.7
     - 1,001,874
     - 1,188,031
     - 3,800
   * - No far store
     - ``make synth-nofar``
     - 7f3581d
     - -1,303.4
     - -1,632.8
     - 761,694
     - 989,286
     - 3,200
   * - Top of book
     - ``make synth-tob``
     - 7f3581d
     - -1,776.9
     - -2,098.6
     - 991,835
     - 1,186,946
     - 3,800
   * - make pnr size
     - ``make synth-pnr``
     - 7f3581d
     - -1,247.0
     - -1,653.0
     - 546,211
     - 140,029
     - 225

The worst ideal-clock slack into each unit outside the side stage, the
far store and the recentering unit, by endpoint, is given below for
e4b4e06 and then e986706, and after the slash for 7f3581d (ps). A path
that starts in another unit counts for the unit it ends in, which is how
the side stage's late S12 view reaches the conflation unit and the
counters.

.. list-table::
   :header-rows: 1

   * - Unit
     - Default
     - No far store
     - Top of book
     - make pnr size
   * - ``gob_ordtab``
     - -601.8 to -1,064.2 / -1,124.5
     - -396.7 to -1,009.1 / -1,389.5
     - -993.8 to -1,622.9 / -1,496.8
     - -497.5 to -1,279.9 / -1,058.3
   * - ``gob_conflate``
     - -851.5 to -1,928.7 / -1,895.7
     - -390.4 to -1,537.5 / -1,632.8
     - -915.2 to -2,041.8 / -2,098.6
     - -655.3 to -1,706.6 / -1,635.6
   * - ``gob_csr``
     - -723.1 to -1,825.1 / -1,749.8
     - -271.9 to -1,349.7 / -1,475.5
     - -807.6 to -1,895.8 / -1,978.0
     - -490.7 to -1,595.3 / -1,502.4
   * - ``gob_level``
     - -633.0 to -1,320.7 / -1,141.7
     - +21.4 to -281.9 / -227.8
     - -808.2 to -990.0 / -1,131.4
     - -285.4 to -1,333.0 / -867.9
   * - ``gob_hazard``
     - -45.4 to -179.5 / -236.8
     - +59.0 to +81.0 / -123.8
     - -164.0 to -527.7 / -480.9
     - +159.3 to -13.9 / -400.1
   * - ``gob_ingress``
     - +684.1 to +527.0 / +458.3
     - +668.6 to +177.8 / +203.9
     - +636.1 to +471.9 / +447.7
     - +358.0 to +262.9 / +268.2
   * - ``gob_snap``
     - +605.4 to +595.8 / +477.3
     - +603.3 to +466.7 / +456.3
     - +671.9 to +579.1 / +558.6
     - +763.2 to +702.2 / +533.6

Not yet built
-------------

Every unit of the plan is in ``gob_top``. Synthesis builds every RAM over
4,096 bits from macros, the far store's two copies and the park queues
included, and times the whole design. Every unit is laid out alone at the
make pnr size. No build meets the clock in synthesis, and the side stage
misses it after layout too, because its S12 outputs take about 2,300 ps
from S12's registers. Closing them needs either the fill and the far
decisions prepared at S11 for every cache length that the carry can leave,
or one more pipeline stage, which would take the latency to 15 cycles and a
REPLACE to 16. Neither is built, and the known-issues list names the paths
that miss the clock.
