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
     - Issues slots, holds the slot pipeline, captures every unit result
       into the next stage and computes the forwarding selects
     - ``gob_evt_if`` (hazard), ``gob_pipe_if`` (hazard), readers of
       ``gob_book_if``, ``gob_bookst_if``, ``gob_ord_if`` and
       ``gob_level_if``, ``gob_stat_if`` (hazard)
   * - ``gob_ordtab``
     - Order table with cuckoo hashing and stash, order resolve,
       exceptions and the level operation of each slot
     - ``gob_ord_if`` (ordtab), ``gob_bookst_if`` (ordtab),
       ``gob_book_if`` (reader), ``gob_stat_if`` (ordtab)
   * - ``gob_level``
     - Level store, read-modify-write with forwarding, refill row reads
     - ``gob_level_if`` (level), ``gob_refill_if`` (level)
   * - ``gob_side``
     - Occupancy bitmaps, windows and top-N cache of each book side,
       change detection, the published views, recentering triggers and far
       pulls
     - ``gob_level_if`` (reader), ``gob_refill_if`` (topn),
       ``gob_bookst_if`` (reader), ``gob_view_if`` (topn), ``gob_win_if``
       (side), ``gob_rc_if`` (side), ``gob_stat_if`` (side)
   * - ``gob_conflate``
     - Direct path, dirty bits, dirty-book FIFO, publish store and the
       update formatter
     - ``gob_view_if`` (conflate), ``gob_stat_if`` (conflate)
   * - ``gob_snap``
     - Book states and epochs, state marks
     - ``gob_bookst_if`` (snap), ``gob_bookctl_if`` (snap)
   * - ``gob_csr``
     - AXI4-Lite slave, registers, counters and the exception queue
     - ``gob_cfg_if`` (csr), ``gob_bookctl_if`` (csr), ``gob_stat_if``
       (csr), ``gob_pipe_if`` (unit)

Every unit reads the slot pipeline through ``gob_pipe_if.unit`` and acts
only on slots that are valid and tracked. ``gob_hazard`` is the only unit
that writes the pipeline. The interfaces ``gob_far_if``, ``gob_rc_if``,
``gob_eng_if``, ``gob_claim_if`` and ``gob_rowacc_if`` are defined for the
far store, the recentering engines and the park queues, which are not yet
built (see `Not yet built`_).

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
     - ``valid``, ``kind``, ``replay``, ``park_queue``, ``engine``, ``evt``
     - S1
     - ``s[1]``
   * - Book
     - ``tracked``, ``book``, ``gap``, ``epoch``, ``parked``
     - S3
     - ``s[4]``
   * - Order and level operation
     - ``exc``, ``ord_hit``, ``ord_loc``, ``repl_ok``, ``lvl_valid``,
       ``side``, ``offset``, ``lvl_add``, ``lvl_qty``, ``lvl_cnt``
     - S5
     - ``s[6]``
   * - Level result
     - ``lvl_overflow``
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
       from the hash of the order ID (the book is not known yet). Sequence
       check.
     - hazard, ingress, ordtab
   * - S2
     - RAM reads in flight
     -
   * - S3
     - Book and tracked bit from the directory. Epoch of the book. Base
       read presented. Bank entries and stash compared with book and
       epoch. Order keys matched against older slots.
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
     - Window check and cache membership. Refill search on the row
       written in the last cycle, refill request registered.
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
       remove or update, and the append of the patched refill levels.
     - level, side
   * - S12
     - Change detection. Bitmap and top-N rows written back. Recenter
       triggers and far pulls raised. Views out on ``gob_view_if``. State marks applied. LEVEL_OVERFLOW queued. Dirty bit, FIFO or direct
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
from the issue plan of the next cycle (``evt.accept_next``), which
``gob_hazard`` lowers in a cycle in which a REPLACE is handshaken. The
cycle after is taken by the second slot, so an accepted beat does not wait
in the ingress register.

Register reads of the directory and the book bases use the second read
port of their RAM, which is refused whenever an input slot reads the same
sub-bank. After 16 refusals in a row ``gob_ingress`` lowers
``s_axis_tready`` for one cycle, which frees the main port, so a register
read cannot starve under full input load. Register writes take the write
port at once, because input slots do not write these RAMs.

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
from S11, S12 and S13 covers the whole read-to-write distance. The side
rows are read in S4 and changed in S11, and the side stage keeps the
newest row of each book side it holds in flight, using ``side_older`` to
know which rows are out of date.

