Gairdner-OBE interface
======================

Gairdner-OBE keeps limit order books from a stream of normalized order
events and publishes the best price levels of a book side whenever they
change. You feed it one event per clock on a 256-bit AXI4-Stream slave and
receive one book update per beat on a 512-bit AXI4-Stream master. An
AXI4-Lite slave carries the locate directory, the book bases, the counters
and the exception queue. The whole block runs on one clock.

Each book has a price range of 16,384 ticks. The levels near the best
price of a side sit in a 256-tick window, and the others in a shared far
store. The block moves the window to follow the best price, and while it
does so it holds the book's events in a park queue and replays them in
order. A book can also be cleared and rebuilt from a snapshot. None of
this changes what is published, only when.

This page gives everything that is seen at the ports and registers. A
testbench, a reference model or a driver can be written from it alone.

Ports
-----

Every port is synchronous to the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 425 MHz (2,350 ps)
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - An event beat is offered
   * - ``s_axis_tready``
     - out
     - 1
     - The block takes the offered beat in this cycle
   * - ``s_axis_tdata``
     - in
     - 256
     - Event beat (see `Event format`_)
   * - ``m_axis_tvalid``
     - out
     - 1
     - An update beat is offered
   * - ``m_axis_tready``
     - in
     - 1
     - The receiver takes the offered beat in this cycle
   * - ``m_axis_tdata``
     - out
     - 512
     - Update beat (see `Update format`_)
   * - ``m_axis_tlast``
     - out
     - 1
     - Always 1, because every update is one beat
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - Write byte address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - Write response
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - Read byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Read response
   * - ``irq``
     - out
     - 1
     - Exception queue not empty, when enabled

The event stream has no ``tlast``, ``tkeep`` or ``tuser``. Every beat is
one event. The update stream follows the AXI4-Stream rules, so once
``m_axis_tvalid`` is high it stays high, with ``m_axis_tdata`` unchanged,
until the beat is taken.

Clock and reset
---------------

The block has one clock domain, so a reset always resets the whole block.
``rst_n`` is sampled on the rising edge of ``clk`` and must be low for at
least one edge. Every control register is reset. RAM contents are not, and
after reset the block writes every RAM whose content matters (the
initialization walk) before it takes any event.

No port accepts a transfer while the logic behind it is in reset or walking
its RAMs. The outputs behave as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Output
     - While ``rst_n`` is low
     - During the initialization walk
   * - ``s_axis_tready``
     - Low in every cycle, including the first
     - Low
   * - ``m_axis_tvalid``
     - Low in every cycle, including the first
     - Low, because no event has been taken
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
     - Low in every cycle, including the first
     - Accesses are accepted
   * - ``s_axil_bvalid``, ``s_axil_rvalid``
     - Low from the first edge at which ``rst_n`` is sampled low
     - A response that needs a RAM waits until the walk ends, others
       complete at once
   * - ``irq``
     - Low from the first edge at which ``rst_n`` is sampled low
     - Low

The ready outputs are gated by ``rst_n`` directly, so they fall in the
same cycle as ``rst_n`` and no beat or access is taken in a reset cycle.
An AXI4-Lite access that was in progress when ``rst_n`` fell is lost
without a response. An event taken before the reset has its update sent
before the reset or not at all. ``msg_seq`` starts again from 0 after the
reset.

A reset also ends every recentering and every rebuild. Parked events are
lost with the rest of the pipeline, and a book that was BUILDING is LIVE
and empty after the walk like every other book.

The walk writes one row of every RAM per cycle, all RAMs in parallel, so
it lasts as many cycles as the deepest RAM has rows.

.. list-table::
   :header-rows: 1

   * - Size
     - Walk length (cycles)
     - Deepest RAM
   * - Default
     - 8,192
     - Order table bank, level store and directory
   * - Layout (make pnr)
     - 128
     - Order table bank
   * - Formal
     - 16
     - Level store

``s_axis_tready`` rises no later than 16 cycles after the walk ends. A
testbench should wait for ``s_axis_tready`` and the ``STATUS`` register
rather than count cycles. After the walk every book is LIVE and empty with
epoch 0, its base is 0, no book has a locate, every directory entry is
invalid, no gap is pending and every counter reads 0.

Event format
------------

Bits are numbered from the least significant bit of ``s_axis_tdata``.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - ``etype``
     - Event type (table below)
   * - [4]
     - ``side``
     - 0 for bid, 1 for ask. Read by ADD only.
   * - [7:5]
     - ``flags``
     - Ignored
   * - [15:8]
     - ``reserved``
     - Ignored. Senders should drive 0.
   * - [31:16]
     - ``locate``
     - Instrument locate, mapped to a book by the directory
   * - [95:32]
     - ``order_id``
     - Order ID, unique within a book
   * - [127:96]
     - ``price``
     - Price in ticks, two's complement. Read by ADD and REPLACE.
   * - [159:128]
     - ``qty``
     - Quantity, unsigned
   * - [191:160]
     - ``seq``
     - Upstream sequence number
   * - [255:192]
     - ``timestamp``
     - Passed through to the update header

An order is identified by its book and order ID. The same order ID can
live in many books at once.

.. list-table::
   :header-rows: 1
   :widths: 15 8 77

   * - Type
     - Code
     - Effect on the book
   * - ADD
     - 1
     - Creates the order with the event's side, price and quantity. Its
       level gains ``qty`` and one order.
   * - CANCEL
     - 2
     - Takes ``qty`` off the order and off its level. An order that reaches
       zero is removed and its level loses one order.
   * - EXECUTE
     - 3
     - As CANCEL, but counted as an execution
   * - DELETE
     - 4
     - Removes the order. Its level loses the order's remaining quantity
       and one order. ``qty`` is ignored.
   * - REPLACE
     - 5
     - Keeps the order ID and side and gives the order the event's price
       and quantity. The order leaves its old level (remaining quantity
       and one order) and joins the new one (``qty`` and one order). The
       new price may equal the old one.
   * - CLEAR
     - 6
     - Removes every order and level of the book and starts a rebuild (see
       `Rebuild`_). Every field but ``etype``, ``locate``, ``seq`` and
       ``timestamp`` is ignored.
   * - LIVE
     - 7
     - Ends the rebuild of the book. Fields as for CLEAR.
   * - any other
     - 0, 8 to 15
     - Rejected as BAD_TYPE

For CANCEL, EXECUTE, DELETE and REPLACE the event's ``side`` is ignored,
because the order keeps the side it was added with. CANCEL, EXECUTE and
DELETE also ignore ``price``. Snapshot orders during a rebuild are
ordinary ADDs.

Books, levels and views
-----------------------

Directory
~~~~~~~~~

A locate is mapped to a book by the directory, which holds one entry per
locate (see `Directory window`_). A book has at most one locate at a time,
because the order table hashes every order under the locate of its book.
A directory write that would map a second locate to a book that already
has a valid one is refused with SLVERR and changes nothing. To move a book
to another locate, first make the old entry invalid and then write the new
one.

