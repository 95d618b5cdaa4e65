Architecture
============

Ankaa-MSM is a memory-space-memory Clos cell switch. It has ``K`` input modules
(IM), ``M`` bufferless central modules (CM) and ``K`` output modules (OM), and
every IM and OM serves ``N`` ports. The shipped size is ``N = M = K = 8``
(64 ports). The layout build uses ``N = M = K = 4`` and the worked-example tests
use ``N = M = K = 3``. All sizes are parameter settings of the same RTL, and
the parameter ``SCHEME`` selects CRRD, CMSD or CRRD with open grants (CRRD-OG).

Names follow "Ocena wybranych algorytmów planowania przepływu pakietów w
trzysekcyjnym polu Closa" (Kleban and Wieczorek, PWT 2005), sections 2 and 3:
IM(i), CM(r), OM(j), input port IP(i,h), output port OP(j,h), links LI(i,r)
from IM(i) to CM(r) and LC(r,j) from CM(r) to OM(j), and VOQ(i,j,h), which
holds the cells of IM(i) for OP(j,h). Within an IM the VOQ index is
``v = h*K + j``, and G(i,j) is the group of VOQs of IM(i) for OM(j). A fabric
port index is ``p = i*N + h`` on ingress and ``p = j*N + h`` on egress.

Clocking and slots
------------------

The block runs on one clock. The active-low reset is synchronized by
``akm_reset_sync`` and the synchronized reset reaches every unit through the
same number of register stages. Every unit holds its own ``akm_slot_timer``,
which counts the slot cycle (0 to 7) and a 16-bit slot number. The first cycle
after reset is cycle 0 of slot 0 in every unit, so the timers agree, and a bound
checker compares them.

A cell is 8 beats of 256 bits and a slot is 8 cycles. Every buffer writer and
reader has a fixed phase ``φ``, and in slot cycle ``c`` it is at beat index
``(c - φ) mod 8``. A cell transfer therefore starts at beat 0 in a cycle with
slot cycle ``φ`` and lasts 8 cycles.

Matching pipeline
-----------------

Matching ``s`` runs phase 1 in slot ``s``, phase 2 in slot ``s+1`` and moves its
cells in data slot ``s+2``. Phase 1 of matching ``s+1`` overlaps phase 2 of
matching ``s``.

Every arbiter keeps two pointer sets, one per matching parity. Matching ``s``
reads and moves set ``s mod 2`` only, in phase 1 and in phase 2, so its grants
move its set before matching ``s+2``, the next one that reads it, and each set
follows the reference's steps as if its own matchings ran alone. The VOQ
counters, credits and slot sample are shared by both sets. Each unit derives
the set from the slot number of its own timer, so no message carries it.

.. list-table:: Slot schedule of one matching
   :header-rows: 1

   * - slot
     - cycle
     - event
   * - s-1
     - 7
     - The IM registers the slot sample of eligible VOQs.
   * - s
     - 0 to 7
     - Phase 1 on pointer set ``s mod 2``. Iteration ``t`` (0 to 3) grants in
       cycle ``2t`` and accepts in cycle ``2t+1``. Iterations past the
       configured count do nothing.
   * - s
     - 7
     - The last accept decides the matches. The IM applies them to its
       counters (after the phase-2 outcome of matching ``s-1``) and registers
       one request per link.
   * - s+1
     - 0
     - Requests are valid on every link LI(i,r) (``RequestCycle``).
   * - s+1
     - 1 to 3
     - CM(r) grants each output LC(r,j) by round robin from P_C(r,j) of set
       ``s mod 2`` and, in CRRD-OG, assigns open grants.
   * - s+1
     - 4
     - Grants are valid on every link (``GrantCycle``).
   * - s+1
     - 5 and 6
     - The IM checks grant parity, resolves open grants and forms accepts,
       dispatch commands and dispatch notices.
   * - s+1
     - 7
     - Accepts are valid on every link (``AcceptCycle``). At the end of the
       cycle the IM applies the phase-2 outcome, then the phase-1 matches of
       matching ``s+1``, and moves P_L and P_V (or P_ML, P_SL and P_V) of set
       ``s mod 2`` for every regular grant. CM(r) moves P_C(r,j) of the same
       set and registers the crossbar configuration of data slot ``s+2``.
   * - s+2
     - 0
     - Dispatch notices are valid from every IM to every OM. The VOQ manager
       counts the dispatched cells as read.
   * - s+2
     - 1
     - Every OM holds the notices in its input register, and its link
       receivers store their claims (``NoticeReceiveCycle``).
   * - s+2
     - r
     - Reader ``r`` of each IM reads beat 0 of its cell.

