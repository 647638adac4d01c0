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
            | decode,     |   | issue,    |   | cuckoo    |   | level    |  | bitmaps,   |
            | directory,  |   | park      |   | order     |   | store    |  | windows,   |
            | gap, price  |   | queues    |   | table     |   | RMW      |  | top-N cache|
            +------^------+   +-----^-----+   +-----------+   +----^-----+  +---+----^---+
                   |                | engine slots                 |            |    |
            +------+------+   +-----+-----+   +--------------+     |      +-----v----+---+
 AXI4-Lite->|   gob_csr   |-->| gob_snap  |   | gob_recenter |-----+------| gob_conflate |
   irq   <--| registers,  |   | states,   |   | two engines, |<-----------| dirty FIFO,  |
            | counters,   |   | CLEAR and |   | far pulls    |   triggers | publish store|
            | exceptions  |   | rebuild   |   +------+-------+            +--------------+
            +-------------+   +-----------+          |
                                              +------v-------+
                                              |   gob_far    |
                                              | far store,   |
                                              | bucket counts|
                                              +--------------+
```

## Features

This list claims only what the tests in this repository show. The known-issues list in
`doc/known_issues.rst` names every test that fails and every target that is missed.

- One event per clock on a 256-bit AXI4-Stream: ADD, CANCEL, EXECUTE, DELETE, REPLACE, CLEAR and
  LIVE, with REPLACE taking two pipeline slots and `s_axis_tready` planned a cycle ahead, so an
  accepted beat never waits.
- A 65,536-entry locate directory with one locate per book, untracked locates dropped and counted,
  and sequence gaps flagged on every book side.
- A 65,536-order table: four cuckoo-hashed banks of two-entry buckets over the locate and order ID,
  a 32-entry stash, a displacement engine with up to four entries in motion, and a sweeper that
  frees the entries of cleared books.
- Per book side, a 16,384-tick price range with a 256-tick window in the level store and the levels
  outside it in a 16,384-entry far store. The window is placed by the first ADD of an empty side
  and moved by two recentering engines (one-bucket slides and jumps) in engine slots, while the
  events of the book wait in one of four park queues and are replayed in order.
- A top-N cache of eight levels per side, five published, holding the best levels wherever they
  live. Each slot reads one refill row chosen by the levels past the cache tail, keeps the refill
  rows of the five slots ahead of it patched by later level writes, applies its own operation to
  the filled cache of the slot right ahead, and searches the held rows from that cache's tail and
  fills the cache at S12. Far levels above the window that the cache does not hold keep reserved
  places in it, so the cache always holds the best window levels that fit behind them. Only a view
  whose first missing level is a far level waits, for a far pull, and a merge that would publish
  such a view short holds it again for the next pull. A recentering fills each moved side's cache
  from its new window before it releases the book, and a far pull of a parked book is set aside
  and scanned again after the release. An ADD is classified for the refill from the bitmap and
  the cached levels of the row searched. The refill is not complete, because the refill row of a
  slot is predicted from the older slots in flight, and six cases of that prediction stay open
  (known-issues list).
- CLEAR and LIVE rebuilds with per-book epochs: a CLEAR is applied once the earlier events of its
  book have left the pipeline, the views of the book held for far pulls are published and the
  epoch limit allows it. It then sets the book BUILDING, advances its epoch and empties it in
  engine slots, and LIVE publishes the built book, or marks it STALE if a snapshot order was lost.
- Conflated top-five updates on a 512-bit AXI4-Stream, one update per cycle, with output
  backpressure never reaching the input.
- Exceptions in a 64-entry queue with an interrupt, per-book counters, and 64-bit global counters
  that include every stall cause, slides and jumps and their longest durations.
- Builds: the default (512 books with the far store), no-far (`FAR_LEVELS = 0`, windows fixed at
  each book's base), top of book (`TOPN_LEVELS = 1`) and the make pnr size set (`GOB_SIZE_PNR`:
  16 books, 64-tick window, 1,024-entry order table).

## Using it

- `make lint` runs Verilator `-Wall` and slang on every shipped build.
- `make test` runs every unit and top-level test in the simulator, compiling each test bench once
  per build and option set (a test with a random initial state compiles on its own), and ends
  with `N passed, N failed`.
- `make elab` reads the whole design with synthesis lint and refuses latches, combinational loops,
  undriven and multiply driven nets.
- `make synth` synthesizes every shipped build for ASAP7.
- `make formal` runs the tasks of six SymbiYosys proofs at the formal size in parallel, each
  within a time budget after which it fails, and `make formal FORMAL_SET=ci` runs the shorter CI
  set (`dv/formal/README.rst`).
- `make coverage` runs every test of both lists in Verilator, with each testbench built once per
  size and build and the test plan's cover points bound in. It fails unless every test passes,
  lines and branches of the RTL each reach 90%, every exclusion removes a point and every cover
  point is hit (verification guide, section Coverage). `make coverage-ci` does the same on the
  31 tests of `dv/cover/ci_tests.list`, picked from the top-level tests of three builds so that
  they reach every point that all of those tests reach.
- `make mutants` applies each of 30 deliberate one-line faults to a copy of the RTL and runs the
  fastest test that kills it, or an equivalence proof for a fault that is equivalent.
- `make pnr` synthesizes each unit at the make pnr size alone, lays it out with the open flow at
  2,350 ps, times setup and hold at the slow and fast corners, proves each routed netlist equal
  to its RTL, and runs one top-level test on the synthesized netlist from unknown values
  (`pnr/README.rst`). `PNR_JOBS` lays out that many units side by side.

The test command is `make test`. The commands behind the simulator and synthesis steps are in
`tools/`, with their versions in `tools/README.rst`.

### Continuous integration

`.ci/run` installs the system packages it needs, checks that every tool is present and runs
`make lint`, `make elab`, `make test`, `make coverage-ci`, `make formal FORMAL_SET=ci` and
`make mutants`. The proofs run beside the test and coverage stages, which then leave one core
free for them. The script prints the wall and processor time of every stage and ends with
`N passed, N failed`, counting each lint and elab line, each test, the coverage target, each
proof task and the mutant run. Any failure, a missing tool or a missing result line makes it exit
with a non-zero status.

CI runs less than the full targets in two stages:

| Stage | CI runs | Only the full target runs |
| --- | --- | --- |
| Coverage | `make coverage-ci`: the 31 tests of `dv/cover/ci_tests.list`, from the top-level tests of the default testbench at the default, make pnr and formal sizes, in 3 builds | `make coverage`: every test of both lists, with the unit tests and the no-far, top-of-book and proof-checker builds |
| Formal | `make formal FORMAL_SET=ci`, the CI set of 12 proof tasks, some at lower depths | `make formal`, the full set of 30 tasks (`dv/formal/README.rst`) |

The whole `make coverage` has not been completed on this release. It was run in parts on
b32de91 on a shared machine, where 330 of its tests ran and 35 tests in 31 builds (the side,
snapshot, RAM and some reduced-size unit builds, proof-checker builds and 4 top-level tests) did
not. Over the 328 tests that passed it reached 100.0% of lines, 99.2% of branches and 30 of 30
cover points, and the two that failed are in the known-issues list (verification guide, section
Coverage). The full `make formal` was run on a clean clone of ffd7391 with `FORMAL_JOBS=4`, beside a
layout run, where its 28 tasks passed in 46.6 minutes of wall time and 114.5 minutes of
processor time.

`bash .ci/run` on a clean clone of a84c7db with an empty `HOME`, on 8 cores that no other heavy
job shared, passed with `625 passed, 0 failed` in 23.2 minutes of wall time and 150.3 minutes of
processor time, within the aims of 30 and 180 minutes. The commits after a84c7db change documents
only.

| Stage | Result | Wall | Processor |
| --- | --- | --- | --- |
| `make lint` | 9 of 9 | 41 s | 0.7 min |
| `make elab` | pass | 2 s | 0 min |
| `make test` | 570 passed, 2 known failing | 888 s | 107.6 min |
| `make coverage-ci` | 31 passed, 98.2% of lines, 96.2% of branches, 30 of 30 cover points | 328 s | 34.9 min |
| `make mutants` | 27 killed, 3 proved equivalent, none waived or surviving | 135 s | 7.0 min |
| `make formal FORMAL_SET=ci` | 12 of 12 tasks, beside the test and coverage stages | 268 s | 11.1 min |

## Release

The `VERSION` register reads 1.0 (0x00010000), but release 1.0 has not been reached. The refill
is not complete (the refill row of a slot is predicted from the older slots in flight, and
`side_above_orders_s79` fails on one of the six open cases), no build meets 2,350 ps in
synthesis, only the control unit passes after layout on the port budgets, the side stage's
routed netlist is not proved equal to its RTL, and the whole `make coverage` has not been
completed. The known-issues list gives each of them. The table gives what was run on the last
commits.

| Check | Make target | Commit | Result |
| --- | --- | --- | --- |
| Lint | `make lint` | a84c7db | 9 of 9 |
| Synthesis lint | `make elab` | a84c7db | pass |
| Tests | `make test` | a84c7db | 570 passed, 2 known failing |
| Coverage, CI part | `make coverage-ci` | a84c7db | 31 passed, 98.2% of lines, 96.2% of branches, 30 of 30 cover points |
| Coverage, whole | `make coverage` | b32de91 | not completed, 330 of 365 tests run |
| Proofs, CI set | `make formal FORMAL_SET=ci` | a84c7db | 12 of 12 tasks |
| Proofs, full set | `make formal` | ffd7391 | 28 of the 28 tasks it had then, and the 2 tasks added since not run in a full set |
| Mutants | `make mutants` | a84c7db | 27 killed, 3 proved equivalent |
| Layout | `make pnr` | e986706, 774c415, 35cb263, 7f3581d | 10 of 10 units on the generated port budgets, each on the release RTL of its unit: the control unit passes, nine miss setup by 111.1 to 1,946.0 ps at WC, and the side stage's proof is open at its budget |
| Gate-level run | `make gate` | 7f3581d | pass, control outputs known from the second reset edge |
| Synthesis | `make synth` | 7f3581d | no build meets 2,350 ps |

## Documents

- `doc/interface.rst`: ports, formats, registers and every rule seen at them.
- `doc/design.rst`: units, pipeline, RAMs and builds.
- `doc/verification.rst`: the reference model, the testbench and the test plan.
- `doc/design_review.rst`: the review record of the plan and the test covering each finding.
- `doc/known_issues.rst`: failing tests, missed targets and weaknesses.
- `dv/formal/README.rst`: the proofs, their depths and run times.
- `include/gob_regs.h`: the register header for software.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, handshake to update beat, single-slot event | at most 16, fixed | 14 | `make test` (latency) |
| Latency, REPLACE | at most 16, fixed | 15 | `make test` (latency) |
| Throughput over 200,000 events of the stated mix at 75% load, random backpressure | 0.97 slots per cycle | 1.00 | `make test` (throughput) |
| The same with every price inside its window, no recentering | 0.97 slots per cycle | 1.00 | `make test` (throughput_inside) |
| First TABLE_FULL when filling at one ADD per cycle (three seeds) | none below 85% load | 88.5%, 88.7%, 88.8% | `make test` (fill) |
| One-bucket slide, trigger to release, half or all of the other books' slots on far levels | 400 cycles | 148 to 178 | `make test` (rc_slide_*) |
| Window jump, trigger to release | 1,200 cycles | 303 to 402 | `make test` (rc_jump_*) |
| Two slides at once with the release fill, longest | 400 cycles | 242 and 248 (117 at the make pnr size) | `make test` (rc_two_slides_fill_*) |
| Two jumps at once with the release fill, longest | 1,200 cycles | 212 and 216 (188 at the make pnr size) | `make test` (rc_two_jumps_fill_*) |
| Two sparse slides at once whose fill reads add slots | 400 cycles | 332 and 347 | `make test` (recenter_default) |
| Two jumps at once, longest | 1,200 cycles | 516 and 609 (213 at the make pnr size) | `make test` (rc_two_jumps_*) |
| Slide or jump behind queued and held far pulls of other books | 400 and 1,200 cycles | slides 77 to 149, jumps 133 to 356 | `make test` (rc_pull_queue_*) |
| Other books' slots per cycle during a recentering, over the cycles that the recentered books' own beats leave | 0.9 | 0.927 to 0.977 | `make test` (rc_*) |
| Line points of the RTL, CI set of 31 tests | 90% | 98.2% | `make coverage-ci` on a84c7db |
| Branch points of the RTL, CI set of 31 tests | 90% | 96.2% | `make coverage-ci` on a84c7db |
| Cover points hit, CI set | all 30 | 30 | `make coverage-ci` |
| Publication bound once the output is ready | stated | 2 x books + 6 beats (1,030) by construction, checked | `make test` (conflate unit tests) |

The `make test` figures were read from the logs of the CI run on 84f50db and have not been read again since. These limits hold from
the trigger while no other trigger waits for an engine. A recentering
never waits for a far pull of its book that has not reached its merge, so queued and held pulls
of other books do not delay it. `make formal` runs six SymbiYosys proofs at the formal size. The
level update, encoder and park order proofs are full proofs (the park order by a k-induction with
invariants over the park queues), and the conflation, level sum and held view proofs are bounded
(`dv/formal/README.rst` gives the depths and the CI set's lower ones). `make mutants` kills 27 of its 30 mutants and proves the other 3 equivalent, with none
waived.

### Layout

`make pnr` lays out each unit alone at the make pnr size (`pnr/README.rst`), because the whole
block synthesizes to about 540,000 cells there, and `PNR_JOBS` runs several units side by side.
Every port between two units has an arrival, taken from a table that is generated from the unit
netlists, so that the taking unit's input delay and the driving unit's output delay add up to one
period plus 235 ps for the wire and the clock skew, and a path that crosses a unit gets a share
in it. The block's own ports keep 705 ps. Every port has a minimum delay of 0, so hold at the
ports is timed and repaired, and each corner is timed in its own mode.

On these budgets, all ten units were laid out by one `make pnr` on e986706, whose RTL is that of
5de5591, from an empty build folder, with `PNR_JOBS=3`, `PNR_THREADS=2` and `PNR_GATE=0`. The
units whose RTL has changed since were laid out again: the ingress unit alone on 774c415, the
recentering, control and snapshot units on 35cb263, and the side stage alone on 7f3581d. Each row
below is the run on the release RTL of its unit. Every unit is routed with no router violation.
The control unit passes. Eight units miss setup at WC by 111.1 ps (order table) to 386.5 ps
(recentering unit), and the side stage misses by 1,946.0 ps on its S12 outputs. The side stage's proof ended at its budget without an answer, so its routed netlist is not
proved equal to its RTL, and the other nine are.
The worst paths of the others cross several units in one cycle, start or end at a register whose
10% share does not cover the port and hold buffers, or take the side stage's view late. `make
gate` passed on the netlist of `make synth-pnr` on 7f3581d.

| Unit | Unrouted | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Equivalence | Verdict |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `gob_ordtab` | 0 | 0 | -111.1 | +10.7 | -48.7 | -27.3 | pass | FAIL |
| `gob_recenter` | 0 | 0 | -386.5 | -1.2 | -177.4 | -35.4 | pass | FAIL |
| `gob_side` | 0 | 0 | -1,946.0 | +47.4 | -217.7 | -0.3 | open at its budget | FAIL |
| `gob_conflate` | 0 | 0 | -192.3 | +41.4 | +24.3 | -5.4 | pass | FAIL |
| `gob_far` | 0 | 0 | -135.7 | -31.8 | -87.4 | -44.2 | pass | FAIL |
| `gob_csr` | 0 | 0 | +3.4 | +68.5 | +97.4 | +5.1 | pass | PASS |
| `gob_level` | 0 | 0 | -210.6 | -36.8 | -109.9 | -58.9 | pass | FAIL |
| `gob_hazard` | 0 | 0 | -165.7 | -45.7 | -73.0 | -55.8 | pass | FAIL |
| `gob_ingress` | 0 | 0 | -116.5 | +56.0 | -19.0 | +0.7 | pass | FAIL |
| `gob_snap` | 0 | 0 | -155.9 | +66.1 | -29.7 | +3.6 | pass | FAIL |

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Units with every net routed and no router violation | all 10 | 10 | `make pnr` (commits above) |
| Worst setup and hold slack at WC and BC | no negative slack | 1 of the 10 (control unit, setup +3.4 ps at WC, hold +5.1 ps at BC) | `make pnr` on 35cb263 |
| Equivalence of each routed unit with its RTL | every unit | 9 of the 10, the side stage's proof open at its budget | `make pnr` (commits above) |
| Gate-level test of the synthesized netlist from unknown values | passes, control outputs known | passes, known from the second reset edge | `make gate` on 7f3581d |

On the budgets generated from netlists of ea65eab, eight units laid out on 6a62b99 and the far and
level stores alone on 79617c2 and e6b322d passed the control unit only and missed setup at WC by
14.8 ps to 393.0 ps. The earlier layouts split the period at 1,292.5 ps at every port between units
(359dc62, e3c1ae6 and 84f50db), where the conflation and control units passed and seven units
missed setup by 650.7 ps to 2,590.4 ps at WC, or gave every port 705 ps with no minimum delay
(7452dd9). Neither made the shares of a path through a unit add up, so their passes do not carry
over.

### Synthesis

`make synth` synthesizes each shipped build for ASAP7 at 2,350 ps (425 MHz), with the slow-corner
RVT cells and every RAM over 4,096 bits tiled from 128 x 64 register-file macros. The layout
estimate times wires, the clock tree and port buffers, and the clock is judged by it. The
ideal-clock figure is the worst path of the netlist before repair, with the clock ideal.

No build meets the clock. The rows below are the last run of each build, all taken on 7f3581d,
the release RTL, with two synthesis threads and two builds at a time. In every build the worst
estimated path starts at the side stage's held rows search register at S12 and ends in the
conflation unit's output queue, and the worst ideal-clock path runs from the side stage's S12
registers into the same queue (default, no far store and top of book) or into the side stage's
S8 refill prediction (make pnr size). On e986706 the same targets gave -1,465.7, -1,191.4,
-1,630.9 and -1,342.2 ps by the estimate. The side stage's S12 outputs cannot settle within the output
budget without another pipeline stage, which would take the latency to 15 cycles and a REPLACE
to 16 (known-issues list, Targets). On e4b4e06, before the side stage's back half, the pull
request register, the held rows search at S12 and the reserved cache places, the same targets
gave -727.4, -188.9, -882.9 and -465.3 ps by the estimate. A single figure can move by some
hundreds of ps from run to run, so the difference between two runs of one build is not a
measure of one change.

| Build | Make target | Measured on | Worst slack, layout estimate | Worst slack, ideal clock | Cells | Area (um2) | Macros |
| --- | --- | --- | --- | --- | --- | --- | --- |
| Default | `make synth-default` | 7f3581d | -1,498.4 ps | -1,895.7 ps | 1,001,874 | 1,188,031 | 3,800 |
| No far store | `make synth-nofar` | 7f3581d | -1,303.4 ps | -1,632.8 ps | 761,694 | 989,286 | 3,200 |
| Top of book | `make synth-tob` | 7f3581d | -1,776.9 ps | -2,098.6 ps | 991,835 | 1,186,946 | 3,800 |
| make pnr size | `make synth-pnr` | 7f3581d | -1,247.0 ps | -1,653.0 ps | 546,211 | 140,029 | 225 |

The area includes the macros.

Each RAM over 4,096 bits became register-file macros (128 x 64 bits, 275 um2 each). In the
default build (`make synth-default` on 39f9ae8, `rams.txt` of its report, which the runs on
b32de91, e4b4e06, e986706 and 7f3581d repeat):

| RAM | Geometry | Macros | Macro area (um2) |
| --- | --- | --- | --- |
| Level store | 2 sides x 8,192 x 768 | 1,536 | 422,689 |
| Order table | 4 banks x 8,192 x 286 | 1,280 | 352,241 |
| Far store, main and engine copies | 2 x 4 banks x 1,024 x 308 | 320 | 88,060 |
| Far bucket counts | 2 x 512 x 1,792 | 224 | 61,642 |
| Locate directory | 8,192 x 80 | 128 | 35,224 |
| Top-N and side rows | 2 x 512 x about 600 | 80 | 22,015 |
| Park queues | 4 x 512 events of 256 bits | 64 | 17,612 |
| Publish store and dirty FIFO | 1,024 x about 500, 512 x 9 | 60 | 16,511 |
| Held far pull backlog and its headers | one entry per book side (1,024) | 40 | 11,008 |
| Bitmaps | 2 x 512 x 272 | 32 | 8,806 |
| Per-book counters, configuration and directory map | 512 x 64, 512 x 32, others | 28 | 7,705 |
| Recentering trigger queue | one entry per book side (1,024) | 8 | 2,202 |
| Total | | 3,800 | 1,045,714 |

Without the far store the top-N rows take 72 macros on e986706 and 7f3581d, and 80 on the earlier
runs.

The exception queue (2 x 4,000 bits) and the small arrays of the recentering engines stay in
flops.
