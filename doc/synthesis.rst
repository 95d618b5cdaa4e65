Synthesis
=========

``make synth`` synthesizes the 64-port build (``N = M = K = 8``) of each
scheme from its file list in ``rtl/builds/`` with ``akm_fabric`` as the top.
The standard cells are the ASAP7 RVT libraries at the slow corner (SS). The
RAM macros behind ``akm_sram_sp`` (``fakeram7_256x256`` and
``fakeram7_256x32``) and the register files behind ``akm_regfile``
(``fakeregfile_128x64``) are black boxes timed from their Liberty models.
Each scheme is synthesized whole in one run (``make synth-crrd``,
``make synth-cmsd``, ``make synth-crrd_og``). The input, central and output
modules keep their boundaries, every other module is flattened into its
parent, and each of the 24 module instances is built with its own
parameters. A run took 19 to 56 minutes and about 5 GB with 4 threads on a
shared machine. ``make synth-units`` builds IM(0), CM(0) and OM(0) of every scheme
alone with the fabric constraints on their own ports, and the top level with
the three modules as black boxes. The reports are written to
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
     - It drives only asynchronous clears: those of the reset synchronizer
       and of the reset stage of each module. Their release is retimed by the
       synchronizer's three register stages, and the stages load 1 while the
       clear is released.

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

Each whole build below was run once, with 4 threads on a machine shared with
other jobs, after the pointer sets and the 2,048-cell input buffers were in
place. Every build has 1,352 macros: 640 of ``fakeram7_256x256``, 640 of
``fakeram7_256x32`` and 72 of ``fakeregfile_128x64``.

.. list-table:: Whole builds
   :header-rows: 1

   * - run
     - cells
     - flops
     - layout estimate
     - unbuffered
     - run time
     - peak memory
   * - ``make synth-crrd``
     - 4,959,425
     - 899,813
     - -6.3 ps
     - -1,587 ps
     - 56 min
     - 4.8 GB
   * - ``make synth-cmsd``
     - 5,031,625
     - 902,439
     - -6.4 ps
     - -1,374 ps
     - 35 min
     - 5.0 GB
   * - ``make synth-crrd_og``
     - 5,081,373
     - 905,810
     - -6.3 ps
     - -1,350 ps
     - 19 min
     - 5.1 GB

.. list-table:: Modules of the whole builds
   :header-rows: 1

   * - module
     - build
     - instances
     - cells each
     - flops each
     - macros each
     - worst slack inside, layout estimate
   * - ``akm_input_module``
     - CRRD
     - 8
     - 318,957 to 323,770
     - 56,057 to 56,061
     - 136
     - +0.2 to +6.6 ps
   * - ``akm_input_module``
     - CMSD
     - 8
     - 324,203 to 331,189
     - 56,391 to 56,394
     - 136
     - +4.0 to +6.6 ps
   * - ``akm_input_module``
     - CRRD-OG
     - 8
     - 326,725 to 333,919
     - 56,700 to 56,704
     - 136
     - +5.0 to +6.6 ps
   * - ``akm_central_module``
     - CRRD, CMSD
     - 8
     - 16,649 to 16,692
     - 3,106
     - 0
     - +12.8 to +19.2 ps
   * - ``akm_central_module``
     - CRRD-OG
     - 8
     - 17,554 to 17,627
     - 3,219
     - 0
     - +11.7 to +14.8 ps
   * - ``akm_output_module``
     - CRRD
     - 8
     - 272,256 to 274,686
     - 51,816 to 51,817
     - 33
     - +2.4 to +15.9 ps
   * - ``akm_output_module``
     - CMSD, CRRD-OG
     - 8
     - 276,314 to 278,110
     - 51,811 to 51,812
     - 33
     - +7.0 to +22.2 ps
   * - ``akm_fabric`` (CSR, fault manager, reset)
     - CRRD
     - 1
     - 67,350
     - 11,947
     - 0
     - -6.3 ps
   * - ``akm_fabric`` (CSR, fault manager, reset)
     - CMSD
     - 1
     - 66,383
     - 11,947
     - 0
     - -6.4 ps
   * - ``akm_fabric`` (CSR, fault manager, reset)
     - CRRD-OG
     - 1
     - 66,630
     - 11,947
     - 0
     - -6.3 ps

The worst paths of all three builds by the layout estimate are wires of the
top level between kept modules. In ``make synth-crrd`` the accept and the
sideband of link 7 from IM(7) to CM(7) miss by 6.3 ps, and ``m_axis_tvalid``
of OM(7) to its output ports by 1.9 ps. In ``make synth-cmsd`` the accept and
sideband of link 7 from IM(1) to CM(7) miss by 6.4 ps, and ``m_axis_tvalid``
of OM(7) by 2.8 ps. In ``make synth-crrd_og`` the sideband and accept of
link 0 from IM(4) to CM(0) miss by 6.3 ps, and ``m_axis_tvalid`` of OM(7) by
2.7 ps. Each is a single buffer that the estimate leaves to
layout, given 41.6 to 42.5 ps between the times that synthesis assigned to
the two module ports and found to need 44.3 to 48.1 ps. The paths inside
the modules all meet, with the least slack shown above. As whole paths these
are far from the clock. The IM drives the accept and the sideband from
registers, and the CM alone (``make synth-units``, below), with its inputs
arriving 750 ps after the edge, has no path with less than 939 ps of slack. The
miss therefore lies in how synthesis shares the slack of each path between
the two modules and the top-level wire, and not in the logic. It has not been
closed, because a second run of the whole build did not fit in the time.

