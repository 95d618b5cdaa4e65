Layout
======

``make pnr`` places and routes the 16-port build of the fabric
(``N = M = K = 4``) from the same RTL and the same constraints as synthesis.
The CRRD build is laid out. The CMSD and CRRD-OG builds are not laid out,
since they differ from CRRD only in the matcher of the input module and the
open-grant logic of the central module, which ``make synth`` times at full
size.

The whole 16-port build synthesizes to 1,208,746 cells (``make pnr-gate``),
far past the 40,000 cells that one layout run can take here, so the layout
runs unit by unit from one configuration and one constraint file:

#. The IM, the CM and the OM, each laid out alone as a block with the
   fabric constraints on its own ports.
#. The top level (``akm_fabric`` with its CSR block, fault manager and reset
   stages), with the 12 unit instances as macros taken from the abstracts of
   those three layouts.

The four instances of each unit have the same parameters. The index of an
instance enters at an input pin (``module_index`` of the IM and OM,
``central_index`` of the CM), which the top ties to a constant, so one layout
of each unit serves all four instances. The equivalence check of a unit
holds for every value of its index, because the index is an input there.
Synthesis of the top names each unit box by its module and parameters, and
``syn/block_views.py`` refuses a box whose parameters differ from those with
which its unit was laid out. The equivalence check of the top compares the
pins of every unit instance, the tied index among them.

Buffer capacity
---------------

.. list-table::
   :header-rows: 1

   * - buffer
     - cells
     - banks
     - storage per bank
   * - IM
     - 512
     - 16 of 256 rows by 288 bits
     - one ``fakeram7_256x256`` and one ``fakeram7_256x32`` macro
   * - OM
     - 128 (8 cells for each of the 16 pairs)
     - 16 of 64 rows by 288 bits
     - one ``fakeram7_64x256`` and one ``fakeram7_64x28`` macro, and 4 bits
       of every word in flops

The IM capacity of the layout build is 512 cells, set by the ``ImCapacity``
parameter of ``akm_fabric`` (``BufferCapacity`` of the IM laid out alone).
At 16 ports an IM holds 16 VOQs, so 512 cells give each VOQ the same 32 cells
on average as 2,048 cells over 64 VOQs at full size. The 1,024-row banks of
the full-size IM, and the macro select that they need, are therefore not
laid out here. Each IM also holds one ``fakeregfile_128x64`` macro of list
state.

Flow
----

.. list-table::
   :header-rows: 1

   * - step
     - files
   * - Synthesis of each unit at the slow corner, with the libraries,
       cells to avoid and constraints of ``make synth``. It also writes the
       intermediate stages that guide the equivalence check, and the RTL
       reference of that check.
     - ``tools/pnr.mk``
   * - Floorplan, placement, clock tree, routing and the GDS merge in the
       stock OpenROAD flow. ``LAYOUT_UNIT`` selects the unit.
     - ``syn/config.mk``, ``syn/akm_fabric.sdc``
   * - Sign-off figures written at the end of the final report: worst setup
       and hold slack per corner from the routed parasitics, nets without
       wires, cell and macro counts and areas.
     - ``syn/layout_figures.tcl``
   * - Check of those figures, of the detailed router's DRC count and of
       the outcome of the equivalence check. A missing report, section or
       figure, or a line that cannot be parsed, fails the check.
     - ``syn/check_layout.py``
   * - Equivalence of the routed netlist with the RTL of the unit.
     - ``tools/pnr.mk``
   * - Abstracts of the units for the top level, one per unit box, each
       checked against the parameters of its unit's layout.
     - ``syn/block_views.py``
   * - Sides of the port and fabric pins of the IM and OM laid out alone.
     - ``syn/unit_pins.tcl``
   * - Fixed places of the units in the top level, and the ingress and
       egress pins of each module on the die edge beside it.
     - ``syn/top_units.tcl``, ``syn/top_macros.tcl``, ``syn/top_pins.tcl``
   * - Power grid of the top level.
     - ``syn/pdn_top.tcl``
   * - Gate-level test of the whole synthesized 16-port netlist.
     - ``dv/gate/``

