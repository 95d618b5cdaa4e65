Verification
============

Transaction model
-----------------

The transaction model (``akm_dispatch_model`` in ``dv/model/akm_model_pkg.sv``)
predicts, slot by slot, which VOQ each link LI(i,r) serves in every data slot.
It was written from the specification (this manual, the interface description
and section 3 of "Ocena wybranych algorytmów planowania przepływu pakietów w
trzysekcyjnym polu Closa", Kleban and Wieczorek, PWT 2005) without reference
to the RTL. One model class covers CRRD, CMSD and CRRD-OG at any
``N``, ``M`` and ``K`` up to 8.

For every IM the model keeps the occupancy, in-flight and credit count of each
VOQ, the slot sample, and the requests of the matching in phase 2. Every
arbiter pointer exists in two sets, as in the fabric. Matching ``s`` (phase 1
in slot ``s``, phase 2 in slot ``s+1``) reads and moves set ``s mod 2`` only,
so the CMs in slot ``s`` read and move P_C of set ``(s+1) mod 2``. Both sets
are 0 after reset, and the model counts slots from 0 at the first cycle after
reset, as the fabric does. At the end of cycle 7 of every slot it does the
following, in this order:

#. Phase 1 of the ending slot on the sample taken at the start of the slot and
   on the pointers of set ``s mod 2`` as they were before this edge, with the
   configured 1 to 4 iterations (CRRD link and VOQ arbiters, or CMSD master,
   slave and VOQ arbiters).
#. Phase 2 of the previous matching in every CM: one regular grant per output
   LC(r,j) from P_C(r,j) of the other set, and in CRRD-OG the open grants of
   the outputs without a request, in ascending ``j``.
#. The IM outcome: lost requests return their credit and in-flight count,
   open grants are taken in ascending ``r`` from the sample plus the lost
   requests, and a phase-1 match of a VOQ that took an open grant is dropped
   when that left it no cell or no credit.
#. The pointer moves of every regular grant (P_L and P_V, or P_ML, P_SL and
   P_V, and P_C), in the set of the matching that made it. Open grants move
   nothing.
#. The slot sample, after the admissions and credits of the same edge.

The cycle timing of the inputs follows the VOQ manager description.

.. list-table::
   :header-rows: 1

   * - input
     - counted
   * - admission in cycle ``t``
     - occupancy at the end of ``t``, so an admission in cycle 7 is in the
       sample taken at that edge
   * - credit message in cycle ``t`` (``valid``, not ``reply``, good parity,
       ``source`` below ``K``, the port's current epoch, VOQ not frozen in
       ``t``)
     - credits at the end of ``t+1``
   * - reply in cycle ``t`` (``valid``, ``reply``, good parity, the port's
       current epoch, VOQ frozen in ``t`` and no freeze of the port at the
       end of ``t``)
     - credits set to ``8 - count`` (0 for a count of 8 or more) and the
       VOQ unfrozen at the end of ``t+1``, replacing every other credit
       change of that edge
   * - scheduler enable
     - the value in cycle 7 applies to the sample taken at the end of that
       cycle
   * - iterations
     - the value in cycle 0 applies to the phase 1 of that slot
   * - dispatch of a cell
     - occupancy and in flight fall at the end of cycle 0 of the data slot
   * - mask change (``mask_update``, ``mask_value``) in slot ``t``
     - from slot ``t+2`` phase 1 leaves out the masked links, and a masked
       CM captures no request, so it gives no regular or open grant and moves
       no pointer. The later of two changes in one slot is used.
   * - resync change (``resync_update``, scope and index) in slot ``t``
     - at the end of slot ``t+1`` the VOQ of every covered port is frozen in
       every IM and the port's epoch advances once per change. A VOQ frozen in
       cycle 7 or at the edge is not in the sample, and one frozen in cycle 0
       of a phase-2 slot takes no open grant.
   * - request on LI(i,r) in cycle 0 with bad parity, or valid with an OM
       index of ``K`` or above
     - CM(r) does not capture it, so the request is lost
   * - grant on LI(i,r) in cycle 4 with bad parity
     - IM ``i`` takes it as no grant. A regular grant still moves P_C(r,j),
       and the IM pointers do not move.

The freeze, the epochs and the replies follow the credit resynchronization of
the VOQ manager description. The model takes a timeout restart as the new
resync change that the fault manager broadcasts, so it keeps no timeout count
of its own. It does not model the starvation watchdog or the error log, which
change no dispatch, and an accept with bad parity changes no dispatch either,
because the IM sends the cell and the CM switches by its own grants. The model
takes admissions as observed, so it does not model the ingress checks, the
VOQ limit or the buffer.

Schedule checker
~~~~~~~~~~~~~~~~

``akm_schedule_checker`` feeds the model from the fabric every cycle and
compares the predicted dispatch of every link with the read command of the
IM buffer reader, ``read_port[r].request`` and ``.queue``, in slot cycle ``r``
of each data slot. A read request on link ``r`` in any other slot cycle is
also an error.

.. list-table::
   :header-rows: 1

   * - port
     - source in the fabric
   * - ``clk``, ``rst``
     - the clock, and reset (active high)
   * - ``check_enable``
     - held high by tests that the model covers
   * - ``sched_enable``, ``iterations_minus_one``
     - the ``CTRL`` fields in force
   * - ``slot_cycle``
     - slot timer of IM 0
   * - ``admit_valid[i][h]``, ``admit_voq[i][h]``
     - ``admit_port[h]`` of IM ``i``
   * - ``credit_message[p]``
     - credit bus of egress port ``p``
   * - ``read_request[i][r]``, ``read_queue[i][r]``
     - ``read_port[r]`` of IM ``i``
   * - ``control``
     - the control broadcast (``control.ctrl`` of the fabric), for the mask
       and resync changes
   * - ``request_message[i][r]``, ``grant_message[i][r]``
     - ``request`` and ``grant`` of ``sched_link[i*M + r]``, as the CM and
       the IM receive them

``control``, ``request_message`` and ``grant_message`` default to zero, which
the model reads as no change and no corrupted message. A test that masks a CM,
resynchronizes credits or corrupts requests or grants keeps the schedule check
on by connecting them. A fault injected by forcing a message must be seen by
the checker as the receiving unit sees it, so the checker samples every input
at the rising edge, as the units do. Connected to the fabric for these faults,
the checker reads::

  akm_schedule_checker #(.N(N), .M(M), .K(K), .Scheme(scheme_e'(Scheme))) u_schedule_checker (
      .clk(clk),
      .rst(internal_reset),
      .check_enable(1'b1),
      .sched_enable(dut.control.ctrl.sched_enable),
      .iterations_minus_one(dut.control.ctrl.iterations_minus_one),
      .slot_cycle(im_slot_cycle[0]),
      .admit_valid(admit_valid),
      .admit_voq(admit_voq),
      .credit_message(credit_message),
      .read_request(read_request),
      .read_queue(read_queue),
      .control(dut.control.ctrl),
      .request_message(link_request),
      .grant_message(link_grant)
  );

where ``link_request[i][r]`` and ``link_grant[i][r]`` are the ``request`` and
``grant`` of ``dut.sched_link[i*M + r]``, which the shared harness
(``dv/tb/akm_fabric_harness.sv``) already watches. The harness connects every
other port, and a test selects the check with its ``ScheduleCheck``
parameter.

Each mismatch is reported with ``$error`` giving the slot, the IM, the link
and the expected and seen VOQ, up to ``PrintLimit`` messages, and counted. At
the end of the simulation the checker prints the number of compared link
slots, matched cells and mismatches, and fails the test on any mismatch, any
stray read request, or when cells were admitted but no dispatched cell was
compared. Directed tests preload the model with ``preload_matcher`` and
``preload_central``, which take the same IM or CM, kind and index as the
indirect pointer registers and write both sets unless a set is named, or with
``preload_address``, which takes the indirect address itself (``address[11]``
selects the set). ``model.pointer_at`` returns the model's pointer at an
indirect address, for comparing a read-back.

Worked examples
~~~~~~~~~~~~~~~

``tb_model_examples`` runs the examples of section 3 of the reference at
``N = M = K = 3`` on the model alone, for all schemes and with 1, 2 and 4
iterations. The expected matches are typed from the figures. The pointer
states are the ones that the figures imply, with each arbiter pointing at the
element it chooses. Both sets are preloaded alike and every pointer not listed
is 0. The cells arrive in slot 0, so the figure's matching is matching 1,
which reads and moves set 1, and the after-state is read from set 1. Set 0
must still hold the preload.

.. list-table::
   :header-rows: 1

   * - scheme and figures
     - cells
     - preloaded pointers
     - expected links 0, 1, 2
   * - CRRD, figures 2 to 4
     - one or three each in VOQ(0,0), VOQ(0,3), VOQ(0,4), VOQ(0,6)
     - P_L(0,2) = 3
     - VOQ 0, VOQ 4 (second iteration, idle with 1 iteration), VOQ 3
   * - CMSD, figures 5 to 7
     - one each in VOQ(0,0,0), VOQ(0,0,1), VOQ(0,1,2)
     - P_ML(0,2) = 1, P_SL(0,1,2) = 2
     - VOQ 0, VOQ 3 (second iteration, idle with 1 iteration), VOQ 7
   * - CRRD-OG, figures 8 and 9
     - IM 0 port 1, IM 1 port 2, IM 2 port 5, and IM 1 port 8 during the
       next slot
     - P_C(0,1) = 2
     - IM 0 VOQ 3, IM 1 VOQ 8 by an open grant for OM(2), IM 2 VOQ 7, all
       on link 0

The CRRD and CMSD examples check the phase-1 matches, the dispatch two slots
later and the pointer moves. Only IM 0 holds cells, so no CM conflict arises
and the dispatch equals the phase-1 matches. The CRRD-OG example also checks
that P_C(0,0) and P_C(0,1) move by one while P_C(0,2) and the pointers of
IM 1 stay, that the concurrent phase-1 match of VOQ(1,8) is dropped and
leaves its link idle, and that the losing cell of VOQ(1,6) is dispatched two
slots later.

With two sets the CRRD example no longer needs one cell per VOQ. With three
cells per VOQ (1 and 4 iterations), matching 1 on set 1 and matching 2 on set
0 both reproduce the figure, because both sets hold the figure's state.
Matching 3 is the second matching of set 1 and runs on the moves of
matching 1: with one iteration L(0,0), L(0,1) and L(0,2) take VOQ(0,3),
VOQ(0,0) and VOQ(0,4), so L(0,1) is matched in the next slot of its set as
the reference states, and with four iterations they take VOQ(0,3),
VOQ(0,6) and VOQ(0,4).

``set_alternation`` preloads the two sets differently and checks that two
consecutive matchings each choose by their own set and that each one's
grants move only its own set. It runs CRRD with one iteration. IMs 0 and 1
hold two cells each in VOQ 0 (OM 0) and VOQ 1 (OM 1), and the scheduler is
enabled for the samples of matchings 1 and 2 only.

.. list-table::
   :header-rows: 1

   * - set
     - preload (IMs 0 and 1, all others 0)
     - phase 1 of IMs 0 and 1, links 0, 1, 2
     - phase 2
     - moves
   * - 1 (matching 1)
     - P_L(i,1) = 1, P_C(1,1) = 1
     - VOQ 0, VOQ 1, idle
     - LC(0,0) grants IM 0, LC(1,1) grants IM 1
     - P_L(0,0) = 1, P_V(0,0) = 1, P_L(1,1) = 2, P_V(1,1) = 2,
       P_C(0,0) = 1, P_C(1,1) = 2
   * - 0 (matching 2)
     - P_L(i,0) = P_L(i,2) = 1, P_V(i,1) = 2, P_C(1,0) = 1
     - idle, VOQ 0, VOQ 1
     - LC(1,0) grants IM 1, LC(2,1) grants IM 0
     - P_L(0,2) = 2, P_V(0,1) = 0, P_L(1,1) = 1, P_V(1,0) = 2,
       P_C(1,0) = 2, P_C(2,1) = 1

Every pointer not listed keeps its preload in its own set. The expected
values were worked out by hand from the matching rules. Run with::

  tools/simulate --filelist dv/model/model.f --top tb_model_examples --seed 1

which is the row ``model_examples`` of the test table.

Masks and resynchronizations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_model_faults`` (row ``model_faults``) drives the model alone at
``N = M = K = 3`` through the mask, resync and credit inputs and checks the
slot of every effect against the rules above.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - checked
   * - mask
     - CRRD, 4 iterations, IM 0 holds 8 cells in every VOQ. Two mask changes
       in slot 4 (CM 2, then CM 1), and an unmask in slot 9.
     - Link 1 is matched in phase 1 up to slot 5 and carries its cell in
       data slot 6. From slot 6 it is never matched, its request of slot 5
       is lost, and it carries nothing in data slots 7 to 12. Links 0 and 2
       stay matched in slot 6. Link 1 is matched again in slot 11 and
       carries a cell in data slot 13.
   * - resync
     - CRRD, 1 iteration, IM 0 holds 3 cells for port 1 (VOQ 3). A resync of
       port 1 in slot 1, then a credit, a reply of the old epoch and a reply
       of the new epoch in cycle 6 of slot 6. A resync of every port in slot
       9, and a reply to IM 1 in cycle 7 of slot 10.
     - VOQ 3 of every IM is frozen and out of the sample from the end of
       slot 2, the epoch is 1, the match of slot 2 is still dispatched, and
       nothing is matched while frozen. The credit and the old reply are
       ignored. The reply sets the credits to 6 and unfreezes VOQ 3, which
       joins the sample one slot later. Afterwards a credit of epoch 0 is
       ignored and one of epoch 1 counts. The reply at the freeze edge
       changes nothing, and the epoch becomes 2.
   * - open grant and freeze
     - CRRD-OG, 1 iteration. IMs 0 and 1 request LC(0,0), and IM 1 holds a
       cell for port 3. Run with and without a resync of port 3 in slot 0.
     - IM 1 loses and gets an open grant for OM 1. Without the resync it
       sends the cell of port 3, and with it the link stays idle.

Schedule check in the fault tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every fault that the fault tests inject either changes the schedule through
an input that the checker observes (a mask or resync broadcast, a credit
message or reply, a request or grant with bad parity) or does not change it
(a corrupted accept, notice, link cell or SRAM word). So every fault test
keeps the schedule check on, and the harness connects the checker as shown
above. The model does not cover a
request or grant whose bits other than parity are corrupted with parity kept
good (beyond a request for an OM index of ``K`` or above), which the fault
model does not inject.

The check was run on every fault test at ``N = M = K = 4``, seed 1, from a
copy of ``tb_faults`` with the checker connected as above, against the fabric
with two pointer sets.

.. list-table::
   :header-rows: 1

   * - test
     - cells compared
     - mismatches
   * - ``grant_last_cell``
     - 1
     - 0
   * - ``mask_in_flight``
     - 5,277
     - 0
   * - ``mask_target``
     - 6,145
     - 0 (the test fails its throughput target, a known issue)
   * - ``og_emptied``
     - 1,920
     - 0
   * - ``resync_race``
     - 5,603
     - 0
   * - ``resync_parity``
     - 2,621
     - 0
   * - ``r3_og_frozen``
     - 3,178
     - 0
   * - ``r4_two_cms``
     - 2,152
     - 0
   * - ``r5_sideband``
     - 1,035
     - 0
   * - ``r5_idle``
     - 1,300
     - 0
   * - ``c1_bad_grants``
     - 362
     - 0
   * - ``c2_unexpected``
     - 21
     - 0
   * - ``sram_sbe``
     - 1,332
     - 0

The same runs against the fabric before it had two pointer sets, with a copy
of the model that uses one set, also matched every dispatch. In those runs a
copy of the model without the grant rule gave 2 mismatches in
``grant_last_cell``, and one without the CM mask gave 5,854 in
``mask_in_flight``.

Model-only throughput
~~~~~~~~~~~~~~~~~~~~~

``tb_model_only`` drives the model at ``N = M = K = 8`` with uniform
Bernoulli traffic and 4 iterations. Every ingress port offers a cell per
slot with the given probability to a uniformly chosen egress port. An IM
holds ``+im_cells`` cells (``ImCellCapacity`` of the package unless given)
and refuses a cell by the admission rules of the interface description: when
the fuller lane has no free row, or when the VOQ holds 128 cells (the reset
``VOQ_LIMIT``) or at least as many cells as the fuller lane has free rows.
The lanes are taken as evenly filled, and a cell is counted from its
admission until it is dispatched. A refused cell is lost to the offered load,
where the fabric would hold it in staging or count it as a VOQ limit drop.
The output modules are modelled by their timing alone: beat 0 of a cell
dispatched on link ``r`` is written in the OM ``ImToOmLatency`` cycles after
its IM read, the egress reader of OP(j,h) starts one cell per slot in slot
cycle ``h`` and no earlier than 2 cycles after that write, and the credit
message reaches the input register of the IM 13 cycles after the egress read
of beat 0 (the freed pulse 10 cycles after the read, the earliest message on
the bus 2 cycles after the pulse, and the register one cycle later). Delivered throughput is the number of cells started by egress
readers in the measured slots divided by ``64`` times the number of measured
slots. A run fails below 94%.

.. list-table:: 95% load, 2,000 warm-up and 20,000 measured slots, 2,048 cells per IM, seed 1
   :header-rows: 1

   * - build
     - delivered
     - refused cells
     - lost requests per regular grant
     - peak IM cells
     - target
   * - CRRD
     - 94.58%
     - 119 of 1,216,397
     - 0.063
     - 1,896
     - 94%, met
   * - CMSD
     - 94.89%
     - 0
     - 0.056
     - 861
     - 94%, met
   * - CRRD-OG
     - 95.03%
     - 0
     - 0.47 (96% of them taken by open grants)
     - 217
     - 94%, met

The rows ``model_throughput_crrd``, ``model_throughput_cmsd`` and
``model_throughput_crrd_og`` of the test table (group ``model``) run these
figures, each for example with::

  tools/simulate --filelist dv/model/model.f --top tb_model_only --seed 1 --plusarg scheme=crrd --plusarg im_cells=2048

with ``scheme`` set to ``crrd``, ``cmsd`` or ``crrdog``. A run takes about
3 seconds. The ``load``, ``iterations``, ``warmup``, ``slots`` and
``traffic_seed`` plusargs change the traffic, and ``ports``, ``links`` and
``modules`` set ``N``, ``M`` and ``K``.

The figures in the rest of this section were measured before the IM input
register of the credit bus was added, with a credit loop one cycle shorter.
CRRD has the least margin. With traffic seeds 2, 3 and 4 it delivers 94.51%,
94.55% and 94.57%. Its queues must grow deep before the pointers
desynchronize: with 1,000,000 cells per IM it delivers the same 94.60% as with
2,048 (its peak is 1,877 cells), and with 512 cells per IM it delivers 91.67%,
below the target. With 512 cells and a plain refusal when the IM holds 512
cells (no VOQ blocking by the free rows), it delivers 87.20%. At the layout
size (``N = M = K = 4``, 2,048 cells per IM) the three builds deliver 94.83%
(CRRD), 95.00% (CMSD) and 95.07% (CRRD-OG).

A copy of the model with a single pointer set, kept outside the repository,
delivers 74.51% (CRRD) and 77.34% (CMSD) with the same traffic and 2,048
cells per IM. Phase 1 of matching ``s+1`` then runs on pointers that do not
include the grants of matching ``s`` and repeats its choices, so the
desynchronization that section 3 of the reference relies on is lost.

Ideal mask
~~~~~~~~~~

With ``ideal_mask`` set, the model masks a CM as an ideal fabric would. From
the boundary ``S`` phase 1 leaves out the masked links, while the CM still
serves the matching of slot ``S - 1``, so no match is lost and the last cells
cross it in data slot ``S + 1``. Resync changes are ignored, so no VOQ is
frozen.

``akm_fabric_model`` (in the same package) runs a dispatch model from the
offered cells alone, with the ingress ports, the IM buffers, the OMs and the
credit loop modelled by their timing. A cell offered at the end of cycle
``c`` starts its 8 beats at its ingress port in cycle ``c + 2``, as the
source models do, or after the port's previous cell, and is admitted in the
cycle after its last beat. It waits in a staging of two cells while its IM
has no free row, and it is dropped when its VOQ is blocked, with the lanes
taken as evenly filled. A dispatched cell joins the queue of its egress port
when its beat 0 is written in the OM, ``ImToOmLatency`` cycles after its IM
read, so the cells of one data slot join in link order. The egress reader
of OP(j,h) takes it in the first cycle with slot cycle ``h`` after that
write, since the cell buffer serves a dequeue in the cycle after the
enqueue, and its first egress beat follows 3 cycles later. Its credit
message reaches the IM input register 13 cycles after the read. Every
dispatched cell is delivered and counted in the slot of its first egress
beat.

The mask-target test places one such model with the ideal mask beside the
fabric and feeds it from two sources only: every cell that the traffic
generator hands to a source model, with its cycle counted from slot 0, and
the mask broadcast of the fabric (``mask_update`` and ``mask_value``), so
that it masks the same CM at the same boundary. It takes no admission,
credit, resync, request, grant or dispatch from the fabric, so its result
depends on the traffic, the seed and the mask slot alone. As a check of the
feed, the test compares the model's dispatch on every link with that of the
schedule checker up to the first mask broadcast, prints the count of equal
link slots, and fails unless every compared link slot is equal.

Top-level testbench
-------------------

``tb_fabric`` (``dv/tb/tb_fabric.sv``) places the harness
``akm_fabric_harness`` (``dv/tb/akm_fabric_harness.sv``) as ``fabric`` with the
parameters ``N``, ``M``, ``K`` and ``Scheme`` given on the command line. The
harness holds one ``akm_fabric`` as ``dut``, drives it only through its ports,
and is shared by the top-level, worked-example and fault testbenches. Every
port has a source and a sink model, the register port has an APB model, and
the checking is done by the scoreboard, the schedule checker of the
transaction model and the bound checkers. The harness also holds the internal
signals that the scoreboard and the schedule checker observe, and feeds the
sent and admitted cells to the scoreboard. The fabric reset falls at time 1,
while the clock is still unknown, and the clock starts at time 2, so that a
fabric started from random state sees the edge that asserts its reset before
any clock edge. A fall at time 0 is not seen as an edge by every simulator. A
test is chosen with ``+test=NAME`` and run from the repository root::

   tools/simulate --filelist dv/tb/tb_fabric.f --top tb_fabric --param N=4 --param M=4 --param K=4 --param Scheme=0 --plusarg test=uniform --seed 1

The file list ``dv/tb/tb_fabric.f`` takes the RTL from ``rtl/akm_fabric.f``,
the SRAM macro models from ``dv/sram``, every bound checker in ``dv/bind`` and
the transaction model. Most unit checkers carry their own ``bind`` statement.
``dv/tb/tb_binds.sv`` binds the cell buffer checker and the fabric checker.

A test ends with one line, ``TEST PASSED: NAME ...`` or ``TEST FAILED: NAME
...`` followed by the sum of the errors of the testbench, the scoreboard, the
APB model, the schedule checker and the fabric checker. Each failing check also
calls ``$error``, so the simulator exits with status 1, which also covers the
unit checkers. A cycle watchdog (``+max_cycles``, 2,000,000 cycles by default)
ends a hung test with ``TEST FAILED``. The harness prints the verdict line and
runs the watchdog for every testbench that places it, each with its own default
test and cycle limit.

Every row of the regression table (``dv/tests.txt``) has an expectation. A
``pass`` row passes when the simulator exits with status 0 and the log holds a
pass line and no error line. A row of the known issues is marked
``known-failure:TAG``, and its failing check reports the failure on an
``$error`` line that carries ``[TAG]``. ``dv/run_tests.py`` counts such a row
as the known failure only when the run ended with one ``TEST FAILED`` line
that gives an error count, every error line of the log carries ``[TAG]``, and
their number equals that count. Any other outcome fails the regression, with
its reason printed beside the row: an error line without the tag (a check of
the testbench, a bound checker assertion, a scoreboard or schedule mismatch,
``$fatal``), an error counted without its own line, the cycle watchdog, the
row limit, a crash, or sources that do not build. A known-failure row that
passes also fails the regression until the known issues are updated.

