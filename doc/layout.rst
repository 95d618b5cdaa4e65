Layout
======

``make pnr`` places and routes the 16-port build of the fabric
(``N = M = K = 4``) from the same RTL and the same constraints as synthesis.
The CRRD build is laid out. The CMSD and CRRD-OG builds are not laid out,
since they differ from CRRD only in the matcher of the input module and the
open-grant logic of the central module, which ``make synth`` times at full
size.

The whole 16-port build synthesizes to 1,212,194 cells (``make pnr-gate``),
far past the 40,000 cells that one layout run can take here, so the layout
runs unit by unit from one configuration and one constraint file:

#. IM(0), CM(0) and OM(0), each laid out alone as a block with the fabric
   constraints on its own ports.
#. The top level (``akm_fabric`` with its CSR block, fault manager and reset
   stages), with the 12 unit instances as macros taken from the abstracts of
   those three layouts.

The other module indices (IM(1) to IM(3), CM(1) to CM(3), OM(1) to OM(3))
differ from index 0 only in constants that name the module (register
decode, event locations and the source of credit messages). They are not
laid out. In the top level each of them is placed as a copy of the index 0
abstract under its own name, which has the same pins, size and timing
model.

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
   * - Abstracts of the units for the top level, one per instance name.
     - ``syn/block_views.py``
   * - Side of the port pins of the IM and OM laid out alone.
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
their own ports.

In the top level the four IMs stand in a column at the left edge of the core
and the four OMs in a column at the right edge, each centered in a quarter of
the core height, with the CMs in a column at the middle. Every unit is placed
unturned. The pins of the ingress ports of an IM are placed on the left edge
of the die within the height of that IM, and the egress pins of an OM on the
right edge beside it, so that no port crosses the die. In the layout of the
unit the same pins are put on the side that faces them: the left side of the
IM (``s_axis_*``) and the right side of the OM (``m_axis_*``). The other
pins of a unit are left to the pin placer, because the first IM layout with
all its fabric pins on its right side failed global routing with
congestion.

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

The figures below are from the last run of each step of ``make pnr`` on the
RTL with the register stages at the credit inputs of the IM and the notice
inputs of the OM. Each unit was run through its own targets
(``pnr-synth-*``, ``pnr-flow-*``, ``pnr-eq-*`` and ``pnr-check-*``). The
times are wall-clock times of synthesis, layout and abstracts together,
taken while other jobs kept the machine's 8 cores loaded, and the memory is
the peak of the largest single process. Cell counts exclude filler, tap and
decap cells, and the area counts the standard cells and macros placed.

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
   * - OM(0)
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
   * - IM(0)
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

``syn/check_layout.py`` passed CM(0) and OM(0) from their reports. The
equivalence checks of CM(0) and OM(0) ended with exit status 0, the OM in
2.3 minutes and 2.8 GB on three threads. Each starts from 8 cycles of reset
and treats the registers as free, since synthesis merges and removes some.
The references of IM(0), CM(0), OM(0) and the top level were all written
from this RTL, and none of them holds an unknown value. The two checks that
ran therefore left no point of the netlist free, and the checks of the IM
and the top level, which were not reached, will run with none either.

The IM did not route. In the first run, with its ingress pins on the left
side and all its fabric pins on the right side, global routing stopped with
congestion (147% of the routing capacity at the worst place, 10% of the die
over 100%). In the second run only the ingress pins were placed, on the left
side. Global routing then passed (142% at the worst place, 7% over 100%),
but the detailed router ended with 900 violations and unrouted nets after
37.5 minutes. The violations lie in the middle of the unit (x 200 to 300 um,
y 150 to 200 um), among the RAM macros, and not at the pins. The macro
placer places the 33 macros of the IM from the pin positions, and the
earlier layout with every pin left to the pin placer routed with no
violation, so the changed macro arrangement is the likely cause.

.. list-table:: Top level, ``make pnr``, one attempt
   :header-rows: 1

   * - step
     - result
   * - synthesis
     - 30,751 cells, 7,449 registers, 12 unit instances
   * - placement, WC with estimated wires
     - worst setup slack -3,545.7 ps, total -3,182 ns, at least 400
       failing endpoints
   * - clock tree step
     - stopped in the timing repair after 2.0 minutes, when the process
       reached 14.8 GB and was killed
   * - routing, hold timing, equivalence and report check
     - not reached

The top level was laid out with the IM abstract written after the global
routing of the second IM run, because the final one did not exist. Its
worst path runs from the credit output ``credits[2].message[3]`` of OM(1)
to the credit input ``credits[6].message[3]`` of IM(3), through 5,118 ps of
buffered wire. The 400 worst endpoints are all fabric inputs of the units:
credit inputs of the IMs (150, down to -3,546 ps), link data inputs of the
OMs from the CMs (174, down to -2,276 ps) and notice inputs of the OMs (72,
down to -2,480 ps). No ingress or egress port is among them, whereas before
the ingress pins faced the edge the ingress data were the worst paths at
-3,506 ps. The fabric pins, left to the pin placer, lie on any side of their
unit, and the wires between them go round the 427 um IMs and the 346 um OMs.

.. list-table:: Gate-level test, ``make pnr-gate``
   :header-rows: 1

   * - netlist
     - cycles
     - cells delivered
     - cycles with an unknown control output
     - result
   * - 1,212,194 cells, 243,833 registers
     - 9,811
     - 9,480 of 9,480
     - 0
     - passed

Synthesis of the gate-level netlist took 4.2 minutes and 3.8 GB, and its
simulation 1.8 minutes and 2.0 GB.

Not run
-------

* The top level has neither routing nor hold timing, equivalence check or
  report check. Its only attempt on this RTL stopped in the clock tree
  step, and no second attempt was started, because the IM did not route and
  the fabric pins of the IM and OM must first face the middle of the die.
* The equivalence check and report check of the IM were not run, as it has
  no routed netlist.
* IM(1) to IM(3), CM(1) to CM(3) and OM(1) to OM(3) are not laid out alone,
  and the CMSD and CRRD-OG builds are not laid out.
* The full-size IM buffer (2,048 cells, 1,024-row banks) is not laid out.
* The RTL testbench of ``top_uniform_crrd`` does not run on the netlist. Its
  schedule check against the transaction model and its bound checkers need
  internal signals that synthesis removes.