Each book remembers the last locate it was mapped to, also after that
entry is made invalid. When a book is mapped to a locate other than the
one it last had, the book is marked STALE (see `Book states`_), because
its live orders were hashed under the old locate. An event that reaches
an order added before the change has an undefined outcome, so you must
clear and rebuild such a book before you send events for its old orders.
The first locate of a book after reset is no change, and neither is
mapping a book to the locate it last had.

An event whose locate has no valid entry, or lies beyond the directory, is
untracked. It is dropped and counted in ``CNT_UNTRACKED``, raises no
exception and publishes nothing, but its sequence number is still checked.

Price range
~~~~~~~~~~~

Every book has a base, which you set by register, and both sides of the
book share it. A price is accepted when its offset ``price - base`` lies
inside the book's range, computed on the full signed values with no wrap.
A price outside it is rejected as PRICE_RANGE.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Build
     - Range of ``price - base``
     - Window
   * - Default (far store built)
     - 0 to 16,383 (``RANGE_TICKS``)
     - Moves inside the range
   * - No-far (``FAR_LEVELS`` = 0)
     - 0 to ``WIN_TICKS`` - 1
     - Fixed at the base

The range is 16,384 ticks at every size of the default build. Each side
of a book keeps the levels near its best price in a window of
``WIN_TICKS`` ticks, made of four buckets on bucket boundaries inside the
range, and every other level of the range in the far store. The block
moves the window by itself (see `Recentering`_). Where a level is stored
never changes what is published. A level above the bid window, or a side
whose window has emptied while far levels remain, publishes the same view
as if every level were in the window.

The far store holds the levels of all books together, 16,384
at the default size, 1,024 at the make pnr size and 64 at the formal
size. A level is placed by hashing its book, side and offset, and it has
16 candidate slots. When a new level that lies outside its window finds
all 16 taken, the level is dropped (see FAR_FULL under `Exceptions`_).
This can happen before the store is full, but not while fewer than 16
levels are held in the whole block. The first level of an empty side is
never a far level, because it places the window around itself. That level
is made by an ADD, or by the second half of a REPLACE whose first half
emptied the side.

Levels and views
~~~~~~~~~~~~~~~~

A level is the aggregate of the live orders of one book side at one
price. It holds a 32-bit quantity and a 16-bit order count. A level is
empty when its count is 0, and an empty level always has quantity 0.
Level arithmetic saturates. A sum that would pass 2**32 - 1 (quantity) or
2**16 - 1 (count) stays at the maximum and raises LEVEL_OVERFLOW, and a
difference stops at zero. Note that after a saturation a level's
quantity can reach 0 while its count is still positive. Such a level is
not empty and is published with quantity 0.

The view of a side is its best ``min(TOPN_LEVELS, n)`` non-empty levels,
where ``n`` is the number of non-empty levels of the side. Bids are ranked
by descending price and asks by ascending price. ``TOPN_LEVELS`` is 5 in
the default build and 1 in the top-of-book build.

Book states
~~~~~~~~~~~

Each book has a state, published in every update of the book.

.. list-table::
   :header-rows: 1
   :widths: 15 8 77

   * - State
     - Code
     - Meaning
   * - LIVE
     - 0
     - Normal operation. Every book is LIVE after reset.
   * - BUILDING
     - 1
     - Being rebuilt from a snapshot, from the time its CLEAR is
       applied to its LIVE. Its events are applied but publish nothing.
   * - STALE
     - 2
     - The book may differ from the venue. It keeps applying events and
       publishing updates, which carry the state.

A stale cause marks a LIVE book STALE. The stale causes are PRICE_RANGE,
LEVEL_OVERFLOW and FAR_FULL on an event of the book, the stale command of
the book window (see `Book window`_), a change of the book's locate, and
a level lost by a recentering eviction. A cause on a book that is already
STALE changes nothing but ``BOOK_CAUSES``. A cause on a BUILDING book sets
the book's stale flag instead and publishes nothing. Only a CLEAR and a
rebuild return a STALE book to LIVE.

An event that marks a LIVE book STALE publishes both sides, and so does a
LIVE that ends a rebuild. A CLEAR publishes nothing. The other causes (the
stale command, a locate change and an eviction) publish nothing by
themselves, and the book's next update carries the new state.

Rebuild
~~~~~~~

A CLEAR removes every order and level of its book, advances the book's
epoch by one (modulo 16), clears the stale flag and sets the book
BUILDING. These changes take effect together, in the cycle in which the
CLEAR is applied. That happens once every event of the book taken before
the CLEAR has been applied, no view of the book is held for a late far
pull (see `Publication`_) and the epoch limit below allows it, and never
earlier than 29 cycles after the CLEAR is taken. Until then the book keeps
its state, stale flag and epoch from before the CLEAR, and a stale cause
acts on that state. Events of the book that follow, snapshot ADDs and any
other type, are applied after the CLEAR in arrival order as usual and
raise their exceptions, but they publish nothing. Orders of the book from
before the CLEAR are gone, so an event for one of them is UNKNOWN_ID, and
an ADD of its order ID is a new order.

A LIVE ends the rebuild and publishes both sides with the built book. The
book becomes LIVE, or STALE if its stale flag was set by a cause during
the rebuild, so a book that lost a snapshot order is never declared LIVE.
The table below gives every transition.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - State before
     - Event
     - State after
     - Published
   * - LIVE or STALE
     - CLEAR
     - BUILDING
     - Nothing
   * - BUILDING
     - CLEAR
     - BUILDING, rebuild started again
     - Nothing
   * - BUILDING
     - LIVE, stale flag clear
     - LIVE
     - Both sides
   * - BUILDING
     - LIVE, stale flag set
     - STALE
     - Both sides
   * - LIVE or STALE
     - LIVE
     - Unchanged
     - Nothing, and no exception
   * - BUILDING
     - Any other event
     - BUILDING, stale flag set by a stale cause
     - Nothing

CLEAR and LIVE raise no exception on a tracked locate. An untracked CLEAR
or LIVE is dropped like any untracked event.

The epoch of a book may change at most 15 times within the current and the
previous pass of the order table's sweeper, which frees the entries of
old epochs. A CLEAR beyond that limit is applied after the next pass
boundary, which is at most two passes away. A pass takes
about 8,200 cycles at the default size while the table's read ports are
free. The CLEAR is neither lost nor reordered. The events of
its book that follow wait behind it and are applied after it in arrival
order, and the other books go on. ``BOOK_STATE`` shows the epoch.

Sequence gaps
~~~~~~~~~~~~~

The block expects each accepted beat to carry the previous accepted beat's
``seq`` plus 1, modulo 2**32. Every beat counts, whatever its type and
whether or not its locate is tracked. The first beat after reset sets the
expectation and is not a gap. A beat whose ``seq`` differs is a gap. It is
counted in ``CNT_SEQ_GAP``, and the expectation restarts from its own
``seq``. A gap is found 3 cycles after its beat is handshaken.