The models and the scoreboard sample the fabric at the falling clock edge and
drive it after the rising edge, with nonblocking assignments. The values seen
are those of the cycle that ends at the next rising edge, in any simulator.
The testbenches drive ``rst_n`` the same way.

The schedule checker follows the ``CTRL`` value in force, which the harness
keeps from the APB writes it sees on the bus. A write that completes on the
last edge of a slot takes effect at that boundary, as it does in the fabric.

Bus-functional models
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - model
     - file
     - behaviour
   * - source
     - ``dv/bfm/akm_axis_source_bfm.sv``
     - Sends the cells queued in its control object back to back. A set
       percentage of beats is preceded by an idle cycle. A framing fault ends
       a cell early with ``tlast``, or sends 8 beats without ``tlast`` and
       then 1 to 4 more, the last with ``tlast``. The cycles of the first and
       last accepted beat are recorded, and a test can abort the cell in
       progress.
   * - sink
     - ``dv/bfm/akm_axis_sink_bfm.sv``
     - Holds ``tready`` high, high with a set probability in each cycle, or
       low (stalled). Collects each cell up to ``tlast`` with its beat count,
       ``tuser`` and the cycle of its first beat.
   * - APB
     - ``dv/bfm/akm_apb_bfm.sv``
     - ``write``, ``read`` and ``check`` tasks. Every access compares
       ``pslverr`` with the expected value, and fails when ``pready`` does not
       come within 2,000 cycles or read data is unknown.

With ``+drive_falling`` the three models drive the fabric at the falling
clock edge and read each handshake at the rising edge that completes it, and
``tb_fabric`` changes ``rst_n`` at the falling edge too. Every input of the
fabric then changes in the middle of a cycle, which AXI4-Stream and APB
allow, and the bound checkers must still hold. An APB transfer starts at the
next falling edge. The scoreboard and the schedule checker read only the
models' records and internal signals that change at the rising edge, so they
see the same values in both modes.

Cells are built by ``akm_cell_pkg`` (``dv/tb/akm_cell_pkg.sv``). A cell
carries its destination, a sequence number per VOQ, a unique 32-bit tag in
bytes 16 to 19, its ingress port in bytes 20 to 23 and a random payload. The
header parity bit and the CRC-32 are set last. The CRC routine is a
slicing-by-four table implementation. At the start of every test it is
compared with 16 reference cells whose CRC was computed by Python's
``zlib.crc32`` (``dv/tests/cases/crc_vectors.hex``, written by
``dv/tests/gen_crc_vectors.py``). A CRC fault flips one payload or CRC bit. A
header parity fault flips one header bit outside byte 0 and recomputes the
CRC, so each faulty cell fails exactly one ingress check.

In every testbench that places the harness, register addresses, fields and
indirect addresses come from the register header ``sw/akm_regs.h`` itself.
``dv/tb/akm_regs_dpi.c`` includes the header and is compiled with the
testbench. It exports the numeric definitions by name and the header's
indirect address builders as DPI-C functions, and ``akm_regs_pkg``
(``dv/tb/akm_regs_pkg.sv``) holds them in variables of the same names. A name
that the header lacks stops the run, and a header that disagrees with the RTL
fails the register checks. The C file finds the header by a path relative to
its own folder and declares its functions with C linkage, so it builds both as
C and as C++. The gate-level testbench uses the same package.

Scoreboard
~~~~~~~~~~

``akm_scoreboard`` (``dv/tb/akm_scoreboard.sv``) follows every cell from its
source model to its egress port, or to the reason it was dropped.

* A cell whose last beat was accepted is counted as a framing, header parity,
  CRC or destination drop when it carries that fault. Otherwise it waits for
  its admission.
* An admission seen on ``admit_port[h]`` of IM ``i`` takes the oldest waiting
  cell of that port, which must be for the admitted VOQ. A VOQ limit drop,
  seen on the ingress port's drop decision
  (``g_ingress[h].u_ingress_port.limit_drop`` of IM ``i``), takes the oldest
  waiting cell of that port as dropped. Only the tests that can fill a VOQ or
  a buffer allow limit drops. The cell enters its VOQ in the order of its
  buffer write, which starts at the port's next beat-0 cycle after the
  admission.
* A delivered cell must be known by its tag, equal the cell sent in all 256
  bytes, leave on the egress port of its header with 8 beats and without
  ``tuser``, and be the oldest cell of its VOQ.
* At the end of a test no admitted cell may be left. The expected counters of
  every ingress port (accepted and each drop reason) and every egress port
  (sent, sent with ``tuser``, bad cells discarded) are then compared with the
  counters read through ``IND_ADDR`` and ``IND_DATA``.

Inferring limit drops from the admissions alone is ambiguous, because a drop
followed by the admission of a later cell of the same VOQ looks like the
admission of the earlier cell. The scoreboard therefore observes the drop
decision. An earlier version inferred the drops and reported a dropped cell
as delivered in ``hotspot`` and ``fill``, although the fabric had dropped a
later cell and delivered the earlier one, as the specification requires.

The latency of a cell is the cycle of its first egress beat less the cycle of
its first ingress beat.

Checkers
~~~~~~~~

The schedule checker of the transaction model is placed in the harness and
runs in every test of ``tb_fabric``. ``akm_fabric_checker`` (``dv/bind/akm_fabric_checker.sv``)
is bound to ``akm_fabric`` and asserts the following.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - reset
     - While ``rst_n`` is low and for the 3 cycles of the synchronizer after
       it, every ``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq``
       is low. The check starts at the first clock edge, since the state is
       unknown before it.
   * - egress handshake
     - A beat that was not taken is held unchanged. Handshake signals are
       never unknown out of reset.
   * - slot timers
     - The slot cycle and slot number of every IM equal a count started at the
       release of the synchronized reset.
   * - links
     - Every cell on LI(i,r) and LC(r,j) has exactly 8 beats, so a link
       carries at most one cell per slot, and starts in its own slot cycle
       (``r + ImToLinkLatency`` and ``r + ImToCmOutLatency``, modulo 8).
   * - VOQ counters
     - In flight never exceeds occupancy, and credits never exceed 8.
   * - empty read
     - Every dispatch read of a VOQ finds an admitted cell whose buffer write
       started in an earlier cycle, and no VOQ is read twice in one data slot.
   * - credit invariant
     - For every pair of IM ``i`` and egress port ``p``, in every cycle:
       credits held, plus in flight, plus cells read but not yet counted by
       the OM, plus credits waiting in the OM, plus credit messages not yet
       counted by the IM, plus the OM pair occupancy, equal 8.
   * - OM pair
     - The OM pair occupancy never exceeds 8.
   * - resync requests
     - A bad credit message or a reply timeout in an IM leaves its egress
       port pending in the fault manager 4 cycles later, and an unexpected
       cell at a link receiver leaves its OM pending 4 cycles later.

A dispatched cell counts as on its way from the end of cycle 0 of its data
slot, when the VOQ manager counts it as read, until ``ImToOmLatency + 2``
cycles after its read starts, when the OM pair occupancy includes it. The
checker learns the VOQ of a dispatched cell only in the slot cycle of its
link, so in cycles 1 to ``r`` of a data slot the pairs of the OM that link
``r`` carries a cell to are skipped. A credit message counts as in flight in
its bus cycle and the next one.

The checker bound to every link receiver asserts that claims and notice
parity faults reach the receiver only in cycle 1 of a slot, after the OM
input register. It records the claims of the last two slots itself and
asserts that every beat-0 cycle compares the cell with the claims of the
data slot that the cell path latency gives for that cycle.

The checkers of the link receiver, the egress port and the credit return
assert that ``module_index`` is below ``K`` and does not change out of reset.
The checkers of the ingress port and the VOQ manager assert the same of the
IM index. The matcher checker asserts only that the index does not change,
because the matcher decodes it in register addresses alone and its unit
testbench ties indices of ``K`` or more.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - passes when
   * - ``single``
     - One cell at a time from every ingress port, at each of the 8 slot
       phases, to a spread of egress ports, with ``tready`` high.
     - Every cell arrives and the worst latency is at most 56 cycles.
   * - ``latency``
     - With the scheduler drained, P_V of both sets is preloaded so that each
       cell leaves its IM on a chosen link. One cell is sent for every IM
       link, egress port index ``h`` and arrival phase, eight at a time from
       different IMs to different OMs, so that no two share an arbiter
       output, link or egress port. The egress modules and ingress ports are
       spread so that every egress port is used.
     - Every cell leaves on the preloaded link, starts at its planned phase
       and arrives within 56 cycles of its first ingress beat, and every
       link, phase and egress port was covered. The worst case per link and
       overall is printed.
   * - ``uniform``
     - Bernoulli arrivals at 30% and then 70% load with uniform destinations.
       ``tready`` is high in 90% of cycles.
     - All checks hold.
   * - ``egress_backpressure``
     - 60% uniform load for 600 slots with ``tready`` high in half the
       cycles, so the egress ports fall behind and beats wait for
       ``tready``. The rows run with ``+drive_falling``.
     - All checks hold.
   * - ``hotspot``
     - 40% load with a quarter of the cells sent to one egress port, which
       fills its VOQs to the limit.
     - All checks hold, VOQ limit drops allowed.
   * - ``stall``
     - 50% uniform load with one egress port stalled for 600 slots, then
       released.
     - The other ports receive every cell offered to them during the stall,
       less the cells still in the fabric (2 per port), and all checks hold.
   * - ``errors``
     - Each port sends cells of which 10% each have a bad CRC, bad header
       parity, a short cell, a long cell and a destination outside the build.
       ``ID``, ``BUILD``, the reset values, unmapped, misaligned and
       unanswered addresses and the interrupt are checked.
     - Every counter matches, and ``irq`` is set after the errors with the
       event bit of ``IRQ_ENABLE`` set and falls when that bit of
       ``IRQ_STATUS`` is cleared.
   * - ``fill``
     - ``VOQ_LIMIT`` set to 1023 and the upper half of the egress ports
       (``S`` of them) stalled. IM 0 sends them 5/4 of its capacity plus the
       cells that their credits let into the OMs. Then for 200 slots IM 0
       sends a cell per port and slot, every fourth slot to the stalled ports
       and otherwise to the running ones, while the other IMs offer 30% load
       to the running ports. The stalled ports are then released.
     - IM 0 holds at least 97% of ``Capacity * S / (S + 2)`` cells for the
       stalled ports, the bound at which the lane-headroom rule blocks them
       with balanced lanes, IM 0 admits cells for the running ports, and all
       checks hold, VOQ limit drops allowed. The fewest free rows seen in
       each lane of the IM 0 buffer are printed.
   * - ``reset``
     - 50% load, reset for 10 cycles in mid-traffic, then a cell and an APB
       read of ``ID`` presented from the cycle the reset ends, then 50% load
       again.
     - The first ingress beat is taken at most 4 cycles and the APB read ends
       at most 6 cycles after ``rst_n`` rises, and all checks hold.
   * - ``throughput``
     - 95% Bernoulli load with uniform destinations, ``tready`` high,
       4 iterations, 2,000 warm-up and 20,000 measured slots.
     - At least 94% of the slot capacity is delivered in the measured slots,
       counting the cells whose first egress beat falls in them. ``CTRL`` must
       show the scheduler enabled with 4 iterations.
   * - ``speed``
     - As ``throughput`` with ``+slots`` measured slots, for timing the
       simulator.
     - All checks hold. The figure is printed and not compared.
   * - ``iterations``
     - 90% Bernoulli load with uniform destinations and ``tready`` high.
       ``CTRL.ITERATIONS`` is stepped through 1, 2, 3, 4, 3, 1 and 2 for 150
       slots each. Each write starts in slot cycle 1, so that it ends before
       the slot boundary.
     - Every dispatch matches the transaction model, which takes the count
       from the testbench's own copy of ``CTRL`` at the next slot boundary.
       Each step compares dispatches for at least half of the slot capacity,
       ``CTRL`` reads back each count, and all checks hold, VOQ limit drops
       allowed.
   * - ``ingress_full``
     - ``VOQ_LIMIT`` at 1023 and every egress port stalled. IM 0 is offered
       1.5 times its capacity, gap-free and round robin over the egress
       ports, which are then released.
     - IM 0 holds between 97% of ``Capacity * P / (P + 2)`` and its
       capacity. The cells offered less those held equal the VOQ limit drops
       plus 10 cells per egress port (8 in the OM and 2 read by the stalled
       port). No ingress beat of IM 0 waits for ``tready``, and all checks
       hold.
   * - ``om_full``
     - 50% uniform load, ``tready`` high in 90% of cycles, and every egress
       port of OM 1 stalled for 300 slots, so that the OM holds its whole
       reservation. The ports are then released one every 40 slots, each
       ready in half the cycles.
     - A lane of the OM 1 buffer is seen full in the model of its bound
       checker, the stalled ports send nothing while stalled, the other
       ports receive every cell offered to them less 2 per port, and all
       checks hold, VOQ limit drops allowed.
   * - ``ingress_backpressure``
     - ``VOQ_LIMIT`` at 1023 and every egress port stalled. Each VOQ of IM 0
       first spends its credits with 10 cells. Port 0 then fills the VOQs of
       IM 0 one after another, as planned by the testbench from the admission
       rules, and sends each filled VOQ one more cell once the next VOQ has
       blocked it. The plan ends when a lane has no free row, and three cells
       for empty VOQs follow. The egress ports are then released.
     - ``s_axis_tready`` of port 0 falls with two cells waiting in staging,
       and the source holds every beat not taken. One lane is full, the
       occupancy of every VOQ and the admission and VOQ limit counters of
       port 0 equal the plan, the waiting cells are admitted after the
       release, every beat offered is taken once, and all checks hold.
   * - ``resync_software``
     - 60% uniform load, ``tready`` high in 90% of cycles. Every 30 slots
       software writes ``RESYNC_CTRL``: one port, one OM, every port, a port
       past the build, an OM past the build, scope 3, then two ports back to
       back.
     - The control bus carries one resync broadcast for each request that
       names a port or OM inside the build or every port, in the order
       written and with its scope and index, and none for the others. All
       checks hold through the freezes and replies.

The random initial state is tested by running ``uniform`` with
``--two-state=random:7 --two-state-module akm_fabric``.

With seed 1, ``iterations`` compared 15,419 dispatches in each build
without a mismatch, and ``ingress_full`` left IM 0 with 1,824 cells against
the bound of 1,820, dropped 1,088 cells at the limit and refused no ingress
beat. ``om_full`` found a lane of OM 1 full in about 3,100 to 3,400
lane-cycles of the stall and 220 to 290 after the first release, in the
CRRD (seed 3), CMSD (seed 2, not a row) and CRRD-OG (seed 1) builds. Given a
fixed count of 4 iterations instead of the testbench's copy of
``CTRL``, the transaction model reported mismatches from the first slot run
with one iteration.

Results
~~~~~~~

The runs below used seed 1 unless stated. Times are wall clock with up to
eight runs in parallel on 8 cores, and include about 20 seconds to
elaborate.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - time
   * - ``single``, ``N = M = K = 4``, CRRD
     - passed, worst latency 46 cycles
     - 38 s
   * - ``single``, ``N = M = K = 8``, CRRD
     - passed, worst latency 48 cycles
     - 122 s
   * - ``uniform``, ``N = M = K = 4``, CRRD, CMSD (seed 2), CRRD-OG (seed 3)
     - passed
     - 39 to 44 s
   * - ``uniform``, ``N = M = K = 4``, CRRD, seed 5, random initial state
     - passed
     - 17 s
   * - ``stall``, ``N = M = K = 4``, CMSD
     - passed
     - 38 s
   * - ``egress_backpressure`` with ``+drive_falling``, ``N = M = K = 4``,
       CRRD, CMSD (seed 2), CRRD-OG (seed 3), the rows
       ``top_egress_backpressure_falling_*`` of ``make test``
     - passed, 5,744 to 5,823 cells. With the fabric checker as it was
       before it sampled at the rising edge, each build failed with 22,330
       to 23,028 reports of an egress beat changed while not taken, and no
       other check failed. The CRRD row also passed in Verilator with
       coverage (79 s).
     - 9 to 25 s, two at a time
   * - ``errors``, ``N = M = K = 4`` CRRD, and ``N = M = K = 3`` CMSD (seed 2)
     - passed
     - 26 s and 10 s
   * - ``reset``, ``N = M = K = 4``, CRRD
     - passed
     - 34 s
   * - ``tb_registers`` ``registers``, ``N = M = K = 4``, CRRD, CMSD (seed 2),
       CRRD-OG (seed 3)
     - passed, 674 unmapped and 48 misaligned addresses refused
     - 23 to 33 s
   * - ``tb_registers`` ``reset``, ``N = M = K = 4``, CRRD, CMSD (seed 2),
       CRRD-OG (seed 3)
     - passed, the first free cycle starts 4 cycles after ``rst_n`` rises
     - 44 to 53 s
   * - ``tb_registers`` ``reset_irq``, ``N = M = K = 4``, CRRD
     - passed, ``irq`` low from the moment ``rst_n`` falls
     - 11 s
   * - ``hotspot``, ``N = M = K = 4``, CRRD-OG
     - passed
     - 52 s
   * - ``latency``, ``N = M = K = 8``, CRRD, CMSD and CRRD-OG
     - passed, 512 cells each. The worst latency grows by one cycle per IM
       link, from 48 cycles on link 0 to 55 on link 7. The worst case, 55
       cycles, is a cell from port 3 (IM 0) to port 60 on link 7 with its
       first beat in slot cycle 0, in every build. The same figures were
       measured again with the OM input register of the notices.
     - 216 to 255 s, and 91 to 294 s with the notice register
   * - ``stall``, ``N = M = K = 8``, CRRD, 400 slots
     - passed, the running ports received all 12,521 cells offered to them
     - 216 s
   * - ``fill``, ``N = M = K = 8``, CRRD, 2,048-cell IM buffers
     - passed, IM 0 held 1,928 cells for 32 stalled ports (bound 1,927) with
       60 free rows in each lane, and admitted 1,155 more cells while the
       running ports were served, with 8 and 3 free rows at the least. No
       lane became full.
     - 238 s
   * - ``ingress_backpressure``, ``N = M = K = 8``, CRRD, 2,048-cell IM
       buffers
     - passed, IM 0 held 2,047 cells in 19 VOQs with lanes of 0 and 1 free
       rows, port 0 dropped 17 cells at the limit and was refused a beat in
       407 cycles, and 2,690 cells were delivered after the release
     - 203 s and 261 s, each run alone, in 2.5 GB
   * - ``throughput``, ``N = M = K = 8``, CRRD, two pointer sets and
       2,048-cell IM buffers
     - passed, 94.47% of slot capacity (1,209,157 cells), and 94.47%
       (1,209,156 cells) with the OM input register of the notices
     - 1,328 s, and 630 s with the notice register
   * - ``throughput``, ``N = M = K = 8``, CMSD, two pointer sets and
       2,048-cell IM buffers
     - passed, 94.87% of slot capacity (1,214,360 cells). A first run
       was stopped at the 3,600 s time-out after the simulator restarted
       twice on an internal fault. With the OM input register of the
       notices, 94.86% (1,214,240 cells).
     - 699 s, and 489 s with the notice register
   * - ``throughput``, ``N = M = K = 8``, CRRD-OG, two pointer sets and
       2,048-cell IM buffers
     - passed, 95.00% of slot capacity (1,215,951 cells), and 94.99%
       (1,215,915 cells) with the OM input register of the notices
     - 598 s, and 420 s with the notice register

The latency, 64-port stall and fill, register, reset and throughput runs of
the build with two pointer sets and 2,048-cell IM buffers were made two at a
time on a machine shared with other work, so their times are longer than
those of a run alone.

Each throughput run simulates about 180,000 cycles of the 64-port top. Run
alone, the CRRD-OG run took 136 seconds, about 1,300 cycles per second.
``python3 dv/run_tests.py`` with the 15 top-level rows of the test table
(the runs above, with the four known failures expected to fail) took 14
minutes 39 seconds on 8 cores, of which the three throughput runs took 13 to
13.5 minutes each beside the other runs. Without them the suite ends in about
5 minutes, so the throughput runs keep the test target above its ten-minute
aim.

Known issues
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - issue
   * - ``throughput`` (CRRD, CMSD)
     - The builds deliver 73.79% and 73.43% of slot capacity against the
       target of 94%. The transaction model predicts the same saturation (see
       Model-only throughput).
   * - Verilator
     - The rows listed under Testbenches in Verilator are the only ones run
       there. The other rows of this testbench have not been run in
       Verilator, and no coverage of the top level has been measured.

Register and reset testbench
----------------------------

``tb_registers`` (``dv/tb/tb_registers.sv``, file list
``dv/tb/tb_registers.f``) places the harness at ``N = M = K = 4`` with the
scheme from the command line, the scoreboard and the schedule checker. Its
register map (address, access kind, reset value and fields of every register)
is built from the C register header through ``akm_regs_pkg``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - passes when
   * - ``registers``
     - Every register is read after reset and written with all ones, zero and
       a pattern. The effective mask is read after each CM_MASK write. Writes
       use ``pstrb`` of 0001 and 0000 and every ``pprot``. Unmapped addresses
       (every word below 0x400, each register address with one bit of 2 to 15
       flipped, and 256 random words) are read and written with all ones, and
       every register address plus 1, 2 and 3 is read and written with zero.
       Indirect reads and writes go to a counter and to space 0, which no unit
       owns. Cells with a bad CRC, one every two slots, set the EVENT and
       LOG_OVERFLOW causes, and every IRQ_ENABLE pattern is written. The
       CM_MASKED and THRESHOLD causes need link errors and are not set in
       this testbench, so their enables are tried with the causes clear.
     - Reset values, read-back values with reserved bits at zero, no effect
       of writes to RO registers, to W1C bits that are clear and of zeros to
       W1C bits that are set, RESYNC_CTRL reading zero, whole-word writes
       whatever ``pstrb`` and ``pprot``, PSLVERR with read data zero and no
       effect on unmapped and misaligned addresses, zero wait states on plain
       registers, three on an answered indirect access (PSLVERR on a counter
       write) and nine with PSLVERR where no unit answers, and ``irq`` equal
       to the OR of the enabled status bits one cycle after each write, and
       unchanged in that cycle.
   * - ``reset``
     - Three resets of 8 to 14 cycles at 50% load: with a cell presented
       and an APB write of VOQ_LIMIT set up during the reset, alone, and with
       a cell presented during the reset and an APB read of ID set up in the
       first cycle after it. Then 50% load again.
     - No handshake completes while the fabric is in reset, the cell is taken
       in the first cycle after reset, the held write completes with one wait
       state and takes effect, the read has no wait states, the registers,
       credits, occupancies and both pointer sets are at their reset values
       after the reset alone, and all checks hold.
   * - ``reset_irq``
     - As the reset alone, entered with ``irq`` high.
     - ``irq`` is low from the cycle in which ``rst_n`` falls.
   * - ``control_paths``
     - Indirect accesses at the edges of spaces 5, 6, 8 and 9: the last valid
       index, the first invalid one, kind 3, writes to read-only words and
       IMs that do not exist. Pointer writes while the scheduler runs, then
       with the scheduler drained, beyond and inside their range in both
       sets. Six cells with a bad CRC, then LOG_POP of 2 and of 1000. Four
       cells to four VOQs with every CM masked, WATCHDOG_THRESHOLD at its
       reset value, at 0 and then at 4. Software resyncs of every scope under
       40% load, back to back and spaced by a few slots.
     - Each access ends with the outcome of the indirect access table of the
       register reference and three wait states, or nine where no unit owns
       the address. A refused pointer write leaves the pointer, an accepted
       one changes its own set only. The log holds the six ``EvIngressCrc``
       entries in order with rising stamps, entries at and past LOG_COUNT read
       zero, and the pops leave 4 and then 0 entries. Each waiting VOQ
       reports ``EvWatchdog`` once, with location ``64*i + v`` and detail
       ``v``, only after the threshold is lowered to 4, and not again in the
       next ten slots. After the resyncs every VOQ holds 8 credits with
       nothing in flight, no resync timeout or credit parity event is logged,
       and all checks hold.

