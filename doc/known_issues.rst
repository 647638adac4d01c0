Known issues
============

Every failing test, missed target, weakness and feature not yet built is listed here with its
reason. The test runner reads every line that begins with ``- test``, which must name the test and
the text of its failure before the first colon, on that one line:

::

   - test ``NAME`` fails ``TEXT``: reason

A failing test is reported and not counted only when ``TEXT`` occurs in its first failure, as the
verification guide defines it (section Running tests). Any other failure of the test is counted,
and a ``- test`` line in another form fails the run.

Tests
-----

- test ``case_deep_side_far`` fails ``updates is 692, expected 717``: the window-only deep-side
  case, run in the far build, sends 692 updates instead of 717, which the specification allows for a
  late far pull, while the case counts every update. A slide moves book 1's bids below offset 64 to
  the far store, and the case then deletes them back to back. The one pull of the side is asked for
  when the cache tail reaches the last window level, and its merge slot is granted 151 cycles later,
  after those deletes, so their views are held into one update. The pull looks up each offset of the
  64-tick far bucket (112 lookups with one rescan), and the deletes keep removing the levels it
  finds, so its list never fills early. Publishing every view would need far levels to reach the
  cache at one per slot, where a pull merges in one engine slot. The same case passes in the no-far
  build (``case_deep_side``).
- test ``formal-side_view-above`` fails ``TIMEOUT``: the bounded check of a cache that waits behind
  an uncached far level above the window (Formal proofs, section Waiting cache) reaches its budget
  of 3,000 s in step 40 without an answer, so the release of such a cache with few slots of its
  side ahead is not proved. On the RTL before the reserved places the same task found a short view
  at that step. The same task with btormc in place of smtbmc and yices also ended at its budget
  without an answer on d2ea0d9, and abc bmc3 cannot run it, because it takes no skip of the first
  steps.
- test ``side_above_orders_s79`` fails ``book 12 side 0: view '{nlevels:4``: a run of five new
  levels ahead of the tail of a full bid cache, three of them far levels above the window, is
  followed by removals of those far levels. The loop rows of the writers then hold several levels
  fewer than their filled rows, and the S7 search of each removal right behind its writer in S12
  starts from that writer's loop row, so three removals read rows that the cache already holds and
  the fourth publishes four levels while more exist (design guide, section Completeness).

Targets
-------

- Clock: no shipped build meets 2,350 ps by synthesis's layout estimate, and every build misses
  on the ideal-clock paths. On 7f3581d ``make synth`` gives -1,498.4 ps (default), -1,303.4 ps
  (no far store), -1,776.9 ps (top of book) and -1,247.0 ps (make pnr size) by the estimate, each
  worst from the side stage's held rows search register at S12 into the conflation unit's output
  queue, against -1,465.7 ps, -1,191.4 ps, -1,630.9 ps and -1,342.2 ps on e986706. Closing it on the RTL with the refill and release fill changes took
  two rounds of pipelining, and the best estimated figures are -727.4 ps (default, e4b4e06),
  -188.9 ps (no far store, e4b4e06), -746.6 ps (top of book, b32de91) and -465.3 ps (make pnr
  size, e4b4e06). On fea9c75 ``make synth-pnr`` gave
  -648.7 ps by the estimate and -958.4 ps ideal-clock with 505,748 cells, worst from the side
  stage's ``side_s12`` into the conflation unit's queue. What is left needs the side stage's S12
  outputs closed, as the side stage timing entry below describes. The design guide (section Timing plan, Synthesis figures) gives
  ``make synth-BUILD`` of all four builds on b32de91 and on e4b4e06. On e4b4e06 the worst
  estimated path runs from the side stage's S12 publish register (``side_s12``) into the pull
  engine in the default and make pnr size builds, and into the conflation unit's output queue
  without the far store, and at top of book it lies inside the release fill of a recentering
  engine. The estimate report lists only the four worst paths of a build, so the estimated slack
  of the other units is not known from these runs. These paths must be pipelined before a
  release, without a stall or a cycle beyond the latency limit.
