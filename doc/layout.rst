Layout
======

``make pnr`` places and routes the 16-port build of the fabric
(``N = M = K = 4``) from the same RTL and the same constraints as synthesis.
The CRRD build is laid out. The CMSD and CRRD-OG builds are not laid out,
since they differ from CRRD only in the matcher of the input module and the
open-grant logic of the central module, which ``make synth`` times at full
size.

The whole 16-port build synthesizes to 1,204,082 cells (``make pnr-gate``),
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
   * - Check of those figures and of the detailed router's DRC count. A
       missing report, section or figure, or a line that cannot be parsed,
       fails the check.
     - ``syn/check_layout.py``
   * - Equivalence of the routed netlist with the RTL of the unit.
     - ``tools/pnr.mk``
   * - Abstracts of the units for the top level, one per instance name.
     - ``syn/block_views.py``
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
the core height, with the CMs in a column at the middle. The pins of the
ingress ports of an IM are placed on the left edge within the height of that
IM, and the egress pins of an OM on the right edge beside it, so that no
port crosses the die. The credit buses from the OMs to the IMs do cross it.
They leave the OM from a register and enter a register at the IM input,
which gives them the whole cycle.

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

The figures below are from one run of ``make pnr`` on the RTL with the
register stage at the credit inputs of the IM. The run times are the sums of
the flow's steps up to the final report, without the abstracts for the top
level. They were measured while other jobs kept the machine's 8 cores loaded
several times over, so they are upper bounds. Cell counts exclude filler,
tap and decap cells, and the area counts the standard cells and macros
placed.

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
     - layout time (min)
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
     - 2.2
   * - IM(0)
     - 218,087
     - 29,238
     - 33
     - 77,786
     - 427.2 x 427.2
     - 317.3 / 1,034.3
     - 54.5 / 22.2
     - 0 of 224,522
     - 0
     - equal
     - 47.8
   * - OM(0)
     - 179,709
     - 28,700
     - 32
     - 50,183
     - 346.0 x 346.0
     - 422.2 / 1,123.6
     - 55.2 / 23.2
     - 0 of 185,708
     - 0
     - equal
     - 48.0
   * - top level
     - 30,418 (synthesis)
     - 7,401
     - 12 units
     -
     -
     - not reached
     - not reached
     - not reached
     - not reached
     - not run
     - not run

The equivalence checks of the routed netlists took 3.1 minutes and 4.7 GB
(IM), 5.6 minutes and 4.2 GB (OM) and 13 seconds (CM), each on four threads.
Each starts from 8 cycles of reset and treats the registers as free, since
synthesis merges and removes some. The CM reference holds no unknown value,
and its check gives the netlist no freedom. The IM and OM references still
hold unknown values (see the known issues), and there the netlist may take
any value.

.. list-table:: Gate-level test, ``make pnr-gate``
   :header-rows: 1

   * - netlist
     - cycles
     - cells delivered
     - cycles with an unknown control output
     - result
   * - 1,217,169 cells, 243,578 registers
     - 9,811
     - 9,480 of 9,480
     - 0
     - passed

Synthesis of the gate-level netlist took 29 minutes and its simulation
8 minutes on the loaded machine.

Not run
-------

* The layout of the top level did not finish on this RTL. Its second
  attempt, with the IM credit register stage, the fixed unit places and
  the pin constraints, was stopped for lack of time at the start of the
  clock tree step. After placement the worst setup slack at WC was
  -3,506 ps with estimated wires (-1,844 ps in the first attempt at the
  same point), and the total was -5,438 ns. The worst paths run from the
  ingress pins on the left edge to the data inputs of the IM beside them
  (-2.4 to -3.5 ns), because the IM's own pins for those inputs lie on
  other sides of the 427 um unit and the wires go round it, and the IM's
  timing model needs the data 938 ps before its clock. The notices from
  every IM to every OM are next (-2.2 ns at the OM's notice inputs), as
  they cross the die between the columns and end in logic. No credit path
  was among the eight worst endpoints. The notice buses now have a register
  at the OM input, which no layout has run with yet. The routing, hold timing,
  equivalence check and report check of the top level were not run.
* IM(1) to IM(3), CM(1) to CM(3) and OM(1) to OM(3) are not laid out alone,
  and the CMSD and CRRD-OG builds are not laid out.
* The full-size IM buffer (2,048 cells, 1,024-row banks) is not laid out.
* The RTL testbench of ``top_uniform_crrd`` does not run on the netlist. Its
  schedule check against the transaction model and its bound checkers need
  internal signals that synthesis removes.
