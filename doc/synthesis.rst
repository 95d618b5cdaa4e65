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
parent, and the eight instances of each module share one set of
parameters, since the index of an instance enters at an input pin that the
top ties to a constant. A run took 17 to 56 minutes and about 5 GB with 3 or 4 threads
on a shared machine. ``make synth-units`` builds the IM, CM and OM of every scheme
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
   * - ``module_index``, ``central_index``
     - false path
     - The index inputs of the IM, OM and CM, which only a unit synthesized
       or laid out alone has as ports. The top ties each of them to a
       constant, so no path starts at them.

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

The whole builds were measured on three versions of the RTL, named in the
tables below:

.. list-table:: RTL of the measurements
   :header-rows: 1

   * - RTL
     - contents
   * - earlier
     - The pointer sets, the 2,048-cell input buffers, the reset stages, the
       threshold registers and the prefix arbiter.
   * - base
     - The earlier RTL with the credit buses registered at the IM inputs,
       every lost event counted on its way to the log, masking charges
       counted at the detecting units and the later resynchronization
       changes.
   * - current
     - The base RTL with the dispatch notices registered at the OM input and
       ``m_axis_tvalid`` driven from a register (see "Timing changes").
   * - release
     - The current RTL with the lost-event counts registered at the fault
       manager's input, the round-robin resync service and the link
       receiver changes of the design review.

The runs on the earlier RTL used 4 threads, and the later runs used
3. All ran on a machine shared with other jobs. Every build has 1,352 macros:
640 of ``fakeram7_256x256``, 640 of ``fakeram7_256x32`` and 72 of
``fakeregfile_128x64``.

.. list-table:: Whole builds
   :header-rows: 1

   * - run
     - RTL
     - kept modules
     - cells
     - flops
     - layout estimate
     - unbuffered
     - run time
     - peak memory
   * - ``make synth-crrd``
     - earlier
     - IM, CM, OM
     - 4,959,425
     - 899,813
     - -6.3 ps
     - -1,587 ps
     - 56 min
     - 4.8 GB
   * - ``make synth-cmsd``
     - earlier
     - IM, CM, OM
     - 5,031,625
     - 902,439
     - -6.4 ps
     - -1,374 ps
     - 35 min
     - 5.0 GB
   * - ``make synth-crrd_og``
     - earlier
     - IM, CM, OM
     - 5,081,373
     - 905,810
     - -6.3 ps
     - -1,350 ps
     - 19 min
     - 5.1 GB
   * - ``make synth-crrd_og``
     - base
     - IM, CM, OM, each built in place
     - stopped
     - stopped
     - none
     - none
     - 14 min when stopped
     - 9.4 GB when stopped
   * - ``make synth-crrd_og``
     - current
     - IM, OM
     - 5,112,800
     - 920,022
     - -21.6 ps
     - -1,412 ps
     - 20 min
     - 4.9 GB
   * - ``make synth-cmsd``
     - current
     - IM, OM
     - 5,014,280
     - 916,638
     - -20.8 ps
     - -1,400 ps
     - 19 min
     - 4.8 GB
   * - ``make synth-crrd``
     - current
     - IM, CM, OM
     - 5,024,216
     - 914,509
     - -21.2 ps
     - -1,517 ps
     - 17 min
     - 4.8 GB
   * - ``make synth-cmsd``
     - current
     - IM, CM, OM
     - 5,014,581
     - 917,172
     - -21.6 ps
     - -1,342 ps
     - 15 min
     - 4.7 GB
   * - ``make synth-crrd``
     - release
     - IM, CM, OM
     - 5,034,133
     - 914,978
     - -6.5 ps
     - -1,306 ps
     - 51 min
     - 4.8 GB

No build passes. The best figure of each is -6.3 ps for CRRD, -6.4 ps for
CMSD and -6.3 ps for CRRD-OG, all on the earlier RTL with the three modules
kept. On the current RTL they miss by 20.8 to 21.6 ps. On the release RTL,
whose fault manager registers the lost-event counts of the modules at its
input, ``make synth-crrd`` misses by 6.5 ps. Its worst paths are again the
wires of the sideband and accept of link 3 from IM(4) into CM(3), each a
single buffer that the estimate leaves to layout (-6.5 ps), and
``s_axis_tready`` of IM(2) to its output ports (-2.1 ps). The event output of
the IMs is no longer among the worst paths. The 51 minutes of that run were
spent on a machine loaded several times over. ``make synth-cmsd`` and
``make synth-crrd_og`` were not run on the release RTL.