Order table
-----------

The order table has four banks of two-entry buckets, so every order ID has
eight candidate slots, one bucket in each bank. Each bank has its own hash
of the order ID: a per-bank salt, two non-linear rounds of rotations, XORs
and AND-NOT terms, and an XOR fold to the row width, so no multiplier is
needed. A plain rotate-and-fold hash was tried first and rejected ADDs at
70% load with sequential order IDs. The banks are read in S1 from the order
ID alone, because the book is not known until S3. In S3 every entry is
compared with the order ID, the book and the book's epoch, and the 32-entry
stash CAM and the engine's recent writes are searched at the same time. S4
forwards the newest older slot on the same order from S6 to S8, and S5
takes the result of the slot one ahead from its own record. An entry whose
epoch differs from its book's current epoch matches nothing and counts as
free.

An ADD that finds none of its eight slots free takes one of them and moves
the entry it displaces to the stash. A background displacement engine keeps
up to four stash entries in motion, each in its own reserved stash entry,
so lookups and pipeline updates find them there and a chain that gives up
after eight kicks always has a place to return to. It reads buckets on the
second read ports and makes at most one write a cycle in each bank that the
main slot leaves free. The engine never moves an entry whose order ID (low
16 bits) is in a slot between S2 and S5, a slot in S1 finds a moved entry in
a two-cycle write history at S3, and the engine reads a bucket again after
any write to its row. An ADD never takes a slot written by an older slot or
by the engine in the last four cycles. An ADD is rejected as TABLE_FULL
only when all eight slots and every unreserved stash entry are taken.

A sweeper frees entries of stale epochs, one row at a time on the second
read port of a bank that the engine leaves free, which is about 8 cycles a
row and 262,000 cycles a pass at full size. Until the rebuild exists every
epoch stays at zero, so it finds nothing to free.

Side stage and refill
---------------------

Each side of a book has an occupancy bitmap of its window, indexed by ring
position, and a top-N row. The row holds the window bucket, the number of
levels of the side, how many of them live in the far store, the book base
of the side's last event, and a cache of up to eight levels in price order,
five of them published. The cache holds the best levels of the side wherever
they live. Cached levels are ordered by a 14-bit price key (the offset for
asks, its complement for bids), so far levels and window levels sort
together. The bid side finds its highest set bit and the ask side its
lowest.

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

A slot raises ``pull_req`` at S12 when its side's cache holds fewer than
eight levels, no window level lies past the cache tail and the side has more
far levels than the cache holds. ``pull_from`` is the cache tail, or the end
of the range on the better side (16,383 for bids, 0 for asks) when the cache
is empty. The pull engine presents up to eight far levels past
``pull_from``, best first, on ``merge_level`` while its ``pull_merge`` slot
is in S11, and repeats ``pull_from`` on ``merge_from``. The merge appends the
levels that follow the current tail and lie outside the window, and a level
below the window stops at the first window level past the tail. The whole
list is dropped when the tail lies ahead of ``merge_from``, because an
insert may have pushed out a level in between, and the next slot asks again.

When a view would publish fewer than ``TOPN_LEVELS`` levels while the side
has more, and a pull is what it waits for, the side is left out of the
update, ``pull_wait`` is raised with the pull, and ``stat.pull_late`` counts
the held view. A slot that publishes a side it leaves alone, as a change of
book state does, holds that side in the same way. The merge slot publishes
the side when ``merge_held`` is set, or when the merge changed its view,
with ``merge_locate``, ``merge_seq`` and ``merge_timestamp`` as the header
and the base kept in the row.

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
     - S12
     - Writes the window bucket and bitmap of ``cmd.side`` from ``wr_*``.
       The far count becomes the side's level count less the levels of the
       new bitmap. The cache is left as it is
   * - ``side_zero``
     - S12
     - Writes both sides' bitmap and top-N rows of ``cmd.book`` to empty
   * - ``pull_merge``
     - S11
     - Merges the pulled levels into the cache of ``cmd.side`` and
       publishes a held view at S12

An engine write reaches the rows at S12, after the next slot's S11 loop has
started. The slot right behind a ``side_we`` or ``side_zero`` must therefore
not belong to the same book side, and a ``side_re`` must follow such a
write of its book by at least nine slots. Parked books and the engines' wait
for quiet give this to every slot except a pull merge, so the pull engine
must not issue a merge for a book that a recentering engine is working on.
A recentering engine must also wait until no far pull of its book is
outstanding, because a recenter can move levels that a pull buffer holds
into the window, where main writes no longer patch the buffer. For the same
reason the pull buffer must take in order a far level created past
``pull_from`` after its read, or end its list before that level.