The timing corners are WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V,
25 C) of the ASAP7 RVT libraries. The RAM macros have one Liberty model,
which both corners use. The clock is 2,500 ps (400 MHz) and every data port
has separate minimum and maximum input and output delays, as described in
the synthesis document under "Constraints". The units see those delays at
their own ports. Their index pins are false paths, because the top ties them
to constants.

In the top level the four IMs stand in a column at the left edge of the core
and the four OMs in a column at the right edge, each centered in a quarter of
the core height, with the CMs in a column at the middle. Every unit is placed
unturned. The pins of the ingress ports of an IM are placed on the left edge
of the die within the height of that IM, and the egress pins of an OM on the
right edge beside it, so that no port crosses the die. In the layout of the
unit the same pins are put on the side that faces them: the left side of the
IM (``s_axis_*``) and the right side of the OM (``m_axis_*``). The fabric
pins (``link``, ``sched``, ``notices`` and ``credits``) are put on the
opposite side, which faces the middle of the die. Every unit pin is kept at
least 5 routing tracks from the next one, which spreads the 1,444 fabric
pins of the IM and the 1,232 of the OM along most of their side. The other
pins (``control``, ``regs``, ``events``, the index, clock and resets) are
left to the pin placer. No signal runs between the index pins and another
unit, as each of them is tied to a constant in the top.

The IM is laid out at 32% utilization with a placement density of 0.50 and
a 4 um halo round each RAM macro, against 40%, 0.55 and 2 um for the OM.
The IM routes among its 33 macros in the middle of the unit, and at the
settings of the OM its detailed router left violations there.

The credit buses from the OMs to the IMs and the dispatch notices from the
IMs to the OMs cross the die. Each of them enters a register at the input
of its unit, before any logic, so that the wire has nearly the whole
cycle.

The units route on M2 to M6 and bring their power grid out as M6 pins. The
top level routes on M2 to M7 and straps M7 across the units, so that its
grid drops vias onto their M6 pins.

Pass criteria
-------------

Each unit and the top level must have every net routed, no DRC violation
left by the detailed router, and no negative setup or hold slack at WC and
BC. The equivalence check of each routed netlist must end with exit status
0. No other outcome, including a check that stops without an answer, is a
pass.

The RTL reference of every equivalence check, of the units and of the top
level, must hold no unknown value, so that no point of the netlist is left
free to take any value. The check refuses to run on a reference that holds
one, and ``syn/check_layout.py`` fails the layout. The update logic of the
registers that once gave such values (the buffer read and write flags, the
ingress write flag, the egress output register and the indirect wait count of
the register block) now writes the next value in every branch, and the link
receiver of the OM no longer reads past the end of its expectation array at
16 ports.

Gate-level test
---------------

``make pnr-gate`` synthesizes the whole 16-port build into one flat netlist
and runs ``dv/gate/tb_fabric_gate.sv`` on it in four-state simulation, with
the PDK's cell models and the project's RAM models from ``dv/sram``. Every
register starts unknown. Reset is held for 16 cycles, and from its release
to the end of the test every cycle checks that ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are known. The test
then reads the control register and runs the traffic of ``top_uniform_crrd``
(uniform Bernoulli arrivals at 30% and then 70% load for 600 slots each, with
every egress port ready 90% of the time). Each cell must arrive once, intact,
on its own egress port, without ``tuser``, and in order among the cells of
its ingress and egress port pair. The RTL testbench of ``top_uniform_crrd``
cannot run on a netlist, as it watches internal signals, so this test checks
only at the ports.

Results
-------

The figures below are from the two layout attempts made on the RTL with the
register stages at the credit inputs of the IM and the notice inputs of the
OM. The first attempt left the fabric pins of the IM and OM to the pin
placer. The second put them on the side facing the middle, as described
above, and gave the IM its larger die and halo. Each unit was run through its
own targets (``pnr-synth-*``, ``pnr-flow-*``, ``pnr-eq-*`` and
``pnr-check-*``). The times are wall-clock times of layout and abstracts
together, taken while other jobs kept the machine's 8 cores loaded, and the
memory is the peak of the largest single process. Cell counts exclude
filler, tap and decap cells, and the area counts the standard cells and
macros placed.