- Clock of the units outside the side stage, the far store and the recentering unit: on
  e4b4e06 the worst ideal-clock paths into them are the following. In the order table the stash
  write is decided through the displacement engine's grant in the same cycle (from ``sidx_q``
  or the held write ``pend_sel_q`` to the stash ``entry_q`` and ``valid_q``), and without the far
  store the bank macros' read address comes from the park queue state through the issue mux and
  the hash. The conflation unit's output queue, the global counters (``count_lo``) and the
  registered per-book counts take the side stage's S12 view late in the cycle. The level store's
  S10 result (``write_new_q``, ``write_overflow_q``) starts at the S11 slot register or at the
  side stage's S12 publish register. The hazard unit's bind of a CLEAR's book into a park queue
  (``book_q``) starts at the directory lane. The same order-table logic gave -601.8 ps in the
  default build and -993.8 ps at top of book, so a figure of one path can move by some hundreds
  of ps between builds. The dirty-flag write behind ``m_axis_tready``, the S5 price range check and the
  S3 epoch compare no longer appear among them.
- Clock after the pull request register: ``make synth-pnr`` on 58b9037 gives -536.9 ps by the layout
  estimate and -842.1 ps ideal-clock, with 509,114 cells. The path into the pull engine's ``renew``
  register is gone, because the pull engine registers the side stage's requests on entry. The worst
  estimated path now runs from the side stage's S12 register ``side_s12`` into the entries of the
  conflation unit's queue, and no path of the estimate's report starts or ends in the
  recentering unit or the far store. Their worst ideal-clock path (-601.5 ps) starts in the side
  stage (``written_row``), runs through its S12 logic into ``pull_req`` and ``pull_wait``, and ends
  in the one register of the merge header that takes the slot in S12 (``last_ahead``). The same
  target on 8fddfb8, which still took the whole kept header from that slot, gave -569.0 ps and
  -708.4 ps into the recentering unit. The estimate of the path from ``side_s12`` thus moved by
  about 30 ps between the two runs. Synthesized alone with the layout constraints (``make pnr
  PNR_UNITS="gob_recenter gob_far" PNR_STEPS=synth``), ``gob_recenter`` gives +0.8 ps by the
  estimate and -259.0 ps ideal-clock on 58b9037, and ``gob_far`` +8.6 ps and -262.0 ps with the RTL
  of b32de91. The worst estimated path of the recentering unit alone enters at ``s[11]`` with the
  705 ps port budget and ends in the pull buffer's found list, a path that gave +14.8 ps on b32de91
  and up to +29.6 ps in other runs.
- Clock after the side stage's back half was reworked (on its own branch, before the order
  table and pull request changes were merged): ``make synth-pnr`` on 1e86d75 gives -562.8 ps
  by the estimate and -1007.1 ps ideal-clock, with 502,872 cells. Its worst estimated path still runs from the side
  stage's S12 registers through the pull request into the pull engine's ``renew`` register,
  which the side stage cannot close alone (see the side stage timing below), and the next one
  is the held rows search from the S11 loop's registers (-553.8 ps). The worst ideal-clock path
  ends in the order-table stash, and the side stage's worst is -859.7 ps. The other units are
  as on 18a89ae, where the same S12 path gave -480.7 ps, so the back half's changes did not
  shorten it in the whole design.