Refill
~~~~~~

Every slot reads one refill row on the level store's second port. The refill
search runs at S6 and S7 from registered state, and the request is a
register at S8. The row is the next non-empty row past the rows already
requested by older slots of the same book side, predicted from up to four
of those slots while they are in flight. With far levels, a slot that
creates a window level and finds nothing else to read takes its own row,
chosen at S8 so that the prediction's path is left as it was. Back-to-back removals at
the top therefore read successive rows. The row is patched at S10 with the
window level writes of the three slots ahead of it, and far writes never
patch it. A slot removes at most one cached level, and the three levels kept
beyond the five published absorb the one-cycle delay of the refill. The side
stage keeps its own record of the last eight rows written and picks the
older ones a stage early. The S11 loop starts from its own register, loaded
with the last result when the slot ahead wrote the same side, and the places
it needs (the cache tail, the slot's own level and the refill lanes) are
computed at S10.

The refill row is a prediction. The side testbench runs the dense-book cases
of five removals of the best, with and without seven earlier ADDs deep in
the book, and they publish five levels every time. A bound assertion fires
if a view runs short while the window holds levels past the cache tail.

Level store rows are addressed ring row first (``{ring row, book}``), so
two rows of one book side always sit in different sub-banks and the second
port is always granted.

Conflation
----------

``gob_conflate`` has a dirty bit and a two-bit side mask per book, a FIFO
of dirty books and a publish store with every book side's latest view.
When the output is idle, no popped update is still on its way out, the
FIFO is empty and the book is not dirty, a view change goes straight to
the formatter (the direct path). Otherwise it writes the publish store and
sets the dirty bit, and the book joins the FIFO unless it is already
dirty. The formatter pops a book and sends each dirty side from the
publish store. A change in the pop cycle counts as after the pop. A change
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
first. The pending gap flags (one per book) are set by slots in S12 and
cleared by the next beat of that book that is formatted.

RAMs
----

Every RAM is a ``gob_ram_1r1w``, with an optional write mask and an
optional second read port. A read presented in cycle ``n`` returns data in
cycle ``n + 2``. A write in cycle ``n`` is seen by reads presented after
``n``, and a read in the same cycle returns the old word. The second port
is granted in the same cycle when the main port is idle or addresses a
different sub-bank (the top address bits). Content is not reset.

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
     - 2 sides x 512 x 570
     -
   * - Publish store
     - conflate
     - 2 sides x 512 x 445
     -
   * - Dirty-book FIFO
     - conflate
     - 512 x 9
     -
   * - Exception queue
     - csr
     - 2 banks x 32 x 125, one entry of reason, locate, book, order ID
       and sequence per row
     - Even entries in one bank, odd in the other, so two entries can be
       written in one cycle

An order-table entry holds valid, epoch (4 bits), book (9), side, price
(32), quantity (32) and order ID (64). A level holds quantity (32) and
count (16). A directory entry holds a valid bit and the book (9). A top-N
row holds the book base (32 bits), the window bucket (8), the side's level
count (15) and far level count (15), the number of cached levels (4) and
eight cached levels of offset (14),
quantity (32) and count (16). A publish store word holds locate, state,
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
* Hash functions end in XOR folds of the order ID. There is no multiplier
  and no divide anywhere.
* The only loop on per book-side state is the S11 side loop, which holds
  one bitmap bit, one cache insert, remove or update, the refill append,
  the window placement and the merge of a far pull. The refill search sits
  at S6 and S7 outside the loop, and triggers, pulls and held views are
  decided at S12 from registered state.
* The level read-modify-write in S10 is a three-way forward mux, one
  saturating 32-bit add or subtract and one 16-bit count update.
* RAM outputs are registered inside the wrapper, so no RAM access path
  shares a cycle with logic on either side.

Not yet built
-------------

The far store (``gob_far``), the recentering engines (``gob_recenter``),
the park queues in ``gob_hazard``, the far bucket pulls into the cache,
the order-table sweeper and the CLEAR and LIVE rebuild in ``gob_snap`` are
not built in this release, so every epoch stays at 0. The issue stage
has only two sources (the second half of a REPLACE first, then the input
event), and every book side keeps its window at its base.
The interface document gives the behaviour these parts will have.
