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
(a corrupted accept, notice, link cell or SRAM word). So every fault test can
keep the schedule check on once its testbench connects the checker as shown
above. Until then ``tb_faults`` runs without it. The model does not cover a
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
message is on the bus 12 cycles after the egress read of beat 0 (the freed
pulse 10 cycles after the read, and the earliest message 2 cycles after the
pulse). Delivered throughput is the number of cells started by egress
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
     - 94.60%
     - 57 of 1,216,397
     - 0.063
     - 1,877
     - 94%, met
   * - CMSD
     - 94.88%
     - 0
     - 0.056
     - 856
     - 94%, met
   * - CRRD-OG
     - 95.04%
     - 0
     - 0.47 (96% of them taken by open grants)
     - 238
     - 94%, met

The rows ``model_throughput_crrd``, ``model_throughput_cmsd`` and
``model_throughput_crrd_og`` of the test table (group ``model``) run these
figures, each for example with::

  tools/simulate --filelist dv/model/model.f --top tb_model_only --seed 1 --plusarg scheme=crrd --plusarg im_cells=2048

with ``scheme`` set to ``crrd``, ``cmsd`` or ``crrdog``. A run takes about
3 seconds. The ``load``, ``iterations``, ``warmup``, ``slots`` and
``traffic_seed`` plusargs change the traffic, and ``ports``, ``links`` and
``modules`` set ``N``, ``M`` and ``K``.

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
sent and admitted cells to the scoreboard. Its reset input falls at time zero
before the first clock edge, so that a fabric started from random state sees
the edge that asserts its reset. A test is chosen with ``+test=NAME`` and run
from the repository root::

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
ends a hung test with ``TEST FAILED``.

The models and the scoreboard sample the fabric at the falling clock edge and
drive it after the rising edge. The values seen are those of the cycle that
ends at the next rising edge, in any simulator.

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

Register addresses and fields come from ``dv/tb/akm_regs.svh``, which
``dv/tests/gen_regs_svh.py`` writes from the numeric definitions of the
register header ``sw/akm_regs.h``. A header that disagrees with the RTL fails
the register checks.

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

A dispatched cell counts as on its way from the end of cycle 0 of its data
slot, when the VOQ manager counts it as read, until ``ImToOmLatency + 2``
cycles after its read starts, when the OM pair occupancy includes it. The
checker learns the VOQ of a dispatched cell only in the slot cycle of its
link, so in cycles 1 to ``r`` of a data slot the pairs of the OM that link
``r`` carries a cell to are skipped. A credit message counts as in flight in
its bus cycle and the next one.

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
   * - ``uniform``
     - Bernoulli arrivals at 30% and then 70% load with uniform destinations.
       ``tready`` is high in 90% of cycles.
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
       stalled. IM 0 sends 1,200 cells to them, then all ports add 60% load to
       the running ports for 200 slots while IM 0 keeps sending to the stalled
       ports. The stalled ports are then released.
     - IM 0 holds at least 90% of its capacity for the stalled ports, and all
       checks hold, VOQ limit drops allowed.
   * - ``reset``
     - 50% load, reset for 10 cycles in mid-traffic, then a cell and an APB
       read of ``ID`` presented from the cycle the reset ends, then 50% load
       again.
     - The first ingress beat is taken at most 4 cycles and the APB read ends
       at most 6 cycles after ``rst_n`` rises, and all checks hold.
   * - ``throughput``
     - 95% Bernoulli load with uniform destinations, ``tready`` high,
       4 iterations, 2,000 warm-up and 20,000 measured slots.
     - At least 94% of the slot capacity is delivered in the measured slots.
   * - ``speed``
     - As ``throughput`` with ``+slots`` measured slots, for timing the
       simulator.
     - All checks hold. The figure is printed and not compared.

The random initial state is tested by running ``uniform`` with
``--two-state=random:7 --two-state-module akm_fabric``.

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
   * - ``errors``, ``N = M = K = 4`` CRRD, and ``N = M = K = 3`` CMSD (seed 2)
     - passed
     - 26 s and 10 s
   * - ``reset``, ``N = M = K = 4``, CRRD
     - passed
     - 34 s
   * - ``hotspot``, ``N = M = K = 4``, CRRD-OG
     - passed
     - 52 s
   * - ``fill``, ``N = M = K = 8``, CRRD
     - passed, IM 0 held 496 of 512 cells
     - 78 s
   * - ``throughput``, ``N = M = K = 8``, CRRD
     - failed, 73.79% of slot capacity
     - 360 s
   * - ``throughput``, ``N = M = K = 8``, CMSD
     - failed, 73.43% of slot capacity
     - 368 s
   * - ``throughput``, ``N = M = K = 8``, CRRD-OG
     - passed, 94.97% of slot capacity
     - 164 s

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
     - The testbench builds in Verilator 5.052 at ``N = M = K = 4`` in about
       12 minutes. Its runs fail the link checks of the fabric checker from
       the first cells and the scoreboard on the first admissions of the
       ``reset`` test, where the simulator passes. No coverage has been
       measured.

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