- Side stage timing: ``gob_side`` synthesized alone at the make pnr size, with the command and
  constraints that ``make pnr`` uses for a unit (``make pnr PNR_UNITS=gob_side
  PNR_STEPS=synth``), still misses 2,350 ps. Each row below is one run on the RTL of the commit
  named.

  ========  ======================================================  ==========  ==========  =======
  Commit    RTL                                                     Estimate    Ideal       Cells
  ========  ======================================================  ==========  ==========  =======
  b32de91   as the back half of the side stage was found            -1284.1 ps  -1581.5 ps  126,649
  39a39bb   slot fields registered inside the side stage            -1037.7 ps  -1375.7 ps  131,598
  962d2fe   own level applied at the end of the held rows search,   -1131.9 ps  -1379.6 ps  143,432
            loop lanes past the tail taken by row
  1e86d75   window write decided apart from level operations        -1053.1 ps  -1055.2 ps  141,172
  ========  ======================================================  ==========  ==========  =======

  On 962d2fe the worst estimated path ran from the window write's bucket (``rc.wr_win_bucket``,
  a port at S12) through the release fill and the far decisions to the pull outputs, and
  1e86d75 takes it off them. On 1e86d75 the worst estimated path is S12's own, from the
  registered slot offset through the carry, the fill and the far decisions to
  ``rc.pull_second_from`` (-1053.1 ps). The next estimated paths are the front half's S6 and S7
  refill search (-688 ps), the window write's bucket through its fill into the S10 pick of the
  next slot (-683 ps) and the S11 loop from its lane ranks (-579 ps, -1021 ps on 39a39bb).
  Ideal-clock, the held rows search from the level store's values at S11 gives -1029.8 ps and
  the S11 loop from the same values -1005.9 ps.

  S12 cannot meet the output budget without another stage. Its outputs (views, pull requests,
  triggers) must settle about 1,250 ps after the clock by the estimate, 1,600 ps at layout, and
  the carry, the fill and the far decisions from S12's registers to them take about 2,300 ps.
  Registering them would add a cycle and take the latency to 15 cycles, and REPLACE to 16, the
  limit. Closing them in the same cycle would need the fill and the far decisions to be
  prepared at S11 for every cache length that the carry can leave, which was not built.
  With the ADD classification of the refill prediction on its own branch (RTL of 711787f, run
  with one synthesis thread where the others used two) the unit gave -1566.1 ps on the ideal
  clock and -1245.1 ps by the estimate, against -1581.5 ps and -1284.1 ps on its base 6e62300,
  with the refill prediction at -1460.8 ps and the S6 bitmap search, which the new tick select
  loads, at -1566.1 ps (-1506.7 ps on 6e62300). The unit has not been synthesized on the RTL that
  merges the back half changes with the ADD classification.
- Held rows search at S12: the search of the held refill rows has moved from S11, where it ran
  beside the loop, into S12, where it starts at the tail of the filled cache of the slot ahead and
  feeds the fill. It takes six rows of 16 levels beside the cache, from registers only, as a tree of
  row compares, counts and placements. The S12 path from those registers through the search, the
  fill and the far decisions to the pull outputs is therefore longer than the one in the side stage
  timing table above, which already misses the clock. On 9597c5f, ``gob_side`` synthesized alone
  (``make pnr PNR_UNITS=gob_side PNR_STEPS=synth``) gives -1969.7 ps by the estimate and -2137.1 ps
  ideal-clock with 152,637 cells, against -1053.1 ps and -1055.2 ps on 1e86d75, worst from the
  search's own register (``held_from_ahead_s12``) to ``rc.pull_from``. The whole design at the make
  pnr size (``make synth-pnr`` on the same commit) gives -1340.5 ps and -1738.8 ps with 530,031
  cells, against -648.7 ps and -958.4 ps on fea9c75, and the worst ideal-clock paths into the
  conflation unit (-1738.8 ps), the far store (-1673.7 ps) and the register unit (-1604.8 ps) all
  start at S12. The change was kept because it closes a gap of the refill's argument, and the
  clock needs the S12 outputs registered in a stage of their own either way (side stage timing
  above). On 84f50db, before the reserved cache places and the level-row forwarding by ring
  position, the same target gives -1371.9 ps by
  the estimate and -1758.6 ps ideal-clock with 532,318 cells, worst into the conflation unit, with
  the side stage's own worst at -1687.9 ps.