The slot sample at the end of cycle 7 already includes the counter updates
made at that edge. A VOQ that matched in phase 1 of slot ``s`` and holds only
one uncommitted cell is therefore not eligible in slot ``s+1``. The matcher
makes this possible in time, because a VOQ that receives a grant in the last
iteration always accepts one, so the set of matched VOQs is known from
registers during cycle 7.

Cell path timing
----------------

.. list-table:: Beat 0 of a cell dispatched on link r in data slot s (cycle a = 8s + r)
   :header-rows: 1

   * - cycle
     - stage
   * - a
     - IM bank read of beat 0 (reader phase ``r``)
   * - a+1
     - bank output, SECDED correction
   * - a+2
     - corrected beat in the buffer read register (``BufReadLatency``)
   * - a+3
     - IM link register drives LI(i,r) (``ImToLinkLatency``)
   * - a+4
     - CM crossbar output register drives LC(r,j) (``ImToCmOutLatency``)
   * - a+5
     - OM link register, and the OM bank write of beat 0 in the same cycle
       (``ImToOmLatency``, writer phase ``(r + 5) mod 8``)
   * - e >= a+6
     - egress reader of OP(j,h) (phase ``h``) reads beat 0
   * - e+2
     - corrected beat in the OM buffer read register
   * - e+3
     - beat 0 on ``m_axis_tdata``

CM(r) switches its crossbar for data slot ``s`` so that the configuration is in
force for the output register captures of absolute cycles ``8s+r+3`` to
``8s+r+10``. The central arbiter presents the configuration of data slot ``s``
during slot ``s``, and the crossbar holds it until its own switch point, since
for large ``r`` the cells of slot ``s`` cross into slot ``s+1``.

The notice buses cross the die from every IM to every OM, so each OM
registers them at its input before any logic, as each IM does with the credit
buses. The IM drives the notices of data slot ``s`` in cycle 0 of slot ``s``,
and the link receivers take them from the OM input register in cycle 1 and
store their claims at the end of that cycle.

.. list-table:: Claims of data slot s at the receiver of link r
   :header-rows: 1

   * - cycle
     - event
   * - 8s
     - notices on the buses from every IM
   * - 8s+1
     - notices in the OM input register, parity and double-claim checks,
       ``EvNoticeParity``
   * - 8s+r+5
     - beat 0 in the OM link register, compared with the stored claims
   * - 8s+17
     - the claims of slot ``s+2`` overwrite those of slot ``s``

The earliest beat-0 cycle (``r = 0``, cycle 5 of slot ``s``) comes three
cycles after the claims are stored. Receivers with ``r >= 5`` see their
cell in cycles 2 to 4 of slot ``s+1``, after the claims of slot ``s+1`` are
stored, so each receiver keeps the claims of two slots, indexed by bit 0 of
the slot number. The last beat-0 cycle of slot ``s`` (``r = 7``, cycle 4 of
slot ``s+1``) is still ahead of the overwrite. The lost pulses of that cell
can run past the overwrite, so the receiver latches the lost claims and
their ports in the beat-0 cycle and sends the pulses from that latch.

The register delays the claims only. Cells, lost cells and unexpected cells
are still detected in the beat-0 cycle, and every later step counts from that
cycle, so the zero-load latency, the credit loop and the resynchronization
timing of the fault description do not change with it.

Unit boundaries
---------------

Units meet through the interfaces below. Each interface has modports for its
two sides and, where a testbench watches it, a monitor modport.