.. list-table:: Units, ``make pnr``
   :header-rows: 1

   * - unit
     - cells
     - registers
     - macros
     - area (um2)
     - die (um)
     - setup slack WC / BC (ps)
     - hold slack WC / BC (ps)
     - nets unrouted
     - router DRC violations
     - equivalence
     - time (min)
     - peak memory (GB)
   * - CM(0)
     - 8,695
     - 1,567
     - 0
     - 1,109
     - 64.3 x 64.3
     - 1,486.9 / 1,605.4
     - 40.7 / 22.5
     - 0 of 9,852
     - 0
     - equal
     - 4.7
     - 0.4
   * - OM(0), second attempt
     - 185,239
     - 28,788
     - 32
     - 50,943
     - 346.4 x 346.4
     - 283.4 / 1,056.1
     - 58.5 / 22.5
     - 0 of 191,165
     - 0
     - equal
     - 38.9
     - 4.3
   * - OM(0), first attempt
     - 184,073
     - 28,788
     - 32
     - 50,740
     - 346.4 x 346.4
     - 250.9 / 1,060.3
     - 57.8 / 20.9
     - 0 of 189,998
     - 0
     - equal
     - 14.9
     - 3.9
   * - IM(0), second attempt
     - 149,140 (synthesis)
     - 29,205 (synthesis)
     - 33
     - 77,555 (after global routing)
     - 477.3 x 477.3
     - 262.3 at WC after the clock tree step, -348.3 after global routing
     - 17.2 at WC after the clock tree step, -4.0 after global routing
     - not reached
     - 930 when stopped
     - not run
     - 41.5 (layout until the stop in detailed routing)
     - 5.1
   * - IM(0), first attempt
     - 149,140 (synthesis)
     - 29,205 (synthesis)
     - 33
     - 75,613 (after global routing)
     - 427.2 x 427.2
     - 281.6 at WC after the clock tree step, -111.9 after global routing
     - not reached
     - unrouted nets left
     - 900
     - not run
     - 51.3 (placement to the end of routing)
     - 4.5

``syn/check_layout.py`` passed CM(0) and both OM(0) layouts from their
reports. The equivalence checks of CM(0) and OM(0) ended with exit status 0,
the OM of the second attempt in 4.3 minutes and 2.8 GB on three threads,
together with its report check. Each check starts from 8 cycles of reset and
treats the registers as free, since synthesis merges and removes some. The
references of IM(0), CM(0), OM(0) and the top level were all written from
this RTL, and none of them holds an unknown value.

The IM did not route in either attempt. In the first attempt the macro
placer arranged the 33 macros from pins left on any side. Global routing
passed (142% of the routing capacity at the worst place, 7% of the die over
100%), but the detailed router ended with 900 violations and unrouted nets
after 37.5 minutes, among the RAM macros in the middle of the unit (x 200 to
300 um, y 150 to 200 um). An earlier run with all fabric pins on the right
side of the 427 um die had stopped in global routing with congestion (147%
at the worst place, 10% of the die over 100%).

In the second attempt global routing passed with 9% of the die over 100%, up
to 143% near (293.0, 314.6) um, again in the middle of the unit among the
macros. Setup slack after global routing was -348.3 ps at WC. The timing
repair of that step had last reported the path from
``u_dispatch_matcher.u_slot_timer.slot_cycle[0]`` to the output
``s_axis_tready[0]`` at -101.7 ps, before the repaired nets were routed
again. The detailed router converged faster than in the first attempt (1,713
violations after its fifth iteration, against 5,865), and 930 violations
were left at the last progress line of the sixth iteration. The process was
then killed by the operating system at 5.1 GB after 13.0 minutes, when the
machine ran out of memory, so the second attempt has no final violation
count.