Worked examples
---------------

``tb_examples`` (``dv/tb/tb_examples.sv``, file list ``dv/tb/tb_examples.f``)
runs the examples of section 3 of "Ocena wybranych algorytmów planowania
przepływu pakietów w trzysekcyjnym polu Closa" (Kleban and Wieczorek,
PWT 2005) on the whole fabric at ``N = M = K = 3``, and tests pointer access
through the registers. It places the harness with ``Scheme`` from the command
line, and so reuses the port and APB models, the cell package, the bound
checkers and the schedule checker of ``tb_fabric``. The schedule
checker compares every dispatch of every test with the transaction model,
which is preloaded with each pointer written to the fabric. The model is fed
the ``CTRL`` fields as the units see them, copied at the end of each slot, so
an enable written in slot ``W`` first applies to the sample taken at the end
of slot ``W+1``. A test is chosen with ``+test=NAME``::

  tools/simulate --filelist dv/tb/tb_examples.f --top tb_examples --param Scheme=0 --plusarg test=crrd_example --seed 1

Each test ends with ``TEST PASSED`` or ``TEST FAILED`` and the sum of the
errors of the testbench, the APB model, the schedule checker and the fabric
checker. Every failing check also calls ``$error``. A run longer than
``+max_cycles`` (200,000 by default) is ended as a failure.

Example passes
~~~~~~~~~~~~~~

Each example runs as several passes. A pass disables the scheduler, waits
for STATUS.DRAINED, writes every pointer of spaces 6 and 7 in both sets alike
(the figure's values, 0 elsewhere), because the parity of the first matching
after the enable is not chosen by software, and reads both sets back. It then
sends the figure's cells and checks through space 5 that exactly these VOQs
hold them. The enable is then written in cycle 2 of slot ``W`` and cleared one
slot later (two slots later in CRRD-OG, three with three cells per VOQ), so
that exactly one slot sample (two, three) sees the scheduler enabled. Phase 1
of the figure's matching runs in slot ``W+2`` on set ``(W+2) mod 2``, phase 2
in ``W+3`` and the cells move in ``W+4``. The testbench counts slots from the
first cycle after reset and checks that the IMs agree before it takes the
set from the slot number.

From ``W`` until the scheduler has drained again the testbench logs every
valid request in slot cycle 0, grant in slot cycle 4 and accept in slot cycle
7 on ``sched_link``, and every read command on ``read_port``. The log must
equal the expected messages exactly. After the drain every pointer of the
matching's set is read and compared with the moves that the figure implies,
the other set must still hold the preload, and both sets are compared with
the model.
The scheduler is then enabled until every cell has left, and every cell must
reach the egress port of its header with 8 beats, ``tuser`` clear and all 256
bytes unchanged.

.. list-table::
   :header-rows: 1

   * - example
     - passes
     - cells
     - preloaded pointers
   * - CRRD, figures 2 to 4
     - 1, 2 and 4 iterations with one cell per VOQ, and 1 iteration with
       three
     - VOQ(0,0), VOQ(0,3), VOQ(0,4), VOQ(0,6)
     - P_L(0,2) = 3. With 4 iterations P_L(0,0) = 7, P_L(0,1) = 8,
       P_L(0,2) = 1 and P_V(0,0) = 2 instead, so every choice wraps.
   * - CMSD, figures 5 to 7
     - 1, 2 and 4 iterations
     - VOQ(0,0,0), VOQ(0,0,1), VOQ(0,1,2)
     - P_ML(0,2) = 1, P_SL(0,1,2) = 2. With 4 iterations also
       P_ML(0,0) = P_ML(0,1) = 2, P_SL(0,0,0) = P_SL(0,0,1) = 2 and
       P_V(0,0,0) = 2.
   * - CRRD-OG, figures 8 and 9
     - 1 iteration, and 4 iterations with a later cell
     - VOQ(0,3), VOQ(1,6), VOQ(2,7) and VOQ(1,8)
     - P_C(0,1) = 2.

The pointers with other values in the 4-iteration passes are chosen from the
sets that the figures allow, so that the arbiters must wrap to reach the
figure's choice. The CRRD-OG example needs VOQ(1,8) to be outside the phase 1
of the figure and in the next sample, where the open grant finds it. With one
iteration all three link arbiters of IM 1 grant VOQ(1,6), so VOQ(1,8) stays
unmatched although its cell arrives with the others. With four iterations it
would take link 1 in the second iteration, so its cell is sent in cycle 2 of
slot ``W+1`` instead, and the testbench checks that its last beat is accepted
between cycle 7 of ``W+1`` and cycle 6 of ``W+2``.

.. list-table:: Expected messages, phase 2 in slot W+3 and reads in W+4
   :header-rows: 1

   * - example
     - requests, grants and accepts
     - reads in slot cycle ``r``
     - pointers after the drain
   * - CRRD
     - IM 0 links 0 and 2 request OM 0 and get and accept regular grants.
       With 2 or more iterations link 1 requests OM 1 as well.
     - link 0 VOQ 0, link 2 VOQ 3, link 1 VOQ 4 with 2 or more iterations
     - P_L(0,0) = 1, P_V(0,0) = 1, P_L(0,2) = 4, P_V(0,3) = 0,
       P_C(0,0) = 1, P_C(2,0) = 1, and with the second iteration
       P_L(0,1) = 5, P_V(0,4) = 2, P_C(1,1) = 1
   * - CMSD
     - IM 0 link 0 requests OM 0 and link 2 OM 1, both granted and
       accepted. With 2 or more iterations link 1 requests OM 0 as well.
     - link 0 VOQ 0, link 2 VOQ 7, link 1 VOQ 3 with 2 or more iterations
     - P_ML(0,0) = 1, P_SL(0,0,0) = 1, P_V(0,0) = 1, P_ML(0,2) = 2,
       P_SL(0,1,2) = 0, P_V(0,7) = 0, P_C(0,0) = 1, P_C(2,1) = 1, and with
       the second iteration P_ML(0,1) = 1, P_SL(0,0,1) = 2, P_V(0,3) = 2,
       P_C(1,0) = 1
   * - CRRD-OG
     - Link 0 of IMs 0 and 1 requests OM 0 and link 0 of IM 2 OM 1. IMs 0
       and 2 get and accept regular grants, IM 1 gets and accepts an open
       grant for OM 2.
     - link 0 of IM 0 VOQ 3, of IM 1 VOQ 8, of IM 2 VOQ 7
     - P_L(0,0) = 4, P_V(0,3) = 1, P_L(2,0) = 8, P_V(2,7) = 1,
       P_C(0,0) = 1, P_C(0,1) = 0, and every pointer of IM 1 and P_C(0,2)
       still 0

Every pointer not listed keeps its preloaded value. In CRRD-OG the phase-1
match of VOQ(1,8) that runs beside the open grant must be dropped, so no
request may appear in slot ``W+4``, and the cell of VOQ(1,6) that lost phase
2 leaves later under the model's schedule.

With three cells per VOQ the CRRD example runs three matchings. The one in
``W+3`` reads the other set, which holds the same preload, so it repeats the
figure (phase 2 in ``W+4``, reads in ``W+5``) and leaves that set with the
moves of the table above. The one in ``W+4`` is the second matching of the
figure's set and runs on its moves, as the reference's next slot does: link 0
takes VOQ(0,3), link 1 VOQ(0,0) and link 2 VOQ(0,4), all granted in ``W+5``
and read in ``W+6``. The figure's set then holds P_L(0,0) = 4, P_L(0,1) = 1,
P_L(0,2) = 5, P_V(0,0) = 2, P_V(0,3) = 1, P_V(0,4) = 0, P_C(0,0) = 1,
P_C(1,0) = 1, P_C(2,0) = 1 and P_C(2,1) = 1.

Set alternation
~~~~~~~~~~~~~~~

``set_alternation`` runs in the CRRD build. It preloads the two sets
differently, runs two consecutive matchings with one iteration, and checks
that each chooses by its own set and that each one's grants move only its own
set. IMs 0 and 1 hold two cells in VOQ 0 (OM 0) and two in VOQ 1 (OM 1), and
the enable covers two samples. The test runs twice, with the first matching
on set 1 and then on set 0: the enable is written in a slot ``W`` for which
``W+2`` has the parity of the set that holds the first preload. Every pointer
not listed is 0.

.. list-table::
   :header-rows: 1

   * - matching
     - preload of its set
     - requests, grants and reads
     - moves of its set
   * - first (phase 1 in ``W+2``)
     - P_L(0,1) = P_L(1,1) = 1, P_C(1,1) = 1
     - Links 0 and 1 of IMs 0 and 1 request OM 0 and OM 1. LC(0,0) grants
       IM 0 and LC(1,1) grants IM 1, and the other two requests are lost.
       In ``W+4`` IM 0 link 0 reads VOQ 0 and IM 1 link 1 reads VOQ 1.
     - P_L(0,0) = 1, P_V(0,0) = 1, P_L(1,1) = 2, P_V(1,1) = 2,
       P_C(0,0) = 1, P_C(1,1) = 2
   * - second (phase 1 in ``W+3``)
     - P_L(i,0) = P_L(i,2) = 1 and P_V(i,1) = 2 for IMs 0 and 1,
       P_C(1,0) = 1
     - Links 1 and 2 of IMs 0 and 1 request OM 0 and OM 1. LC(1,0) grants
       IM 1 and LC(2,1) grants IM 0. In ``W+5`` IM 0 link 2 reads VOQ 1 and
       IM 1 link 1 reads VOQ 0.
     - P_L(0,2) = 2, P_V(0,1) = 0, P_L(1,1) = 1, P_V(1,0) = 2,
       P_C(1,0) = 2, P_C(2,1) = 1

The expected values were worked out by hand from the matching rules, and
both sets are also compared with the model.

Pointer access
~~~~~~~~~~~~~~

``pointer_access`` runs in the CRRD and CMSD builds. Every write below that
is expected to be refused must end with PSLVERR, and the pointers are read
back afterwards.

#. With the scheduler running after reset, writes to P_L or P_ML, P_V, P_C
   and, in CMSD, P_SL, one of them in set 1, are refused and every pointer
   of both sets still reads 0.
#. One cell for VOQ(0,4) is sent. In cycle 2 of its phase-2 slot the
   scheduler is disabled and P_L(0,0) (P_ML(0,0)) and P_C(0,1) are written
   before the drain. Both writes are refused, and after the drain the set of
   the cell's matching holds the moves of the grant (P_L(0,0) = 5, or
   P_ML(0,0) = 2 and P_SL(0,1,0) = 2, P_V(0,4) = 1 and P_C(0,1) = 1), the
   other set is still 0, and both equal the model.
#. Every pointer of each set is written with a legal value, the two sets
   with different values, and read back.
#. Values at the top of each range or with bit 31 set, link and VOQ indices
   out of range, P_SL in CRRD or with ``j`` or ``r`` out of range, kind 3,
   P_C of OM ``K``, space 7 addresses with bits 7:3 set, IM or CM index 3,
   and out-of-range values in set 1 are all refused, a read of kind 3 too,
   and no pointer of either set changes.
#. The scheduler is enabled. A slot later STATUS.DRAINED reads 0 and
   writes are refused.
#. The scheduler is disabled in slot ``s`` with nothing in flight, and a
   write of P_V(1,5) is made in cycle 1 of slots ``s+1``, ``s+2`` and
   ``s+3``. The first two are refused with STATUS.DRAINED at 0, the third is
   taken with STATUS.DRAINED at 1. The probes write set 0.
#. With the scheduler enabled, 54 cells from all ports run on the written
   pointers and are checked by the model cell by cell. After a final drain
   every pointer of both sets equals the model's.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - build
     - result
   * - ``crrd_example``
     - CRRD
     - passed
   * - ``cmsd_example``
     - CMSD
     - passed
   * - ``crrd_og_example``
     - CRRD-OG
     - passed
   * - ``pointer_access``
     - CRRD and CMSD
     - passed
   * - ``set_alternation``
     - CRRD
     - passed

These runs used seed 1 and the fabric with two pointer sets. A run takes
about 25 seconds in the simulator, most of it to build.

Dispatch matcher testbench
--------------------------

``tb_dispatch_matcher`` (``dv/unit/dispatch_matcher``) drives one
``akm_dispatch_matcher`` as the VOQ manager and the register block drive it,
with the bound checker attached, and compares the matcher with a phase-1
model of its own in every cycle. The model (``matcher_model`` in
``tb_dispatch_matcher_pkg.sv``) was written from the dispatch matcher
description and section 3 of "Ocena wybranych algorytmów planowania
przepływu pakietów w trzysekcyjnym polu Closa" (Kleban and Wieczorek,
PWT 2005), without reference to the RTL. It holds the pointers, takes the
slot sample, the link enables and the iteration count in cycle 0, runs the
grant step of iteration ``t`` in cycle ``2t`` and its accept step in cycle
``2t+1``, and records a VOQ as matched at its grant step. At the end of
cycle 7 it applies the pointer moves of ``grant_ok`` and then a write taken
at the same edge.

Stimulus
~~~~~~~~

Every input changes at the falling clock edge. The slot sample and the link
enables change in cycle 0 only. ``grant_ok`` in cycle 7 names a random subset
of the links matched in the previous slot, with the matched VOQ. In the
random tests ``iterations_minus_one`` is random in cycles 1 to 7, and
``grant_ok`` and ``grant_voq`` are random in cycles 0 to 6 while the scheduler
is enabled, because the matcher reads the iteration count only in cycle 0
and the grants only in cycle 7. The slot
sample is zero in slot 0 after reset and in every slot whose sample was taken
with the scheduler disabled, as the VOQ manager makes it. The scheduler
enable changes at slot boundaries, except in the drain-rule cases of the
access test.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - checked
   * - ``match_valid``, ``voq_matched``
     - Every cycle, against the model (links matched by the accept steps so
       far, VOQs granted by the grant steps before this cycle).
   * - ``match_voq``
     - Every cycle for every link, the latest grant of the link, except
       unmatched links in cycle 7.
   * - answer to a request in cycle ``T``
     - In cycle ``T+2``: the model pointer of cycle ``T+1`` for a legal read,
       the error for an illegal kind, index or value, and the drain rule for a
       write, computed by the testbench. Zero when the request was not
       addressed or a reset came between.
   * - pointers
     - Read back through the registers after every preload and at the end of
       every test.

A test fails when any check fails, when no slot or no answer was compared,
or, for a random test with more than one iteration, when no match came from
a later iteration. A run longer than 400,000 cycles is ended as a failure.

Tests
~~~~~

The test is chosen with ``+test=NAME``. ``+slots=N`` sets the length of the
random test (3,000 slots by default) and ``+iterations=N`` holds the
iteration count at ``N`` instead of drawing it every slot.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - ``crrd_example``
     - Figures 2 to 4 of the reference at ``N = M = K = 3`` in a CRRD or
       CRRD-OG build, with 1, 2 and 4 iterations.
   * - ``cmsd_example``
     - Figures 5 to 7 at ``N = M = K = 3`` in the CMSD build, with 1, 2 and
       4 iterations.
   * - ``random``
     - Random slot samples (0% to 100% dense), link enables, iteration counts
       and grants. Every 500 slots the scheduler is drained, every pointer is
       written with a random value and read back, and the scheduler is
       enabled again. Random register requests, legal and illegal, run
       alongside the traffic.
   * - ``pointer_access``
     - Reads after reset, illegal kinds and indices, requests for another
       space or IM, writes while running, the first drained cycle and the
       cycle before it, out-of-range values (including bit 31 set), the cycle
       in which the enable returns, one clean slot, a disable in mid-slot and
       an enable pulse of one cycle. Needs at least 8 VOQs.
   * - ``reset_mid``
     - Sixteen resets of 1 to 3 cycles under random traffic, one starting in
       each slot cycle, with a read just before the reset and a write in its
       first cycle, both unanswered. A read and a write in the first two
       cycles after reset. Every third reset keeps the scheduler disabled,
       and then a write decided in cycle 0 of slot 2 is refused and one in
       cycle 0 of slot 3 is taken, because slot 0 does not count.
   * - ``random_init``
     - The random test, shorter, with a read and a write in the first cycles
       after reset. Run with the matcher started from random register
       values.

The worked examples drain the scheduler after reset, preload the pointers
of the table below through the registers, read them back, and enable the
scheduler. The sample of the figures is applied in the second slot after the
enable, with one cell per VOQ, so the matched VOQs leave the next sample and
every request is granted in the next slot. Each example runs once with the
smallest preload from reset and four times with every pointer random, the
listed pointers drawn from the sets that the figures allow.

.. list-table::
   :header-rows: 1

   * - example
     - preload
     - checked in cycle 1
     - checked in cycles 3 and 7
     - pointers after the grants
   * - CRRD
     - P_L(i,0) and P_L(i,1) in {7, 8, 0}, P_L(i,2) in {1, 2, 3},
       P_V(i,0) in {0, 2}
     - grants VOQ 0, 0, 3 on links 0, 1, 2, links 0 and 2 matched
     - link 1 to VOQ 4 with two or more iterations, idle with one
     - P_L(i,0) = 1, P_L(i,2) = 4, P_V(i,0) = 1, P_V(i,3) = 0, and with the
       second iteration P_L(i,1) = 5, P_V(i,4) = 2
   * - CMSD
     - P_ML(i,0), P_ML(i,1), P_SL(i,0,0), P_SL(i,0,1) in {2, 0},
       P_ML(i,2) = 1, P_V(i,0,0) in {0, 2}
     - grants VOQ 0, 0, 7 on links 0, 1, 2, links 0 and 2 matched
     - link 1 to VOQ 3 with two or more iterations, idle with one
     - P_ML(i,0) = 1, P_SL(i,0,0) = 1, P_V(i,0) = 1, P_ML(i,2) = 2,
       P_SL(i,1,2) = 0, P_V(i,7) = 0, and with the second iteration
       P_ML(i,1) = 1, P_SL(i,0,1) = 2, P_V(i,3) = 2

The regression rows are in ``dv/tests.txt`` (group ``matcher``). They run the
examples, the random test at ``N = M = K = 8``, 4 and 3 for every build, at
two uneven sizes (``K = 4, N = 2, M = 5`` and ``K = 2, N = 8, M = 6``) and
with the iteration count held at 1 and at 4, the access and reset tests at
full and small sizes, and the random start in both schemes. All 26 rows
passed. One run is, for example::

  tools/simulate --filelist dv/unit/dispatch_matcher/tb.f --top tb_dispatch_matcher --param Scheme=1 --plusarg test=random --seed 1

The testbench also builds and runs in Verilator 5.052 with ``--binary
--timing --assert``. There the first ``$error`` stops the run unless
``+verilator+error+limit+N`` raises the limit.

The testbench does not cover a ``grant_ok`` at the edge of a taken write,
which the bound checker treats as an error of the VOQ manager, ``grant_ok``
for a VOQ that was not matched in the previous slot, or a slot sample that
is not zero while the matcher is drained.

Twenty-two one-line changes of the matcher that no matcher row catches are
listed in ``dv/unit/dispatch_matcher/survivors.tsv``, each with the reason it
is harmless. ``make survivors`` runs ``check_survivors.py``, which applies
each change to a copy of ``rtl/`` and proves the copy equal to the unchanged
module with ``abc pdr`` at every size that builds the changed logic. The
target is not part of ``make ci``. All 22 changes were proved equivalent in
26 minutes 22 seconds on two jobs (about 16 minutes of processor time), on 8
cores shared with other jobs.

Coverage
--------

``make coverage`` measures line, branch and cover-point coverage of ``rtl/``
in Verilator 5.052 over the rows of ``dv/tests.txt`` in group ``cover``. It
builds each distinct file list, top and parameter set once, runs the rows
of each build, merges their data with ``verilator_coverage`` and reports
three figures: line and branch coverage of each file under ``rtl/`` and in
total, and the hit count of every bin of the cover points below. Testbench
code under ``dv/`` is not counted. The run writes annotated sources to
``build/coverage/annotated`` and the cost of every build to
``build/coverage/times.txt``.

The target is met when all of the following hold:

* total line coverage and total branch coverage are each 90% or more,
* every cover bin that is not excluded was hit at least once,
* every build built, every row expected to pass passed and wrote its data,
  and every known-failure row failed with its listed failure alone (as in
  ``make test``),
* every exclusion is well formed and matched a line or a bin.

Files under ``rtl/`` that no ``cover`` row builds are listed with no data.

Row selection
~~~~~~~~~~~~~

Group ``cover`` holds every ``ci`` row at 16 ports or fewer, 149 rows in
all: the unit rows, the transaction model rows, the worked examples at
``N = M = K = 3``, and the rows of ``tb_fabric``, ``tb_registers``,
``tb_faults`` and ``tb_admission`` at ``N = M = K = 3`` or 4. They make 42
builds, 15 of them of the whole fabric.

The 26 ``ci`` rows at ``N = M = K = 8`` are not counted. A 16-port row runs
about five times longer in the coverage model of Verilator than in the
simulator, and the 64-port rows take 2.5 to 15 minutes each in the
simulator, so in Verilator they alone would take several hours. No 64-port
model has been built in Verilator. These rows run in ``make test`` in the
simulator only:

* ``top_single_8``, ``top_latency_crrd``, ``top_latency_cmsd``,
  ``top_latency_crrd_og``, ``top_stall_8``, ``top_fill``,
  ``top_throughput_crrd``, ``top_throughput_cmsd``,
  ``top_throughput_crrd_og``, ``top_ingress_backpressure``,
* the twelve ``fault_mask_target_*`` rows, ``fault_resync_fair``,
  ``fault_mask_count_pending``, ``fault_lost_events_8`` and
  ``fault_cm_failure_log``.

The six ``model_mask_*`` rows run the transaction model alone, with no
RTL, and are left out with them.
Logic that only these rows reach counts as missed.

Rows share a build only when their file list, top and parameters are the
same, in any order. Every build of the group differs from the others in
its top or in at least one RTL parameter, so no two of them can be merged.

Builds and runs
~~~~~~~~~~~~~~~

Each build runs the Verilator front end and then compiles the C++ with
make. The options are these:

.. list-table::
   :header-rows: 1

   * - option
     - reason
   * - ``--cc --exe --main --timing``
     - a complete simulation binary, built by the script's own call of make
   * - ``--assert``
     - the concurrent assertions of the RTL and the bound checkers stay on
   * - ``--coverage-line --coverage-user``
     - line and branch coverage and the covergroups
   * - ``--output-split 3000 --output-split-cfuncs 3000``
     - without them one file of about 10 MB held up the 16-port compile
   * - ``-fno-inline``
     - each module is compiled once, not once per instance
   * - ``--output-groups G``, with ``G`` one per 12 kB of the sources in the
       file list and at least 2
     - every C++ file costs about a processor second of headers
   * - ``--x-assign unique --x-initial unique``
     - only on the builds with a ``--random-init`` row
   * - ``-O1`` for the C++ of a build with four rows or more, ``-O0``
       otherwise
     - ``-O1`` costs more to compile than it saves on fewer rows (see Run
       time)