.. list-table::
   :header-rows: 1

   * - interface
     - between
     - content and timing
   * - ``akm_link_if``
     - IM link register, crossbar, link receiver
     - One beat per cycle: 256 data bits and the sideband (valid, first,
       source IM, poison, even parity over the sideband fields).
   * - ``akm_sched_if``
     - VOQ manager of IM(i), central arbiter of CM(r), one per link LI(i,r)
     - ``request`` (valid, OM index) valid in cycle ``RequestCycle``,
       ``grant`` (valid, open, OM index) in ``GrantCycle``, ``accept``
       (valid, open, OM index) in ``AcceptCycle``. Each carries even parity
       and is zero outside its cycle.
   * - ``akm_notice_if``
     - VOQ manager of IM(i), input register of OM(j), every link receiver
       of OM(j)
     - Per link ``r``: valid and destination port ``h``, with one even parity
       bit over all fields. Valid in cycle 0 of the data slot only at the
       OM input, and in cycle 1 after the OM input register.
   * - ``akm_credit_if``
     - credit return of OM(j), every IM, one per egress port
     - A credit or resync-reply message (reply flag, source IM, epoch, count,
       even parity). A credit message carries a count of 1 to 8 cells.
   * - ``akm_buf_wr_if``
     - ingress port or link receiver, cell buffer
     - Beats at the writer's phase: ``first`` with beat 0, ``queue`` with
       beat 0, ``bad`` with any beat, ``tag`` with beat 0. In the IM,
       ``reserve`` admits a cell and is allowed only in a cycle with
       ``reserve_ready``.
   * - ``akm_buf_rd_if``
     - VOQ manager or egress port, cell buffer, IM link register
     - ``request`` and ``queue`` at the reader's beat-0 cycle, ``grant`` in the
       same cycle. Beats follow ``BufReadLatency`` cycles later with ``first``,
       ``last``, ``bad`` and, with ``first``, the cell's ``tag``.
   * - ``akm_buf_status_if``
     - cell buffer, VOQ manager
     - Free rows of the fuller lane, less reservations.
   * - ``akm_admit_if``
     - ingress port, VOQ manager
     - ``valid`` and ``voq`` in the cycle a cell is admitted. ``blocked`` per
       VOQ, from registered state, for the admission check.
   * - ``akm_match_if``
     - VOQ manager, dispatch matcher
     - ``eligible`` (the slot sample), ``link_enable``, iterations,
       ``match_valid`` and ``match_voq`` per link during cycle 7,
       ``voq_matched`` during cycle 7 from registers, and ``grant_ok`` with
       ``grant_voq`` per link in cycle 7 for the pointer update.
   * - ``akm_xbar_cfg_if``
     - central arbiter, crossbar
     - Per output ``j``: valid and the selected IM, for the data slot.
   * - ``akm_credit_event_if``
     - link receiver or egress port, credit return
     - A freed or lost cell: valid, egress port ``h`` and source IM.
   * - ``akm_event_if``
     - every unit, fault manager
     - One event per cycle (valid, code, location and detail), the number of
       lost events, the masking charges and the resync requests.
   * - ``akm_ctrl_if``
     - register block and fault manager, every unit
     - Scheduler enable, iterations, VOQ limit and CM mask changes.
   * - ``akm_reg_if``
     - register block, every unit with counters or pointers
     - Indirect access. The addressed unit answers exactly two cycles after
       ``req_valid``, and every other unit drives zero.

Rotating shared cell buffer
---------------------------

``akm_cell_buffer`` serves up to 8 writers and 8 readers every cycle from 16
single-port banks. Bank ``2b + lane`` holds beat ``b`` of the cells of that
lane, and a cell is one row of one lane, so its identifier is ``{lane, row}``.
At any slot cycle there is at most one writer and one reader per beat index,
so a bank pair sees at most one write and one read, and they go to different
lanes. A writer whose paired reader (the reader of the same phase) is reading
takes the other lane. Otherwise it takes the lane with more free rows.

In the IM an admitted cell holds one reserved row in each lane until its write
starts, and the write releases the unused one, so the forced lane always has
room. In the OM the writer is a CM link and cannot wait. When the lane that
the writer would be forced into is full, the paired egress reader does not
read in that cell time, and the writer takes the lane with room. The OM holds
exactly its credit reservation, so that lane exists.

Each bank word holds 256 data bits as four (72,64) Hsiao SECDED code words.
The read path corrects single-bit errors and counts them. An uncorrectable
word marks the beat, and so the cell, bad, and the read continues so that the
cell is freed.