- Layout: on the port budgets of the layout guide (section Port budgets), generated from the unit
  netlists of 5de5591 and timed with a mode for each corner, one ``make pnr`` of all ten units on
  e986706, whose RTL is that of 5de5591 (``PNR_JOBS=3``, ``PNR_THREADS=2``, ``PNR_GATE=0``),
  passed the control unit only. The units whose RTL has changed since were laid out again on the
  same budgets, the ingress unit on 774c415, the recentering, control and snapshot units on
  35cb263 and the side stage on 7f3581d, and their rows are those runs, so every row is of the
  release RTL of its unit. The control unit passes again. Every unit has every net routed and no
  router violation, and every routed netlist but the side stage's is proved equal to its RTL. The
  misses are these, in ps.

  ================  ========  ========  =======  =======  ================================================
  Unit              Setup WC  Setup BC  Hold WC  Hold BC  Worst setup path at WC
  ================  ========  ========  =======  =======  ================================================
  ``gob_side``      -1,946.0  -217.7    +47.4    -0.3     ``held_from_ahead_s12`` to ``rc.pull_side``, in
                                                          the S12 logic
  ``gob_recenter``  -386.5    -177.4    -1.2     -35.4    ``rc.pull_side`` to ``rc.merge_timestamp``,
                                                          through the unit
  ``gob_level``     -210.6    -109.9    -36.8    -58.9    ``lvleng.wdata`` into the bank macros, and
                                                          ``win.in_far`` to ``far.wr`` (-157.1), through
                                                          the unit
  ``gob_conflate``  -192.3    +24.3     +41.4    -5.4     ``view.view`` into the queue, after the side
                                                          stage's S12 logic
  ``gob_hazard``    -165.7    -73.0     -45.7    -55.8    ``evt.clear_accept`` to ``claim.claim_gnt``,
                                                          through the unit
  ``gob_snap``      -155.9    -29.7     +66.1    +3.6     ``pipe.s`` to ``bookst.state_changed_s12``,
                                                          through the unit
  ``gob_far``       -135.7    -87.4     -31.8    -44.2    ``far.wr`` to ``far.full``, through the unit
  ``gob_ingress``   -116.5    -19.0     +56.0    +0.7     ``pipe.s`` to ``book.book``, through the unit
  ``gob_ordtab``    -111.1    -48.7     +10.7    -27.3    ``book.offset`` to ``ord.offset``, through the
                                                          unit
  ================  ========  ========  =======  =======  ================================================

  The paths that cross several units in one cycle leave 12.1 ps to 47.0 ps per level of logic,
  which the gates, wires and port buffers at WC do not fit, so they need a register in the RTL. They are the side stage's pull request to the
  recentering unit's merge header of the same slot (``rc.pull_side`` to ``rc.merge_timestamp``), the
  side stage's far write through the level store into the far store and the far store's full flag
  back through the level store (``win.in_far`` to ``far.wr`` to ``far.full`` to
  ``level.far_full``), a CLEAR's handshake and the directory result through the hazard unit's
  claim grant (``evt.clear_accept`` and ``book.book`` to ``claim.claim_gnt``), the snapshot unit's
  S12 state change flag (``pipe.s`` to ``bookst.state_changed_s12``) and the order resolve (``book.offset`` to ``ord.offset``), which crosses
  the ingress unit and the order table between two slot registers of the hazard unit. The
  register ends miss because 10% of the period does not cover the port and hold buffers at WC:
  ``lvleng.wdata`` into the level store's bank macros (-210.6 ps), ``rc.pull_second_from`` into
  the recentering unit's pull queue (-116.1 ps), the hazard unit's slot registers at ``pipe.s``
  (-93.8 ps) and ``ord.*`` into its S6 slot register (-101.7 ps). The conflation unit misses
  because the side stage's view has 101 levels of S12 logic ahead of its port, and the side stage
  itself misses on its S12 outputs and its S8 refill prediction (Layout of the side stage below).
  The hold misses lie on the paths that cross several units, on the conflation unit's view into
  its store macros, on the recentering unit's claim inputs into its engine registers and on one
  register path of the side stage. Where the same path also misses
  setup (``far.wr`` to ``far.full``, ``book.offset`` to ``ord.offset``), no padding can mend it.
  These are the figures of the last layout of each unit on this RTL, and the misses were not
  worked on in layout: no constraint was changed for them. ``make gate`` passed on 7f3581d, and
  ``make synth`` on 7f3581d gives the figures of the design guide (section Timing plan, Synthesis
  figures), where no build meets the clock.
