Interface specification
=======================

Ankaa-MSM switches fixed 256-byte cells between ``P = N*K`` ingress and
``P`` egress ports. Every port moves at most one cell per slot of 8 cycles.
This document specifies what is seen at the ports and registers, with the
timing that a testbench needs to predict the block cycle by cycle. The
structure behind it is described in the architecture document.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - meaning
   * - ``N``
     - 2 to 8
     - Ports per IM and per OM.
   * - ``M``
     - 2 to 8
     - Central modules.
   * - ``K``
     - 2 to 8
     - Input modules, and output modules.
   * - ``Scheme``
     - 0, 1, 2
     - Matching scheme: 0 CRRD, 1 CMSD, 2 CRRD-OG.

The shipped builds are ``N = M = K = 8`` with each of the three schemes
(file lists ``rtl/builds/akm_crrd.f``, ``akm_cmsd.f`` and ``akm_crrd_og.f``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Reset, active low. Asserted asynchronously, released 4 cycles after
       it rises.
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tlast``
     - in, out, in
     - ``P``
     - AXI4-Stream ingress handshake per port IP(i,h), index ``p = i*N + h``.
   * - ``s_axis_tdata``
     - in
     - ``P x 256``
     - Ingress data, one beat per transfer.
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - out, in, out
     - ``P``
     - AXI4-Stream egress handshake per port OP(j,h), index ``p = j*N + h``.
   * - ``m_axis_tuser``
     - out
     - ``P``
     - With ``tlast``: the cell is bad and must be discarded.
   * - ``m_axis_tdata``
     - out
     - ``P x 256``
     - Egress data.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 requester signals.
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     -
     - APB4 completer signals.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits.

Cell format
-----------

A cell is 8 beats of 32 bytes. Byte ``b`` is carried in beat ``b/32`` at
``tdata[8*(b mod 32) +: 8]``. The fabric never changes a cell.

.. list-table::
   :header-rows: 1

   * - bytes
     - content
   * - 0
     - Destination: OM ``j`` in bits 5:3 and port ``h`` in bits 2:0 (egress
       port ``j*N + h``). Bits 7:6 must be zero.
   * - 1
     - Reserved, carried unchanged.
   * - 2, 3
     - VOQ sequence number, 16 bits, byte 2 least significant. Carried
       unchanged and not checked.
   * - 4
     - Flags, carried unchanged.
   * - 5 to 15
     - Reserved, carried unchanged. Bit 7 of byte 15 makes the 128 header bits
       of bytes 0 to 15 even parity.
   * - 16 to 251
     - Payload.
   * - 252 to 255
     - CRC-32 of bytes 0 to 251, least significant byte first. The CRC is the
       IEEE 802.3 CRC-32 in its reflected form with initial value and final
       XOR of ``0xFFFFFFFF`` (Python's ``zlib.crc32``).

Ingress
-------

A cell starts with the first beat accepted after the previous cell ended. It
ends with the beat that carries ``tlast`` or with its eighth beat, whichever
comes first. ``tvalid`` may drop between beats. The port discards a cell, and
counts it by reason, when:

* ``tlast`` is not on the eighth beat (framing). A cell ended early by
  ``tlast`` is discarded. A cell of eight beats without ``tlast`` is
  discarded, and so are the beats that follow it up to and including the next
  ``tlast``, so that the port finds the start of the next cell.
* the header parity is odd (header parity).
* the CRC-32 does not match (CRC).
* the destination is outside the fabric, ``j >= K`` or ``h >= N`` or byte 0
  bits 7:6 set (destination).
* the destination VOQ is blocked when the cell is to be admitted (VOQ limit).

The checks are made in this order and a discarded cell is counted once, for
the first reason that applies.

``s_axis_tready`` is low only while both cells of the port's staging are
occupied, and during reset. A good cell is admitted when the buffer of its IM
has an unreserved free row in each lane and the previous cell of the same
port has started its write into the buffer. Until then it waits in staging,
counted nowhere. A VOQ is blocked when its occupancy has reached
``VOQ_LIMIT``, or when it holds at least as many cells as the fuller lane of
the buffer has free unreserved rows. Cells that reach admission for one VOQ
in the same cycle are checked against the same occupancy, so the VOQ limit
can be exceeded by up to ``N - 1`` cells.

Scheduling and timing
---------------------

Time is divided into slots of 8 cycles. The first cycle after reset is cycle 0
of slot 0. A cell becomes eligible for the phase 1 whose first cycle is at
least 2 cycles after its last ingress beat is accepted, provided that it is
admitted in the cycle after that beat.

Matching ``s`` runs phase 1 in slot ``s`` and phase 2 in slot ``s+1``, and its
cells leave their IMs in data slot ``s+2``. Link LI(i,r) reads its cell from
the buffer starting in cycle ``r`` of the data slot. The matching rules follow
"Ocena wybranych algorytmów planowania przepływu pakietów w trzysekcyjnym
polu Closa" (Kleban and Wieczorek, PWT 2005), section 3, with these
project decisions:

* Phase 1 uses the slot sample of eligible VOQs taken at the end of the
  previous slot, and runs 1 to 4 iterations as set in ``CTRL``.
* A VOQ is eligible when its occupancy minus its cells in flight is positive,
  it holds a credit, and the scheduler is enabled.
* At the end of cycle 7 of the phase-2 slot, each IM first applies the
  phase-2 outcome of matching ``s`` (a lost request returns its credit and
  in-flight count), then the phase-1 matches of matching ``s+1`` (each takes a
  credit and adds one in flight), then takes the slot sample. Pointers move
  for the regular grants of matching ``s`` at the same edge.
* Every arbiter keeps two pointer sets. Matching ``s`` reads and moves set
  ``s mod 2`` only, where ``s`` is the slot of its phase 1, so its grants are
  in its set before matching ``s+2``, the next one to read that set. Both
  sets are 0 after reset. Software cannot choose the parity of the first
  matching after the scheduler is enabled, so pointers that must take effect
  at once are written to both sets.
* In CRRD-OG the open grants of a slot take priority over the phase 1 that
  runs in the same slot. Open grants count the uncommitted cells and credits
  of the slot sample, plus one of each for a request of the same VOQ lost in
  that phase 2, and never a cell admitted after the sample. An open grant is
  taken only by a VOQ with a cell and a credit so counted, and a phase-1
  match of a VOQ that took an open grant is dropped, with no request sent,
  when either count was 1.
* A VOQ moves at most one cell per data slot.

Each pair of IM ``i`` and egress port ``p`` owns 8 cells of the OM. A credit
is taken by a phase-1 match and returned when the cell leaves the OM buffer
(its last beat is read) or is found lost. A credit message on the credit bus
of port ``p`` in cycle ``t`` is added to the IM's count at the end of cycle
``t+2`` and is usable in the slot sample taken at that edge or later. The
extra cycle is a register at the IM input, which takes the bus across the die
before any logic.

Egress
------

Egress is cut-through. The egress reader of OP(j,h) starts a cell in cycles
with slot cycle ``h`` when its 16-beat FIFO has room for the whole cell, and
the first beat reaches ``m_axis_tdata`` 3 cycles later. ``m_axis_tready`` may
stall a port for any time. A stalled port holds its cells in the OM and, once
its credits run out, in the IMs. Other ports are not affected until the IM
buffers fill.

A cell that the OM finds bad (CRC failure, poisoned beat or sideband mismatch
on its CM link, or an uncorrectable SRAM word) is discarded without leaving
when this is known before its first beat is sent. Otherwise it leaves with
``m_axis_tuser`` set together with ``tlast``. Every bad cell is counted.

Zero-load latency, from the cycle in which the first ingress beat is accepted
to the cycle in which the first egress beat is valid, is at most 56 cycles
with gap-free ingress and ``m_axis_tready`` high.

Outcomes where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - Enqueue and dequeue of one buffer queue in one cycle
     - Both take effect. A dequeue of an empty queue in the cycle of its
       first enqueue does not see the new cell. A dequeue in the next cycle
       does.
   * - Two ports admit cells to one VOQ in one cycle
     - Both are admitted and counted, against the occupancy at the start of
       the cycle. They enter the VOQ in the order in which their buffer writes
       start, which follows the ports' phases.
   * - Cells of one ingress port for one egress port
     - They leave in the order in which they arrived. No order is kept
       between cells of different ingress ports.
   * - Several open grants reach one IM in one slot
     - They are resolved in ascending CM index, each taking a different VOQ.
   * - A credit message for a VOQ during its resynchronization
     - Ignored while the VOQ is frozen, and after the unfreeze unless it
       carries the port's current epoch. The reply of the current epoch sets
       the credits, as the faults document describes.
   * - A pointer write through the registers while the scheduler runs
     - Refused with ``PSLVERR``, and the pointer is unchanged. A pointer write
       is accepted only after the scheduler has been disabled across two slot
       boundaries (``STATUS.drained``).
   * - Two bus accesses to one register
     - APB serializes them. An indirect access keeps ``pready`` low until the
       unit answers.

Registers
---------

The register block is an APB4 completer on ``clk``. Plain registers answer
with zero wait states, and reads and writes of ``IND_DATA`` add wait states
until the addressed unit answers. ``pstrb`` and ``pprot`` are ignored, so
every write is a whole-word write, and an access to an unmapped address
completes with ``PSLVERR``. The register map, every field, the indirect spaces
(counters, error log, link error counts and arbiter pointers) and the outcome
of every kind of access are given in the register reference (Registers),
which is part of this specification. The C header ``sw/akm_regs.h`` gives the
same addresses and fields, and the testbenches take their addresses from it.

Reset
-----

While ``rst_n`` is low and for 4 cycles afterwards, every ``s_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``irq`` is low and no transfer is accepted.
Every unit enters reset as soon as ``rst_n`` falls, and its state is cleared
at the next rising edge of ``clk``. The release passes a synchronizer of 3
stages and then one register stage in each module, so every unit leaves reset
in the same cycle. After reset all queues are empty, every pair holds 8
credits, every pointer is 0, iterations are 4 and the scheduler is enabled. A
reset in the middle of traffic drops every cell inside the block. The block
has a single clock domain and a single reset, so there is no partial reset.
The first cycle in which ``s_axis_tready`` or ``pready`` can be high starts
at the fourth rising edge of ``clk`` after ``rst_n`` rises, and a transfer in
that cycle is accepted.