Coverage
--------

``make coverage`` builds every row of ``dv/tests.txt`` in group ``ci`` in
Verilator 5.052 with ``--binary --timing --assert --coverage-line
--coverage-user``, runs the rows in parallel, merges their data with
``verilator_coverage`` and reports line and branch coverage of each file
under ``rtl/`` and in total, against the target of 90% for each. Each
distinct file list, top and parameter set is built once, and the C++ is
compiled without optimization because the runs are short. A row that fails
in Verilator is reported as a failure and fails the target, as does a total
below 90%. Files under ``rtl/`` that no ``ci`` row builds are listed with no
data. Testbench code under ``dv/`` is not counted. The run writes annotated
sources to ``build/coverage/annotated``.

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

Exclusions would go in ``dv/coverage/exclusions.txt``, one
``FILE:FIRST[-LAST] | reason`` per line. There are none.

A complete run of ``make coverage`` has not yet finished on this machine.
Under the load of other jobs its builds had not completed after 30
minutes, so no total is recorded here. The rows of the cell buffer
testbench at the default and ``N = 3`` sizes (24 of its 35 rows),
built with the same options and merged, all passed and gave the figures
below. The OM rows and the rows of the other testbenches are not in them.

.. list-table:: Cell buffer rows at the default and N = 3 sizes
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``akm_cell_buffer.sv``
     - 144 of 144 (100%)
     - 179 of 179 (100%)
   * - ``akm_cell_buffer_free_list.sv``
     - 14 of 14 (100%)
     - 14 of 14 (100%)
   * - ``akm_cell_buffer_lists.sv``
     - 28 of 28 (100%)
     - 35 of 35 (100%)
   * - ``akm_cell_buffer_monitor.sv``
     - 115 of 132 (87.1%)
     - 126 of 144 (87.5%)
   * - ``akm_cell_buffer_read_stage.sv``
     - 28 of 28 (100%)
     - 14 of 14 (100%)
   * - ``akm_secded_dec.sv``
     - 11 of 11 (100%)
     - 3 of 3 (100%)
   * - ``akm_secded_enc.sv``
     - 4 of 4 (100%)
     - 1 of 1 (100%)
   * - ``akm_slot_timer.sv``
     - 7 of 7 (100%)
     - 4 of 4 (100%)
   * - total
     - 351 of 368 (95.4%)
     - 376 of 394 (95.4%)

Formal proofs
-------------

``make formal`` runs SymbiYosys on each ``.sby`` file in ``dv/formal``. Each
wrapper instantiates one unit at a small size, drives its ports from free
inputs under assumptions that keep to the port rules of the unit, and states
its properties as immediate assertions, which is the form that the proof
front end reads. A failed, undecided or timed-out task fails the target.

.. list-table::
   :header-rows: 1

   * - unit and size
     - properties
     - engine and depth
     - result
   * - ``akm_rr_arbiter``, ``Width`` of 1, 2, 3, 5 and 8
     - The grant is one-hot or zero, ``grant_valid`` is set exactly when
       some request is, no grant without its request, ``grant_index``
       names the granted bit, and the grant equals the first request at or
       after ``pointer``, wrapping once. A pointer at or past ``Width`` wraps
       to 0.
     - ``smtbmc yices``, unbounded (the arbiter has no state, so the
       induction step closes at once)
     - proved for every width
   * - ``akm_cell_buffer``, IM mode, ``Writers = Readers = 2``,
       ``Queues = 2``, ``Capacity = 4``, ``TagWidth = 2``, flop banks
     - Conservation: free rows of both lanes, queued cells and cells in
       transfer sum to ``Capacity``. Every started cell is allocated. A
       tracked cell, chosen freely and held for the whole trace, only moves
       from free to queued to in transfer and back to free, and its
       ownership bit is set exactly while it is not free. It leaves its
       queue at the dequeue count that equals its position at enqueue, the
       cell dequeued at that count is the tracked cell, and its tag comes
       back with its first beat two cycles after the read.
     - ``abc bmc3``, bounded to 32 cycles (4 slots) from reset
     - passed to depth 32

The cell buffer wrapper starts from reset and assumes the IM port rules of
the cell buffer description: a reservation only with ``reserve_ready`` and
at most one held per writer, a cell start only at the writer's beat-0 cycle
with a reservation held, 8 consecutive beats per cell, and a read request
only at the reader's beat-0 cycle for a queue that holds a cell. Reset may be
asserted again at any cycle. Beat data, bad marks, tags and register requests
are free. The data path does not reach any property, so the banks and the
SECDED logic drop out of the model. At this size the first cell can start in
slot 1 and is freed late in slot 2, so 32 cycles reach the first reuse of a
row but not a full buffer turning over many times. An unbounded proof of the
same wrapper with ``abc pdr`` was still open at frame 19 after about 23 minutes and
was stopped, so it is not part of the target. The OM mode (reader skip) has
no proof.

