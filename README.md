# Gairdner-OBE

Gairdner-OBE is a multi-instrument limit order book engine in SystemVerilog for ASAP7 at 425 MHz.
It takes one normalized add, cancel, execute, delete or replace event per clock on a 256-bit
AXI4-Stream, keeps up to 512 books in on-chip RAM, and publishes a 512-bit update with the top five
price levels of a book side whenever that view changes. Nothing in the block sorts: best prices come
from priority encoders over occupancy bitmaps and deeper levels from a cache kept in price order.

```
              s_axis 256-bit                                              m_axis 512-bit
                   |                                                            ^
            +------v------+   +-----------+   +-----------+   +----------+  +---+--------+
            | gob_ingress |-->| gob_hazard|-->| gob_ordtab|-->| gob_level|->|  gob_side  |
            | decode,     |   | issue,    |   | cuckoo    |   | level    |  | bitmap and |
            | directory,  |   | slot pipe,|   | order     |   | store    |  | top-N      |
            | gap, price  |   | forwarding|   | table     |   | RMW      |  | cache      |
            +------^------+   +-----------+   +-----------+   +----------+  +---+--------+
                   |                                                            |
            +------+------+   +-----------+                               +-----v--------+
 AXI4-Lite->|   gob_csr   |-->| gob_snap  |                               | gob_conflate |
   irq   <--| registers,  |   | book      |                               | dirty FIFO,  |
            | counters,   |   | states    |                               | publish store|
            | exceptions  |   +-----------+                               +--------------+
            +-------------+
```

## Features

This list claims only what the tests in this repository show. The known-issues list in
`doc/known_issues.rst` names what is missing or failing.

- One event per clock on a 256-bit AXI4-Stream: ADD, CANCEL, EXECUTE, DELETE and REPLACE, with
  REPLACE taking two pipeline slots and `s_axis_tready` planned a cycle ahead, so an accepted beat
  never waits.
- A 65,536-entry locate directory, programmed over AXI4-Lite, with untracked locates dropped and
  counted, and sequence gaps counted and flagged in the book's next update.
- A 65,536-order table: four cuckoo-hashed banks of two-entry buckets, a 32-entry stash and a
  background displacement engine with up to four entries in motion and eight kicks at most.
- Per-side level stores of 256 ticks a book with a forwarded read-modify-write, two-level occupancy
  bitmaps and a top-N cache of eight levels, five published, refilled from the level store.
- Conflated top-five updates on a 512-bit AXI4-Stream, one update per cycle, with output
  backpressure never reaching the input.
- Exceptions (UNKNOWN_ID, DUPLICATE_ADD, TABLE_FULL, PRICE_RANGE, BAD_TYPE, QTY_MISMATCH,
  LEVEL_OVERFLOW) in a 64-entry queue with an interrupt, PRICE_RANGE and LEVEL_OVERFLOW marking the
  book STALE, and 64-bit global counters.
- Builds: the default (512 books), top of book (`TOPN_LEVELS = 1`) and the make pnr size set
  (`GOB_SIZE_PNR`: 16 books, 64-tick window, 1,024-entry order table).

This release keeps each side's window fixed at the book's base, so a price outside the 256-tick
window is rejected as PRICE_RANGE. The far store, recentering, park queues and the CLEAR and LIVE
rebuild are not built yet.

## Using it

- `make lint` runs Verilator `-Wall` and slang on every shipped build.
- `make test` runs every unit and top-level test in the simulator and ends with `N passed, N failed`.
- `make elab` reads the whole design with synthesis lint and refuses latches, combinational loops,
  undriven and multiply driven nets.
- `make synth` synthesizes every shipped build for ASAP7 and `make formal` runs the proofs. Neither
  is part of CI. `make pnr` is not built yet.

The test command is `make test`. The commands behind the simulator and synthesis steps are in
`tools/`, with their versions in `tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, formats, registers and every rule seen at them.
- `doc/design.rst`: units, pipeline, RAMs and builds.
- `doc/verification.rst`: the reference model, the testbench and the test plan.
- `doc/design_review.rst`: the review record of the plan and the test covering each finding.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.
- `include/gob_regs.h`: the register header for software.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, handshake to update beat, single-slot event | at most 16, fixed | 14 | `make test` (latency) |
| Latency, REPLACE | at most 16, fixed | 15 | `make test` (latency) |
| Throughput over 200,000 events of the stated mix at 75% load, random backpressure | 0.97 slots per cycle | 1.00 | `make test` (throughput) |
| First TABLE_FULL when filling at one ADD per cycle (three seeds) | none below 85% load | 87.6%, 87.5%, 88.5% | `make test` (fill) |
| Publication bound once the output is ready | stated | 2 x books + 6 beats (1,030) by construction, checked | `make test` (conflate unit tests) |

Synthesis of the full-size default build for ASAP7 at the slow corner (`make synth-default`):

| Figure | Target | Measured |
| --- | --- | --- |
| Worst setup slack at 2,350 ps, synthesis's layout estimate | 0 ps or more | +2.5 ps |
| Worst setup slack, ideal-clock timing of the netlist before any repair | | -322 ps |
| Standard cells | | 441,484 |
| Area, of which macros | | 919,858 um2, 857,486 um2 |
| 128x64 register-file macros | | 3,116 (level store 1,536, order table 1,280) |

The reduced builds, by the same estimate: top of book (`make synth-tob`) -1.5 ps with 430,502
cells, and the make pnr size set (`make synth-pnr`) +1.4 ps with 230,320 cells and 120 macros.
The two slack figures differ because the ideal-clock timing counts wires by fan-out and buffers
nothing. No layout has been run, so neither figure is signed off.

`make formal` runs three SymbiYosys proofs at the formal size, all passing: the pipelined level
update with forwarding against a one-event-at-a-time model (full proof), the bitmap row search
(full proof) and conflation order and loss (bounded, depths 9 and 23). `dv/formal/README.rst` gives
each proof's engine, depth and run time.