.. list-table:: Top level, ``make pnr``
   :header-rows: 1

   * - step
     - first attempt
     - second attempt
   * - synthesis
     - 30,751 cells, 7,449 registers, 12 unit instances
     - the same netlist
   * - unit abstracts used
     - CM and OM final, IM after its global routing
     - CM and OM final, IM after its placement
   * - placement, WC with estimated wires
     - worst setup slack -3,545.7 ps after resizing and -2,884.4 ps after
       detailed placement, at least 400 failing endpoints
     - worst setup slack -2,029.0 ps after resizing and -1,483.5 ps after
       detailed placement (total -1,273 ns), at least 400 failing
       endpoints
   * - clock tree step
     - stopped in the timing repair after 2.0 minutes, when the process
       reached 14.8 GB and was killed
     - the tree was built (7,461 sinks, 986 clock buffers, 169 levels, skew
       1,140.8 ps, latency up to 6,447.8 ps), and the timing repair was
       killed by the operating system after 2.2 minutes at 7.6 GB, when
       the machine ran out of memory
   * - routing, hold timing, equivalence and report check
     - not reached
     - not reached

In the first attempt the worst path ran from the credit output
``credits[2].message[3]`` of OM(1) to the credit input
``credits[6].message[3]`` of IM(3), through 5,118 ps of buffered wire. The
400 worst endpoints were all fabric inputs of the units: credit inputs of
the IMs (150, down to -3,546 ps), link data inputs of the OMs from the CMs
(174, down to -2,276 ps) and notice inputs of the OMs (72, down to
-2,480 ps). The fabric pins, left to the pin placer, lay on any side of
their unit, and the wires between them went round the 427 um IMs and the
346 um OMs.

With the fabric pins facing the middle the worst slack after detailed
placement improved from -2,884.4 ps to -1,483.5 ps. The worst path runs from
the register ``u_fault_manager.resync_index[3]`` of the top level to the
input ``control.ctrl[3]`` of OM(0), through 3,139 ps of buffered wire. The
``control`` pins of the units are still left to the pin placer. The 400
worst endpoints after detailed placement are listed below.

.. list-table:: Top level, 400 worst setup endpoints at WC after placement, second attempt
   :header-rows: 1

   * - endpoints
     - count
     - worst slack (ps)
   * - OM link inputs from the CMs (``link``)
     - 232
     - -1,349
   * - IM credit inputs (``credits``)
     - 47
     - -1,272
   * - OM notice inputs (``notices``)
     - 43
     - -1,190
   * - OM fault control inputs (``control``)
     - 17
     - -1,483
   * - CM link inputs (``link_in``)
     - 16
     - -1,080
   * - register inputs of the fault manager
     - 19
     - -1,048
   * - unit register bus inputs (``regs``) of the OMs and IMs
     - 13
     - -1,264
   * - schedule inputs (``sched``) of the CMs and IMs
     - 13
     - -1,051

No ingress or egress port is among them in either attempt.

.. list-table:: Gate-level test, ``make pnr-gate``
   :header-rows: 1

   * - netlist
     - cycles
     - cells delivered
     - cycles with an unknown control output
     - result
   * - 1,208,746 cells, 243,886 registers
     - 9,811
     - 9,480 of 9,480
     - 0
     - passed

The figures are from the last run, on the RTL with the lost-event register
of the fault manager, the round-robin resync service and the link receiver
changes of the design review. An earlier run before those changes gave
1,212,194 cells and the same result. Synthesis of the gate-level netlist
took 4.2 minutes and 3.8 GB, and its simulation 1.8 minutes and 2.0 GB, in
that earlier run.

Not run
-------

* The top level has neither routing nor hold timing after the clock tree,
  equivalence check or report check. Both attempts stopped in the timing
  repair of the clock tree step, and no third attempt was made. The clock
  tree of the second attempt, 169 levels deep with 1,140.8 ps of skew across
  the die, must also be fixed before the top level can close timing.
* The equivalence check and report check of the IM were not run, as it has
  no routed netlist in either attempt.
* IM(1) to IM(3), CM(1) to CM(3) and OM(1) to OM(3) are not laid out alone,
  and the CMSD and CRRD-OG builds are not laid out.
* The full-size IM buffer (2,048 cells, 1,024-row banks) is not laid out.
* The RTL testbench of ``top_uniform_crrd`` does not run on the netlist. Its
  schedule check against the transaction model and its bound checkers need
  internal signals that synthesis removes.