The front ends, the compiles and the runs share one pool of jobs
(``--jobs``, by default the number of processors). The script hands the
tokens of its pool to every make as a GNU make jobserver, so all the work
together never exceeds the pool, and a large compile takes the processors
that the others leave free. Builds start largest first, judged by the size
of the sources in their file list, and the compile and rows of a build go
ahead of the front end of any smaller build, so that the short tasks come
last. The objects and C++ sources of a build are deleted once it is
linked, because a 16-port build leaves about 0.5 GB. A run may take
``--timeout`` processor seconds (1,800 by default) and four times that in
real time.

The options of the test table map to Verilator as follows.

.. list-table::
   :header-rows: 1

   * - table option
     - Verilator
   * - ``--param N=V``
     - ``-GN=V`` at build time
   * - ``--plusarg W``
     - ``+W`` at run time
   * - ``--seed S``
     - ``+verilator+seed+S``
   * - ``--random-init M``
     - ``+verilator+rand+reset+2`` with the seed, on a model built with
       ``--x-assign unique --x-initial unique``, so every register of the
       model starts random, not only those of ``M``

Coverage and make ci
~~~~~~~~~~~~~~~~~~~~

``make coverage`` is not part of ``make ci``. A whole run takes about
seven processor hours, 71 minutes of real time on 8 jobs (see
Results), which does not fit the half hour that ``make ci`` aims at, so it
runs as a target of its own.

Testbenches in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~

The top-level, register, worked-example, fault, model and mutant testbenches
are written to give the same result in Verilator 5.052 as in the simulator.
Eight differences were found and removed. The first seven are listed
below, and the eighth, which kept ``tb_faults`` from building, is described
below the results.

.. list-table::
   :header-rows: 1

   * - difference
     - cause
     - fix
   * - The testbenches that use the register header did not build.
     - Verilator compiles ``dv/tb/akm_regs_dpi.c`` as C++ and passes it no
       include folder of the file list, so the header was not found and the
       functions got C++ names.
     - The file includes the header by a path relative to its own folder
       and declares its functions with C linkage.
   * - The fault testbench stopped Verilator with an internal error.
     - ``tb_faults`` named the fault kinds of the fault model through a
       hierarchical path to the enumeration inside the model.
     - The two enumerations are in ``akm_fault_pkg``
       (``dv/bfm/akm_fault_pkg.sv``), which both import.
   * - Bound checkers failed on the first clock edge.
     - The fabric reset fell at time 0 through ``#0``, which Verilator does
       not take as an edge, so a fabric started from random state met its
       first clock edge with its reset registers at random values.
     - The reset falls at time 1 and the clock starts at time 2.
   * - The reset release reached the fabric one cycle apart in the two
       simulators.
     - ``rst_n`` was released by a blocking assignment right after a clock
       edge, a race with the fabric's flops.
     - ``rst_n`` is driven with nonblocking assignments.
   * - The schedule model could take a ``CTRL`` write one slot early or
       late.
     - The copy of ``CTRL`` in force took the testbench's variable at the
       last edge of a slot, which was written by a blocking assignment at
       that same edge.
     - The harness takes ``CTRL`` writes from the APB bus, with the bypass
       of a write that completes on the last edge of a slot.
   * - The second of two back-to-back cells on a port was dropped, and the
       scoreboard reported admissions for the wrong VOQ.
     - At the end of a cell the source model deasserted ``tvalid`` in
       ``send_cell`` and the next cell asserted it in the called
       ``drive_beat``, both with nonblocking assignments in one time step.
       Verilator applied the deassertion last, so the first beat of the
       next cell was not presented while the model counted it as taken. The
       fabric then saw a seven-beat cell and dropped it as a framing error.
     - The main loop of the model idles the bus when no cell waits, so no
       signal gets two nonblocking assignments in one time step.
   * - An APB transfer that follows a read with wait states got no
       ``pready`` for 2,000 cycles.
     - The same kind of race in the APB model. The end of one transfer set
       ``psel`` low and the start of the next set it high in the same time
       step, and Verilator applied the first last.
     - The end of a transfer sets the bus idle after a zero delay, and only
       when no next transfer has started in that time step.

Verilator stops at the first ``$error`` unless ``+verilator+error+limit+N``
raises the limit, and every ``%Error`` line fails a row. The random stream
of ``$urandom`` differs between the two simulators for the same seed, so
random traffic and its figures differ while the verdict is expected to
agree.

The bound checkers run in Verilator as in the simulator. The VOQ order
checker takes the IM link interfaces as a port, because Verilator 5.052
does not resolve ``link[r]`` by upward name, and the checkers are listed
once, in ``dv/bind/checkers.f``, which every top-level file list includes.

``tb_faults`` copies cells (``copy_cells``) by forcing the target CM output
link from the crossbar output registers that drive the source link.
Verilator refuses a force of one element of an interface array with the
value of another element of the same array (``Cannot detect changes on
expression of complex type 'VlForceVec'``). The registers hold the link's
value in every cycle, so the copied beats reach the target in the same
cycles as a copy of the link would. The notice fault takes the inverse of
the notice parity into a variable before it forces it, because a force with
its own inverse depends on itself.

In the whole run of ``make coverage`` every one of the 145 ``cover`` rows
passed in Verilator (see Results). The random stream of ``$urandom``
differs between the two simulators, so the counts of random traffic
differ, and two counts that no check uses differ for another reason. The
credit pair checker counts 27 more checked cycles in Verilator in the
``tb_admission`` rows (one cycle of all 27 pairs), and the schedule
checker compares 66 link slots in ``admission_quiet_reset`` in Verilator
against 63 in the simulator. Both come from the last clock edge of the
run. The harness calls ``$finish`` in the time step of a rising edge.
Verilator runs every process that the edge triggered before it stops,
while the simulator stops before the checkers' processes of that edge run,
so a count taken at the rising edge gets one more cycle in Verilator. The
schedule checker compares the link ``r`` of the three IMs in slot cycle
``r``, and ``admission_quiet_reset`` ends in one of those cycles, hence
three more. The fabric checker counts at the falling edge and gave 1,404
pair checks in both simulators. A testbench of a counter at the rising
edge with a ``$finish`` after the tenth edge counted 10 edges in Verilator
and 9 in the simulator.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as
``FILE:FIRST[-LAST] | reason`` for lines and branches of an RTL file, or as
``GROUP.POINT.BIN | reason`` for a cover bin. An exclusion without a reason
stops the run. Code is excluded only where the specification makes it
unreachable, never to reach the target.

.. list-table:: Line and branch exclusions
   :header-rows: 1

   * - file and lines
     - reason
   * - ``rtl/im/akm_voq_phase2.sv`` 65 to 76
     - ``build_module_table`` and ``build_port_table`` fill the constant
       tables ``ModuleOfVoq`` and ``PortOfVoq``, so they run only at
       elaboration.
   * - ``rtl/om/akm_credit_return.sv`` 117
     - The default of the resync scope case. The fault manager broadcasts
       only the scopes port, OM and all, because a ``RESYNC_CTRL`` write of
       scope 3 starts nothing.
   * - ``rtl/im/akm_ingress_port.sv`` 407 and 408
     - The loss of a check event. The event queue of the port holds at most
       two events and gives one up in every cycle before the new ones are
       pushed, and the check event is pushed first, so it always finds
       room.

Verilator ignores ``binsof`` in a cross, so an ``ignore_bins`` of a cross
is still counted there. A cross combination that the specification rules
out must therefore also be listed as an excluded bin. None of the crosses
below has such a combination.

Holes reached by tests
~~~~~~~~~~~~~~~~~~~~~~

The saturation of the starvation watchdog's count has a unit test of its
own, ``tb_watchdog`` (``dv/unit/voq_manager/tb_watchdog.sv``, row
``voq_watchdog_saturation``). It drives ``akm_voq_watchdog`` with four VOQs
and 8-cycle slots, keeps a count and a reported flag per VOQ by the watchdog
rules of the VOQ manager description, and checks ``starved`` of every VOQ in
every cycle against them. After 400 slots of random samples, grants and
thresholds from 0 to 6, VOQs 0 and 1 wait for 65,541 slots with the
threshold at 0, and VOQ 1 is granted once in the ninth of them. The
threshold is then raised to 65,535. VOQ 0, whose count has saturated, must
report in the next slot, and VOQ 1 when its count reaches the top three
slots later. A count that wrapped would not report. The test also fails
unless one report came from a saturated count and some count waited at
saturation. A smaller threshold cannot shorten the wait, because only a
count at the top shows the saturation. The row simulates about 528,000
cycles, in under a second in the simulator and 6 seconds in Verilator, where
it gave all 15 lines and 11 branches of the watchdog. Copies of the watchdog
whose count wraps, or that report one slot late, failed the test.

The saturation of the CM masking count has a unit test of its own,
``tb_fault_masking`` (``dv/unit/fault_masking/tb_fault_masking.sv``, row
``fault_masking_saturation``). It drives ``akm_fault_masking`` with four CMs
and four OMs, keeps a masking count per CM by the rules of CM masking in
Faults and recovery, and checks the count read through ``read_cm`` in every
cycle. After 3,000 cycles of random charges and software masks, CM 2 is
charged past 65,535 with ``LINK_THRESHOLD`` at 65,535 and
``AUTO_MASK_LIMIT`` at 0, and charges go on for 600 cycles at the top, where
every read must return 65,535. An unmask must then clear the saturated
count. The row runs in about a second in the simulator. It was added after
the whole run of Results and measured alone, built with the options of
``make coverage``, where it reached all 105 lines of the file (line 131 606
times) and 47 of its 49 branches. A copy whose count wraps failed the test.

Two cells waiting in the staging of one ingress port (the branch of
``akm_ingress_port`` that keeps the head slot while both wait) need no new
test. ``top_ingress_backpressure_4`` reaches it at 16 ports. With a counter
bound to every ingress port, outside the repository, port 0 of IM 0 held two
waiting cells in 579 cycles of the run in the simulator and took the two
other branches of the head slot as well, and the row's Verilator data, built
alone with the options of ``make coverage``, counted the branch 579 times.

The fault manager takes the event code of each counted class from a
constant table, ``ClassCode``. It was a function with a case on the class
index, called with the index of an unrolled loop, and Verilator 5.052
folded every call and counted none of its case items, although the
function ran every cycle. The table has no lines of its own to count.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in collector modules under ``dv/cover``.
Each collector is bound into one RTL module, reads its signals without
driving any, and samples on the rising clock edge outside reset. The bind
files are listed in every top-level file list (``dv/cover/cover.f``), and
the cell buffer and dispatch matcher unit file lists take the collector of
their own unit (``buffer.f`` and ``matcher.f``). The bins of a covergroup
are merged over every instance and every build, so a bin needs one hit in
any row. The simulator compiles the collectors too, so ``make test`` runs
them, but only the Verilator data are counted.

Each collector passes its values to ``sample()`` from an ``always`` block
of its own, under the condition that selects the sample, and no covergroup
has a clocking event. Verilator 5.052 builds one class for all instances of
a module specialization, and a clocked group there reads the signals of the
first instance only, so the collectors of the other IMs, ports and buffers
would count nothing. Every sample call must also stay reachable in every
build, because Verilator frees a group whose only sample call folds to a
constant and then writes its bins from freed memory, which reads as hits
in the billions. The open-grant and dropped-match groups therefore take
the build as an argument and qualify their points with it.

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - group and point
     - sampled
     - bins
     - meaning
   * - ``cg_matcher.scheme``
     - dispatch matcher, cycle 7 of a slot with a link enabled
     - ``crrd``, ``cmsd``, ``crrd_og``
     - the build of the matcher
   * - ``cg_matcher.iterations``
     - same
     - ``one`` to ``four``
     - iterations in force for the slot
   * - ``cg_matcher.eligible``
     - same, count taken from the slot sample of cycle 0
     - ``none``, ``one``, ``up_to_links`` (2 to L), ``beyond_links``
       (L+1 to all VOQs)
     - VOQs eligible to request in the slot
   * - ``cg_matcher.matched``
     - same
     - ``none``, ``some``, ``all``
     - links matched at the end of phase 1
   * - ``cg_matcher.scheme_x_iterations``, ``iterations_x_matched``
     - same
     - every pair
     - each build at each iteration count, and each outcome at each count
   * - ``cg_phase2.requests``
     - VOQ manager phase 2, cycle 6
     - ``none``, ``some``, ``all``
     - links that sent a request in cycle 0
   * - ``cg_phase2.outcome``, ``scheme_x_outcome``
     - same, with a request
     - ``all_granted``, ``some_lost``, ``all_lost``, crossed with the build
     - regular grants against the requests
   * - ``cg_open_grant.open_grants``
     - same, CRRD-OG only
     - ``none``, ``all_taken``, ``some_unused``, ``all_unused``
     - open grants received and whether a VOQ took each one
   * - ``cg_dropped_match.dropped``
     - VOQ manager, cycle 7 with a phase-1 match, CRRD-OG only
     - ``none``, ``one``, ``several``
     - phase-1 matches dropped because an open grant took the VOQ's last
       cell or credit
   * - ``cg_grant_error.grant_errors``
     - VOQ manager, cycle 5
     - ``none``, ``one``, ``several``
     - grants refused for parity or for not fitting the request
   * - ``cg_secded.buffer``, ``ecc_event``, ``buffer_x_event``
     - cell buffer, every cycle with an ECC event on a read port
     - ``input_module``, ``output_module``, crossed with ``one_word``,
       ``several_words`` (two or more words corrected in one beat),
       ``uncorrected``
     - worst SECDED result of the cycle in each buffer kind
   * - ``cg_secded.readers``
     - same
     - ``one``, ``several``
     - read ports with an ECC event in the same cycle
   * - ``cg_mask.masked_modules``
     - fault manager, each mask broadcast
     - ``none``, ``one``, ``several``
     - CMs masked by the broadcast value
   * - ``cg_mask.source``
     - same, with a CM masked
     - ``software``, ``auto``, ``both``
     - which mask holds the masked CMs
   * - ``cg_mask.change``
     - same
     - ``mask``, ``unmask``
     - whether the broadcast masks a further CM or only unmasks
   * - ``cg_auto_mask.auto_masked``, ``threshold_only``
     - fault manager, each threshold crossing
     - ``seen``
     - a crossing that masks its CM, and one that does not because the CM is
       already masked or the limit of automatic masks is reached
   * - ``cg_resync.scope``
     - VOQ manager, each resync update
     - ``one_port``, ``one_module``, ``all_ports``
     - scope of the update
   * - ``cg_resync.frozen``
     - VOQ manager, cycle 7
     - ``none``, ``one``, ``several``, ``all``
     - VOQs of the IM frozen for a resync
   * - ``cg_resync.by_reply``, ``by_timeout``
     - VOQ manager, every cycle
     - ``ended``
     - a freeze ended by a reply, and one restarted by the timeout
   * - ``cg_resync_race.at_freeze``, ``while_frozen``, ``epoch_stale``
     - VOQ manager, every cycle
     - ``seen``
     - a credit return with good parity and source that arrives in the
       cycle its VOQ freezes, while it is frozen, or with an old epoch
   * - ``cg_egress.stalled_ports``, ``moving_ports``,
       ``stalled_x_moving``
     - top level, every cycle
     - ``none``, ``one``, ``several`` stalled (``tvalid`` high with
       ``tready`` low), crossed with ``none`` or ``some`` ports transferring
     - egress stalls, including one stalled port while others deliver
   * - ``cg_stall_length.length``
     - top level, the cycle a stall ends, lowest such port
     - ``one_cycle``, ``within_slot`` (2 to 7), ``several_slots`` (8 to 63),
       ``many_slots`` (64 or more)
     - length of an egress stall in cycles
   * - ``cg_ingress.offered_beat``
     - each ingress port, every cycle with ``s_axis_tvalid`` high outside the
       port's reset
     - ``taken``, ``refused``
     - whether the port took the offered beat, so ``refused`` is a cycle with
       ``s_axis_tready`` low while a cell waits to enter

Results
~~~~~~~

One whole ``make coverage JOBS=8`` ran on the present RTL, before the row
``fault_masking_saturation`` was added, on the 8-core machine with other
jobs at a lower priority. It made the 41 builds and ran the 145 rows in 71
minutes of real time, and spent 7.2 hours of processor time (front ends 1.8
hours, C++ 4.6 hours, runs 0.8 hours). Every build built, every row passed
and wrote its data, no row is a known failure, and every exclusion matched.
Every file under ``rtl/`` that a build contains reached at least 98.4% of
its lines and branches. The files that only connect ports
(``akm_central_module.sv``, ``akm_matcher_crrd_grant.sv``,
``akm_fabric.sv``), the packages and the interfaces give no data.

.. list-table:: Whole run (``make coverage``)
   :header-rows: 1

   * - figure
     - target
     - measured
   * - lines of ``rtl/``
     - 90%
     - 2,291 of 2,293 (99.9%)
   * - branches of ``rtl/``
     - 90%
     - 2,787 of 2,791 (99.9%)
   * - cover bins
     - every bin hit or excluded
     - 118 of 118 hit, none excluded

The lines and branches not reached are these:

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
     - not reached
   * - ``akm_fault_masking.sv``
     - 104 of 105
     - 121 of 123
     - The saturation of a CM's masking count (line 131 and the two
       branches of lines 130 and 131), which ``fault_masking_saturation``
       reaches (see Holes reached by tests). That row was not in the run.
   * - ``akm_ingress_port.sv``
     - 137 of 138
     - 176 of 178
     - The loss of a VOQ limit event to a full event queue (line 414 and
       the branches of lines 413 and 414). It cannot happen. The queue of
       two entries gives one up in every cycle before the pushes, so a
       limit event finds it full only when a check failure is pushed in
       the same cycle and the queue held two entries at its start. That
       needs two check failures with a limit drop in every cycle between
       them. A port checks one cell in 8 cycles at the most, and limit
       drops in consecutive cycles can only come from the two cells
       waiting in staging and the cell in check, so at most three follow
       each other.

Every bin of the thirteen cover groups was hit: ``cg_matcher`` 38,
``cg_phase2`` 18, ``cg_secded`` 13, ``cg_egress`` 11, ``cg_resync`` 9,
``cg_mask`` 8, ``cg_stall_length`` 4, ``cg_open_grant`` 4,
``cg_dropped_match`` 3, ``cg_grant_error`` 3, ``cg_resync_race`` 3,
``cg_auto_mask`` 2 and ``cg_ingress`` 2. The smallest counts are
``cg_auto_mask.threshold_only`` (1, from ``fault_r4_two_cms``),
``cg_mask.source.both`` (1, from ``fault_mask_sources``) and
``cg_resync.by_timeout`` (1, from ``fault_resync_parity``).

Run time
~~~~~~~~

The options were chosen on one 16-port build, ``tb_fabric`` at
``N = M = K = 4`` with ``Scheme = 0``, on 8 cores shared with other jobs at
a load of 20 to 47, so every time below is longer than on an idle machine.
The C++ was compiled at ``-O0`` on 3 jobs.

.. list-table::
   :header-rows: 1

   * - options
     - C++
     - C++ files of the model
     - front end, processor time
     - C++ compile, processor time
   * - Verilator's default split
     - 166 MB
     - 274, the largest 10.6 MB
     - 92 s
     - stopped unfinished
   * - ``--output-split 3000 --output-split-cfuncs 3000``
     - 161 MB
     - 727, the largest 3.4 MB
     - 90 s
     - stopped unfinished
   * - the same with ``-fno-inline``
     - 103 MB
     - 1,484
     - 60 s
     - 1,752 s (1,474 s real time)
   * - the same with ``--output-groups 48``
     - 103 MB
     - 135
     - 67 s
     - 476 s (549 s real time)

Verilator inlines every RTL module by default, so each of the 16 ingress
ports, link receivers and egress ports gets its own copy of the code, and
``-fno-inline`` removes a third of the C++. The largest file left is a
testbench process of about 47,000 lines, which Verilator cannot split. A
C++ file of 172 bytes took 0.9 processor seconds to compile, nearly all of
it for the precompiled header of the model, so the 1,484 small files spent
about 22 of their 29 minutes on headers, which grouping removes. Compiler
processes of a ``tb_faults`` build with Verilator's default split were seen
at 2.8 to 3.0 GB each, against about 0.2 GB for the split files.

The runs cost as much as the builds. On the ``-fno-inline`` build at
``-O0``, ``top_uniform_crrd`` took 144 processor seconds for 10,885 cycles
and ``top_single_4`` 131 seconds, about five times their time in the
simulator.
Compiled at ``-O1``, the same C++ took 846 processor seconds (848 s real
time on 3 jobs) instead of 476, and the two rows took 45 and 40 seconds.
``-O1`` therefore adds about 370 seconds to a build and saves about 95 on
each of its rows, and pays from four rows on. If the other top-level rows
are like these two, the compiles of the 14 top-level builds and their 53
rows take about 3.9 processor hours at ``-O0`` and about 3.4 with ``-O1`` on
the three builds of four rows or more, and the front ends about a quarter
of an hour more.

The whole run of Results took 7.2 processor hours, more than this
estimate, because the unit and worked-example builds cost more than
assumed. The largest C++ file, the testbench process of a dispatch matcher
build (23 MB), took about 35 minutes to compile at ``-O1`` on one core and
was the last to finish. The times of each build and its rows are written
to ``build/coverage/times.txt`` by every run.

Rows behind the cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test plan's cover points and the ``ci`` rows of ``dv/tests.txt`` that
drive them are listed below. The rows were matched to the cover points from
their stimulus, and the whole run then counted every bin hit. Where a count
is given, it was read from the summary of the schedule checker or the
testbench in a simulator run of that row with its own seed.

.. list-table::
   :header-rows: 1

   * - cover point
     - rows that drive it
   * - scheme
     - Every top-level and fault row runs one build, and ``top_uniform_crrd``,
       ``top_uniform_cmsd`` and ``top_uniform_crrd_og`` run all three.
   * - iterations, 1 to 4
     - ``top_iterations_crrd``, ``top_iterations_cmsd`` and
       ``top_iterations_crrd_og``, each count under 90% load. Every other
       top-level row runs 4. The worked examples run 1, 2 and 4 at
       ``N = M = K = 3``, and ``matcher_*_random`` draw 1 to 4 per slot.
   * - VOQ eligible counts
     - ``top_uniform_*``, ``top_hotspot``, ``top_iterations_*`` and, up to
       64 VOQs per IM, ``top_throughput_*``.
   * - open grants taken and unused
     - ``top_uniform_crrd_og`` (2,300 open grants, 1,242 taken) and
       ``top_iterations_crrd_og`` (4,048 and 3,620). ``fault_og_emptied``
       checks open grants that meet a group emptied in the same slot.
   * - dropped phase-1 matches
     - ``top_uniform_crrd_og`` (849) and ``top_iterations_crrd_og`` (749).
   * - mask and resync states
     - ``fault_mask_in_flight`` and ``fault_remask_*`` (mask and unmask by
       software and automatically), ``fault_mask_count_pending`` and
       ``fault_mask_count_pending_4`` (automatic masks with
       ``AUTO_MASK_LIMIT`` at ``M``, so several CMs masked at once and
       several grants of one IM refused in one cycle),
       ``fault_mask_sources`` (a software mask and an automatic mask held
       together), ``fault_r4_two_cms`` (a crossing that is only logged), ``fault_resync_race`` (port and fabric
       scope),
       ``fault_c2_unexpected`` (OM scope), ``fault_resync_parity`` (reply
       timeout and restart) and ``fault_resync_lost_event`` (a restart before
       the freeze).
   * - SECDED events, single and double, IM and OM buffers
     - ``fault_sram_sbe`` (single, IM), ``fault_secded`` and
       ``fault_secded_crrd_og`` (single in the OM, double in both), and the
       ``buffer_*_sbe`` and ``buffer_*_dbe`` unit rows.
   * - egress not ready
     - ``top_stall`` and ``top_stall_8`` (one port stalled for 600 and 400
       slots, so its OM pairs and then its VOQs fill), ``top_om_full_*``
       (every port of one OM stalled until its buffer is full), every row with
       ``tready`` high in 90% of cycles, ``top_ingress_full`` (every port
       stalled) and ``fault_resync_lost_event``.
   * - ingress backpressure
     - ``top_ingress_backpressure`` and ``top_ingress_backpressure_4``
       outside reset, and ``top_reset``, which offers a cell while
       ``s_axis_tready`` is still low after ``rst_n`` rises. The cover point
       ``cg_ingress`` counts only the first two, because it samples outside
       the port's reset. A VOQ is blocked, and its cells dropped, once it holds as many
       cells as the fuller lane has free unreserved rows, so an ingress port
       can be refused only once a lane has no unreserved row left. When the
       VOQs of an IM fill together, as in ``top_ingress_full`` and
       ``top_fill``, they stop near ``Capacity * Q / (Q + 2)`` for ``Q``
       VOQs. When they fill one after another, each takes the free rows of
       the fuller lane, so the free rows shrink by about a third per VOQ. A
       lane is used up only by a VOQ that is empty when one row per lane is
       left. ``top_ingress_backpressure`` reaches that point with 18 VOQs of
       IM 0 in use, and its 19th VOQ fills a lane. A probe run at 16 ports
       ended with 2,046 cells held, one free row per lane, every VOQ blocked
       and no beat refused, because all 16 VOQs already held cells. So
       ``top_ingress_backpressure_4`` builds the fabric with 128 cells per IM
       (``ImCapacity``), where the plan of the test uses up a lane after 12
       VOQs and port 0 is refused beats for 407 cycles in the simulator.