Each property also has a concurrent form that runs in simulation.
``akm_rr_arbiter_checker`` (``dv/bind``) binds itself to every
``akm_rr_arbiter`` and asserts the five arbiter properties. The arbiter has
no clock, so the checker samples on every change of its inputs or grant and
checks the values that had settled before the change. With the checker added
to the file list, the random tests of the dispatch matcher testbench passed
in the simulator for CRRD and CMSD. For the cell buffer,
``akm_cell_buffer_checker`` already asserts conservation, FIFO order against
its own queue model, the ownership of every allocated, freed and read cell,
and the allocation of every started cell. The returned tag has no concurrent
form.

.. list-table:: Run time of ``make formal`` on 8 cores shared with other jobs
   :header-rows: 1

   * - proof
     - time
   * - ``rr_arbiter`` (5 tasks)
     - 5 s
   * - ``cell_buffer``
     - about 4 minutes

Fault tests
-----------

``tb_faults`` (``dv/tb/tb_faults.sv``) places the harness at
``N = M = K = 4`` by default and reuses the port and APB models, the cell
package, the scoreboard, the register constants and every bound checker of
``tb_fabric``. The schedule checker of the transaction model is left out
(harness parameter ``ScheduleCheck = 0``),
because the model does not know masks, resynchronizations or corrupted
messages. A test passes when the scoreboard, the bound checkers and its own
checks report no error. Run one with::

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
   * - ``corrupt_notices``
     - Inverted parity of a notice with a valid bit on ``notice[i*K + j]`` in
       cycle 0 of the data slot.
   * - ``corrupt_credits``
     - A credit message on ``credit_bus[p]`` with inverted parity, a reply
       with inverted parity, or a reply of the next epoch with good parity.
   * - ``corrupt_link_crc``
     - One payload bit of beat 2 of a cell on ``cm_link[r*K + j]``, so that
       only the CRC check of the OM sees it.
   * - ``corrupt_link_source``
     - Bit 0 of the sideband source in beat 3, with the sideband parity kept
       good.
   * - ``hold_idle``
     - LC(r,j) carries nothing for the cells of the given data slots. The
       cells lost are taken from ``im_link``, which feeds the CM.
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
     - 80% uniform load, CM ``M-1`` masked by software, then unmasked, then
       masked automatically by CRC faults on its links with
       ``LINK_THRESHOLD`` at 8.
     - Only corrupted cells are lost, each logged as ``EvLinkCrc`` at its
       link, one ``EvCmMaskAuto``, and in both cases the throughput of the
       measured window is at least 7/8 of slot capacity.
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

The frozen check follows every resync broadcast of slot ``t``, which takes
effect at ``S = t + 2``. No cell for a covered port is dispatched in data
slots ``S+2`` to ``S+4``, and a cell in data slot ``S+1`` must come from a
regular grant. The bound checkers assert that credits never exceed 8 and
that no OM pair holds more than 8 cells.

One output stalled under uniform traffic is the ``stall`` test of
``tb_fabric``.

Every test above passes with seed 1 in ``make test``, except ``mask_target``
(see below and the known issues). The resync tests found two faults that are
fixed: an IM advanced a port's epoch once per slot while the output modules
advanced it once per resynchronization, and the last IM to get its reply
ignored a credit sent right behind it, so its pair kept 7 credits. The
credit sum of the fabric checker leaves a pair out from a corrupted credit
message or a resync broadcast until two cycles after the reply of the port's
newest epoch, because the sum need not hold during a resynchronization.

Mask target
~~~~~~~~~~~

The mask takes effect at the boundary slot ``S``, two slots after the mask
broadcast. Throughput is measured over the 64 slots from ``S + 16`` to
``S + 79``, as the cells whose first egress beat falls in them divided by
``P`` times 64, and compared with 7/8 of slot capacity.

.. list-table:: ``mask_target``, ``N = M = K = 4``, CRRD, seed 1
   :header-rows: 1

   * - mask
     - boundary to measured window
     - delivered
     - target
   * - software
     - 16 slots, then 64 slots
     - 58.98% of slot capacity
     - 87.5%, not met
   * - automatic, ``LINK_THRESHOLD`` 8
     - 16 slots, then 64 slots
     - 44.92% of slot capacity
     - 87.5%, not met

The figures were measured with::

  tools/simulate --filelist dv/tb/tb_faults.f --top tb_faults --param N=4 --param M=4 --param K=4 --param Scheme=0 --plusarg test=mask_target --seed 1

At 80% offered load the delivered throughput cannot reach 7/8 of slot
capacity, and at ``N = M = K = 4`` one masked CM leaves 3/4 of it. The run
also lost 20 events to a full error log, so 8 of the 28 corrupted cells
have no ``EvLinkCrc`` entry. The full-size run has not been made.