Kept modules are built once each, with the times at their ports fixed before
the top is built. With the three modules kept, the worst paths by the layout
estimate are wires of the top level between kept modules. On the earlier RTL,
in ``make synth-crrd`` the accept and the sideband of link 7 from IM(7) to
CM(7) miss by 6.3 ps, and ``m_axis_tvalid`` of OM(7) to its output ports by
1.9 ps. In ``make synth-cmsd`` the accept and sideband of link 7 from IM(1) to
CM(7) miss by 6.4 ps, and ``m_axis_tvalid`` of OM(7) by 2.8 ps. In
``make synth-crrd_og`` the sideband and accept of link 0 from IM(4) to CM(0)
miss by 6.3 ps, and ``m_axis_tvalid`` of OM(7) by 2.7 ps. Each is a single
buffer that the estimate leaves to layout, given 41.6 to 42.5 ps between the
times that synthesis assigned to the two module ports and found to need 44.3
to 48.1 ps. As whole paths the IM to CM wires are far from the clock. The IM
drives the accept and the sideband from registers, and the CM alone
(``make synth-units``, below), with its inputs arriving 750 ps after the edge,
has no path with less than 939 ps of slack. That miss lies in how synthesis
shares the slack of each path between the two modules and the top-level wire.
``m_axis_tvalid`` instead passed through a gate behind the reset net of the
whole OM, which the current RTL removes.

On the current RTL with the three modules kept (``make synth-crrd`` and
``make synth-cmsd``), ``m_axis_tvalid`` is no longer among the four worst
paths from a module to an output port that the estimate lists. Wires from an
IM into a CM miss by 6.5 ps (link 7 from IM(1) to CM(7) in CRRD) and 6.6 ps
(link 3 from IM(7) to CM(3) in CMSD) as before. ``s_axis_tready`` of one IM,
which the reset of the IM gates as the reset of the OM gated
``m_axis_tvalid``, misses its output ports by 3.5 ps. The worst path of
each build, though, lies inside every IM. The ``dropped`` field of its event
output is needed 111.7 to 111.8 ps after the edge and leaves its register at
132.3 to 132.5 ps (-19.8 to -21.6 ps across the eight IMs of both builds). The fault manager adds these counts
to the number of events that its own queues lose in the same cycle, which
depends on the grant among its sources, and registers the sum. This sum came
with the counting of every lost event in the base RTL. Inside the IMs, paths
from the reset stage to the occupancy counters of the VOQ manager (CRRD) and
from the slot timer to a read stage of the buffer (CMSD) miss by 3.1 ps and
3.0 ps.

Two other arrangements were tried:

* Every kept module built in place, with the times of the whole design
  (``make synth-crrd_og`` on the base RTL), needed 9.4 GB after 14 minutes,
  still in word-level optimization, against about 5 GB for the whole run of a
  build with modules built once. The run was stopped to keep the shared
  machine from running out of memory, and gave no figure.
* With the CMs flattened into the top and the IMs and OMs kept
  (``make synth-crrd_og`` and ``make synth-cmsd`` on the current RTL), the
  wires from the IMs into the CM logic meet, and so does every path of the
  top level (+0.003 ps in CRRD-OG and +0.25 ps in CMSD, both on
  ``s_axis_tready`` from an IM to its output ports). The event output of
  every IM misses as with the modules kept (-19.1 to -21.6 ps), and paths
  inside the IMs from the slot timer of the dispatch matcher to the buffer
  monitor miss by up to 12.4 ps in CRRD-OG and 13.7 ps in CMSD. The flow
  therefore keeps all three modules.

The release RTL registers the dropped count of every module at the fault
manager's input, which gives the event output a whole cycle.

The CMs and OMs of ``make synth-cmsd`` come out as those of
``make synth-crrd``, since the scheme changes only the IMs.