Formal proofs
-------------

``make formal`` runs SymbiYosys on each ``.sby`` file in ``dv/formal``. Each
wrapper instantiates one unit at a small size, drives its ports from free
inputs under assumptions that keep to the port rules of the unit, and states
its properties as immediate assertions, which is the form that the proof
front end reads. Every task has a time limit of 15 minutes, except the
CMSD and CRRD-OG order tasks, which have 25 minutes because one of them took
14 minutes on the loaded machine, and the CRRD order cover task and the
resynchronization task of the credit pair, which have 25 minutes because
both passed the 15 minutes when the proofs shared the machine with a
regression, a layout and a coverage run. A failed,
undecided or timed-out task fails the target, and so does a cover task that
leaves a cover statement unreached.

.. list-table::
   :header-rows: 1

   * - unit and size
     - properties
     - engine and depth
     - result
   * - ``akm_rr_arbiter``, ``Width`` of 1, 2, 3, 5, 8 and 64
     - The grant is one-hot or zero, ``grant_valid`` is set exactly when
       some request is, no grant without its request, ``grant_index``
       names the granted bit, and the grant equals the first request at or
       after ``pointer``, wrapping once. A pointer at or past ``Width`` wraps
       to 0. The three outputs equal those of the carry-chain arbiter that
       the prefix form replaced, kept as a reference in ``dv/formal``.
     - ``smtbmc yices`` up to width 8, ``smtbmc bitwuzla`` at width 64,
       unbounded (the arbiter has no state, so the induction step closes at
       once)
     - proved for every width
   * - ``akm_cell_buffer``, IM mode (tasks ``im_prove``, ``im_cover``),
       ``Writers = Readers = 2``, ``Queues = 2``, ``Capacity = 4``,
       ``TagWidth = 2``
     - Ownership: every cell id is in exactly one place, a free list, one
       position of one queue or the reader that moves it, and its ownership
       bit is set exactly while it is not free. Conservation: free rows,
       queued cells and cells in transfer sum to ``Capacity``, and the
       unreserved rows of each lane plus the reservations held equal its
       free rows. FIFO order: every dequeue takes the oldest cell of its
       queue, every pop the oldest free row, and the tag written with a cell
       comes back with its first beat. Every started cell is allocated, no
       bank is written and read in one cycle, and a request for a queue that
       holds a cell is served.
     - ``smtbmc yices``, unbounded (k-induction, depth 4)
     - proved
   * - ``akm_cell_buffer``, OM mode (tasks ``om_prove``, ``om_cover``), the
       same size with ``WriterPhaseOffset = 7``
     - The properties of the IM mode without reservations, where a request
       for a queue that holds a cell may be skipped only when a cell starts
       in the same cycle and the lane that the writer would be forced into
       has no free row.
     - ``smtbmc yices``, unbounded (k-induction, depth 4)
     - proved
   * - ``akm_dispatch_matcher`` with its pointer store, CRRD, CMSD and
       CRRD-OG (tasks ``crrd_sep``, ``cmsd_sep``, ``og_sep``),
       ``Modules = Ports = Links = 2``
     - Pointer-set separation. The wrapper keeps its own slot count and a
       reference copy of both pointer sets, indexed by matching parity. At
       the boundary that ends slot ``s`` it moves set ``(s-1) mod 2`` by the
       phase-2 grants, and an accepted pointer write moves the set that the
       write names. In every cycle of slot ``s`` the pointers that phase 1
       reads equal reference set ``s mod 2`` and the standby registers equal
       the other set, so the set that phase 1 uses after each swap is the one
       that the last matching of its parity left. Each set by number holds
       through every edge except the last edge of a slot of the other
       parity, which ends phase 2 of its own matching. A taken pointer write
       is the one exception, and it changes only the pointer and set that it
       names. The iteration-0 grant of every link and the accept of every
       VOQ equal the round-robin choice on reference set ``s mod 2``.
     - ``abc pdr``, unbounded
     - proved
   * - ``akm_central_arbiter``, CRRD and CRRD-OG (tasks ``crrd_sep``,
       ``og_sep``), ``Modules = 3``
     - Pointer-set separation of P_C. The wrapper drives requests, accepts,
       the mask, the scheduler enable and register requests freely, and
       keeps a reference copy of both sets by matching parity. Phase 2 in
       slot ``t`` reads set ``(t-1) mod 2``, and the regular grant of every
       output is the round-robin choice from that reference set among the
       requests taken in cycle 0. At the end of the slot the served set
       moves one past each granted IM, and a taken write moves the pointer
       and set that it names. Each set by number holds through every other
       edge. Open grants move no pointer.
     - ``abc pdr``, unbounded
     - proved
   * - ``akm_central_arbiter``, CRRD and CRRD-OG (tasks ``crrd_prog``,
       ``og_prog``), ``Modules = 3``
     - Round-robin progress. A request that one IM presents for one output
       in every phase 2 of one parity loses at most ``Modules`` - 1 of them
       in a row, with no pointer write.
     - ``abc pdr``, unbounded
     - proved
   * - ``akm_dispatch_matcher``, CRRD, CMSD and CRRD-OG (progress file,
       tasks ``crrd_prove``, ``cmsd_prove``, ``og_prove``),
       ``Modules = Ports = Links = 2``
     - Phase-1 progress. Phase 2 grants any subset of the IM's matches of
       the slot before. While a VOQ is eligible at every phase 1 of one
       parity and is not matched, at most ``ParityBound`` =
       ``Links`` × (``Queues`` - 2) + 1 matchings of that parity grant any
       request of the IM (5 at this size). When every request of the IM is
       granted, a VOQ eligible at every phase 1 misses at most
       ``RunBound`` = 2 × ``ParityBound`` matchings in a row (10 at this
       size). The derivation is given below, and its steps are asserted as
       helper invariants.
     - ``abc pdr``, unbounded
     - proved
   * - ``akm_dispatch_matcher``, CRRD, CMSD and CRRD-OG (tasks
       ``crrd_prog``, ``cmsd_prog``, ``og_prog``),
       ``Modules = Ports = Links = 2``
     - Bounded check of progress through phase 2, not a proof. A VOQ that
       is eligible through the whole phase 1 of each matching is not left
       undispatched by more than ``MissBound`` = 32 matchings in a row,
       with phase 2 taken from a round-robin model of the CM output
       arbiters, described below.
     - ``abc bmc3``, bounded to 288 cycles (36 slots) from reset
     - passed to depth 288, which shows no bound (see below)
   * - ``akm_dispatch_matcher`` (tasks ``crrd_cover``, ``cmsd_cover``,
       ``og_cover``, ``crrd_prog_cover``, ``cmsd_prog_cover``, and
       ``crrd_cover``, ``cmsd_cover`` of the progress file) and
       ``akm_central_arbiter`` (tasks ``crrd_cover``, ``og_cover``)
     - A pointer write is taken at a slot boundary, a write to the standby
       set is taken while grants arrive, and a set changes at a boundary.
       The watched VOQ loses phase 2, and is dispatched after two misses.
       A second counted phase-1 miss in one parity, and a third miss in a
       row with every request granted.
       The CM loses a request ``Modules`` - 1 times in a row and, in
       CRRD-OG, gives an open grant.
     - ``smtbmc``, 40 cycles (48 for ``crrd_prog_cover`` and
       ``cmsd_prog_cover``)
     - reached
   * - ``akm_credit_return`` (tasks ``prove``, ``cover``), ``Modules = 2``,
       ``Ports = 1``, ``Links = 2``, no resynchronization
     - Credit conservation of every pair through the OM. The wrapper models
       each pair as its IM sees it: credits held, cells sent and not yet
       arrived or lost, and cells in the OM. Those three plus the credits
       that the OM owes (``pending_count`` and a credit message on the bus)
       always equal 8, ``pair_occupancy`` equals the modelled cells in the
       OM, and no reply is sent. The cover task fills a pair to 8 cells and
       sees a message carry more than one credit.
     - ``abc pdr``, unbounded (cover 40 cycles)
     - proved
   * - ``akm_credit_pair``: ``akm_voq_manager`` and ``akm_dispatch_matcher``
       of IM 0 with ``akm_credit_return`` of OM 0, CRRD, CMSD and CRRD-OG
       (tasks ``crrd_prove``, ``cmsd_prove``, ``crrd_og_prove`` and a cover
       task for each), ``Modules = Links = 2``, ``Ports = 1``, no
       resynchronization
     - The credit invariant of the pair (IM 0, egress port 0): credits held,
       credits in flight and OM occupancy sum to 8 in every cycle. Credits in
       flight are the VOQ's in-flight count (phase-1 reservations and granted
       cells not yet read), cells read and not yet counted or found lost by
       the OM, the OM's pending credits, a message on the credit bus or in
       the IM's input register, and a message count the IM has taken but
       not yet added.
     - ``smtbmc yices``, unbounded (k-induction, depth 10; cover 64 cycles)
     - proved
   * - ``akm_credit_pair``, CRRD with resynchronization (task
       ``crrd_resync``), the same size
     - The same sum outside a resynchronization of the port, with the
       resync broadcast free apart from the fault manager's spacing of 7
       slots and every cell landing within the next data slot.
     - ``abc bmc3``, bounded to 64 cycles
     - passed to depth 64
   * - ``akm_voq_manager`` with ``akm_dispatch_matcher``, CRRD and
       CRRD-OG (tasks ``crrd_bmc``, ``crrd_og_bmc``, ``crrd_cover``,
       ``crrd_og_cover``), ``Modules = Ports = Links = 2``
     - No read of an empty VOQ. The wrapper counts, per VOQ, the cells
       admitted and not yet read, and asserts that every buffer read
       request names a VOQ of the module that holds such a cell, with at
       most one request per cycle. The cover tasks reach a read that takes
       the last cell of its VOQ and, for CRRD-OG, a taken open grant.
     - ``abc bmc3``, bounded to 48 cycles (6 slots) from reset
     - passed to depth 48

The matcher wrapper drives the eligibility, link enables, iteration count,
phase-2 grants and pointer requests freely. The separation tasks only assume
that a phase-2 grant names a VOQ of the module and that no two links report
a grant for the same VOQ. The CRRD-OG build uses the CRRD matcher logic, and
its open grants never reach ``grant_ok``, so ``og_sep`` and ``og_prog``
check the same logic as the CRRD tasks under the CRRD-OG parameter.

The progress file (``akm_dispatch_matcher_progress.sby``) proves a bound for
phase 1 alone. Its wrapper drives the slot sample freely but holds it through
each slot, as the port rule requires, and lets the iteration count and the
watched VOQ ``v`` be any value. ``grant_ok`` at the end of each slot is any
subset of the links matched in the slot before, with ``grant_voq`` the
matched VOQ, so phase 2 may refuse any request. Reset is applied once, every
link is enabled and no pointer request is made.

The bound follows from a distance per link. For one pointer set and link
``r``, ``d(r)`` counts the arbiter steps from the pointers of ``r`` to
``v``. In CRRD it is (``v`` - P_L(i,r)) mod ``Q``. In CMSD, for
``v`` = VOQ(i,j,h), it is ``K`` × ((``h`` - P_SL(i,j,r)) mod ``N``) +
((``j`` - P_ML(i,r)) mod ``K``). A link with ``d(r)`` = 0 grants ``v`` in
iteration 0, and a granted VOQ always accepts, so in a matching that misses
``v`` every distance is at least 1. As long as ``v`` is available, every
grant of a link goes to a VOQ ahead of ``v`` in its round robin. A regular
grant of such a match therefore lowers the distance of its link by at least
1. In CMSD a match inside G(i,j) sets the master term to its largest value
but lowers the slave term, which counts ``K`` times. Links without a regular
grant keep their pointers. The sum of the distances is at most ``M`` ×
(``Q`` - 1) and at least ``M`` at every miss, so at most
``M`` × (``Q`` - 2) + 1 matchings of one parity can miss ``v`` while some
request of the IM is granted. When every request is granted each miss is
such a matching, because iteration 0 always matches a link while ``v`` is
eligible, and the two parities alternate, which gives ``RunBound``. With
``N``, ``M`` and ``K`` all 3, 4 or 8, ``ParityBound`` is 22, 57 or 497 and
``RunBound`` is 44, 114 or 994.

The wrapper counts the misses at the edge that moves the pointers of their
matching, so a count and its set change together, and asserts the steps of
the derivation as helper invariants: every distance is at least 1 and every
match lowers its link's distance at a miss, both in cycle 7 of the matching
and through the slot of its phase 2, the count of each parity plus the
amount by which the sum of its distances exceeds ``Links`` - 1 stays within
``ParityBound``, and the run count is at most the sum of the two parity
counts. ``ParityBound`` is tight
at this size. On copies of the file with ``ParityBound`` = 4, ``abc pdr``
found a counterexample at step 137 for CRRD and at step 169 for CMSD.
``RunBound`` is not tight. The longest run with every request granted is 6
for CRRD and 8 for CMSD. On copies of the file ``abc pdr`` proved
``RunBound`` = 6 for CRRD and 8 for CMSD, and refuted 5 (step 113) and 7
(step 169). With ``Modules``, ``Ports`` and ``Links`` all 3 the CRRD task,
run on a copy of the file, was undecided when its 15-minute limit stopped
it, and CMSD was not run at that size, so the bound is proved at size 2
only.

A matching that refuses every request of the IM leaves its set unchanged and
is not counted, and a matching in which ``v`` is matched but refused
restarts the count, because links matched in later iterations may have moved
past ``v``. The CM progress tasks bound the losses of a request that one IM
presents for one output in every phase 2 of one parity. A refused matching
can change the requests that the IM presents at the next matching of that
parity, so that premise does not follow from phase 1, and the two proofs are
not combined. No bound is proved on the matchings that a VOQ can wait when
the CMs refuse requests.

The ``prog`` tasks of the matcher file are bounded checks with phase 2 taken
from a model. The wrapper is IM 0 of every CM. For each link ``r`` and output
``j`` it keeps a round-robin pointer per matching parity, and each other IM
presents a free request for any output on every link. At the end of phase 2
of a matching of parity ``p``, the request that this IM's phase-1 match on
link ``r`` made for the OM of its VOQ wins when it is the first request at
or after pointer ``p`` of ``(r, j)``, and that pointer then moves one past
the winner. ``grant_ok`` and ``grant_voq`` are assumed to follow this model.
The tasks also assume that reset is applied once, no pointer request is
made and no link is masked. A miss is a matching in which the watched VOQ
was eligible through all of phase 1 and received no regular grant at the
end of phase 2, whether it was not matched or lost. Their ``MissBound`` of
32 is not derived. On copies of the wrapper with smaller bounds,
``abc bmc3`` found 12 misses in a row for CRRD within 128 cycles and 21 for
CMSD within 200, and ``abc pdr``, with the separation assertions also removed,
found 13 for CRRD at step 481 and 21 for CMSD at step 281. Longer lead-ins
from reset set up longer runs, so passing 288 cycles does not show that 32
holds, and ``abc pdr`` with bound 32 was stopped unfinished after 15 and
after 36 minutes.

The CM wrapper drives one arbiter with three IMs. The CMSD build uses the
CRRD arbiter logic, because the scheme only adds open grants there, so the
CRRD tasks cover it. The CM progress tasks count, per set, how many phase-2
rounds in a row a chosen IM presents a request for a chosen output and gets
no regular grant, and restart the count when the IM presents no such
request. Masking restarts it too, because a masked CM takes no request. The
distance from the pointer to the IM falls at every loss, since the pointer
moves one past a winner that lies before the IM, so the count is at most
``Modules`` - 1.

The VOQ manager wrapper admits a cell only into a VOQ of the module that is
not blocked, at most one per ingress port and cycle. Grant messages (with
any parity and open bit), credit messages, the control word and register
requests are free, and every read request is granted. A cell admitted in
the first cycle can be read at step 26, so 48 cycles reach reads in three
data slots. Together with
the FIFO order of the cell buffer proof this is the basis of per-VOQ order
without loss or duplication, but the two are separate proofs at different
sizes and are not combined into one. An unbounded proof of the CRRD task
with ``abc pdr`` was still open at frame 23 after 8 minutes and was
stopped.

The credit return wrapper sends a cell of a pair only while the modelled IM
holds a credit, reports an arrival or a loss only for a cell on its way, and
frees only a cell in the OM. Several links can report arrivals and losses of
one pair in the same cycle. The IM side, the CM links and the egress port
are not in the model, so the proof covers the OM's share of the credit
invariant only. The resynchronization is left out, and the invariant does
not hold during one.

Each proof was shown to fail on a copy of the tree with one line of the RTL
changed. For the bounded progress tasks of the matcher file the separation
assertions were also removed from the copy of the wrapper, so that the
progress assertion alone had to catch the change. For the k-induction
tasks of the cell buffer and the credit pair the steps below come from a
bounded run (``abc bmc3``) of the same wrapper on the copy, since the proof
task itself then fails in its induction step without a trace from reset.

.. list-table:: Planted faults
   :header-rows: 1

   * - task
     - change
     - failing property and step
   * - ``cell_buffer`` ``im_prove``
     - ``alloc_lane`` takes ``head_lane`` instead of ``~head_lane`` when the
       paired reader reads
     - a bank written and read in one cycle, step 9
   * - ``cell_buffer`` ``om_prove``
     - the reader skip removed from ``read_ok``
     - a started cell not allocated, step 17
   * - ``cell_buffer`` ``om_prove``
     - every read skipped when a cell starts
     - a request for a queue that holds a cell skipped with a free lane,
       step 9
   * - ``cell_buffer`` ``om_prove``
     - ``head_valid`` removed from ``read_ok``
     - a dequeue of an empty queue and a reader granted an empty queue,
       step 1
   * - ``cell_buffer`` ``im_prove``
     - a free row pushed while its free FIFO is empty is not held in the
       bypass register
     - a row allocated twice, and a pop that is not the oldest free row,
       step 25 (with the helper invariants, the free-list head against the
       reference fails first, step 17)
   * - ``cell_buffer`` ``om_prove``
     - ``pending_queue`` is always queue 0, so a queue dequeued twice in a
       row can take another queue's next cell
     - a dequeue that does not take the oldest cell of its queue, step 18
       (with the helper invariants, the second cell against the reference
       fails first, step 11)
   * - ``crrd_sep``
     - ``link_moved`` starts from the active set instead of the standby set
     - the standby set differs from its reference, step 17
   * - ``crrd_sep``
     - ``write_active`` ignores ``slot_last``
     - the active set differs from its reference after a write at a
       boundary, step 33
   * - ``cmsd_sep``
     - ``slave_moved`` starts from the active set
     - the slave pointers differ from their reference, step 17
   * - ``crrd_prog``
     - the link pointer moves to the granted VOQ, not one past it
     - the miss count passes 32, step 273
   * - ``cmsd_prog``
     - the slave pointer stays on the granted member
     - the miss count passes 32, step 273
   * - progress ``crrd_prove``
     - the link pointer moves to the granted VOQ, not one past it
     - the parity count plus the distances passes ``ParityBound``, step 33.
       With the helper invariants removed from the copy of the wrapper, the
       parity count passes 5 and the run count passes 10, step 137
   * - progress ``cmsd_prove``
     - the slave pointer stays on the granted member
     - the parity count plus the distances passes ``ParityBound``, step 17.
       With the helper invariants removed, the parity count passes 5, step
       185
   * - ``central_arbiter`` ``crrd_sep``
     - the standby P_C set takes the active set at the boundary, not the
       moved one
     - the standby set differs from its reference, step 9
   * - ``central_arbiter`` ``crrd_prog``
     - P_C moves to the granted IM, not one past it
     - the loss count passes 2, step 54
   * - ``credit_return`` ``prove``
     - a pair's pending credits are cleared, not set to this cycle's
       returns, when a message is sent
     - the pair sum differs from 8, step 4
   * - ``credit_return`` ``prove``
     - a lost cell adds no credit
     - the pair sum differs from 8, step 3
   * - ``credit_pair`` ``crrd_prove``
     - a lost phase 2 does not return its credit
     - the pair sum differs from 8, step 25
   * - ``credit_pair`` ``crrd_og_prove``
     - a taken open grant does not take a credit
     - the pair sum differs from 8, step 25
   * - ``voq_manager`` ``crrd_bmc``
     - eligibility ignores the cells in flight
     - a read of a VOQ without an unread cell, step 41
   * - ``voq_manager`` ``crrd_og_bmc``
     - ``cells_one`` compares with ``>=`` instead of ``>``
     - a read of a VOQ without an unread cell after an open grant, step 25
   * - ``voq_order`` ``port0_entry``
     - the ingress port writes with the VOQ of its next candidate
       (``candidate_voq``) instead of the admitted one (``pending_voq``)
     - a marked cell written for another VOQ, step 17
   * - ``voq_order`` ``crrd_order``
     - an enqueue to a non-empty buffer queue also replaces its head
     - a marked cell read while the one that entered first is queued,
       step 34
   * - ``voq_order`` ``cmsd_order``
     - the CMSD grant step records VOQ(i,j,h) as index j·n + h instead of
       h·k + j (``grant_index`` in ``akm_matcher_cmsd_grant``)
     - a read request for a VOQ without an admitted cell not yet read,
       step 34
   * - ``voq_order`` ``og_order``
     - an open grant dispatches VOQ h + j instead of h·k + j (``link_voq``
       in ``akm_voq_open_grant``)
     - a read request for a VOQ without an admitted cell not yet read,
       step 34
   * - ``voq_order`` ``cmsd_order``
     - the buffer queue change of ``crrd_order``
     - a marked cell read while the one that entered first is queued,
       step 34
   * - ``voq_order`` ``og_order``
     - the buffer queue change of ``crrd_order``
     - not caught, passed to depth 48 (see Per-VOQ order proof)

At width 64, yices returned a counterexample to the arbiter proof that cannot
occur: in its own trace the carry-chain reference grants two bits (request
``0xC000000000000000``, pointer 62). Bitwuzla, boolector and ``abc pdr``
each proved the same task, so that task runs on bitwuzla.