The sequence covers the whole stream, so the lost event may have belonged
to any book. A gap therefore sets a pending gap flag on every book side of
the build. An update is formatted in the cycle before it is first offered
on ``m_axis``, and it carries ``gap`` = 1 when its side's flag is set at
that point. The flag is cleared when a flagged update of the side is taken
on ``m_axis`` and no gap has been found since that update was formatted.
When a gap is found while a flagged update waits at the output, the flag
stays set and the next update of the side carries it. A gap found in the
cycle in which a flagged update is taken also keeps the flag set. A gap
found in the cycle in which an update is formatted is not carried by it
and keeps the flag set.

Every update of a side therefore carries ``gap`` = 1 if any gap was found
after the side's last flagged update that cleared the flag and before this
update was formatted. A side that publishes nothing keeps its flag until
its next update, which for a BUILDING book is the update of its LIVE.

Update format
-------------

An update carries the view of one side of one book.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``locate``
     - Locate of the event that caused this update
   * - [24:16]
     - ``book``
     - Book number. Bits above the build's book width are 0.
   * - [25]
     - ``side``
     - 0 for bid, 1 for ask
   * - [27:26]
     - ``state``
     - Book state after the event that caused this update
   * - [28]
     - ``gap``
     - A sequence gap is pending for this book side (see `Sequence gaps`_)
   * - [31:29]
     - ``nlevels``
     - Number of levels in the view, 0 to ``TOPN_LEVELS``
   * - [63:32]
     - ``msg_seq``
     - Output message sequence
   * - [95:64]
     - ``seq``
     - ``seq`` of the event that caused this update
   * - [159:96]
     - ``timestamp``
     - ``timestamp`` of the event that caused this update
   * - [191:160]
     - ``best_price``
     - Price of level 1 in ticks, two's complement
   * - [223:192]
     - ``best_qty``
     - Quantity of level 1
   * - [239:224]
     - ``best_count``
     - Order count of level 1
   * - [301:240]
     - level 2
     - Distance, quantity and count, packed as below
   * - [363:302]
     - level 3
     - As level 2
   * - [425:364]
     - level 4
     - As level 2
   * - [487:426]
     - level 5
     - As level 2
   * - [511:488]
     - ``reserved``
     - 0

Level ``k`` (2 to 5) starts at bit ``240 + 62*(k-2)``.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits in the level
     - Field
     - Meaning
   * - [13:0]
     - ``distance``
     - Ticks from level ``k-1``, toward the worse side, always positive
   * - [45:14]
     - ``qty``
     - Quantity of level ``k``
   * - [61:46]
     - ``count``
     - Order count of level ``k``

A bid level lies ``distance`` ticks below the level above it and an ask
level ``distance`` ticks above it. For example, bids at 1000, 998 and 995
are sent as ``best_price`` = 1000 with distances 2 and 3. Every level
numbered above ``nlevels`` is all zero, so an empty side has ``nlevels`` =
0 and zero in every level field, ``best_price`` included. ``best_price``
is the book's base plus the offset of the best level, which is the price
the events carried.

``msg_seq`` is 0 in the first update after reset and grows by 1 with
every update beat taken, modulo 2**32, so a receiver sees it without holes.

``seq``, ``timestamp`` and ``locate`` belong to the event that caused the
update. When several events on one side are conflated into one update,
they belong to the latest of them. Note that an update caused by a change
of state carries the ``seq`` of the event that changed the state, although
the levels may be those of an earlier event.

Publication
-----------

An event publishes a side of its book when it changes that side's view,
which means ``nlevels`` or the price, quantity or count of any level in
the view. An event that changes the book's state publishes both sides,
except a CLEAR (see `Book states`_). A REPLACE publishes at most once,
after its second slot, and it publishes if either half changed the view,
even when the view ends where it began (for example, a REPLACE at the same
price and quantity of an order at the best level). An event that changes
nothing publishes nothing. A rejected event changes no view, so it
publishes only when it changes the state, which is a PRICE_RANGE on a LIVE
book.

Events of a BUILDING book publish nothing, whatever they change, and
neither does the CLEAR that starts the rebuild. The LIVE that ends it
publishes both sides.

The update of an event carries the view as of that event, in the event
order of its book. The updates of one book side therefore leave in the
order of the events that caused them, and each one equals the view that a
one-event-at-a-time model holds right after the event whose ``seq`` it
carries. When an event publishes both sides, the bid update leaves first,
unless the ask side's update has left the conflation queue and takes the
new view by the merge given under `Conflation`_, in which case the ask
update leaves first.

An update held for a late far pull (see `Latency`_) is the one exception.
It carries the view and the ``seq``, ``timestamp`` and ``locate`` of the
latest event of its side when the pulled levels arrive, and that event
need not have changed the view. An event that publishes both sides, and a
LIVE whatever it changes, is an event of each side. The update carries the
book state of the moment the pulled levels arrive, so a stale mark made
while it waits is in it. A held update of events taken before a CLEAR is
published before the CLEAR is applied (see `Rebuild`_), with the book
state from before the CLEAR, so a CLEAR is never the latest event of a
held update. The views of the events before it that were held with it are
not sent. An event rejected as UNKNOWN_ID or BAD_TYPE belongs to neither
side, so it is never the latest event of a side.

Every update of a side carries a later event of that side than the
side's previous update, held or not, so the view of one event is never
sent twice.

A held side never holds the other side of its book. When an event that
publishes both sides finds one side held, the update of the other side
leaves without waiting, so it can leave before the held side's update.

Latency
~~~~~~~

Count cycles from the cycle in which the event's beat is handshaken on
``s_axis``. On the direct path ``m_axis_tvalid`` rises with the event's
update 14 cycles later, or 15 cycles later for a REPLACE. This latency is
fixed. It does not depend on the events around it, on the order table
load, on the far store or on the other books, and engine and replay slots
do not change it, because an accepted beat never waits.

An update takes the direct path when every update of an earlier event has
been taken at least 3 cycles before the cycle in which it is due (14
cycles after its event, 15 for a REPLACE) and ``m_axis_tready`` is high
from 3 cycles before that cycle. Every update also takes the direct path
while ``m_axis_tready`` has been high since reset and no event has
published both sides. An event that publishes both sides has no fixed
latency, and the changes that follow it wait behind its second update.

Other updates can take either path. The conflation path has no fixed
latency, only the bound below.

Two cases have no fixed latency although the output is ready:

* An event of a book that is parked (see `Park queues`_) is applied when
  it is replayed, so its update leaves later by the time it spent in the
  queue.
* When the view of a side would show fewer than ``TOPN_LEVELS`` levels
  while the side holds more, and the best level missing from it lies
  outside the side's window, the block may still be fetching that level
  from the far store (a late far pull). The update then waits for it. The
  missing level can lie on either side of the window, above it after an
  ADD beyond its better end or below it. The
  updates of later events of that side wait with it until the levels
  arrive. Such an update is counted, and it carries the header of the
  side's latest event, as given under `Publication`_.