.. list-table:: Modules of the whole builds on the current RTL
   :header-rows: 1

   * - module
     - run
     - instances
     - cells each
     - flops each
     - macros each
     - worst slack inside, layout estimate
   * - ``akm_input_module``
     - ``make synth-crrd``
     - 8
     - 325,680 to 329,811
     - 57,005 to 57,010
     - 136
     - -21.2 to -20.2 ps
   * - ``akm_central_module``
     - ``make synth-crrd``
     - 8
     - 16,863 to 16,888
     - 3,113
     - 0
     - +9.5 to +29.4 ps
   * - ``akm_output_module``
     - ``make synth-crrd``
     - 8
     - 272,853 to 277,449
     - 52,265 to 52,268
     - 33
     - +0.6 to +10.4 ps
   * - ``akm_fabric`` (CSR, fault manager, reset)
     - ``make synth-crrd``
     - 1
     - 68,345
     - 15,413
     - 0
     - -6.5 ps
   * - ``akm_input_module``
     - ``make synth-cmsd``
     - 8
     - 324,920 to 328,011
     - 57,338 to 57,342
     - 136
     - -21.6 to -19.8 ps
   * - ``akm_fabric`` (CSR, fault manager, reset)
     - ``make synth-cmsd``
     - 1
     - 68,347
     - 15,413
     - 0
     - -6.6 ps
   * - ``akm_input_module``
     - ``make synth-cmsd``, CMs flattened
     - 8
     - 326,313 to 328,051
     - 57,338 to 57,342
     - 136
     - -20.8 to -19.1 ps
   * - ``akm_output_module``
     - ``make synth-cmsd``, CMs flattened
     - 8
     - 273,076 to 276,756
     - 52,265 to 52,268
     - 33
     - +1.4 to +19.3 ps
   * - ``akm_fabric`` (CMs, CSR, fault manager, reset)
     - ``make synth-cmsd``, CMs flattened
     - 1
     - 198,021
     - 39,783
     - 0
     - +0.25 ps
   * - ``akm_input_module``
     - ``make synth-crrd_og``, CMs flattened
     - 8
     - 338,024 to 339,753
     - 57,646 to 57,650
     - 136
     - -21.6 to -19.5 ps
   * - ``akm_output_module``
     - ``make synth-crrd_og``, CMs flattened
     - 8
     - 272,944 to 277,598
     - 52,265 to 52,268
     - 33
     - +0.6 to +12.2 ps
   * - ``akm_fabric`` (CMs, CSR, fault manager, reset)
     - ``make synth-crrd_og``, CMs flattened
     - 1
     - 205,672
     - 40,703
     - 0
     - +0.003 ps

The unbuffered worst path of every build runs from the slot timer of the
dispatch matcher of an IM through the write-data select of the buffer to the
write data of one bank, which drives the four macro pairs of the 1,024-row
bank. Its last net, unbuffered, costs 1,383 ps in CRRD on the earlier RTL.
The layout estimate buffers it.

A whole build needs about 5 GB free for its whole run. An earlier run of
``make synth-cmsd`` was stopped by the operating system when the shared
machine ran out of memory (4.5 GB after 34 minutes, still mapping). At 512
cells, 41% of the gates of that run came from the next-pointer arrays and 37%
from the free-list rows, all in flops, and these arrays are now register-file
macros.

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

Four paths missed the clock in earlier whole builds and were changed in the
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
* ``m_axis_tvalid`` was the valid register of the egress port gated with the
  reset of the OM, whose net reaches all 52,000 flops of the module. The
  valid register is now cleared by that reset at once as well as at the
  clock, so the output leaves the module straight from a register and still
  falls as soon as ``rst_n`` does. The lint waiver for the reset that is
  used both ways gives this reason.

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

* No build passes. CRRD-OG and CMSD were each run twice on the current RTL
  (the first CRRD-OG run stopped), and CRRD once on the current and once on
  the release RTL. The CMSD and CRRD-OG builds of the release RTL, with the
  register that removes the miss on the event output, were not run.
* ``make synth-crrd_og`` was not run on the current RTL with the three
  modules kept, so the current flow has no CRRD-OG figure.
* ``make synth-units`` was not run again after the pointer sets and the
  2,048-cell buffers were merged.
* Hold is not timed here.