- Layout of the side stage: on 7f3581d, under the generated port budgets, the side stage has
  every net routed and no router violation, but misses setup at both corners on paths of every
  kind. At WC the worst runs from the held rows search's register at S12 to the pull request
  (``held_from_ahead_s12`` to ``rc.pull_side``, -1,946.0 ps, 731 endpoints), and the slot fields
  and the refill logic's own registers also miss into the S8 refill prediction (``pred_rrow_s8``,
  -1,731.4 ps and -1,708.5 ps), which the ADD compare with the cached levels lengthens. At BC the
  worst runs from the same register to ``rc.pull_wait`` (-217.7 ps), and the level store's valid
  flag misses on its way to ``win.in_far`` (-166.0 ps). It misses hold at BC by 0.3 ps between two
  registers of its held rows. The proof of its routed netlist ended at its budget of 3,600 s without
  an answer, with 5,116 compare points open, so the routed side stage is not proved equal to its
  RTL. Its earlier layouts are in the layout guide (section
  Run records).
- Layout floorplan: the level store and the far store route only with their macros in bands, and
  in columns they kept hundreds of router violations. The far store also needs 16 um channels
  since b32de91, where a netlist change of 101 cells left 711 violations with 12 um channels, and a
  soft placement blockage over its bands, without which its global routing overflowed by 34,617
  tracks on ea65eab. With both it routes with no violation, on 79617c2 and again on e986706. On 79617c2
  most of its connected pins (489 of 676) were placed on the top and bottom edges, beyond the
  bands, so its port paths cross a band. Pins on the side edges between the bands have not been tried.
- Publication bound: a dirty side is published within 2 x NUM_BOOKS + 6 beats (1,030 at the default
  size), not the 1,024 that the plan first named.
- The order-table fill target is met at the default size. At the formal size (16 entries) the table
  can reject an ADD below 85% load under mixed traffic, so the formal-size tests keep the load at 50%.
- Coverage: the whole ``make coverage`` has not been completed on this release. A run on the RTL
  of baa08d5 with ``JOBS=3`` was stopped after 14 of its 54 builds, and a run on 30a8f27 with
  ``JOBS=4``, beside a layout and the full proof set, was stopped after 20 minutes with 12 builds
  started, because at that rate the builds alone take about 90 minutes. Its failures, if any, are
  not known. The earlier run in parts on b32de91 passed 328 tests with 2 known failing and
  reached 100.0% of the line points, 99.2% of the branch points and 30 of 30 cover points over
  those tests, and left 35 tests in 31 builds unrun. Its two files below 90% were not excluded,
  because both points can be reached in a shipped build: the tiled RAM's by its own unit test,
  which that run left out, and the far sweeper's by the new phase of the far unit test.

Weaknesses
----------