The list state needs a read and a write every cycle, so each array is a 1R1W
register file (``akm_regfile``), kept in flops up to 4,096 bits and built
from register-file macros above that. The next pointers and the per-lane free
FIFOs are such arrays, and the heads, tails, ownership map and per-cell marks
are flops. At most one enqueue (at a writer's beat 0) and one dequeue (at a
reader's beat 0) happen per cycle. A queue can be dequeued in two consecutive
cycles and right after an enqueue into an empty queue, so each queue keeps its
second cell in a register and the next head never waits for a read. A free
FIFO hands out fresh rows from a counter after reset until every row has been
used once, so it needs no reset fill. A cell is freed at its last beat. The
ownership map flags a double allocation or a double free, and a continuous
check compares free, queued and in-transfer cells with the capacity. Each is
an error event.

Capacity is 2,048 cells per IM (1,024 rows per bank, four 256-row macro pairs)
and ``8*K*N`` per OM. The IM capacity is the ``ImCapacity`` parameter of
``akm_fabric``, so a reduced build can set its own. The macro pair of a cell
is known from its row at the reader's beat 0, and its one-hot select is
registered at the read edge together with the macro address, so the deeper
banks add no stage to the read.

Input module
------------

``akm_input_module`` holds ``N`` ingress ports, the VOQ manager, the dispatch
matcher, the cell buffer and the ``M`` link registers.

The ingress port collects a whole cell in two-cell staging, checks framing
(``tlast`` exactly on the eighth beat), header parity, CRC-32 and the
destination range, and discards a failing cell with a count per reason. A
good cell is admitted in the first cycle in which the buffer offers a
reservation, the previous cell of the port has started its write, and the
VOQ is not blocked. A blocked VOQ discards the cell with the limit count.
``tready`` falls only when both staging slots are full. The admitted cell is
written at the port's next beat-0 cycle.

A VOQ is blocked when its occupancy has reached the VOQ limit, or when it holds
at least as many cells as the fuller lane has free unreserved rows. Ports that
admit to one VOQ in the same cycle are checked against the same occupancy, so
the limit can be passed by at most ``N - 1`` cells.

The VOQ manager keeps per VOQ the occupancy, the cells in flight and the
credits, forms the slot sample, registers the requests, handles grants, open
grants and accepts, issues the dispatch commands and notices, and receives
credits.

The dispatch matcher runs phase 1. In CRRD, link arbiter L(i,r) grants one
eligible unmatched VOQ by round robin from P_L(i,r), and VOQ arbiter v accepts
one granting link by round robin from P_V(i,v). In CMSD, ML(i,r) grants one
group with an eligible unmatched VOQ from P_ML(i,r), SL(i,j,r) of that group
grants one VOQ from P_SL(i,j,r), and the VOQ accepts one SL from P_V(i,j,h).
Matched VOQs and links leave later iterations. Pointers move only on a
regular CM grant, to one past the granted element.

Central module
--------------

``akm_central_arbiter`` checks request parity, grants each output LC(r,j) to
one request by round robin from P_C(r,j), and in CRRD-OG gives each output
without a request an open grant, in ascending ``j``, to the first losing
request at or after P_C(r,j) that has no open grant yet. P_C(r,j) moves to one
past the granted IM on a regular grant only. ``akm_crossbar`` is a registered
``K x K`` multiplexer of 256 bits plus sideband, switched at its own phase.

Output module
-------------

``akm_output_module`` registers the dispatch notices of every IM at its
input, and every link receiver reads that register. ``akm_link_receiver``
registers its CM link, matches the cell against the dispatch notice, checks
the sideband, enqueues the cell on its destination port's queue at beat 0,
writes it while its CRC-32 runs, and marks it bad on a CRC failure, a
poisoned beat or a sideband mismatch. ``akm_egress_port`` reads
its queue cut-through into a 16-beat FIFO and drives ``m_axis``. A cell known
to be bad before its first beat leaves is read and discarded, and one already
leaving ends with ``tuser``. ``akm_credit_return`` collects freed and lost
cells per egress port and source IM and sends credit messages with parity.