A level inside the window never makes an update wait. Whenever the best
level missing from a short view lies inside the side's window, the update
leaves at its fixed latency with a full view, whatever events of the side
are in flight around it and also right after a recentering of its book.
The window here is the one that the side holds when the event is applied,
as given under `Recentering`_. In the no-far build, and on a side whose
levels have all stayed inside its windows, no update ever waits.

No other case makes an update of a book that is not parked miss its fixed
latency.

Conflation
~~~~~~~~~~

Output backpressure never reaches the input. While updates are waiting,
the block keeps the latest view of every book side and marks the side
dirty. A dirty book is queued once, however many events change it. Queued
books leave in the order in which they became dirty, and each dirty side
of a book goes out once with its latest view, the bid side first. A change
to a side whose update has left the queue but has not yet been formatted is
merged into that update, so the update carries the latest view and the side
is not sent again. A change that arrives once the update is being formatted
(the cycle before it is offered on ``m_axis``) makes the side dirty again,
and it is sent again.

Once the output is ready, a view change is published within 2 x NUM_BOOKS +
6 update beats (1,030 at the default size, 38 at the make pnr size), counted
from the later of the change and the output becoming ready and including the
beat that carries it. The six are the beat already offered on ``m_axis``,
which cannot be withdrawn, and up to five beats queued ahead. For example,
if you hold ``m_axis_tready`` low for 10,000 cycles under traffic and then
raise it, every dirty side is published exactly once with its latest state.
The only older view that can still go out is the beat that waits on
``m_axis`` through the hold, which is the beat offered when the hold began,
or the first one formatted after it if none was offered.

Input flow control
~~~~~~~~~~~~~~~~~~

``s_axis_tready`` is a register, planned one cycle ahead, so an accepted
beat does not wait inside the block and every latency stays fixed. The one
exception is a CLEAR that finds every park queue bound, which waits inside
the block as described below. A CLEAR publishes nothing, so no latency
changes. ``s_axis_tready`` is low in reset and during the walk. After the
walk it is low only in the cases below, each counted as shown.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - ``s_axis_tready`` is low
     - Counted in
   * - In the cycle after a REPLACE is handshaken, because the REPLACE
       takes two pipeline slots
     - ``CNT_STALL_REPLACE``
   * - In the cycle before a slot reserved for the engines. While any
       recentering, rebuild or far-pull engine wants a slot, one slot in
       16 is reserved for them. An idle cycle, with ``s_axis_tready``
       high and no beat offered, also goes to the engines and is not
       counted.
     - ``CNT_STALL_ENGINE``
   * - In the cycle before a replay slot. A park queue that replays
       alternates with new input, so this is at most every other cycle.
     - ``CNT_STALL_REPLAY``
   * - While a bound park queue has no room for the events of its book
       already in flight
     - ``CNT_STALL_PARK_FULL``
   * - From the cycle after a CLEAR is handshaken while all four park
       queues are bound, until a queue is free. The CLEAR itself is taken
       and waits inside the block, and engine and replay slots go on
       meanwhile. Beats of other types are taken as usual while every
       queue is bound.
     - ``CNT_STALL_CLEAR_WAIT``
   * - When a register read of ``DIR_ENTRY``, or the read of the old
       entry that a ``DIR_ENTRY`` write makes, has been refused the RAM
       for 16 cycles in a row by input traffic, or a read of
       ``BOOK_BASE`` for 14, so that the read cannot starve
     - Not counted

Each counter counts the cycles in which ``s_axis_tready`` is low for its
cause, whether or not a beat is offered. A cycle with several causes is
counted once, in the first row of the table that applies, and the second
slot of a replayed REPLACE counts as a replay.

With no engine at work and no queue bound, back-to-back REPLACEs are taken
one every two cycles and every other event is taken one per cycle. Output
backpressure, exceptions and the order table load do not lower
``s_axis_tready``.

Park queues
~~~~~~~~~~~

The block has four park queues of ``PARK_DEPTH`` events (512 at the
default size, 32 at the make pnr size and 8 at the formal size). A queue
is bound to one book while that book is recentered or cleared. A CLEAR
binds a free queue to its book when it is taken, and a recentering binds
one when it starts. The events of a bound book are held in its queue in
the order in which they were taken and are applied later in that same
order, so the outcome of every event is as if no event had been parked,
except that a parked event uses a base written while it waits, and sees
a stale command or a locate change that takes effect while it waits (see
`Concurrent requests`_).
The two halves of a REPLACE are never split. Once the recentering or the
clearing is done, the queue replays its events, alternating with new
input, and new events of its book join the back of the queue until it is
empty. Events of other books are not held.

Recentering
~~~~~~~~~~~

The block keeps the best price of each side in the inner two buckets of its
window. The first level of an empty side places the window at no cost, with
the best bid in bucket 2 or the best ask in bucket 1 (counting from 0 at
the low end), as far as the range allows. The block slides the window by
one bucket when the best price reaches bucket 0 or bucket 3, unless the
window already touches that end of the range, and it jumps the window when
the best price lies outside it, which happens when the side's window
empties while far levels remain or when an ADD lands outside the window on
the better side. A jump places the window around the best price as the
first level of an empty side does. At most two recenterings run at once,
and a recentering parks its book. An engine decides the move when it reads
the side, after it has parked the book. A trigger whose best price is back
in the inner buckets by then moves nothing and counts in neither
``CNT_SLIDE_DONE`` nor ``CNT_JUMP_DONE``, and a jump trigger can end as a
slide. The time from the trigger, 12 cycles after the handshake of the
event that needs the recentering, to the release of its book is limited as
below while no trigger waits for an engine (``CNT_TRIG_WAIT`` unchanged). A
third trigger waits for an engine, and its time then includes that wait.
While a recentering runs, the other books keep at least 0.9 slots per
cycle.

.. list-table::
   :header-rows: 1

   * - Recentering
     - Limit (cycles)
   * - One-bucket slide
     - 400
   * - Window jump, also with a second jump running
     - 1,200

The largest time seen for each kind is kept in a register (see
`Counters`_). A recentering never changes a published view. It moves
levels between the window and the far store, and when an evicted level
finds no free far slot, the level is lost and its book is marked STALE
with no exception queued, because no event caused it. Such a loss is
counted.

Exceptions
----------

Every tracked event is checked in the order below, and the first match
wins.