- The refill is not complete. Each slot reads one refill row, chosen at S7 by a prediction over the
  up to four older slots of its side in flight, and fills its cache at S12 from that row and from
  the refill rows of the five slots ahead of it. That search starts at the tail of the filled cache
  that the slot carries. Uncached far levels above the window keep reserved places in the cache, so
  its window part holds the best window levels that fit behind them and no slot needs more than one
  window level. An ADD is classified from the bitmap bit and the cached levels of the row searched,
  and an ADD behind the cached far levels above the window that may add to an existing uncached one
  (an open ADD) reads the row that covers both of its outcomes. Six cases of the prediction stay
  open (design guide, section Completeness): an open ADD that makes a new level with another push
  behind it in flight, an ADD right behind a removal at the same tick that leaves an order, a
  removal of one order at the uncached window level that the chain points at, a removal of one order
  at a far level above the window, which leaves the running count of such levels one low, more
  pushes out of a full cache in flight than its window part holds, and the S7 search of a slot right
  behind a writer in S12, which starts from that writer's row before its fill. Each can cost one
  window level, and a view falls short only after four such misses in a run, as
  ``side_above_orders_s79`` shows for the last case. In window-only bursts of the side testbench the
  window part is left one level short of eight with the view still full, so ``a_window_part``
  requires the exact count only while the entries and reserved places of the cache make fewer than
  ``TOPN_LEVELS``. A slot that missed a window level publishes a short view at its fixed latency,
  and no view waits for a window level. The bounded full-view proof (``make formal.side_view.full``)
  passes at depth 23, which reaches too few slots to meet these cases.
- A recentering trigger can wait for thousands of cycles under the random recentering traffic.
  In ``rc_random_s72`` the longest trigger-to-release time is 7,465 cycles for a slide and 13,024
  for a jump, and 12,342 cycles of that jump's time were counted in ``CNT_TRIG_WAIT``, while no
  engine held a book for more than 205 and 468 cycles. The specification exempts such moves from
  the limits, and the testbench holds only the engine's own time to them there. Whether the
  trigger queue serves its triggers in order while both engines stay busy was not traced.
- A CLEAR beyond the epoch budget can wait up to two pass boundaries of the sweepers, about 20,000
  cycles at full size in the random rebuild test, with its snapshot events in the park queue. A
  fifth CLEAR that finds every queue held by such a wait keeps the input stopped as long. A CLEAR
  also waits for the far pulls that hold views of its book, each of which takes about 100 to 300
  cycles (see the pull engine entry below), and the events of its book wait behind it meanwhile.
- On the RTL before this release's side stage changes, ``refill_sparse16_s203`` in Verilator sent
  one update on the direct path 16 cycles after its event, against the fixed 14. The test passes
  on this release's RTL in both simulators, and the cause was not found.
- The reference model applies a CLEAR when it is taken, while the block applies it, and reads the
  book's state, at least 29 cycles later and after any wait for a park queue or the pass boundary
  (interface specification, section Rebuild). A stale command that takes effect in between therefore
  marks the book before the CLEAR in the block and sets the rebuild's flag in the model, so no test
  sends one, and that order is checked by no test. A probe case that did send one found the book
  rebuilt without the flag in both builds, as the specification gives.
- A late far pull can hold a side's view for many events (26 in ``case_deep_side_far``), so those
  events publish one update between them.
- The far store refuses a new level once the 16 candidate slots of its key are taken, which in the
  fill tests first happened at 84% to 89% of the store.
- The release fill reads the rows of the buckets that stay in the move's own row slots. A move
  whose row slots cannot carry those reads adds a slot for each read left, up to eight, which
  happens in sparse windows and in slides whose leaving bucket is empty. Two such slides at once
  with busy input took 332 and 347 cycles in the recenter unit testbench, against the limit of
  400. A slot with fill reads alone could also read a row on the main port and halve the added
  slots. That change was left out, because with it ``rc_random_tob_s75`` failed the side stage's
  ``a_merge_later_event``: an ADD that published both sides of a book left the other side's owed
  flag set, so a later pull merge published that side again. That fault is fixed on b0d6728,
  where every publication of a side clears its flag (design guide, section Recentering and far
  pulls), and the side testbench reaches it. The change to the fill reads has not been tried
  again.
- The pull engine serves its queue one request at a time, each taking about 100 to 300 cycles,
  and sets aside the pulls of books that a recentering engine holds. While both engines hold
  books, up to four set-aside entries can fill the pull queue, and held views of other books then
  wait in the backlog until a release. Such a view can therefore be held for up to one
  recentering longer.