Each property also has a concurrent form that runs in simulation.
``akm_rr_arbiter_checker`` (``dv/bind``) is written to bind itself to
every ``akm_rr_arbiter`` and assert the five arbiter properties. The
arbiter has no clock, so the checker samples on every change of its inputs
or grant and checks the values that had settled before the change. No file
list names it yet, so it has not run in any test (see the known issues).
``akm_cell_buffer_checker`` asserts conservation, FIFO order and the
returned tag against its own queue model, that every owned cell is queued or
in transfer on exactly one reader and is allocated only while free and freed
only from transfer, the unreserved rows of each lane against the free rows
and the reservations held, the allocation of every started cell, bank
conflicts, grants of empty queues, that a request for a queue that holds a
cell is served unless the OM reader skip applies, and that the events lost in
a cycle equal the events raised minus the one reported.
``akm_dispatch_matcher_checker`` asserts the pointer-set separation from its
own copy of both sets (``a_phase1_set``, ``a_link_pointer_moves``,
``a_voq_pointer_moves``, ``a_slave_pointer_moves``), that each set holds
through every edge except the one that ends phase 2 of its own matching or
a taken write to it (``a_idle_set_holds``), the iteration-0 grant and accept
on the set of the slot (``a_first_grant``, ``a_first_accept``), and the
phase-1 progress bounds for every VOQ (``a_progress_parity``,
``a_progress``). Per VOQ and parity, ``a_progress_parity`` counts the
matchings in which the VOQ was eligible at the phase-1 sample, was not
matched, and some request of the IM got a regular grant, restarts the count
when the VOQ is matched or not eligible in a matching of that parity, and
asserts that the count never passes ``ParityBound``. ``a_progress`` counts
the matchings in a row in which the VOQ was eligible, not matched and every
request of the IM was granted, and asserts that the count never passes
``RunBound``. Both bounds are those of the progress proof (22 and 44 at
``N = M = K = 3``, 57 and 114 at 4, 497 and 994 at 8). Every count restarts
on reset, a taken pointer write, a slot in which a link is masked or was
masked in the slot before, and a grant that answers no phase-1 match of its
link (which the unit testbench drives on purpose). Scheduler disable and
resync freeze clear the eligibility, so they restart it too.
``akm_central_arbiter_checker`` asserts the same separation for P_C
(``a_pointer_follows_grants``, ``a_idle_set_holds``), the grants against its
own round-robin reference (``a_grant_matches_reference``), and that a
request of one IM for one output loses at most ``Modules`` - 1 phase-2
rounds of one parity in a row (``a_persistent_request_wins``). That count
restarts when the IM presents no such request, and on masking, a taken
pointer write and reset. ``akm_credit_return_checker`` counts the freed and
lost cells of each pair as owed until a credit message carries them, folds
them into the reply at a snapshot, and asserts that the count equals the
pending credits plus the message on the bus (``a_credits_owed``) and that
the pair occupancy follows arrivals and frees (``a_occupancy_model``). The
whole credit invariant, with the IM side, is asserted by the fabric checker
and by ``akm_credit_pair_checker`` (see Cell buffer and credit pair proofs).
``akm_voq_manager_checker`` counts admissions and reads per VOQ and asserts
that every read request finds an admitted cell not yet read
(``a_read_has_cell``).

With the changed checkers the 30 rows of the ``matcher`` group, the 37 rows
of the ``buffer`` group, ``top_single_4``, ``top_uniform_crrd``,
``top_uniform_crrd_og``, ``top_uniform_random_init``, ``top_reset``,
``fault_resync_race``, ``fault_resync_parity``, ``fault_r5_idle``,
``fault_mask_in_flight``, ``fault_grant_last_cell`` and ``fault_og_emptied``
passed, and so did the ``matcher`` group again, ``top_registers_crrd``,
``top_registers_cmsd``, ``top_registers_crrd_og``, ``top_reset_crrd_og``,
``fault_lost_events``, ``fault_remask_software`` and
``fault_mask_count_burst`` on the tree with the register and fault tests
merged in. On copies of the tree, ``a_first_grant`` fired when the CRRD link
arbiters were given pointer 0, ``a_first_accept`` fired when the VOQ
arbiters were, ``a_progress`` fired when its bound was set to 2 in a copy
of the checker, the served-request assertion of the buffer checker fired in
the ``buffer_om_full_rate`` row when every read was skipped while a cell
started, ``a_credits_owed`` fired in ``fault_resync_race`` when pending
credits were cleared on a send, and ``a_read_has_cell`` fired in
``top_single_4`` when eligibility ignored the cells in flight.

With ``a_idle_set_holds``, ``a_persistent_request_wins`` and the earlier
phase-2 form of ``a_progress``, the 30 rows of the ``matcher`` group,
``top_single_4``, ``top_uniform_crrd``, ``top_uniform_cmsd``,
``top_uniform_crrd_og``, ``top_reset``, ``top_registers_crrd``,
``top_registers_cmsd``, ``fault_mask_in_flight``, ``fault_resync_race`` and
the six worked-example rows (``ex_``) passed. On a copy of the checkers, ``a_progress`` with a bound of 1 and
``a_persistent_request_wins`` with a bound of 1 loss both fired in
``top_uniform_crrd``. Of the 64-port rows only ``top_single_8`` was run
with these assertions, and it passed.

With the phase-1 forms of ``a_progress_parity`` and ``a_progress``, the 30
rows of the ``matcher`` group, ``top_uniform_crrd``, ``top_uniform_cmsd``
and ``top_uniform_crrd_og`` passed. On a copy of the checker with both
bounds set to 1, both assertions fired in ``matcher_crrd_random``,
``matcher_cmsd_random`` and ``top_uniform_crrd``. No 64-port row was run
with them.

.. list-table:: Run time of each task in two runs on 8 cores shared with other jobs, at most two tasks at a time
   :header-rows: 1

   * - task
     - time
   * - ``rr_arbiter`` (6 tasks)
     - about 80 s, nearly all at width 64
   * - ``cell_buffer`` ``im_prove``, ``om_prove``
     - 18 s to 2 min 2 s each
   * - ``cell_buffer`` ``im_cover``, ``om_cover``
     - 16 s to 1 min 56 s each
   * - ``dispatch_matcher`` ``crrd_sep``, ``cmsd_sep``, ``og_sep``
     - 10 to 44 s each
   * - ``dispatch_matcher`` ``crrd_prog``, ``cmsd_prog``, ``og_prog``
     - 59 s to 5 min 27 s each
   * - ``dispatch_matcher`` covers (5 tasks)
     - 5 to 36 s each
   * - ``dispatch_matcher_progress`` ``crrd_prove``
     - 19 to 89 s in three runs
   * - ``dispatch_matcher_progress`` ``cmsd_prove``
     - 62 s to 3 min 45 s in three runs (at most 3 min 15 s of processor
       time)
   * - ``dispatch_matcher_progress`` ``og_prove``
     - 63 and 69 s in two runs
   * - ``dispatch_matcher_progress`` ``crrd_cover``, ``cmsd_cover``
     - 3 to 4 s each in two runs
   * - ``central_arbiter`` ``crrd_sep``, ``og_sep``
     - 109 s to 2 min 52 s each
   * - ``central_arbiter`` ``crrd_prog``, ``og_prog``
     - 101 s to 4 min 2 s each
   * - ``central_arbiter`` ``crrd_cover``, ``og_cover``
     - 6 to 7 s each
   * - ``credit_return`` ``prove`` and ``cover``
     - 40 to 57 s
   * - ``credit_pair`` ``crrd_prove``, ``cmsd_prove``, ``crrd_og_prove``
     - 8 to 34 s each
   * - ``credit_pair`` ``crrd_cover``, ``cmsd_cover``, ``crrd_og_cover``
     - 32 s, 3 min 26 s and 4 min 41 s
   * - ``credit_pair`` ``crrd_resync``
     - 8 min 11 s, of which 6 min 37 s processor time, on a copy of the
       file with a longer time limit (``smtbmc yices`` on a second copy also
       passed, in 10 min 7 s). A run with the file's own limit of 900 s, on
       a machine with a load average near 30, reached step 53 and was
       stopped by the limit.
   * - ``voq_manager`` ``crrd_bmc``, ``crrd_og_bmc``
     - 62 to 137 s and 3 min 25 s to 4 min 52 s
   * - ``voq_manager`` ``crrd_cover``, ``crrd_og_cover``
     - 7 to 27 s each
   * - ``voq_order`` ``port0_entry``, ``port1_entry``, ``port1_cover``
     - 33 to 47 s each
   * - ``voq_order`` ``crrd_order``
     - 8 min 24 s and 9 min 57 s (4 min 3 s and 4 min 14 s of processor
       time)
   * - ``voq_order`` ``crrd_cover``
     - 8 min 34 s and 9 min 59 s (5 min 28 s and 5 min 46 s of processor
       time)
   * - ``voq_order`` ``cmsd_order``
     - 14 min 10 s (7 min 2 s of processor time), with a load average near
       20. With the admission limit of ``og_order`` it took 4 min 23 s
       (2 min 58 s).
   * - ``voq_order`` ``og_order``
     - 7 min 38 s and 9 min 10 s (6 min 49 s and 6 min 53 s of processor
       time), with a load average between 19 and 30. The second run was
       from a copy of the file with a time limit of 2,400 s and otherwise
       the same task.

The tasks of one ``.sby`` file run in parallel, and so do the files, so the
target should take about as long as its longest tasks (``cmsd_order`` and
``og_order`` of the order proof, about 7 minutes of processor time each)
when cores are free. The whole target, which starts 53 tasks at once,
passed in 8.6 minutes within ``make ci`` on the otherwise idle machine
before this landing. Every file was also run with at most two tasks at a
time, and every task passed. After the spacing of resynchronizations was added, only
``crrd_resync`` and the three prove tasks of the credit pair were run again.
After ``cmsd_order`` and ``og_order`` were added, the other tasks of the
order proof were not run again. The wrapper parameters that those two tasks
set leave the other tasks' assumptions and assertions as they were.
The tasks of the dispatch matcher and the CM arbiter were timed with a load
average of 50 to 70 on the 8 cores, so their times are several times their
processor time. When the progress file was added, it, the matcher file and
the CM arbiter file were run again, at most two tasks at a time, with a load
average of about 35, and every task passed.

The credit invariant across a resynchronization is checked only to 64
cycles, which hold one whole resynchronization of the port (see Cell buffer
and credit pair proofs). In simulation the fabric checker and the credit
pair checker check the credit invariant of every pair outside a
resynchronization.

Per-VOQ order proof
~~~~~~~~~~~~~~~~~~~

``akm_voq_order`` follows two cells of one VOQ from their admission by an
ingress port to their read by a link reader at beat 0. Its order task takes
a whole ``akm_input_module`` at ``Modules = Ports = Links = 2`` with CRRD and
``BufferCapacity = 4``, the smallest capacity that the cell buffer accepts.
The ingress ports, the VOQ manager, the dispatch matcher and the cell buffer
are the RTL, and the SRAM and register file wrappers are flops at this size.

The two cells are marked by bits 0 and 1 of header byte 2 (the low bits of
the sequence number) in their first beat. No other beat of any cell carries
either bit, no cell carries both, each mark is admitted at most once, and
both marked cells are admitted to one VOQ. Which cells are marked, and when,
is left free. The design never looks at these bits, so the two marked cells
stand for any two cells of one VOQ. The wrappers copy the marks of the first
beat that a port stores in each staging slot, and an admission takes the
marks of the slot that the port admits. The specification orders the cells
of one VOQ by the start of their buffer writes, which is the first cycle
after the admission whose slot cycle is the port's phase. The wrappers
compute that cycle themselves.

.. list-table::
   :header-rows: 1

   * - task
     - property
     - engine and depth
     - result
   * - ``port0_entry``, ``port1_entry``: one ``akm_ingress_port`` of
       phase 0 or 1, with ``reserve_ready`` and ``blocked`` free
     - In the cycle that the wrapper computes, the port of an admitted
       marked cell starts its buffer write, for the admitted VOQ, and the
       first beat on the write port carries the mark. A write that carries
       a mark starts in no other cycle, and a marked cell is not admitted
       while the other one waits for its write.
     - ``abc pdr``, unbounded
     - proved
   * - ``crrd_order``: the input module
     - The entry properties are assumed for both ports, and so is the
       allocation of a buffer cell at the write of a marked cell, which the
       cell buffer proof asserts. That buffer cell is read once, by a reader
       at beat 0, for the marked VOQ. When it is read, the other marked cell
       has already been read if it entered the VOQ first. Until it is freed
       the buffer cell is not allocated again, and between its free and its
       next allocation it is not read.
     - ``abc bmc3``, 48 cycles (6 slots) from reset
     - passed to depth 48
   * - ``cmsd_order``, ``og_order``: the input module with CMSD and with
       CRRD-OG, no credit messages, replies or resync requests, and for
       CRRD-OG at most one cell admitted per slot
     - The properties of ``crrd_order``. Every read request of a link
       reader also names a VOQ of the module that holds a cell admitted and
       not yet read.
     - ``abc bmc3``, 48 cycles (6 slots) from reset
     - passed to depth 48
   * - ``port1_cover``, ``crrd_cover``
     - A marked cell is written after the other was written. The second
       marked cell is read after the first, and the first is read after the
       second when the second entered first from the other ingress port.
     - ``smtbmc yices``, 32 and 48 cycles
     - reached at steps 18 and 42

The environment keeps to the interface rules. Ingress beats are free. The
CRC and header parity outcomes of the ingress ports are cut to free values
(``cutpoint``), which lets any cell be discarded or admitted and removes the
CRC logic from the model. A grant comes only in cycle 4 of a slot, with good
parity, on a link that sent a request in that slot, and names the requested
module. Credit messages have good parity, and a credit return never lifts a
VOQ above 8 credits. Replies, CM mask updates and resynchronization requests
are free. The register fields of the control word hold their value after
reset. Reset is applied once, at the start, and no register request is made.
The lone port of the entry tasks takes ``reserve_ready`` and ``blocked`` as
free inputs, which covers every value that the input module can give them,
so the entry properties hold inside the input module, where the order task
assumes them.

The cover task reaches the second read of a marked cell at step 42, one
slot after the first, so the 48 cycles of the order task hold admission,
phase 1, phase 2 and the reads of both cells. The tasks ran beside at most
one other task of this proof, while the load average of the machine was
between 25 and 75, so their wall times in the run-time table are high and
their processor times are given as well. In one task, the entry and order properties together slowed the solver
sharply from the first frames in which a marked cell can be written, and an
entry check inside the input module that also asserted the allocation of the
written cell reached only 43 cycles in 8.5 minutes. Without the allocation
assumption the order task had not passed 43 cycles after 8 minutes. The
allocation of a started cell is therefore taken from the cell buffer proof,
which is bounded to 32 cycles at its own size, and the data path from the
buffer to the link is left to simulation.

The order tasks of the other two schemes were first run in the same form as
``crrd_order``. With a load average between 18 and 47 on the machine, both
passed steps 0 to 42 and were then stopped by the 15-minute limit, after
about 4 minutes of processor time each. Each step past 41 took minutes of
solver time. ``cmsd_order`` and ``og_order`` therefore take no credit
messages, replies or resync requests. A VOQ takes at most one credit per
slot, so in 6 slots it keeps at least 2 of its 8 credits, and a credit
message could not change its eligibility. Without resync requests no VOQ is
frozen, so these two tasks do not check a freeze inside the window. With
that, ``cmsd_order`` passes to depth 48. ``og_order`` in the same
environment passed steps 0 to 42 in 640 s of solver time and was then
stopped by the time limit, so it also admits at most one cell per slot over
both ingress ports, and then passes to depth 48.

The admission limit costs ``og_order`` the buffer queue change of the
planted-fault table. On that change ``crrd_order`` and ``cmsd_order`` fail
at step 34, on the order assertion, while ``og_order`` passed to depth 48,
and so did a copy of ``cmsd_order`` with the same limit. For CRRD-OG the
buffer lists are therefore checked by ``crrd_order`` and the cell buffer
proof, which do not depend on the scheme.

The VOQ that a scheme dispatches does not reach the marked cells. A reader
pops the head of the queue that it names, so a dispatch of the wrong VOQ
keeps the order of every queue and reads cells of a VOQ that was not
matched. ``cmsd_order`` and ``og_order`` therefore also count, per VOQ, the
admitted cells and the read requests, and assert that every read request
names a VOQ that holds an admitted cell not yet read. The VOQ manager proof
asserts the same rule for CRRD and CRRD-OG on the VOQ manager and matcher
alone. Here it is checked with the ingress ports and the cell buffer too,
and for CMSD, which the VOQ manager proof does not run. ``crrd_order``
leaves the rule out (wrapper parameter ``CheckReads``), so its run time is
unchanged. The concurrent form is ``a_read_has_cell`` of
``akm_voq_manager_checker``, which is bound in every top-level testbench.

An unbounded run of the input module with ``abc pdr``, on an early form of the
wrapper without the grant and credit rules, was still open at frame 19 after
about 5 minutes and was stopped. Order shows that no cell is lost while a
later cell of its VOQ is read. The loss of the last cell of a VOQ needs a
fairness assumption and is not proved.

``akm_voq_order_checker`` (``dv/bind``) is bound into every
``akm_input_module`` of ``tb_fabric`` and ``tb_faults``. It keeps, for every
ingress port, the first beat of each staged cell and of the admitted cell,
and asserts that the port admits one cell at a time (``a_admit_single``),
writes it at its next beat-0 cycle (``a_write_at_phase``), writes only an
admitted cell (``a_write_admitted``), and writes the admitted first beat to
the admitted VOQ (``a_write_cell``). It queues the first beat of every
written cell on its VOQ and asserts that each cell leaving on a link names a
VOQ that holds a cell (``a_dispatch_known``) and equals the head of that VOQ
(``a_dispatch_in_order``), which the checker then removes. Reset empties every
queue, because a reset drops every cell. A cell whose first beat is
poisoned is removed without the compare. Cells that a masked CM loses are
lost after they leave the IM, so masking does not touch the property.
``c_second_in_order`` covers a VOQ that sends a cell in order after an earlier
one.

With the checker bound, the 27 rows of ``tb_fabric`` and ``tb_faults`` at
``N = M = K = 4`` and ``N = M = K = 3`` passed, and so did ``top_single_8``
and ``fault_lost_events_8`` at 64 ports. On a copy of the tree with the
buffer queue change of the planted-fault table, ``a_dispatch_in_order`` fired
in ``top_uniform_crrd``, beside the cell buffer checker and the scoreboard.

Cell buffer and credit pair proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cell buffer wrapper (``dv/formal/akm_cell_buffer_formal.sv``) starts from
reset and assumes the port rules of the cell buffer description: a cell start
only at the writer's beat-0 cycle, 8 consecutive beats per cell, and a read
request only at the reader's beat-0 cycle. In the IM mode it also assumes a
reservation only with ``reserve_ready`` and at most one held per writer, a
cell start only with a reservation held, and a read request only for a queue
that holds a cell. In the OM mode there are no reservations, a read request
may name any queue, and a cell starts only while fewer than ``Capacity``
cells have started and not been freed, which is what the pair credits
guarantee. Reset may be asserted again at any cycle. Beat data, bad marks,
tags and register requests are free. The data path reaches no property, so
the banks and the SECDED logic drop out of the model, and the proof covers
cell ids and tags, not beat data. The OM phases put writers at phases 7 and
0 and readers at 0 and 1, so one writer and reader are paired, one of each is
unpaired, and a writer can start in the cycle in which a reader frees a row.

The wrapper keeps a reference copy of the list state as plain ordered arrays:
the cells and tags of every queue and the rows of both free lists, updated
from the buffer's enqueue, dequeue, pop and push. The properties of the
table are stated against these arrays. The induction also needs the
buffer's own state tied to them, and these are asserted as well:

* the non-empty flag, head, second cell and tail of every queue, with the
  next-pointer read still pending for one cycle after a dequeue;
* the next pointer of every queued cell but the last, and the tag of every
  queued cell;
* for each free list, its count, the rows still given by the fresh-row
  counter, the write pointer, the rows in the FIFO from the read pointer on,
  and the head in the bypass register or the read register;
* a writer and a reader at one beat on different lanes, the reader state
  clear at beat 0, and no more reservation offers than the smaller lane's
  unreserved rows.

With these, k-induction closes at depth 4 in both modes, so the proof holds
for every trace, not only to a depth. At ``Capacity = 4`` an IM queue holds
at most 3 cells, because an admitted cell needs an unreserved row in each
lane, so the IM cover task reaches 3 cells in one queue and the OM task 4.

The credit pair wrapper (``dv/formal/akm_credit_pair_formal.sv``) joins RTL
at both ends of one credit loop. On the IM side it holds ``akm_voq_manager``
and ``akm_dispatch_matcher`` of IM 0 (with ``akm_voq_phase2``,
``akm_voq_open_grant``, ``akm_voq_resync`` and the other parts of the VOQ
manager), at ``Modules = Links = 2`` and ``Ports = 1``. On the OM side it
holds ``akm_credit_return`` of OM 0, whose credit bus for egress port 0
feeds the IM directly. The watched pair is (IM 0, egress port 0), which is
VOQ 0 of IM 0. The following are abstracted:

* the links and central modules: a cell read from VOQ 0 is counted as on its
  way, and a link may report it arrived or lost in any later cycle;
* phase-2 grants, with any parity, open bit and module, which are free, so
  any request may win or lose;
* the egress port, which may free a cell of either pair while the OM holds
  one;
* IM 1, whose pair on egress port 0 is modelled by its credits, cells on
  the way and cells in the OM, as in the credit return proof;
* OM 1, whose credit bus is idle;
* ingress, which admits into a VOQ that is not blocked, and the control
  word, which is free apart from resynchronization.

The prove and cover tasks start no resynchronization, since the resync
broadcast is held low. The property is that the sum of the table equals 8 in
every cycle after reset. The induction needs the three slot timers equal,
the resynchronization state idle with equal epochs at both ends, at most one
phase-2 request per VOQ, and the in-flight count of every VOQ equal to its
phase-2 request plus a granted cell waiting for its read in cycle 0 of the
data slot. With these, k-induction closes at depth 10 for all three builds.
The cover tasks reach a lost phase 2 that returns its credit (step 24), a
credit message carrying more than one credit (step 36), credits reserved, on
the link and in the OM at once (step 34), and for CRRD-OG a taken open
grant.

The ``crrd_resync`` task lets the same broadcast reach both ends with any
scope and index and in any cycle, apart from the spacing that the fault
manager keeps: no broadcast that covers port 0 falls in the slot of an
earlier one that covers it or in the 6 slots after it. It also assumes that
a cell read in one data slot lands or is found lost before the end of the
next, which is what the snapshot in slot ``S+3`` needs. The sum is asserted
outside a resynchronization, which runs from a broadcast that covers the
port until the IM applies a reply of its current epoch with no newer freeze
staged. A broadcast in slot 0 has its last reply applied at about step 56,
and the earliest next broadcast that covers the port is in slot 7, so the 64
cycles of the run hold one whole resynchronization of the port and the
broadcast of a second, but not its freeze or replies. Longer sequences are
checked in simulation only.

Without the spacing assumption, and before the IM registered its credit
buses, the same run failed at step 55. Five broadcasts covered the port in
slot 0 and four in slot 1, so the second group advanced the 2-bit epoch by 4
and left it where the first group had put it. The IM applied the reply of
the first snapshot (slot 5) as one of its current epoch and unfroze. The
snapshot of the second group (slot 6) then discarded the port's unsent
credits and sent a reply that the unfrozen IM ignored, and the pair was left
with 7. The spacing in the fault manager removes this case.

