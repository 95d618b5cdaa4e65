Layout
======

``make pnr`` places and routes the 16-port build of the fabric
(``N = M = K = 4``) from the same RTL and the same constraints as synthesis.
The CRRD build is laid out. The CMSD and CRRD-OG builds are not laid out,
since they differ from CRRD only in the matcher of the input module and the
open-grant logic of the central module, which ``make synth`` times at full
size.

The whole 16-port build synthesizes to 1,212,400 cells (``make pnr-gate``),
far past 40,000 cells, so the layout runs unit by unit from one
configuration and one constraint file:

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
which its unit was laid out, or whose port bits or directions differ from
the signal pins of its unit's abstract. The equivalence check of the top compares the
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
       checked against the parameters and pins of its unit's layout.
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

The figures below are from one run of each unit and two runs of the top
level, on the RTL in which the index of each unit is an input pin. The
units were run side by side through ``make pnr-unit-cm``, ``make pnr-unit-om`` and
``make pnr-unit-im``, each on three threads, while other jobs kept the
machine's 8 cores loaded. The top level was then run with the final
abstracts of all three units, as described below. The times are
wall-clock times of layout and abstracts together, and the memory is the
peak of the largest single process. Cell counts exclude filler, tap and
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
   * - CM
     - 8,929
     - 1,618
     - 0
     - 1,142.6
     - 65.3 x 65.3
     - 1,487.7 / 1,604.0
     - 36.7 / 25.3
     - 0 of 10,103
     - 0
     - equal
     - 0.9
     - 0.4
   * - OM
     - 178,311
     - 28,881
     - 32
     - 50,283.5
     - 346.5 x 346.5
     - 407.9 / 1,137.0
     - 34.7 / 13.4
     - 0 of 184,250
     - 0
     - no answer (exit status 2)
     - 6.7
     - 3.6
   * - IM
     - 237,827
     - 29,307
     - 33
     - 79,435.5
     - 477.9 x 477.9
     - 214.2 / 1,003.7
     - 37.8 / 24.6
     - 0 of 244,281
     - 0
     - equal
     - 7.6
     - 3.8

The IM routed for the first time. Its detailed router went from 18,421
violations after the first pass to 511 after the fifth and to none at the
end. The pin placement put the 1,444 fabric pins of the IM and the 1,232 of
the OM on the side facing the middle.

The equivalence checks of the CM and the IM ended with exit status 0, in 4
and 56 seconds on three threads. Each check starts from 8 cycles of reset
and treats the registers as free, since synthesis merges and removes some.
The index is an input of the unit in both designs, so each proof holds for
every index. The references of the three units and of the top level hold no
unknown value.

The equivalence check of the OM ended after 95 seconds with exit status 2,
no answer. Its rule against new pulses on clears found no register of the
reference to pair with the register ``u_reset_stage.rst``, which clears the
four egress valid registers (``out_valid`` of ``akm_egress_port``)
asynchronously. The check lists that register as reset to 0 in the netlist,
where the reference resets it to 1, and the kit's flip-flop that holds it has
only an inverted output. The same job on the synthesized OM netlist gives
the same answer, so it comes from the asynchronous clear and not from the
layout. A copy of the job without that rule, run by hand, proved the routed
OM equal in 56 seconds, which is not a pass because glitches on clears then
go unchecked. ``syn/check_layout.py`` passed the CM and the IM and failed
the OM on the equivalence outcome alone.

The top level ran twice through ``make pnr-unit-top``, on the same netlist
and with the same settings. The first run was killed by the operating
system in the timing repair of its clock tree step, when the machine ran out
of memory while other jobs, one of them a check of the OM, shared it. The
second run was started when 18 GB of memory were free, and it reached the end
of the flow.

.. list-table:: Top level, ``make pnr``
   :header-rows: 1

   * - step
     - first run
     - second run
   * - synthesis
     - 31,023 cells and 7,599 registers, with the 12 unit instances as
       three boxes, one per unit
     - the same netlist
   * - unit abstracts used
     - CM, OM and IM final
     - the same
   * - placement, WC with estimated wires
     - worst setup slack -2,096.3 ps after resizing and -1,542.3 ps after
       detailed placement (total -1,795.9 ns)
     - the same
   * - clock tree step
     - the tree was built (7,611 sinks, 804 clock buffers, 48 levels, skew
       816.0 ps, latency 1,356.8 to 2,172.7 ps), and the timing repair was
       killed after 55 seconds at 15.8 GB
     - the same tree. The repair ended at -1,426.0 ps of setup slack at WC
       (8,510 failing endpoints) with 4,129 endpoints failing hold, after
       its hold repair had reached its limit of 101,037 buffers. 1.9
       minutes, 19.0 GB
   * - global routing
     - not reached
     - 8 edges left with more wires than free tracks. The hold repair
       added 121,546 buffers, and left -1,537.8 ps of setup slack at WC and
       -329.3 ps of hold slack at BC (9,131 and 3,055 failing endpoints).
       6.9 minutes, 21.3 GB
   * - detailed routing
     - not reached
     - no violation left after 7 iterations (46,153 after the first). 17.8
       minutes, 11.7 GB
   * - final figures
     - not reached
     - 455,805 cells, 7,611 registers, 12 macros, area 1,457,499.8 um2, die
       2,176.2 x 2,176.2 um, 0 of 475,585 nets unrouted. Setup slack
       -1,174.3 ps at WC and -0.3 ps at BC, hold slack -74.4 ps at WC and
       -224.9 ps at BC (11,010 endpoints failing setup and 680 failing
       hold)
   * - equivalence
     - not reached
     - the routed netlist was refused (exit status 3), see below
   * - report check
     - not reached
     - failed on the slack at both corners and on the equivalence outcome
   * - time
     - 3.4 minutes for the whole target, to the stop
     - 35.5 minutes for the whole target, with a peak of 21.3 GB in global
       routing