- In ``rc_jump_empty_far50`` and ``rc_jump_empty_far100`` the testbench's recentering timer reports
  one slide, while the counters of the measured part report one jump and no slide. Both figures are
  within their limits, and the difference was not traced.
- The testbench checks three counts more loosely than the interface specification gives
  them. It accepts ``BOOK_CAUSES`` with or without a cause that met a book already STALE, checks
  ``CNT_UPD_SENT`` plus ``CNT_UPD_CONFLATED`` only as at most the views published, and checks
  ``BOOK_UPDATES`` only as at most the model's count once a far pull was late.
- The throughput tests ``throughput`` and ``throughput_ready50`` run the stated mix with the window
  free to recenter, and perform about 250 slides, although the stated mix has no recentering. They
  measure 1.00 slots per cycle with it. ``throughput_inside`` keeps every price inside its window,
  counts no slide or jump and also measures 1.00.
- The order-table testbench checks where each ADD is placed, but it takes the candidate rows from
  the order-table hash module, because the specification does not give that hash. A hash fault
  that keeps lookups and writes in step therefore shows only as a lower fill load. An inverted row
  compare in the resolve's ``sweep_touches`` is caught by the placement checks of
  ``ordtab_pnr_s1``, ``ordtab_pnr_s2`` and ``ordtab_full``, in their sweep test, while
  ``ordtab_formal`` and the three fill-only lines still pass with it.
- The 30 mutant lines were drawn from all units at once, so the share of each unit follows the
  draw and not its size. The order table has 10 rows against a share of 4.4 by lines, the side
  stage 2 against 5.7 and the recentering engines 3 against 5.0, and ``conflate``, ``level`` and
  ``common`` have none. The table is kept as drawn.

Features not yet built
----------------------

- The level sum proof is machine-checked in four parts, but its table and join parts are bounded,
  and no unbounded proof of them exists. From reset the sum and join tasks stop at depth 14 (the
  join at 12 in the CI set), and the early-key tasks ``sum_early`` and ``join_early`` at depth 17
  (``make formal`` on 5ce345d), before the first stash write and kick (step 19) and the engine's
  first move (step 24, ``cover_early``). Two further starts reach them. From a filled table the
  stash write and kick lie at step 6 and the engine's kick and move at step 11
  (``cover_preload``). There the table check ``sum_preload`` reaches depth 13, which contains all
  of them, and the join check ``join_preload`` depth 8, which contains the stash write and kick
  only. That start is constrained on its first cycle and not shown to be reachable as a whole,
  because the registers outside the table keep their state of the fifth cycle after reset. Its
  table conditions are checked from reset only to depth 16 (``start_early``). With an opening of
  eight fixed ADDs from reset, the table check ``sum_prefix`` reaches depth 21, which contains the
  first stash write and kick but not the engine's move, on traces with that opening only. The
  preload and opening table checks leave out the order properties of the watched order, which
  stay at depth 18 (the order task). abc pdr on the early-key sum check left three of its five
  assertions undecided after 20.5 minutes of CPU time. smtbmc with yices, abc bmc3 without
  ``&scorr`` and btor btormc were not tried on the early-key tasks. The early-key, start, preload
  and opening tasks start unreset registers at zero. The conflation proof is bounded at depths 9
  and 23.
- The held view proof of the side stage is bounded at depth 25, where no view is held yet. Its first
  published view of five levels is at step 24, and a run of its cover reached no held view by step
  27. A run of the held task to depth 30 on 6832b08 finished step 25 after 183 s and had not
  finished step 26 after 30 minutes of ABC's CPU time, so that budget reaches depth 26 (steps 0 to
  25) and no held view. Its full view task (``make formal.side_view.full``) is bounded at depth 23, which
  checks the views of the first three slots only, while ``case_refill_added_orders`` needs 13
  slots of one side (depth 33) to reach the refill gap that it was written for. The level update
  proof leaves out engine slots.
- Timing of the macro tiles uses the macro's single typical-corner model beside slow-corner cells,
  and hold is not timed before layout.
