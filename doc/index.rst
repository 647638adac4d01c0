Gairdner-OBE documents
======================

Gairdner-OBE keeps 512 limit order books in one block. It takes
one normalized order event per clock and publishes conflated updates of
the best five price levels of each book side.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Document
     - Read it for
   * - Gairdner-OBE interface
     - Ports, formats, behaviour and registers, everything you need to
       drive the block or verify it
   * - Gairdner-OBE design
     - Units, pipeline, forwarding, RAMs and the timing plan
   * - Verification guide
     - Test plan, testbench and results
   * - Known issues
     - Failing tests, missed targets and features not yet built
   * - Design review record
     - Faults found in the design, their fixes and the tests that cover
       them
