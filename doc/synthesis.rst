Synthesis
=========

``make synth`` synthesizes the 64-port build (``N = M = K = 8``) of each
scheme from its file list in ``rtl/builds/`` with ``akm_fabric`` as the top.
The standard cells are the ASAP7 RVT libraries at the slow corner (SS), and
the RAM macros behind ``akm_sram_sp`` (``fakeram7_256x256`` and
``fakeram7_256x32`` at the full size) are black boxes timed from their
Liberty models. Each scheme is synthesized whole in one run
(``make synth-crrd``, ``make synth-cmsd``, ``make synth-crrd_og``). The input,
central and output modules keep their boundaries, every other module is
flattened into its parent, and each of the 24 module instances is built with
its own parameters. A run takes about 20 minutes on 8 cores and 6.5 GB.
``make synth-units`` builds IM(0), CM(0) and OM(0) of every scheme alone with
the fabric constraints on their own ports, and the top level with the three
modules as black boxes, in about 6 minutes. The reports are written to
``build/synth/``, and the synthesis tool and its settings are described in
``tools/README.rst``.

Constraints
-----------

The constraints are in ``syn/akm_fabric.sdc``, which the layout build also
uses.

.. list-table::
   :header-rows: 1

   * - item
     - value
     - reason
   * - ``clk``
     - 2500 ps (400 MHz)
     - The core clock.
   * - input and output delay, maximum
     - 750 ps (30% of the period)
     - The ports face registered logic of the line-card interface on the same
       die, which is given 30% of the period for its flops and wires.
   * - input and output delay, minimum
     - 125 ps (5% of the period)
     - The clock-to-output time of that logic, for the hold check.
   * - ``rst_n``
     - false path
     - It drives only the asynchronous clear of the reset synchronizer, whose
       release is retimed by its own three register stages.

No other timing exception is set.

Pass criterion
--------------

A build passes when its worst setup slack by the layout estimate of
synthesis is not negative. That estimate counts wire loads from the placement
density, the clock tree and the buffers that layout puts on wide nets. The
plain static timing report of the same netlist, which leaves those nets
unbuffered, is listed beside it. Hold is not timed in synthesis and is
checked after layout by ``make pnr``.

Results
-------

The whole CRRD and CRRD-OG builds were run once each. Every build has 512 RAM
macros (256 of 256x256 and 256 of 256x32).

.. list-table:: Whole builds, ``make synth-crrd`` and ``make synth-crrd_og``
   :header-rows: 1

   * - module
     - instances
     - cells each, CRRD
     - cells each, CRRD-OG
     - flops each, CRRD
     - flops each, CRRD-OG
     - macros each
   * - ``akm_input_module``
     - 8
     - 298,589 to 301,263
     - 305,146 to 308,092
     - 55,761 to 55,762
     - 56,338 to 56,339
     - 32
   * - ``akm_central_module``
     - 8
     - 16,298 to 16,356
     - 17,206 to 17,273
     - 3,061
     - 3,174
     - 0
   * - ``akm_output_module``
     - 8
     - 292,245 to 294,303
     - 292,372 to 294,285
     - 56,219 to 56,257
     - 56,219 to 56,257
     - 32
   * - ``akm_fabric`` (CSR, fault manager, reset)
     - 1
     - 10,634
     - 10,514
     - 2,898
     - 2,898
     - 0
   * - total
     -
     - 4,887,319
     - 4,948,550
     - 923,344
     - 928,864
     - 512

.. list-table:: Setup slack at the slow corner
   :header-rows: 1

   * - run
     - layout estimate
     - unbuffered
     - worst path
   * - ``make synth-crrd``
     - -23 ps
     - -455 ps
     - Estimate: ``VOQ_LIMIT`` register in the CSR block to the admission
       check and occupancy counters of IM(7). Unbuffered: slot timer of the
       dispatch matcher through the 64-input link arbiter to the match
       registers of IM(0).
   * - ``make synth-cmsd``
     - not run
     - not run
     -
   * - ``make synth-crrd_og``
     - -34 ps
     - -331 ps
     - Estimate: the synchronized reset from ``akm_reset_sync`` to the reset
       input of OM(0), then 7 ps on links between the input and central
       modules. Unbuffered: slot timer of a link receiver to the bank
       addresses of the OM buffer.

The units alone (``make synth-units``) give the slacks below. At their own
ports they see the fabric's 750 ps input and output delays, where the whole
build sees the real times of the neighbouring units.