The worst path after detailed placement runs from the link output
``link_out[3].data[106]`` of CM(0) to the link input ``link[0].data[106]``
of OM(3), through 46 buffers and 3,243 ps of wire and buffering. The 400
worst endpoints after detailed placement are listed below. No ingress or
egress port is among them.

.. list-table:: Top level, 400 worst setup endpoints at WC after placement
   :header-rows: 1

   * - endpoints
     - count
     - worst slack (ps)
   * - OM link inputs from the CMs (``link``)
     - 269
     - -1,542
   * - IM credit inputs (``credits``)
     - 41
     - -1,439
   * - register inputs of the fault manager
     - 39
     - -1,411
   * - IM register bus inputs (``regs``)
     - 22
     - -1,326
   * - OM notice inputs (``notices``)
     - 14
     - -1,199
   * - schedule inputs (``sched``) of the CMs and IMs
     - 7
     - -1,334
   * - fault control inputs (``control``) of the IMs and OMs
     - 7
     - -1,529
   * - CM link inputs (``link_in``)
     - 1
     - -1,091

The worst setup path of the routed top level runs from the clock pin of
IM(1) to the output ``s_axis_tready[6]``. The clock reaches the IM 1,457.6 ps
after the clock port, and the IM drives the output 1,406.1 ps after its own
clock pin, against the 1,750 ps that the output delay leaves. The worst hold
path runs from the input ``paddr[9]`` to the register ``u_csr.state[1]`` at
BC. The port delays of the constraints count from the clock at the port,
while the clock tree of the top reaches its registers and units 1.4 to
2.2 ns later. Every output of the top therefore loses that latency in setup
and every input gains it as a hold requirement, which the hold repair met
with buffers. Those buffers are most of the 455,805 cells.

The equivalence check refused the routed top level because its unit
abstracts and the unit boxes of the top differ in the width of the notice
ports. Laid out alone, the IM and the OM take the default width of the
notice interface, which has 8 links (``valid`` of 8 bits and ``port`` of 24
bits for each notice port). In the top the interface has the 4 links of the
16-port build. The router left the upper notice outputs of each IM and the
upper notice inputs of each OM unconnected. In the routed units the IM ties
those outputs low and the OM reads none of those inputs, but the equivalence
checks of the IM and the OM compare each unit with its RTL at the default
width only. The CM has no such port. The same job, run by hand on a copy of
the routed top level from which the unconnected notice bits were taken out,
proved it equal to its RTL in 17 seconds, with the 12 unit instances
compared at their pins.

Two earlier attempts, on RTL that took the index as a parameter, laid out
index 0 of each unit only and used its abstract for the other indices. In
them the CM and OM passed, the IM stopped in detailed routing (900 and 930
violations), and the top level stopped in the timing repair of its clock
tree, after -2,884.4 and -1,483.5 ps of setup slack at WC after detailed
placement.

.. list-table:: Gate-level test, ``make pnr-gate``
   :header-rows: 1

   * - netlist
     - cycles
     - cells delivered
     - cycles with an unknown control output
     - result
   * - 1,212,400 cells, 244,857 registers
     - 9,811
     - 9,480 of 9,480
     - 0
     - passed

Synthesis of the gate-level netlist took 0.8 minutes and 2.9 GB, and its
simulation 0.5 minutes and 2.1 GB.

Not run
-------

* The equivalence check of the top level has not compared its routed
  netlist, which it refused for the width of the notice ports.
* The equivalence check of the OM gave no answer, so the OM layout is not
  proved equal to its RTL.
* The CMSD and CRRD-OG builds are not laid out.
* The full-size IM buffer (2,048 cells, 1,024-row banks) is not laid out.
* The RTL testbench of ``top_uniform_crrd`` does not run on the netlist. Its
  schedule check against the transaction model and its bound checkers need
  internal signals that synthesis removes.