The unbuffered worst path of every build runs from the slot timer of the
dispatch matcher of an IM (IM(0) in CRRD, IM(1) in CMSD, IM(6) in CRRD-OG) through the
write-data select of the buffer to the write data of one bank, which drives
the four macro pairs of the 1,024-row bank. Its last net, unbuffered, costs
1,383 ps in CRRD. The layout estimate buffers it.

``make synth-cmsd`` had not completed before these changes. The operating
system stopped it when the shared machine ran out of memory, because
synthesis then held the largest process (4.5 GB after 34 minutes, still
mapping). No structure of the CMSD build blows up. Its completed run needed
5.0 GB at its peak, about as much as the CRRD build, and it completed because
enough memory was free. A whole build therefore needs about 5 GB free for its
whole run. At 512 cells, 41% of the gates of the stopped run came from the
next-pointer arrays and 37% from the free-list rows, all in flops, and these
arrays are now register-file macros.

The units alone (``make synth-units``) give the slacks below. At their own
ports they see the fabric's 750 ps input and output delays, where the whole
build sees the real times of the neighbouring units. They were run with the
reset stages, the threshold registers and the prefix arbiter, before the
pointer sets and the 2,048-cell buffers were merged.

.. list-table:: Units alone, ``make synth-units``
   :header-rows: 1

   * - unit
     - cells
     - flops
     - layout estimate
     - unbuffered
     - worst path by the layout estimate
   * - IM, CRRD
     - 329,477
     - 61,668
     - +9.3 ps
     - -146 ps
     - slot timer of the dispatch matcher to the write data of a bank
   * - IM, CMSD
     - 325,049
     - 61,833
     - +0.8 ps
     - -125 ps
     - the same
   * - IM, CRRD-OG
     - 337,917
     - 62,308
     - +18.2 ps
     - -219 ps
     - the same
   * - CM, CRRD and CMSD
     - 16,434
     - 3,081
     - +974 ps
     - +939 ps
     - request capture to the grant registers
   * - CM, CRRD-OG
     - 17,473
     - 3,194
     - +319 ps
     - +287 ps
     - the open-grant chain
   * - OM (all schemes)
     - 294,526
     - 56,289
     - +15.5 ps
     - +176 ps
     - buffer bank select to the error flags of a read stage
   * - top level, CRRD
     - 68,068
     - 11,947
     - +43.7 ps
     - +480 ps
     - reset stage of the register block to the read data of the fault
       manager
   * - top level, CMSD
     - 66,247
     - 11,947
     - +66.6 ps
     - +281 ps
     - the same
   * - top level, CRRD-OG
     - 66,198
     - 11,947
     - +68.5 ps
     - +484 ps
     - the same

Timing changes
--------------

Three paths missed the clock in earlier whole builds and were changed in the
RTL:

* The synchronized reset left ``akm_reset_sync`` and reached every unit in
  the same cycle, across the die. Each module, the register block and the
  fault manager now take it through one register stage of their own
  (``akm_reset_stage``), so that wire has a whole cycle and every slot timer
  still leaves reset in the same cycle. Synthesis merges the two equal stages
  of the top level into one.
* The VOQ limit crossed from the register block into the admission check and
  occupancy update of every input module in one cycle. Each input module now
  registers the VOQ limit, the watchdog threshold and the resync timeout
  before use.
* The lowest-set-bit step of ``akm_rr_arbiter`` was a carry chain, which
  synthesis mapped as a ripple through the 64 requests of a link arbiter. It
  is now a log-depth prefix OR, and the proof of the arbiter shows it equal to
  the carry form at widths 1, 2, 3, 5, 8 and 64.

The input modules stay close to the clock inside. Their worst paths start at
the slot-cycle registers, which synthesis shares between the slot timers of
one module because they are equal from reset, so one register drives the
slot decode of the whole module.

Storage
-------

Storage at the full size, counted in the netlist of ``make synth-crrd``:

.. list-table::
   :header-rows: 1

   * - storage
     - per buffer or module
     - whole build
   * - RAM macros of an IM buffer (16 banks of 1,024 x 288 bits, four macro
       pairs each)
     - 128 macros
     - 1,024 macros, 37.7 Mbit
   * - RAM macros of an OM buffer (16 banks of 256 x 288 bits)
     - 32 macros
     - 256 macros, 9.4 Mbit
   * - list state of an IM buffer in register files (next pointers
       2,048 x 11, free lists 2 x 1,024 x 10)
     - 8 macros
     - 64 macros
   * - list state of an IM buffer in flops (ownership map 2,048, heads, tails
       and second cells 2,112, free-list pointers 118, non-empty flags 64)
     - 4,342 flops
     - 34,736 flops
   * - list state of an OM buffer in a register file (next pointers 512 x 9)
     - 1 macro
     - 8 macros
   * - list state of an OM buffer in flops (free lists 4,198, cell tags 1,536,
       ownership map 512, bad marks 512, heads, tails and second cells 216,
       non-empty flags 8)
     - 6,982 flops
     - 55,856 flops
   * - ingress staging and control, 8 ports per IM
     - 36,679 flops
     - 293,432 flops
   * - egress FIFOs and control, 8 ports per OM
     - 36,400 flops
     - 291,200 flops

Of the staging and FIFO flops, 32,768 per module hold cell data (two cells
per ingress port, 16 beats per egress port).

Not run
-------

* No second attempt of any whole build was run, so the misses of about 6 ps
  on top-level wires remain.
* ``make synth-units`` was not run again after the pointer sets and the
  2,048-cell buffers were merged.
* Hold is not timed here.
