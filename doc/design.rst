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
     - Occupancy bitmaps and top-N cache of each book side, change
       detection and the published views
     - ``gob_level_if`` (reader), ``gob_refill_if`` (topn),
       ``gob_bookst_if`` (reader), ``gob_view_if`` (topn)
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
     - Change detection. Bitmap and top-N rows written back. Views out on
       ``gob_view_if``. State marks applied. LEVEL_OVERFLOW queued. Dirty bit, FIFO or direct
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
level-row value (when the row was read) and ``gob_far_if.value`` (when
the far store was read). When both were read the side was empty, so at
most one of them is non-zero. The new value goes to the level store at
S11 when ``gob_win_if.in_far`` is low, and to the far store through
``gob_far_if.wr`` when it is high. ``gob_far_if.full`` is passed on as
``gob_level_if.far_full``.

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
This forwarding is by bank and row, not by level, so two new levels of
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
are written in cycles in which the main slot leaves the bank free. An
operation that writes is granted only while every buffer has room for it
and for the writes in flight. Because engine inserts avoid busy banks, an
engine delete is the only write that can wait for a bank that the main
path keeps writing, and one slot in 16 is an engine slot, which writes no
far entry.

Bucket counts
~~~~~~~~~~~~~

For each book side a row holds a 7-bit count of far levels in each of the
256 coarse buckets of 64 ticks. A main insert or delete changes its count
from S12 through a read-modify-write pipeline that forwards its own last
two writes. Engine changes of one bucket are merged per port and queued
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

The sweeper walks every row of every bank on the engine copy. For each
row it looks up the epoch of each entry's book on ``gob_bookst_if``
(``far_sweep_book``, ``far_sweep_epoch``), one way per cycle, and frees
the entries whose epoch is not their book's current epoch. The row is
read again instead when any write or claim touched it meanwhile, or when
the main slot in S10 reads it in the cycle of the write. A pass takes
about eight cycles a row when the engine port is idle, and
``far_sweep_pass`` pulses at the end of each pass.

After reset ``gob_far`` writes zero to every far row of both copies and
every count row, one row per cycle, and then raises ``init_done``. That
takes ``FAR_ROWS`` cycles, within the initialization of the level store.

Side stage and refill
---------------------

Each side of a book has a two-level bitmap (16 words of 16 bits, with a
16-bit summary rebuilt from the words rather than stored) indexed by ring
position, and a cache of up to eight levels
in price order, five of them published. The bid side finds its highest
set bit and the ask side its lowest.

Per book-side state changes in one stage, S11, in a one-cycle loop that
holds the bitmap bit, a single cache insert, remove or update, and the
append of refilled levels behind the cache tail. The merge sits in the loop
rather than in S12, because back-to-back slots of one side would otherwise
lose merged levels unless the merge were forwarded into the loop anyway.
The refill search itself runs at S6 and S7 from registered state, and
the request is a register at S8. Every slot reads
one refill row on the level store's second port, the next non-empty row
past the rows already requested by older slots of the same book side,
predicted from up to four of those slots while they are in flight. Back-to-back removals
at the top therefore read successive rows. The row is patched at S10 with
the level writes of the three slots ahead of it. A slot removes at most one
cached level, and the three levels kept beyond the five published absorb
the one-cycle delay of the refill. The side stage keeps its own record of
the last eight rows written and picks the older ones a stage early. The
S11 loop starts from its own register, loaded with the last result when
the slot ahead wrote the same side, and the ranks it needs (the cache
tail, the slot's own level and the refill lanes) are computed at S10.

The refill row is a prediction. A long burst of removals on one side with
mispredicted rows could leave the cache below five levels while more exist.
No test has shown it, and a bound assertion fires if it ever happens.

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
     - 2 sides x 512 x 272
     -
   * - Top-N and side state
     - side
     - 2 sides x 512 x 523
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
row holds the window bucket (8 bits), the side's level total (15), the
number of cached levels (4) and eight cached levels of offset (14),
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
  one bitmap bit, one cache insert, remove or update and the refill append.
  The refill search sits at S8 outside the loop.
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