.. list-table:: Units alone, ``make synth-units``
   :header-rows: 1

   * - unit
     - cells
     - flops
     - macros
     - layout estimate
     - unbuffered
     - worst unbuffered path
   * - IM, CRRD
     - 296,310
     - 55,104
     - 32
     - +3 ps
     - -378 ps
     - ``VOQ_LIMIT`` port to the occupancy counters through the admission
       check
   * - IM, CMSD
     - 298,388
     - 55,269
     - 32
     - +30 ps
     - -366 ps
     - the same
   * - IM, CRRD-OG
     - 302,959
     - 55,681
     - 32
     - +8 ps
     - -377 ps
     - the same
   * - CM, CRRD and CMSD
     - 15,370
     - 2,754
     - 0
     - +913 ps
     - +867 ps
     - request capture to the grant registers
   * - CM, CRRD-OG
     - 17,328
     - 3,171
     - 0
     - +142 ps
     - +136 ps
     - second half of the open-grant chain to ``grant_drive``
   * - OM (all schemes)
     - 285,995
     - 54,617
     - 32
     - +34 ps
     - +68 ps
     - link receiver slot number to the next-pointer array of the buffer
   * - top level, CRRD
     - 10,651
     - 2,898
     - 0
     - +326 ps
     - +773 ps
     - CSR and fault manager
   * - top level, CMSD
     - 10,673
     - 2,898
     - 0
     - +326 ps
     - +934 ps
     - CSR and fault manager
   * - top level, CRRD-OG
     - 10,639
     - 2,898
     - 0
     - +326 ps
     - +918 ps
     - CSR and fault manager

The unbuffered paths of the input module start at a register or port with a
fan-out of 60 to 80 (the VOQ limit, and the slot-cycle decode that synthesis
shares between the slot timers of one module), whose unbuffered slew alone
costs 400 to 500 ps. The layout estimate buffers these nets.

Known timing risks
------------------

* The synchronized reset leaves ``akm_reset_sync`` and reaches every unit
  in the same cycle, across the die. The CRRD-OG build misses by 34 ps on
  it by the layout estimate. A register stage per module, which keeps the
  stage count equal for every unit, would remove it.
* The admission check of the input module runs in one cycle from the VOQ
  limit and the occupancy counters, through the 64-entry blocked vector and
  the selection in each ingress port, to the occupancy update. The whole
  build misses by 23 ps on it by the layout estimate, across the boundary
  from the CSR block. The VOQ limit takes effect in the cycle after its
  write, so a register stage in front of the input modules would change
  that documented timing.
* The 64-input round-robin link arbiter is built from a carry chain
  (``request & (~request + 1)``), which synthesis maps as a ripple when its
  estimate shows time to spare. A parallel-prefix form in the shared
  arbiter would remove the unbuffered miss.

Storage
-------

Storage at the full size, counted in the netlists of ``make synth-units`` and
``make synth-crrd``:

.. list-table::
   :header-rows: 1

   * - storage
     - per buffer or module
     - whole build
   * - RAM macros (16 banks of 256 x 288 bits per buffer)
     - 32 macros
     - 512 macros, 18.9 Mbit
   * - list state of an IM buffer (next pointers 4,608, free lists 4,146,
       heads and tails 1,152, ownership map 512, non-empty flags 64)
     - 10,482 flops
     - 83,856 flops
   * - list state of an OM buffer (next pointers 4,608, free lists 4,146,
       heads and tails 144, ownership map 512, bad marks 512, cell tags 1,536)
     - 11,458 flops
     - 91,664 flops
   * - ingress staging and control, 8 ports per IM
     - 36,423 flops
     - 291,384 flops
   * - egress FIFOs and control, 8 ports per OM
     - 36,384 flops
     - 291,072 flops

Of the staging and FIFO flops, 32,768 per module hold cell data (two cells
per ingress port, 16 beats per egress port).

Not run
-------

* ``make synth-cmsd`` has not completed. Its run was stopped by the
  operating system when the machine ran out of memory while other jobs
  shared it, and a second run was cut short. Its units alone were run.
* The CRRD build and the units were synthesized before the out-of-range
  reads of the event merge and fault manager were fixed, and before the
  occupancy and reservation updates of the input module were reordered to
  subtract the early terms first. The CRRD-OG build includes both changes.
* Input modules other than IM(0) were synthesized alone only inside the
  whole build. They differ only in constants.
* Hold is not timed here.