``akm_credit_pair_checker`` (``dv/bind``) asserts the same sum in simulation
for every pair of the fabric, from the VOQ manager's credit, arrival and
in-flight counts, the credit return's pending credits and pair occupancy,
the message on the credit bus and in the IM's input register, and its own
count per pair of cells read and not yet reported arrived or lost by the OM
(``a_pair_credits``). It is bound to ``akm_fabric`` in
``dv/tb/tb_binds.sv``. The sum is not checked while a resynchronization
covers the pair: from a credit message with bad parity on the port, an
unexpected or misaligned cell at the OM, or a broadcast that covers the
port, until the IM applies a reply of its current epoch with no newer freeze
staged, and never while the VOQ is frozen. A snapshot clears the pair's
count of cells on their way, because a cell dropped without its notice never
arrives. A CM mask needs no exception, because the cells on a masked CM are
delivered and lost phase-1 matches return their credits in the IM.
``a_link_count`` asserts that the OM never reports more cells of a pair than
were read. At the end of a run the checker prints how many pair cycles it
checked and how many of those followed a resynchronization.

With both changed checkers, the 37 rows of the ``buffer`` group passed, and
so did the 43 rows of ``tb_fabric``, ``tb_faults``, ``tb_registers``,
``tb_examples`` and ``tb_admission`` at 16 ports or fewer: the six ``ex_``
rows, ``top_single_4``, the three ``top_uniform_`` rows,
``top_uniform_random_init``, ``top_stall``, ``top_errors_4``,
``top_errors_3``, ``top_reset``, ``top_hotspot``, the seven rows of
``tb_registers``, the 17 ``fault_`` rows and the three ``mutant_`` rows of
``tb_admission``. At 64 ports ``top_single_8``, ``fault_lost_events_8``,
``fault_mask_count_pending`` and ``fault_cm_failure_log`` passed,
``top_single_8`` in 469 s against 475 s for the same row without the credit
pair checker on the loaded machine. With the counts of the final checker,
``fault_resync_race``, ``fault_resync_parity``, ``fault_r3_og_frozen`` and
``fault_c2_unexpected`` passed again, with 648,016, 392,694, 474,428 and
54,728 pair checks, of which 578,872, 22,270, 428,352 and 12,456 followed a
resynchronization. On copies of the tree, ``a_pair_credits`` fired in
``top_uniform_crrd`` when a lost phase 2 did not return its credit, and the
tag assertion of the buffer checker fired in ``buffer_om_full_rate`` when
every cell was written with tag 0. The other 64-port rows were not run with
the new checkers.

After the IM input register was counted in the checker and the fault
manager began to space resynchronizations, the 18 ``fault_`` rows at 16
ports passed, ``fault_resync_burst`` among them. The other rows were not
run again.

Fault tests
-----------

``tb_faults`` (``dv/tb/tb_faults.sv``) places the harness at
``N = M = K = 4`` by default and reuses the port and APB models, the cell
package, the scoreboard, the register constants and every bound checker of
``tb_fabric``. The schedule checker of the transaction model is on in every
fault test (harness parameter ``ScheduleCheck = 1``), with the control
broadcast and the requests and grants connected as the schedule checker
section describes, so every dispatch is checked cell by cell through masks,
resynchronizations and corrupted messages. Each fault that the tests inject
either reaches the model through one of these inputs or changes no
dispatch (a corrupted accept, notice, link cell or SRAM word, a held CM
output, an ingress discard), so no fault test runs without the check. A
test passes when the scoreboard, the schedule checker, the bound checkers
and its own checks report no error. Run one with::

  tools/simulate --filelist dv/tb/tb_faults.f --top tb_faults --param N=4 --param M=4 --param K=4 --param Scheme=0 --plusarg test=NAME --seed 1

A cycle watchdog (``+max_cycles``, 1,000,000 by default) ends a hung test
with ``TEST FAILED``.

Fault-injection model
~~~~~~~~~~~~~~~~~~~~~

``akm_fault_bfm`` (``dv/bfm/akm_fault_bfm.sv``) is bound into ``akm_fabric``
as ``u_fault_bfm`` by ``dv/tb/tb_fault_binds.sv``. A test arms a fault
through a task with a set of targets and a budget (``-1`` for no limit). The
model forces the chosen signal in exactly the cycle that carries the message
and releases it after the clock edge that samples it, and it records every
fault with its kind, target, slot and the tag of the cell it hits.

.. list-table::
   :header-rows: 1

   * - task
     - fault
   * - ``corrupt_requests``, ``corrupt_grants``, ``corrupt_accepts``
     - Inverted parity of a valid request (slot cycle 0), grant (cycle 4) or
       accept (cycle 7) on ``sched_link[i*M + r]``. Grants can be limited to
       regular grants.
   * - ``corrupt_grants_in_slots``
     - Inverted parity of every grant on the given links in the phase-2
       slots of a window.
   * - ``corrupt_notices``
     - Inverted parity of a notice with a valid bit on ``notice[i*K + j]`` in
       cycle 0 of the data slot.
   * - ``corrupt_credits``
     - A credit message on ``credit_bus[p]`` with inverted parity, a reply
       with inverted parity, every message of either kind with inverted
       parity, or a reply of the next epoch with good parity.
   * - ``corrupt_link_crc``
     - One payload bit of beat 2 of a cell on ``cm_link[r*K + j]``, so that
       only the CRC check of the OM sees it.
   * - ``corrupt_link_source``
     - Bit 0 of the sideband source in beat 3, with the sideband parity kept
       good.
   * - ``hold_idle``, ``hold_central_idle``
     - LC(r,j), or every output of CM(r), carries nothing for the cells of
       the given data slots. The cells lost are taken from ``im_link``, which
       feeds the CM, and each is recorded with its IM and data slot.
   * - ``copy_cells``
     - Every beat of the next cell of LC(r,j) also appears on an idle
       LC(r,j') in the same cycles.
   * - ``flip_im_bit``
     - One stored bit of an IM buffer bank, through ``flip_bit`` of the macro
       model.

A cell hit by a link fault is taken out of the scoreboard. It must leave
with ``tuser`` or be discarded, and the number of bad cells counted by the
egress ports plus those seen with ``tuser`` must equal the number of cells
corrupted.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - passes when
   * - ``grant_last_cell``
     - One cell in an empty fabric, and its first grant with bad parity.
     - The cell is delivered intact, grant parity errors (space 9, class 1)
       and accept mismatches count 1, one ``EvGrantParity`` entry is logged
       at ``8*i + r`` with the slot of the grant, the CM's masking count is
       2 and no cell is lost.
   * - ``mask_in_flight``
     - 60% load. Four times, a CM is masked through ``CM_MASK`` in a random
       slot cycle, and unmasked 60 slots later.
     - ``CM_MASK_EFFECTIVE`` follows the write, no cell starts on the CM
       from the write slot plus 5, cells use it again after the unmask, no
       cell is lost or duplicated and no lost cell is counted.
   * - ``mask_target``
     - 80% uniform load (``+load=80``, the default) or a cell at every
       ingress port in every slot (``+load=full``), ``VOQ_LIMIT`` at 1023,
       2,000 warm-up slots. With ``+mask=software`` CM ``M-1`` is masked
       through ``CM_MASK``. With ``+mask=auto`` every output of CM ``M-1``
       is held idle until the end of the test, and the reset
       ``LINK_THRESHOLD`` masks it. Without the plusarg the test does both,
       unmasking in between.
     - No cell is dispatched on the CM after the boundary slot. The software
       mask loses no cell. After the failure the boundary is the one
       predicted from the lost cells, every lost cell has its own
       ``EvLinkLost`` entry, one ``EvCmMaskAuto`` is logged, and nothing else
       is lost. At ``N = M = K = 8`` the throughput of the measured window
       must reach the bound of the target (see Mask target below).
   * - ``og_emptied``
     - CRRD-OG. 120 rounds from an empty fabric in which IM 0 holds one cell
       for OM 1 and every port sends a cell to OM 0.
     - Each open grant for OM 1 that meets a regular grant for OM 1 in the
       same slot moves no cell of OM 1 on its link, an accepted open grant
       moves a cell, at least one such case occurs, and nothing is lost.
   * - ``resync_race``
     - 70% load with 20% to one port. Twelve resyncs by ``RESYNC_CTRL``, of
       one port or of all, in random slot cycles.
     - Every resynchronized port receives cells within 40 slots, the frozen
       check holds, and nothing is lost.
   * - ``resync_parity``
     - 50% load with 25% to one port. A credit message with bad parity, then
       a software resync whose reply comes with the next epoch, then one
       whose reply has bad parity.
     - The bad credit and the bad reply are counted (class 5) and start
       resyncs, the wrong epoch ends in ``EvResyncTimeout`` and a restart,
       and the port receives cells after each.
   * - ``resync_fair``
     - ``N = M = K = 8``. One cell to each of ports 0 to 62, and every credit
       message and reply of those ports with bad parity, so that each of them
       asks for a new resynchronization within the window of every broadcast
       that covers it. After 40 slots, one cell to port 63, whose credit
       message gets bad parity.
     - Port 63 is broadcast within the longest wait of a port request with
       no wider request pending (Faults and recovery, Service order),
       counted from the cycle in which the request becomes pending, five
       cycles after the bad message is on the bus. Every broadcast of a lower
       port is followed by a bad reply of that port within its window, every
       broadcast has port scope, nothing is lost, the frozen check holds, and
       every pair reads 8 credits after the drain.
   * - ``r3_og_frozen``
     - CRRD-OG, 80% load with 30% to port 1. Sixteen resyncs of port 1 or of
       all ports.
     - The frozen check holds, cells for port 1 moved by open grants occur,
       and nothing is lost.
   * - ``r4_two_cms``
     - Bad-CRC cells from ingress port 3, then ``LINK_THRESHOLD`` 4 and four
       CRC faults on the links of CM 1 and then of CM 2, at 50% load.
     - The ingress CRC drops are counted at the port and no masking count
       moves. Only CM 1 is masked automatically, CM 2 logs
       ``EvCmThreshold`` and sets ``IRQ_STATUS.THRESHOLD`` and ``irq``, and
       every corrupted cell is logged.
   * - ``r5_sideband``
     - 50% load, ``LINK_THRESHOLD`` 4, four sideband source flips on the
       links of CM 2.
     - CM 2 is masked automatically and each faulty cell is logged as
       ``EvLinkSideband``.
   * - ``r5_idle``
     - 60% load with 40% to port ``2N``, ``LINK_THRESHOLD`` 3, LC(1,2) held
       idle for 8 slots.
     - CM 1 is masked automatically, every lost cell is counted in an
       ``EvLinkLost`` entry, and nothing else is lost.
   * - ``c1_bad_grants``
     - 20% load plus a cell every other slot from port 0 to port ``N+1``,
       and every grant of CM 0 with bad parity.
     - CM 0 is masked automatically and the cells of VOQ(0,1,1) move on
       other links afterwards.
   * - ``c2_unexpected``
     - Single cells to OM 1, and the first cell of LC(0,1) copied onto the
       idle LC(0,3).
     - The copy is dropped and counted as unexpected at LC(0,3), a resync
       of every port of OM 3 is broadcast, and every port of OM 3 receives
       cells afterwards.
   * - ``sram_sbe``
     - 70% load, and one bit flipped in every row of one bank of IM 0,
       twenty times.
     - Every cell is delivered intact, single-bit errors are counted and no
       uncorrectable word is.
   * - ``mask_count_burst``
     - Every port sends one cell per slot to the egress port of the same
       index, so every CM grants every IM in every slot. With
       ``LINK_THRESHOLD`` at 0, every regular grant of CM 1 has bad parity in
       4 consecutive slots. ``LINK_THRESHOLD`` is then set to that count plus
       ``4K`` and the grants of CM 1 are corrupted in 6 more slots.
     - The masking count of CM 1 is 2 for every corrupted grant and no other
       count moves. CM 1 is masked at the boundary slot predicted from the
       charge that reaches the threshold, grants nothing from that slot on,
       and logs one ``EvCmMaskAuto`` with the count and the decision slot.
       The entries collected, ``LOG_OVERFLOW`` and the class 6 count add up
       to the events raised.
   * - ``mask_count_pending``
     - ``N = M = K = 8``. IM 0 alone sends, its even ports with bad-CRC cells
       that keep its event lane busy, and every regular grant of IM 0 has bad
       parity in 3 consecutive slots. ``LINK_THRESHOLD`` is 6 and
       ``AUTO_MASK_LIMIT`` is ``M``.
     - The masking count of every CM is 2 for each corrupted grant of its
       link, although a grant error of a link whose previous event still
       waits is lost as an event. Exactly the CMs whose link had a bad grant
       in every slot of the burst are masked, and the entries held,
       ``LOG_OVERFLOW`` and the class 6 count add up to the events raised.
   * - ``lost_events``
     - At 16 and at 64 ports, ``LINK_THRESHOLD`` at 0. Every ingress port
       sends a bad-CRC cell in the same cycles of 6 slots, and the log is
       read without popping. Up to 32 entries are popped, and then ``4MK``
       cells on the CM links get a CRC fault at 60% load, each raising
       ``EvLinkCrc`` and ``EvEgressBadCell``.
     - After each burst ``LOG_COUNT`` and ``LOG_OVERFLOW`` are what a depth
       of 64 and the entries popped give for the events that reached the
       log (those raised less the class 6 count), and the log has
       overflowed at least once. Every entry of the first burst is an
       ``EvIngressCrc`` of one of its ports and slots, and every port counts
       6 CRC drops.
   * - ``cm_failure_log``
     - ``N = M = K = 8``, full load, ``VOQ_LIMIT`` at 1023, the reset values
       of ``LINK_THRESHOLD`` and ``AUTO_MASK_LIMIT`` and an empty log. Every
       output of CM 2 is held idle from two slots later to the end of the
       test. The log is read only after the run.
     - The mask boundary is the one predicted from the lost cells, no cell
       is dispatched on CM 2 after it, and every lost cell has its own
       ``EvLinkLost`` entry with its link, its IM in the detail and the slot
       of cycle ``8s + r + 5``. ``LOG_OVERFLOW`` and the class 6 count are 0,
       and no more entries are held than the log depth derivation of the
       fault description allows (49).
   * - ``remask``
     - 60% load, ``LINK_THRESHOLD`` 6. Twice, CM 1 is masked and unmasked,
       with ``+mask=software`` through ``CM_MASK`` after 4 CRC faults on its
       links, with ``+mask=auto`` by 5 CRC faults and then one more, and
       unmasked through ``CM_MASK_AUTO``.
     - The masking count is exact before each mask, no CM is masked one
       fault short of the threshold, no cell is dispatched on CM 1 after the
       boundary, the masking count and every link error count of CM 1 are 0
       after the unmask, cells cross CM 1 again, and nothing but the
       corrupted cells is lost.
   * - ``resync_lost_event``
     - The error log is filled with ingress discards and is not read.
       Egress port ``2N-2`` is stalled, IM 0 sends it 6 cells, and 4 slots
       later IMs 1 to 3 send it 3, 5 and 2. The credit messages of the two
       IM 0 cells that the stalled port reads ahead get bad parity, while
       every idle ingress port discards a bad-CRC cell in every slot. The
       port is then released and every IM sends it 16 more cells.
     - The first bad message starts a resync of the port, broadcast in the
       slot of the message or the next. The second comes while the port is
       in the window of that broadcast and is broadcast when the window
       ends, 7 slots after the first.
       The log keeps its 64 entries, and the events lost before it and at it
       are at least the discards and the bad messages. Each IM then holds
       8 credits less its cells in the OM (4, 5, 3 and 6, where IM 0 would
       hold 2 without the resync) and has no cell waiting. The first two
       cells out of the released port come from IM 0, every cell arrives,
       and every credit count is 8 after the drain.
   * - ``secded``
     - 40% load from every IM but IM ``K/2`` to every OM but OM 1, with
       ``tready`` high in 90% of cycles. In three rounds, egress port
       ``N+1`` (and ``N+2`` in the first) is stalled while 6 cells from the
       other IMs reach it, and bits are flipped in every row of OM 1 before
       the port is released: one code word of beat 2 and two of beat 3, then
       two bits of beat 0, then two bits of beat 3. The readers of ports
       ``N+1`` and ``N+2`` take beats 3 and 2 in the same cycle. Then IM
       ``K/2`` sends the stalled port 14 cells, of which 4 wait for credits,
       and two bits of beat 0 are flipped in every row of that IM.
     - The two cells read ahead at each port arrive intact. The other cells
       are corrected, discarded before leaving or sent with ``tuser``, round
       by round, and the 4 poisoned cells of the IM are discarded at the
       port. The SBE and DBE counters of both buffers (3 corrected words per
       cell in the first round), the port's discard and ``tuser`` counters
       and the ``EvBufferDbe``, ``EvLinkPoison`` and ``EvEgressBadCell``
       entries count exactly those cells. The ``EvBufferSbe`` entries and
       the class 6 count add up to the 16 beats corrected, at least one
       event is lost to two readers correcting in one cycle, no masking
       count moves, and every other cell arrives intact.
   * - ``resync_burst``
     - 40% load with 20% to port ``N+1``, every egress port ready in 70% of
       cycles. Six times, a ``RESYNC_CTRL`` write of port ``N+1`` that is
       broadcast alone in its slot, then four more writes back to back from
       the next slot on.
     - The four writes of each round are broadcast as one, 7 slots after
       the first, and no two broadcasts are closer. The port receives cells
       after the bursts, the frozen check holds, nothing is lost, and after
       the drain every pair reads 8 credits
       (``VOQ_CREDITS``). Without the spacing of resynchronizations in the
       fault manager, IM 2 read 7 credits for port 5.

The frozen check follows every resync broadcast of slot ``t``, which takes
effect at ``S = t + 2``. No cell for a covered port is dispatched in data
slots ``S+2`` to ``S+4``, and a cell in data slot ``S+1`` must come from a
regular grant. The bound checkers assert that credits never exceed 8 and
that no OM pair holds more than 8 cells.

``resync_fair`` runs at 64 ports because the fault manager broadcasts at
most one resynchronization per cycle, 56 in the 7 slots of a window. At
``N = M = K = 4`` the 15 lower ports use at most 15 of them, and the test
passed against lowest-index-first service, with port 15 broadcast one cycle
after its request became pending. At 64 ports the 63 lower ports ask for
more than 56. On a copy of the RTL whose two service pointers stay at 0,
which gives lowest-index-first service, the request of port 63, pending from
cycle 376, was not broadcast within 80 slots. Ports 0 to 55 took every
broadcast of those slots, the wait assertion of the fault manager checker
fired, and the row failed. Once the corruption stopped, every pair still
read 8 credits after the drain. With round-robin
service the row passes with seed 1: the request of port 63, pending from
cycle 376, is broadcast in cycle 428, 52 cycles later against the bound of
126, while the lower ports take the other 55 broadcasts of slots 47 to 53.

One output stalled under uniform traffic is the ``stall`` test of
``tb_fabric``.

Every test above passes with seed 1 in ``make test``, except the rows of
``mask_target`` at ``N = M = K = 8`` and 80% load, which fail the throughput
bound only (see Mask target below and the known issues). With the schedule
check on, every fault test compared its dispatches without a mismatch, from
1 cell in ``grant_last_cell`` to 174,144 in the 64-port mask target rows at
full load. In
``cm_failure_log`` CM 2 lost 37 cells, each with its own entry, and the log
held 38 entries after the run against the 49 of the depth derivation. In
``lost_events`` at ``N = M = K = 8`` the merges lost 321 of the 384 ingress
discard events and 355 of the 512 link events before the log, each counted
in class 6, as the fault description allows for bursts beyond one CM
failure. The resync tests found two faults that are
fixed: an IM advanced a port's epoch once per slot while the output modules
advanced it once per resynchronization, and the last IM to get its reply
ignored a credit sent right behind it, so its pair kept 7 credits. The
credit sum of the fabric checker leaves a pair out from a corrupted credit
message or a resync broadcast until two cycles after the reply of the port's
newest epoch, because the sum need not hold during a resynchronization.

In ``resync_lost_event`` with seed 1, 466 events were lost after the log
filled, 223 of them before the log, and both bad credit events reached the
fault manager and were lost at the full log (see the known issues). Its
credit counts after the resync were those listed above. ``secded`` passed
in the CRRD build with seed 1 and in the CRRD-OG build with seed 2, and in
both 4 of the 16 ``EvBufferSbe`` events of the first round were lost to two
readers correcting in one cycle.

Mask target
~~~~~~~~~~~

``mask_target`` checks the target as the faults description reads it
(Faults and recovery, Throughput after a mask). ``+load=80`` offers 80%
uniform Bernoulli load and ``+load=full`` a cell at every ingress port in
every slot, both with uniform destinations, ``tready`` high and
``VOQ_LIMIT`` at 1023. After 2,000 warm-up slots CM ``M-1`` is masked, by a
write of ``CM_MASK`` in a random slot cycle (``+mask=software``) or by
holding every output of the CM idle from two slots later until the reset
``LINK_THRESHOLD`` masks it (``+mask=auto``). The boundary ``S`` is the slot
of the mask broadcast plus 2. Delivered throughput counts the cells by the
slot of their first egress beat at the sink models, and offered throughput
counts the cells that the traffic generator hands to the source models in
each slot. The test checks the window from ``S + 16`` to ``S + 79``, and
prints the 64 slots before the slot of the write (or of the first held
slot) and the three windows that follow, each with the figure of the
ideal-mask model (see Transaction model, Ideal mask) in the same slots.
At 64 ports the test also fails when the fabric delivers less than the
ideal-mask model by more than the tolerance, since that gap is a cost of the
fault handling and not of the scheme.

Warm-up. The unmasked fabric must be in steady state at the row's load
before the mask. The model-only runs below show how long that takes, since
for their first seed they print the unmasked delivery of every 128th 64-slot
window. At 80% load CMSD and CRRD-OG deliver the offered load from about
slot 128 on. CRRD delivers 71% to 77% of slot capacity in the windows from
slot 128 to 703 and the offered load only from about slot 800 on, because
its pointers desynchronize only once its queues are deep. At full load the
offered load is above slot capacity, so delivery is limited by the fabric's
own slot capacity and matching, and the IM queues grow by what is not
carried. Steady state there means that the delivery of a 64-slot window has
stopped rising. CRRD reaches 95% of slot capacity by slot 1,024 and then
stays between 95% and 98%, and CMSD and CRRD-OG stay between 95% and 99%
from about slot 384 on, while the queues keep growing (the fullest IM of
CRRD held 1,419 cells by the end of the run, averaged over the seeds, with
no cell dropped). 2,000 warm-up slots cover both loads with margin and equal
the warm-up of the throughput target.

Tolerance. The delivered throughput is checked against its bound less one
point of slot capacity, which is 41 cells of the 4,096 port-slots of a
window at 64 ports. The bound compares counts over a single window, and the
cells delivered in a window differ from those offered in it by the change in
the number of cells held in the fabric over the window, which is random.
One point keeps a fabric that carries all it can from failing in most
windows and is small against the 12.5 points that one CM carries. It does
not cover the whole spread, above all in CRRD (see Model-only figures
below), so a miss is compared with the ideal-mask model of the same window
before it is charged to the fabric.

At ``N = M = K = 4`` one masked CM leaves 3/4 of the capacity, below the
offered 80%, so the reading bounds delivery by 3/4 of slot capacity.
``fault_mask_target`` prints that bound and the figures without checking
them. Its window holds 1,024 port-slots, a quarter of the 64-port window,
so its spread is about twice the one the tolerance was set for, and the
masked fabric is overloaded, so the check would measure the matching's
saturation on three links rather than the mask. With seed 1 the fabric
delivered 66.50% after the software mask and 66.80% after the automatic
mask against the bound of 74%, and the ideal-mask model 66.02% and 68.07%.

Model-only figures
^^^^^^^^^^^^^^^^^^

``tb_model_mask`` runs the transaction model alone at ``N = M = K = 8`` on
20 seeds of the same kind of traffic, with the same warm-up, boundary,
window and bound. Three fabric models take the same offered cells: one with
the ideal mask, one with the fabric's own mask rule (the phase-1 matches of
slot ``S - 1`` onto the masked link are lost), and one with that rule after
a CM failure, whose link loses its cells in the six data slots up to ``S``
and returns their credits as the OM finds them lost, as in the log depth
derivation of the faults description. The test checks that the first two
dispatch alike up to the boundary, and fails when the ideal mask misses the
bound in any seed. The rows
``model_mask_80_*`` and ``model_mask_full_*`` (group ``model``) run it, for
example with::

  tools/simulate --filelist dv/model/model.f --top tb_model_mask --seed 1 --plusarg scheme=crrd --plusarg load=800