.. list-table::
   :header-rows: 1
   :widths: 5 22 8 65

   * - Order
     - Reason
     - Code
     - Condition
   * - 1
     - BAD_TYPE
     - 5
     - The type is not 1 to 7
   * - 2
     - UNKNOWN_ID
     - 1
     - CANCEL, EXECUTE, DELETE or REPLACE of an order that is not live
   * - 3
     - DUPLICATE_ADD
     - 2
     - ADD of an order that is live, on either side and at any price
   * - 4
     - QTY_MISMATCH
     - 6
     - ADD or REPLACE with ``qty`` 0, or CANCEL or EXECUTE with ``qty`` 0
       or above the order's remaining quantity
   * - 5
     - PRICE_RANGE
     - 4
     - ADD or REPLACE with a price outside the book's range (see `Price
       range`_)
   * - 6
     - TABLE_FULL
     - 3
     - ADD with no free entry among the order's eight candidate slots and
       no free stash entry

Each of these rejects the event, which leaves the book and its orders
unchanged. PRICE_RANGE is also a stale cause. A rejected REPLACE leaves
the order at its old price and quantity. The exception is queued, and the
event's type is counted as usual.

Two more reasons apply the event as far as it can go and are stale
causes.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Reason
     - Code
     - Condition and effect
   * - LEVEL_OVERFLOW
     - 7
     - An ADD or the second half of a REPLACE would take a level past its
       maximum. The order is stored and the level saturates.
   * - FAR_FULL
     - 8
     - An ADD or the second half of a REPLACE creates a level that lies
       outside its window, and the far store has no free candidate slot
       for it. The order is stored and the level is dropped, so the side
       shows no level at that price.

After a FAR_FULL the order is live. Later events on it and on its price
apply the level arithmetic to the level as it then stands, which is empty
until another ADD creates it again. FAR_FULL is raised only by the default
build. An untracked event raises no exception.

TABLE_FULL depends on the hash functions and on the background engine
that moves entries out of the stash, so a model that does not mirror them
cannot predict it. The target is that no ADD with a random order ID is
rejected as TABLE_FULL while fewer than 85% of the table's entries are
live. A reference model should report a TABLE_FULL below that load as an
error, and above it accept one and treat the ADD as rejected.

The candidate slots of an order depend on its locate and its order ID.
Orders of different books that share one order ID therefore spread over
different slots, and a feed may reuse order IDs in every book.

FAR_FULL depends on the far store's hash, which a model cannot mirror
either. It is possible only for a new level on a side that still holds
another level after the event's first half, and only while at least 16
levels are held in the whole block.

Exception queue
~~~~~~~~~~~~~~~

The queue holds 64 entries, each with the reason, locate, book, order ID
and ``seq`` of the event. You read it through the exception window (see
`Exception window`_). ``irq`` is high while the queue is not empty and its
enable bit is set.

Rejects are queued 6 cycles after their beat is handshaken, and
LEVEL_OVERFLOW and FAR_FULL 12 cycles after (13 for a REPLACE, whose
second half adds to the new level). Entries therefore leave in the order in
which they were queued, which can differ from the event order. When a
reject and an overflow or far-full entry are queued in the same cycle, the
later one goes first, because it belongs to the older event. When the
queue is full, new entries are dropped and counted in ``CNT_EXCQ_DROP``.
If one place is left and two entries arrive in one cycle, the overflow or
far-full entry is kept and the reject dropped. An event of a parked book
queues its exception when it is replayed.

Builds and sizes
----------------

The block ships as one default build, from which two features can each be
left out at compile time. ``FAR_LEVELS`` and ``TOPN_LEVELS`` are
parameters of the top module, and the size is chosen by a compile-time
define.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Build
     - ``FAR_LEVELS``
     - ``TOPN_LEVELS``
     - Differences at the ports
   * - Default
     - 1
     - 5
     - None
   * - No-far
     - 0
     - 5
     - Range fixed to the window, no recentering, no FAR_FULL and no late
       far pull
   * - Top of book
     - 1
     - 1
     - One level per update

.. list-table::
   :header-rows: 1

   * - Size
     - Books
     - ``WIN_TICKS``
     - Far store levels
     - Park queue depth
     - Order table entries
     - Stash
     - Directory locates
   * - Default
     - 512
     - 256
     - 16,384
     - 512
     - 65,536
     - 32
     - 65,536
   * - Layout (make pnr)
     - 16
     - 64
     - 1,024
     - 32
     - 1,024
     - 32
     - 256
   * - Formal
     - 4
     - 16
     - 64
     - 8
     - 16
     - 4
     - 64

A bucket is always a quarter of the window. The top-of-book build
publishes one level per update. Its ``nlevels`` is 0 or 1, levels 2 to 5
are always zero, and only a change of the best level publishes.

Registers
---------

The registers sit in a 16-bit byte address space on the AXI4-Lite slave.
Every register is 32 bits wide and word aligned, and the two low bits of
an address are ignored. The names below are those of the C register
header ``include/gob_regs.h`` without its ``GOB_`` prefix, and the header
also gives every field's shift and mask.

The slave serves one access at a time. The write address and write data
may arrive in either order or together, and ``s_axil_bvalid`` and
``s_axil_rvalid`` stay high until they are taken. Every response is OKAY
(0) except the cases below, which answer SLVERR (2):

* an address that no register occupies, including counter indices that
  are not listed (a read then returns 0),
* a write to a read-only register,
* a write with any byte strobe clear,
* a select value beyond the build's size, or a directory entry that names
  a book beyond it (see `Directory window`_ and `Book window`_),
* a directory entry that would give a book a second locate (see
  `Directory window`_).

A write that answers SLVERR changes nothing. A read of a write-only
register returns 0 with OKAY. ``s_axil_awprot`` and ``s_axil_arprot`` are
ignored. When a read and a write are both waiting, the slave takes them in
turn.

.. list-table::
   :header-rows: 1
   :widths: 9 17 7 12 55

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x0000
     - ``ID``
     - RO
     - 0x474F4245
     - Block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major version in [31:16], minor in [15:0]
   * - 0x0008
     - ``SCRATCH``
     - RW
     - 0
     - Free for software, no effect
   * - 0x000C
     - ``CTRL``
     - WO
     - 0
     - Commands, write 1 to act, read as 0. [0] ``CNT_CLEAR`` sets every
       counter, book counter, stale cause and ``RC_*_MAX`` to 0.
       [1] ``EXCQ_FLUSH`` empties the exception queue.
   * - 0x0010
     - ``STATUS``
     - RO
     - 0
     - [0] ``INIT_DONE``, the walk has ended. [1] ``EXCQ_NONEMPTY``.
       [2] ``EXCQ_FULL``.
   * - 0x0014
     - ``STASH_USED``
     - RO
     - 0
     - [5:0] order-table stash entries in use, 0 to 32. Entries of a
       cleared book's old epoch count until the sweeper frees them.
   * - 0x0020
     - ``IRQ_STATUS``
     - RO
     - 0
     - [0] ``EXCQ``, the exception queue is not empty
   * - 0x0024
     - ``IRQ_MASK``
     - RW
     - 0
     - [0] ``EXCQ``, 1 enables the interrupt. ``irq`` follows
       ``IRQ_STATUS & IRQ_MASK`` one cycle later.
   * - 0x0030
     - ``BUILD_BOOKS``
     - RO
     - size
     - Number of books
   * - 0x0034
     - ``BUILD_WIN_TICKS``
     - RO
     - size
     - Window width ``WIN_TICKS`` in ticks
   * - 0x0038
     - ``BUILD_LOCATES``
     - RO
     - size
     - Number of directory entries
   * - 0x003C
     - ``BUILD_ORDERS``
     - RO
     - size
     - Order-table entries, the stash not included
   * - 0x0040
     - ``DIR_SEL``
     - RW
     - 0
     - [15:0] ``LOCATE``, the locate that ``DIR_ENTRY`` reaches
   * - 0x0044
     - ``DIR_ENTRY``
     - RW
     - 0
     - Directory entry of the selected locate. [8:0] ``BOOK``,
       [31] ``VALID``. Bits outside ``BOOK`` and ``VALID`` are ignored on
       a write, and the ``BOOK`` field that an invalid entry reads back is
       free.
   * - 0x0050
     - ``BOOK_SEL``
     - RW
     - 0
     - [8:0] ``BOOK``, the book that the book window reaches
   * - 0x0054
     - ``BOOK_BASE``
     - RW
     - 0
     - Base price of the selected book in ticks, two's complement
   * - 0x0058
     - ``BOOK_STATE``
     - RO
     - 0
     - [1:0] ``STATE`` of the selected book (0 LIVE, 1 BUILDING,
       2 STALE), [4] ``REBUILD_STALE``, [11:8] ``EPOCH``
   * - 0x005C
     - ``BOOK_CMD``
     - WO
     - 0
     - [0] ``MARK_STALE``, write 1 to mark the selected book STALE
   * - 0x0060
     - ``BOOK_APPLIED``
     - RO
     - 0
     - Events of the selected book that were applied
   * - 0x0064
     - ``BOOK_REJECTED``
     - RO
     - 0
     - Events of the selected book that were rejected
   * - 0x0068
     - ``BOOK_UPDATES``
     - RO
     - 0
     - Side views of the selected book that were published
   * - 0x006C
     - ``BOOK_CAUSES``
     - RO
     - 0
     - Stale causes of the selected book, sticky (see `Book counters`_)
   * - 0x0080
     - ``EXCQ_COUNT``
     - RO
     - 0
     - [6:0] entries in the exception queue, 0 to 64
   * - 0x0084
     - ``EXCQ_POP``
     - WO
     - 0
     - [0] write 1 to remove the head entry
   * - 0x0088
     - ``EXCQ_REASON``
     - RO
     - 0
     - [3:0] reason code of the head entry
   * - 0x008C
     - ``EXCQ_LOCATE``
     - RO
     - 0
     - [15:0] locate of the head entry
   * - 0x0090
     - ``EXCQ_BOOK``
     - RO
     - 0
     - [8:0] book of the head entry
   * - 0x0094
     - ``EXCQ_ORDER_LO``
     - RO
     - 0
     - Order ID of the head entry, bits [31:0]
   * - 0x0098
     - ``EXCQ_ORDER_HI``
     - RO
     - 0
     - Order ID of the head entry, bits [63:32]
   * - 0x009C
     - ``EXCQ_SEQ``
     - RO
     - 0
     - ``seq`` of the head entry
   * - 0x00A0
     - ``RC_SLIDE_MAX``
     - RO
     - 0
     - [15:0] longest slide, in cycles from its trigger to its release
   * - 0x00A4
     - ``RC_JUMP_MAX``
     - RO
     - 0
     - [15:0] longest jump, in cycles from its trigger to its release
   * - 0x0100 + 8 i
     - ``CNT_LO(i)``
     - RO
     - 0
     - Counter ``i``, bits [31:0]. Reading it latches bits [63:32].
   * - 0x0104 + 8 i
     - ``CNT_HI(i)``
     - RO
     - 0
     - Counter ``i``, bits [63:32] as latched by the last ``CNT_LO`` read

The ``BUILD_*`` registers read the size of the build, for example 512,
256, 65,536 and 65,536 at the default size. A book field is 9 bits wide at
every size, and only its low bits are used at the smaller ones.

Accesses that reach a RAM wait until the walk has ended. They are the
reads and writes of ``DIR_ENTRY`` and ``BOOK_BASE``, the reads of the
exception queue head registers and of ``BOOK_APPLIED``, ``BOOK_REJECTED``,
``BOOK_UPDATES`` and ``BOOK_CAUSES``, and a ``CTRL`` write with
``CNT_CLEAR`` set. Every other register answers at once, also during the
walk.

Counters
~~~~~~~~

Every counter is 64 bits wide and counts up from 0 after reset or after a
``CNT_CLEAR``. It does not wrap within the life of a part.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Index
     - Name
     - Counts
   * - 0
     - ``CNT_ACC_OTHER``
     - Accepted beats with a type other than 1 to 7
   * - 1 to 7
     - ``CNT_ACC_ADD`` to ``CNT_ACC_LIVE``
     - Accepted beats of type 1 (ADD) to 7 (LIVE), indexed by type
   * - 8
     - ``CNT_UNTRACKED``
     - Accepted beats with an untracked locate
   * - 9
     - ``CNT_SEQ_GAP``
     - Accepted beats whose ``seq`` was a gap
   * - 10
     - ``CNT_STALL_REPLACE``
     - Cycles with ``s_axis_tready`` low because of a REPLACE
   * - 11
     - ``CNT_STALL_ENGINE``
     - Cycles with ``s_axis_tready`` low for an engine slot
   * - 12
     - ``CNT_STALL_REPLAY``
     - Cycles with ``s_axis_tready`` low for a replay slot
   * - 13
     - ``CNT_STALL_PARK_FULL``
     - Cycles with ``s_axis_tready`` low for a full park queue
   * - 14
     - ``CNT_UPD_SENT``
     - Update beats taken on ``m_axis``
   * - 15
     - ``CNT_UPD_DIRECT``
     - Update beats that took the direct path
   * - 16
     - ``CNT_UPD_CONFLATED``
     - View changes that replaced a view of the same side not yet sent,
       once for each event or pull merge, a change merged into an update
       that has left the conflation queue included
   * - 17
     - ``CNT_KICK``
     - Displacements made by the order table's background engine
   * - 18
     - ``CNT_EXCQ_DROP``
     - Exception entries dropped because the queue was full
   * - 19
     - ``CNT_STALL_CLEAR_WAIT``
     - Cycles with ``s_axis_tready`` low for a CLEAR that waits for a free
       park queue
   * - 20
     - ``CNT_TRIG_WAIT``
     - Cycles in which a recentering trigger waits for an engine or a park
       queue
   * - 21
     - ``CNT_PULL_LATE``
     - Events that held the view of one or both sides for a late far
       pull, one for each event
   * - 22
     - ``CNT_SLIDE_DONE``
     - Slides completed
   * - 23
     - ``CNT_JUMP_DONE``
     - Jumps completed
   * - 24
     - ``CNT_FAR_FULL_ENGINE``
     - Levels that a recentering engine dropped because the far store had
       no free slot
   * - 32 + r
     - ``CNT_EXC(r)``
     - Exceptions of reason ``r`` (1 to 8), including those dropped from
       the queue

Every accepted beat is counted once by type, whether or not its locate is
tracked, and a REPLACE counts once although it takes two slots. A beat
that waits in a park queue and is replayed is not counted again, and
neither is its gap. Once every offered update has been taken,
``CNT_UPD_SENT`` equals the ``msg_seq`` of the next update, modulo 2**32.
``CNT_EXC(7)`` and ``CNT_EXC(8)`` count LEVEL_OVERFLOW and FAR_FULL, which
apply the event as far as it goes and mark the book stale. A dropped
engine eviction has no event, so it is counted in ``CNT_FAR_FULL_ENGINE``
and queues no exception. Indices 25 to 32 and above 40 hold no counter.

Book counters
~~~~~~~~~~~~~

Every book has three 32-bit counters and a set of stale causes, which
you read through the book window. The counters wrap at 2**32. A tracked
event is counted in ``BOOK_APPLIED`` when it is applied and in
``BOOK_REJECTED`` when an exception of reasons 1 to 6 rejects it, so
each event counts once in one of them. CLEAR and LIVE count as applied,
and so do events that raise LEVEL_OVERFLOW or FAR_FULL. A REPLACE counts
once. ``BOOK_UPDATES`` counts the side views that the book publishes, two
for an event that publishes both sides. It counts them before
conflation, so it can exceed the updates that leave the block for that
book. A view held for a late far pull is counted only when it is
published.

``BOOK_CAUSES`` holds one bit for each cause that has occurred on the
book since reset or the last ``CNT_CLEAR``, also while the book was STALE
or its rebuild's stale flag was set.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Cause
   * - 0
     - ``PRICE_RANGE``
     - An event of the book was rejected with PRICE_RANGE
   * - 1
     - ``LEVEL_OVERFLOW``
     - A level of the book saturated
   * - 2
     - ``FAR_FULL``
     - An event found no free far slot for its level
   * - 3
     - ``COMMAND``
     - A write of 1 to ``BOOK_CMD``
   * - 4
     - ``ENGINE``
     - A recentering engine dropped a level of the book
   * - 5
     - ``LOCATE``
     - The book was mapped to a locate other than its last one

An event is counted in the book counters 13 cycles after it is taken (14
for the update of a REPLACE), and its causes are recorded 12 cycles after
it is taken (13 for a REPLACE), or that much after its replay when it
waited in a park queue. A CLEAR is counted one cycle after it is
applied (see `Rebuild`_), not when it is taken. A read of a book counter
waits until the walk has ended and returns the count of one cycle between
its address handshake and ``s_axil_rvalid``.

``CNT_CLEAR`` clears the book counters of every book at once. The block
then rewrites every book's counters in the background, using cycles in
which no counted slot passes, which takes at least ``BUILD_BOOKS``
cycles. A second ``CTRL`` write with ``CNT_CLEAR`` set waits for its
write response until that rewrite has ended, and a heavy input load
delays it.

Directory window
~~~~~~~~~~~~~~~~

The directory maps each locate to a book. To map locate ``L`` to book
``B``, write ``L`` to ``DIR_SEL`` and then ``VALID | B`` to ``DIR_ENTRY``.
To unmap it, write 0 to ``DIR_ENTRY``. To read the entry back, write
``DIR_SEL`` and read ``DIR_ENTRY``. ``DIR_SEL`` keeps its value, so you
can read or write the same entry again without selecting it.

A book has at most one mapped locate, because the order table hashes each
order with the locate of its event. The block remembers, for every book,
the locate it was last mapped to and whether that mapping still stands. A
write of ``VALID | B`` to the entry of locate ``L`` has the outcome below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Book ``B`` before the write
     - Outcome
   * - Mapped to ``L`` already
     - OKAY, nothing changes
   * - Mapped to another locate
     - SLVERR, nothing changes
   * - Never mapped since reset, or last mapped to ``L``
     - OKAY, ``L`` maps to ``B``
   * - Unmapped, and last mapped to another locate
     - OKAY, ``L`` maps to ``B`` and ``B`` is marked STALE

The stale mark is needed because the live orders of ``B`` were hashed
under its old locate. Such a book becomes LIVE again only through a CLEAR
and rebuild, and during a rebuild the mark sets the rebuild's stale flag
instead. The mark is recorded in ``BOOK_CAUSES`` as ``LOCATE``.

A book is unmapped when its locate's entry is written invalid or is
written to map that locate to another book. Either frees the book for a
new locate. For example, to move book 3 from locate 100 to locate 200,
write 0 to the entry of locate 100 and then ``VALID | 3`` to the entry of
locate 200. Book 3 is then STALE until its next rebuild.

A directory write and events of the same book in flight meet as follows.
The stale mark, when there is one, takes effect before the new entry is
written. An event resolves its locate in the cycle after it is taken, so
events resolved before the write keep the old mapping and every event
that resolves through the new mapping finds the book already STALE (or
its rebuild flag set). Events of the old mapping that are still in flight
complete under the book's earlier state, and the mark publishes nothing
by itself.

A write of ``DIR_SEL`` at or beyond ``BUILD_LOCATES``, or a write of a valid
entry whose book is at or beyond ``BUILD_BOOKS``, answers SLVERR and changes
nothing. A directory write reads the old entry first and takes effect
before its write response. That read and a register read share the RAM
with input traffic and complete under full input load. The RAM is taken
for either after 16 refused cycles, and the read is granted at most 18
cycles after its first refusal, or one cycle more when a REPLACE was just
taken (see `Input flow control`_). A write of the entry of a locate whose
CLEAR waits for a park queue waits for that CLEAR (see `Concurrent
requests`_).

Book window
~~~~~~~~~~~

Write the book number to ``BOOK_SEL`` first. ``BOOK_BASE`` then reads or
writes that book's base, ``BOOK_STATE`` reads its state and epoch, and a
write of 1 to ``BOOK_CMD`` marks it STALE. A mark publishes nothing by
itself, and the book's next update carries the new state. A mark of a
BUILDING book sets its rebuild's stale flag, which ``BOOK_STATE`` shows as
``REBUILD_STALE``, and the book stays BUILDING until its LIVE, which then
ends in STALE. ``REBUILD_STALE`` reads 0 in every other state. A write of
``BOOK_SEL`` at or beyond ``BUILD_BOOKS`` answers SLVERR and leaves the
selection as it was. A write of 0 to ``BOOK_CMD`` does nothing.

Set a base before the first event of the book, or later only while the
book is empty and quiet (see `Concurrent requests`_).

A ``BOOK_BASE`` read shares the base RAM with input traffic and completes
under full input load. One input beat is held back after 13 refused cycles,
and the read is granted at most 18 cycles after its first refusal.

Exception window
~~~~~~~~~~~~~~~~

The head registers show the oldest entry of the queue and read 0 while it
is empty. To drain the queue, repeat these steps while ``EXCQ_COUNT`` is
not 0:

#. Read ``EXCQ_REASON``, ``EXCQ_LOCATE``, ``EXCQ_BOOK``,
   ``EXCQ_ORDER_LO``, ``EXCQ_ORDER_HI`` and ``EXCQ_SEQ``.
#. Write 1 to ``EXCQ_POP``.

A read of a head register after the write response of a pop shows the new
head. A pop of an empty queue changes nothing. The interrupt follows the
queue, so it falls by itself when the last entry is popped.

Reading a counter
~~~~~~~~~~~~~~~~~

Read ``CNT_LO(i)`` and then ``CNT_HI(i)``, with no other counter read in
between. The two halves then come from one cycle. A read of ``CNT_HI(i)``
returns the high half latched by the last ``CNT_LO`` read if that read was
of counter ``i``, and the live high half otherwise.

``RC_SLIDE_MAX`` and ``RC_JUMP_MAX`` hold the longest slide and jump since
reset or the last ``CNT_CLEAR``, counted from the cycle in which the
trigger entered the trigger queue to the engine's release of the book,
and stop at 65,535.

Concurrent requests
-------------------

Where two requests meet on one address or resource, the outcome below
holds, or the order is stated to be free. An event is "taken" in the cycle
in which its beat is handshaken on ``s_axis``.

Back-to-back events on one order or one level
   Events are applied strictly one at a time in the order they were
   taken, with no stall, whatever the distance between them. A CANCEL
   taken in the cycle after the ADD of its order finds the order. A DELETE
   that empties the best level, followed in the next cycle by an ADD at
   that price, publishes the emptied view and then the refilled one. The
   two halves of a REPLACE behave as two such events.

Directory write while events of the locate are in flight
   The entry is read once for each event, in the cycle after it is taken.
   Events taken before the write's address and data handshakes use the old
   entry, and events taken after ``s_axil_bvalid`` rises use the new one.
   Between those points the order is free, but each event uses one entry
   whole. A CLEAR that waits for a park queue, as described below, reads
   the entry when its wait ends, so a write of the entry of its locate
   takes effect after that. The write's response, and every register
   access behind it, is delayed by as long. Writes of other entries are
   not delayed.

Directory write that gives a book a second locate
   The write answers SLVERR and changes nothing, whatever events are in
   flight. A write that maps a book to a new locate marks the book STALE in
   one cycle between the write handshake and ``s_axil_bvalid``, as the
   stale command does.

Base write while the book holds orders or events are in flight
   You must write a base only while the book holds no live order and no
   event of its locates has been taken in the last 16 cycles. Otherwise
   the stored orders and levels no longer match the base and the outcome
   is undefined. Events taken after ``s_axil_bvalid`` use the new base.
   An event that waits in a park queue while the base is written uses the
   new base.

Stale command while events of the book are in flight
   The mark takes effect in one cycle between the write handshake and
   ``s_axil_bvalid``. Every update carries the state as of the event that
   caused it, which is read 12 cycles after the event was taken (13 for a
   REPLACE), or as long after its replay for a parked event. Events taken
   after ``s_axil_bvalid`` carry STALE, and events whose state is read
   before the write handshake carry the old state. Between those points
   the order is free. An update already waiting on the conflation path
   keeps the state it was formed with until a later event of its side
   replaces it.

Stale command or locate change during a rebuild
   A mark that takes effect while the book is BUILDING sets its stale
   flag, so the LIVE ends in STALE. A mark that takes effect after the
   LIVE has read the flag marks the LIVE book STALE and publishes nothing.
   Which one applies is free within the window given above.

Stale command meeting a CLEAR
   A CLEAR reads the book state in the cycle in which it is applied (see
   `Rebuild`_). A mark that takes effect before that cycle is forgotten by
   the CLEAR, and one that takes effect in that cycle or later sets the
   stale flag. The order between them is free until an event taken after
   the CLEAR has queued an exception or otherwise shown that it was
   applied.

Stale command meeting a PRICE_RANGE on the same book
   The book becomes STALE once. If the PRICE_RANGE is applied first, it
   publishes both sides with state STALE. If the mark is first, the
   PRICE_RANGE finds the book already STALE and publishes nothing. Which
   comes first is free within the window given above.

A change meeting the pop of its book
   When the output takes a book from the conflation queue in the same
   cycle as an event changes that book, the change counts as after the
   pop. A change to a side that the pop takes is merged into its update,
   which then carries the new view. A change to the other side queues the
   book again. No change is lost and no side is sent twice.

Events of a book being recentered or rebuilt
   Events are applied in the order in which they were taken, whether they
   were parked or not, so an event taken before a CLEAR is applied to the
   old book and one taken after it to the rebuilt book. Parking changes
   only when an update leaves and when an exception is queued, apart from
   the base write and the stale mark given above.

CLEAR meeting busy park queues
   A CLEAR that finds every queue bound is taken and waits inside the
   block, with ``s_axis_tready`` low from the next cycle until a queue is
   free. It then enters the pipeline in the first slot that no engine or
   replay takes, and ``s_axis_tready`` rises two cycles later unless
   another cause holds it. No CLEAR is lost and none is overtaken by the
   snapshot behind it, also for five or more CLEARs on consecutive beats.
   Beats other than a CLEAR are never held because no queue is free. The
   waiting CLEAR uses the directory entry that stood when it was taken.

CLEAR beyond the epoch limit
   The CLEAR is applied after the sweeper's pass boundary, and the later
   events of its book wait in the book's queue until then and are applied
   after it in order (see `Rebuild`_). Events of other books are taken and
   published as usual.

Gap meeting the acceptance of a flagged update
   A gap found from the cycle in which a flagged update is formatted to
   the cycle in which it is taken, both included, keeps the side's flag
   set, and the next update of the side carries it (see `Sequence
   gaps`_).

Two exceptions in one cycle
   See `Exception queue`_. The overflow or far-full entry is queued first.

Exception pop meeting a new entry
   A pop removes the head entry only. An entry queued in the same cycle
   joins the back of the queue, and if the queue was empty it becomes the
   head.

Flush meeting a new entry
   ``EXCQ_FLUSH`` empties the queue in one cycle between the write
   handshake and ``s_axil_bvalid``. An entry queued in that same cycle is
   kept and becomes the head.

Counters read while counting
   An event is counted in the global counters no later than 13 cycles
   after it is taken, and in the book counters no later than 14 (a CLEAR
   one cycle after it is applied, a held view when it is published), and
   an update in the cycle after its beat is taken. A ``CNT_LO`` read
   returns the count of one cycle between its address handshake and
   ``s_axil_rvalid``, so it includes every event taken at least 13 cycles
   before the address handshake and none taken after ``s_axil_rvalid``.

Counter clear meeting an increment
   ``CNT_CLEAR`` acts in one cycle between the write handshake and
   ``s_axil_bvalid``. The clear wins, so an increment in that same cycle
   is lost.

A read and a write pending together
   The slave takes them one at a time, in turn when both wait. If the
   order matters, wait for the first response before you issue the second
   access.