.. list-table:: ``tb_model_mask``, 20 seeds, 2,000 warm-up slots, delivered share of slot capacity over ``S + 16`` to ``S + 79``
   :header-rows: 1

   * - row
     - ideal mask, mean
     - seeds below the bound
     - fabric rule less ideal mask
     - failed CM less ideal mask
   * - ``model_mask_80_crrd``
     - 74.00%
     - 20 of 20
     - +0.02 (0.68)
     - -0.52 (0.73)
   * - ``model_mask_80_cmsd``
     - 75.36%
     - 20 of 20
     - -0.11 (0.47)
     - -0.29 (0.47)
   * - ``model_mask_80_crrd_og``
     - 77.40%
     - 20 of 20
     - -0.06 (0.34)
     - -0.24 (0.34)
   * - ``model_mask_full_crrd``
     - 88.27%
     - 0 of 20
     - -0.02 (0.34)
     - -0.78 (0.35)
   * - ``model_mask_full_cmsd``
     - 94.02%
     - 0 of 20
     - -0.09 (0.14)
     - -0.80 (0.20)
   * - ``model_mask_full_crrd_og``
     - 93.24%
     - 0 of 20
     - -0.18 (0.57)
     - -0.92 (0.72)

The differences are mean points of slot capacity over the seeds, with their
standard deviation in parentheses. The failed CM lost 44 to 55 cells per
seed. The window before the mask ends where the failure starts, in all
three models.

At 80% load one window spreads widely from seed to seed. The figures of
the 80% rows are given below with their lowest and highest seed.

.. list-table:: ``tb_model_mask`` at 80% load, mean over 20 seeds with the lowest and highest seed
   :header-rows: 1

   * - row
     - ideal mask
     - fabric rule
     - failed CM
   * - ``model_mask_80_crrd``
     - 74.00% (71.09% to 77.05%)
     - 74.02% (70.56% to 77.29%)
     - 73.48% (70.48% to 76.39%)
   * - ``model_mask_80_cmsd``
     - 75.36% (74.10% to 77.42%)
     - 75.25% (73.39% to 77.29%)
     - 75.07% (73.27% to 77.03%)
   * - ``model_mask_80_crrd_og``
     - 77.40% (76.39% to 78.05%)
     - 77.34% (76.46% to 78.52%)
     - 77.16% (76.44% to 78.27%)

Over the seeds the bound, one point below the load offered in the window,
lies between 78.03% and 80.27% of slot capacity.

The fabric's own mask rule costs nothing that the seeds can resolve. A
failed CM costs 0.2 to 0.5 points at 80% load and about 0.8 to 0.9 points at
full load. At full load the first window after the mask still drains the OM
buffers, which hold fewer cells when the cells of the failed link never
reached them. At 80% load even the ideal mask misses the bound in every
seed, on average by about 5 points in CRRD, 4 in CMSD and 2 in CRRD-OG.
With one CM masked the offered 80% is 91% of the kept capacity, and the
matching needs more than 16 slots, and in CRRD deeper queues, to carry it
again (see Model-only throughput). This is the schemes' own transient,
which no fault handling can remove. At full load the ideal
mask meets its bound in every seed with 5 to 9 points to spare.

The same runs measure the sampling spread behind the tolerance. At 80% load
the unmasked model delivered, in the 64 slots before the failure, less than
the offered load of those slots by more than one point in 8 of 20 seeds
with CRRD, 2 with CMSD and none with CRRD-OG, with standard deviations of
the difference of 1.9, 0.8 and 0.4 points. CRRD is the noisiest because its
queues, and with them its delivery, swing widely at 80% load.

Results
^^^^^^^

The rows ``fault_mask_target_80_*`` and ``fault_mask_target_full_*`` of the
test table run the test at ``N = M = K = 8``, for example with::

  tools/simulate --filelist dv/tb/tb_faults.f --top tb_faults --param N=8 --param M=8 --param K=8 --param Scheme=0 --plusarg test=mask_target --plusarg load=80 --plusarg mask=software --seed 1

.. list-table:: ``mask_target`` at ``N = M = K = 8``, seed 1, share of slot capacity over ``S + 16`` to ``S + 79``
   :header-rows: 1

   * - row
     - delivered
     - offered, or delivered before the mask
     - bound
     - ideal-mask model
     - fabric less model, points
     - verdict
   * - ``fault_mask_target_80_software_crrd``
     - 76.07%
     - offered 80.00%
     - 79.00%
     - 76.54%
     - -0.47
     - failed, below the bound
   * - ``fault_mask_target_80_software_cmsd``
     - 75.10%
     - offered 80.00%
     - 79.00%
     - 74.15%
     - +0.95
     - failed, below the bound
   * - ``fault_mask_target_80_software_crrd_og``
     - 78.08%
     - offered 80.00%
     - 79.00%
     - 77.78%
     - +0.30
     - failed, below the bound
   * - ``fault_mask_target_80_auto_crrd``
     - 75.85%
     - offered 80.05%
     - 79.05%
     - 76.51%
     - -0.66
     - failed, below the bound
   * - ``fault_mask_target_80_auto_cmsd``
     - 74.73%
     - offered 80.05%
     - 79.05%
     - 73.88%
     - +0.85
     - failed, below the bound
   * - ``fault_mask_target_80_auto_crrd_og``
     - 78.15%
     - offered 80.05%
     - 79.05%
     - 78.17%
     - -0.02
     - failed, below the bound
   * - ``fault_mask_target_full_software_crrd``
     - 90.72%
     - before 96.26%
     - 83.23%
     - 90.82%, before 96.26%
     - -0.10
     - passed
   * - ``fault_mask_target_full_software_cmsd``
     - 93.26%
     - before 97.22%
     - 84.06%
     - 93.38%, before 97.22%
     - -0.12
     - passed
   * - ``fault_mask_target_full_software_crrd_og``
     - 93.04%
     - before 98.61%
     - 85.28%
     - 93.60%, before 98.61%
     - -0.56
     - passed
   * - ``fault_mask_target_full_auto_crrd``
     - 90.01%
     - before 96.31%
     - 83.27%
     - 90.97%, before 96.31%
     - -0.96
     - passed
   * - ``fault_mask_target_full_auto_cmsd``
     - 92.33%
     - before 97.22%
     - 84.06%
     - 93.12%, before 97.22%
     - -0.79
     - passed
   * - ``fault_mask_target_full_auto_crrd_og``
     - 92.58%
     - before 98.66%
     - 85.33%
     - 92.53%, before 98.66%
     - +0.05
     - passed

In every row the ideal-mask model dispatched exactly as the fabric on every
link up to the mask broadcast (155,968 link slots), so both start the mask
from the same state, and the schedule checker found no mismatch. No row
froze a VOQ or took a resync reply, and the credit invariant of the fabric
checker held throughout.

No row delivers less than its ideal-mask model by more than the tolerance.
The largest gaps, 0.96 and 0.79 points, are in the full-load rows with the
automatic mask of CRRD and CMSD, where the model-only runs put the cost of
the cells lost on the failed CM at about 0.8 points on average. The full-load
rows meet their bound in every build with 7 to 9 points to spare.

The 80% rows miss their bound, and the ideal-mask model misses it in each of
them too, by 0.9 to 5.2 points. The miss is the schemes' own transient (see
Model-only figures) and not a cost of the fault handling. In the three
windows that follow, CRRD-OG comes within 1.5 points of the offered load
and carries it from ``S + 208`` on, while CMSD stays 2 to 4 points and CRRD
2 to 7 points below it up to ``S + 271``, as the ideal-mask model does. The
figures of those windows are printed by the test and not checked.

The other half of the target passes in every row. The software mask loses
no cell. The automatic mask is decided at the boundary predicted from the
lost cells, and the 40 to 48 cells lost on the failed CM each have their
own ``EvLinkLost`` entry.

The 80% rows and the ``model_mask_80_*`` rows are marked
``known-failure:mask_throughput`` in the test table, which is the tag of the
bound check, so the regression takes their failure as known only when the
bound is the one check that failed (see Top-level testbench). All nine rows
were run through ``dv/run_tests.py`` under that rule, two at a time, and each
was counted as the known failure. Every log held one error, the tagged bound,
and the six 64-port rows gave the figures of the table above again, in 77 to
137 seconds each.

Two faults were then planted, each on a copy of the tree and run from it, to
show that any other failure of these rows fails the regression.

.. list-table:: Planted faults in the 80% mask target rows, seed 1
   :header-rows: 1

   * - fault in the copy
     - row
     - regression
   * - The link receiver leaves IM 0 out of the detail of every
       ``EvLinkLost`` entry.
     - ``fault_mask_target_80_auto_crrd_og``
     - FAIL, not the known failure. 6 of the 40 cells lost on CM 7, all
       from IM 0, had no log entry, and the verdict counted 7 errors.
   * - Egress port 63 inverts bit 0 of the last beat of every cell.
     - ``fault_mask_target_80_software_cmsd``
     - FAIL, not the known failure. The scoreboard found 2,217 cells of
       port 63 that differ from the cells sent.

In both runs the bound also failed with its tag, as in the rows run
unchanged.

Planted test bugs (mutants)
---------------------------

The mutant table (``dv/mutants/mutants.tsv``) lists one-line faults in the
RTL. They are deliberate test bugs. Each is applied to a copy of the tree
under the build folder, never to the product, and run against the test named
in its row.

``dv/mutants/draw_mutants.py`` draws lines with ``shuf`` from a fixed random
source, out of the candidate lines of ten units, and gives each line the
first fault of its fixed operator list that applies. A line is counted as
control logic when it holds an ``if``, an equality, a logical operator, a
``?`` or a state, valid, ready, grant, request or enable signal. The first draw took 30 lines, 15 from
control logic and 15 from the rest, and the table was committed before the
runner that applies it. A row is removed only when its line is gone or its
mutant does not build, and a later draw only adds rows. A later draw fills
the table back up to 30 rows, takes from each kind what that kind lacks of
its half, and numbers its rows on from the highest. It never draws a line
that the table already holds.

The three removed rows (M04, M08 and M12) were control rows, so the
second draw took two lines from control logic (M31 and M32) and the third
one more (M33). The table holds 15 control rows and 15 others, on eight
units. No row falls on the credit return or the
crossbar.

``make mutants`` runs ``dv/mutants/run_mutants.py``. It runs every test
named in the table once on an unmutated copy, and it applies each row to a
copy of its own and runs the row's test. The row is killed when that test
fails (a testbench cycle watchdog counts as a failure). A mutant that does
not build, a test that fails without the mutant, a wall-clock time-out, a
missing test and a survivor are no kill, and each fails the target. A row
whose test is ``equivalent`` is instead proved equal to the product by eqy
with the proof file ``dv/mutants/ID.eqy``, which reads the product's sources
from ``gold/rtl`` and the mutant's from ``rtl`` of the copy. The proofs keep
the design hierarchy, so the unchanged submodules that they name stay black
boxes. An unproved or timed-out proof fails the target. A row marked
``waived`` passes with the reason given below, and more than two waived rows
fail the target.

All runs share one pool of ``JOBS`` jobs, and the proofs and the top-level
runs are started first. A run is stopped 5 seconds after its log first holds
a failure line, because its verdict can no longer change. Without the stop,
a mutant that floods its log with errors runs to the end of its test. A
build that reports an error exits by itself within those 5 seconds and keeps
its exit status, so it is still reported as not building.

The RTL has changed since the draw, so the runner finds each line by its old
text, taking the match nearest the drawn line number. A line whose text now
begins with the old text also matches, with the rest of the line kept. This
applies to M14, whose drawn line was the first line of a statement that has
since moved into ``akm_port_counters`` and been joined with its second line.
Runs of blanks are folded in the comparison, so a line that the formatter
realigned keeps its mutant (M20).

With ``--find`` the runner tries every passing test of the row's group, the
unit testbenches and the 16-port and smaller builds first and the throughput
runs not at all, and prints the first that kills the row. ``--try`` limits
the search to the tests given, in the order given. Each row names the
fastest test known to kill it. The unit testbenches were tried first, in
the order of their measured run time, and a row keeps a top-level test only
where none of them kills it.

Removed rows
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - row
     - unit
     - reason
   * - M04
     - control
     - Line gone. The drawn line was part of the refusal condition of the
       fault manager's registers. That condition was rewritten with the new
       register kinds of the masking counters and split over two lines, so
       no line holds the drawn text.
   * - M08
     - ingress port
     - Line gone. The drawn line set the ingress port's ``writing`` flag in
       an ``if`` of its own. The flag's next state is now written in one
       assignment, so that its update leaves no unknown value in the
       equivalence reference, and no line holds the drawn text.
   * - M12
     - crossbar
     - Does not build. The fault turns the ``<=`` of a non-blocking
       assignment into ``<``, which leaves an expression where a statement
       must be.

Results
~~~~~~~

Every row of this table is a deliberate test bug, planted in a copy of the
RTL and never in the product. The results are those of the run given under
Run below. A test marked new was written for its row.

.. list-table::
   :header-rows: 1

   * - row
     - unit
     - kind
     - operator
     - test
     - result
   * - M01
     - cell buffer
     - control
     - ``!=`` to ``==``
     - ``buffer_n3_back_to_back``
     - killed
   * - M02
     - cell buffer
     - control
     - ``if (`` to ``if (!``
     - ``buffer_n3_back_to_back``
     - killed
   * - M03
     - cell buffer
     - control
     - ``1'b0`` to ``1'b1``
     - ``buffer_n3_back_to_back``
     - killed
   * - M05
     - link receiver
     - control
     - ``!=`` to ``==``
     - ``admission_clean_log_crrd_og``
     - killed
   * - M06
     - ingress port
     - control
     - ``&&`` to ``||``
     - ``admission_clean_log_crrd_og``
     - killed
   * - M07
     - fault manager
     - control
     - ``if (`` to ``if (!``
     - ``fault_r5_sideband``
     - killed
   * - M09
     - event merge
     - control
     - ``==`` to ``!=``
     - ``event_merge_4`` (new)
     - killed
   * - M10
     - egress port
     - control
     - ``&&`` to ``||``
     - ``top_errors_3``
     - killed
   * - M11
     - ingress port
     - control
     - ``!=`` to ``==``
     - ``admission_quiet_reset``
     - killed
   * - M13
     - link receiver
     - control
     - ``if (`` to ``if (!``
     - ``admission_clean_log_crrd_og``
     - killed
   * - M14
     - port counters
     - control
     - ``&&`` to ``||``
     - ``admission_clean_log_crrd_og``
     - killed
   * - M15
     - VOQ manager
     - control
     - ``+`` to ``-``
     - ``voq_grant_check_crrd`` (new)
     - killed
   * - M16
     - VOQ manager
     - data
     - ``+`` to ``-``
     - ``top_uniform_crrd_og``
     - killed
   * - M17
     - VOQ manager
     - data
     - ``+`` to ``-``
     - ``top_uniform_crrd_og``
     - killed
   * - M18
     - cell buffer
     - data
     - ``+`` to ``-``
     - ``buffer_om_sbe``
     - killed
   * - M19
     - VOQ manager
     - data
     - ``>=`` to ``>``
     - ``admission_voq_limit`` (new)
     - killed
   * - M20
     - VOQ manager
     - data
     - ``1'b0`` to ``1'b1``
     - ``admission_quiet_reset`` (new)
     - killed
   * - M21
     - central arbiter
     - data
     - ``1'b1`` to ``1'b0``
     - ``admission_clean_log_crrd_og`` (new)
     - killed
   * - M22
     - central arbiter
     - data
     - ``1'b1`` to ``1'b0``
     - ``ex_pointer_access_crrd``
     - killed
   * - M23
     - cell buffer
     - data
     - ``1'b0`` to ``1'b1``
     - ``buffer_n3_back_to_back``
     - killed
   * - M24
     - link receiver
     - data
     - ``1'b0`` to ``1'b1``
     - ``link_receiver_wrong_source`` (new)
     - killed
   * - M25
     - ingress port
     - data
     - ``1'b0`` to ``1'b1``
     - ``M25.eqy``
     - proved equivalent
   * - M26
     - VOQ manager
     - data
     - ``1'b0`` to ``1'b1``
     - ``M26.eqy``
     - proved equivalent
   * - M27
     - cell buffer
     - data
     - ``1'b0`` to ``1'b1``
     - ``buffer_n3_back_to_back``
     - killed
   * - M28
     - link receiver
     - data
     - ``1'b1`` to ``1'b0``
     - ``link_receiver_double_claim`` (new)
     - killed
   * - M29
     - central arbiter
     - data
     - ``&`` to ``|``
     - ``admission_clean_log_crrd_og``
     - killed
   * - M30
     - egress port
     - data
     - ``1'b0`` to ``1'b1``
     - none
     - waived
   * - M31
     - link receiver
     - control
     - ``&&`` to ``||``
     - ``link_receiver_double_claim``
     - killed
   * - M32
     - dispatch matcher
     - control
     - ``==`` to ``!=``
     - ``matcher_cmsd_example``
     - killed
   * - M33
     - dispatch matcher
     - control
     - ``if (`` to ``if (!``
     - ``matcher_crrd_example``
     - killed

Three rows are not killed by a test:

* M25 is proved equivalent by ``M25.eqy``. ``head_slot`` is read only while
  a cell waits, and the reset that sets it also empties ``waiting``, so its
  reset value is never used.
* M26 is proved equivalent by ``M26.eqy``. ``read_error`` is used only
  together with ``read_hit``, whose reset value is 0, and both reload every
  cycle after reset.
* M30 is waived. The mutant sets the reset value of ``cell_bad``, which is
  read only on a beat that is not the first of its cell. The egress port
  asks for a cell only at its beat-0 cycle (asserted by the egress port
  checker) and the buffer returns every cell from its first beat, so the
  first beat after reset always reloads ``cell_bad``. No test can see the
  change. A proof needs that read order as an assumption, which the
  equivalence check of the unit alone does not have.

Unit tests written for mutants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Seven rows got a directed test of their own. The testbenches are ordinary
unit tests of the product and are placed with the unit that they test:
``tb_admission`` and ``tb_grant_check`` in ``dv/unit/voq_manager``,
``tb_link_receiver`` in ``dv/unit/link_receiver`` and ``tb_event_merge`` in
``dv/unit/event_merge``. Their rows in the test table carry the group
``ci`` and one of ``voq``, ``link`` and ``events``. M19 passed the first 9
and M21 the first 6 top-level tests that the search tried, and the search
was stopped before the fault tests. M24 passed the first 6 top-level tests
and then ``top_uniform_crrd_og``, ``top_hotspot``, ``fault_og_emptied``,
``fault_r5_sideband`` and ``fault_c2_unexpected``, because none of them
gives a cell a beat-0 source that made no claim. M09, M15, M20 and M28
change what no existing test checks (the order of merged events, the detail
of a grant error, an event after reset and the detail of a double claim), so
no search was run for them. Expected values come from the unit descriptions
and the register description.

.. list-table::
   :header-rows: 1

   * - test
     - testbench and build
     - checks
   * - ``voq_grant_check_crrd``, ``voq_grant_check_crrd_og``
     - ``tb_grant_check``, the phase-2 block of the VOQ manager alone, 8
       links, CRRD and CRRD-OG
     - 40 slots of random grants, some with bad parity, some without a
       request or with another module, some open. In cycle 5 every link's
       grant error and its detail (reason in bits 7:6, the grant message in
       bits 5:0) follow the grant table of the VOQ manager description.
       Every reason must occur.
   * - ``link_receiver_double_claim``
     - ``tb_link_receiver``, one link receiver, 4 IMs, link 1. The notices
       are driven in cycle 0 and pass a register like the OM input register.
     - 60 slots of notices with random claim masks and no cells. Every slot
       in which two or more IMs claim the link gives exactly one
       ``EvNoticeParity`` with the claim mask in bits 7:0, bit 8 set, the
       slot of the notices and the receiver's location, and no other slot
       gives one.
   * - ``link_receiver_wrong_source``
     - ``tb_link_receiver``, as above
     - 30 slots in which one or two IMs claim the link and a cell arrives
       whose sideband source is an IM that made no claim. Each cell is
       written with the lowest claiming IM as tag and that claim's port as
       queue, and marked bad from its first beat. Every other claim gives
       one ``lost`` pulse, and a slot with two claims gives one
       ``EvNoticeParity`` as above.
   * - ``link_receiver_faults``, ``_link0``, ``_late``
     - ``tb_link_receiver``, as above, links 1, 0 and 3
     - 150 scenarios of three slots each. Notices claim the link from up to
       three IMs, some with bad parity. A cell is present or not, from a
       claiming IM or another one, with a sideband fault on one beat (bad
       parity, ``valid`` low, ``first`` high or another source), a poisoned
       beat or a bad CRC, and a stray ``first`` may follow in the next
       slot's beat-0 cycle or outside it. One scenario in ten is a burst of
       misaligned starts over three slots of double claims, which makes
       events wait and some get lost. The testbench predicts from the rules
       of the port description every event (code, detail, slot), the
       events lost in each cycle, every charge, ``resync_module``, the
       ``lost`` and ``arrived`` pulses and every written cell with its bad
       mark, and compares them cycle by cycle. The cell CRC comes from a
       bit-serial reference. Link 0 adds the notice parity events and
       link 3 the late cell, whose beat 0 falls after the next notices.
   * - ``event_merge_4``, ``event_merge_3``
     - ``tb_event_merge``, the event merge with 4 and 3 sources
     - Every source offers an event in every cycle for 64 cycles. The merged
       events must come from the sources in turn, each one after the last
       served.
   * - ``admission_voq_limit``
     - ``tb_admission``, the fabric at ``N = M = K = 3``, CRRD
     - ``VOQ_LIMIT`` is 3 and the scheduler is stopped. Five cells from one
       port to one destination give 3 admitted and 2 limit drops in the
       port's counters. After the scheduler is started the 3 cells are
       delivered, and a further cell is admitted and delivered.
   * - ``admission_quiet_reset``
     - ``tb_admission``, as above
     - After the first reset and after a second one, the error log holds no
       entry and ``IRQ_STATUS`` is 0.
   * - ``admission_clean_log_crrd_og``
     - ``tb_admission``, as above, CRRD-OG
     - For 60 slots the ports of IM 0 and IM 1 send cells only to OM 0, so
       requests lose at the CMs and the free outputs give open grants that
       no VOQ can use. Every cell is delivered, the error log holds no entry
       and ``IRQ_STATUS`` is 0.

Run
~~~

``make mutants JOBS=2`` ran all 30 rows on 8 cores shared with other jobs
(load average about 60) and passed: 27 killed, 2 proved equivalent and 1
waived, with every named test passing on the unmutated copy. It took 5
minutes 40 seconds for 14 baseline runs, 27 simulations and 2 proofs. The
longest jobs were the proofs (92 seconds for M26 in 451 partitions and 164
seconds for M25 in 422 partitions) and the baseline run of
``top_uniform_crrd_og`` (108 seconds). No mutant run took longer than 38
seconds. Before the shared pool, the stop at the first failure and the
faster tests, the same 30 rows took 13 minutes 28 seconds under a load
average of about 48, and the two mutants of ``top_uniform_crrd_og`` alone
ran for 147 and 287 seconds. The time with ``JOBS`` at the core count, as
``make ci`` runs it, has not been measured.
