Ports, link receivers and credit return
=======================================

Each IM holds one ``akm_ingress_port`` per port IP(i,h). Each OM holds one
``akm_link_receiver`` per CM link LC(r,j), one ``akm_egress_port`` per port
OP(j,h) and one ``akm_credit_return``. Every unit has its own
``akm_slot_timer``, and "slot cycle" below is its count. All units use the
synchronous reset ``rst`` and take no transfer while it is asserted. Control
state is reset. Staging beats, FIFO beats and CRC registers are not reset,
because they are written before they are read.

CRC-32
------

``akm_crc32_pkg`` holds the IEEE 802.3 CRC-32 in its reflected form
(polynomial ``0xEDB88320``, initial value and final XOR ``0xFFFFFFFF``, the
value that Python's ``zlib.crc32`` returns). Byte 0 of a beat is
``data[7:0]`` and is taken first, least significant bit first. The update is
linear, so each next-state bit is the XOR of a fixed set of register and data
bits. The package computes that set once at elaboration by running the
bit-serial register on every unit input, and each function is a row-wise AND
and XOR reduction, which synthesis maps to balanced XOR trees.

.. list-table::
   :header-rows: 1

   * - function or constant
     - use
   * - ``crc32_beat(crc, data)``
     - Register after a full 32-byte beat.
   * - ``crc32_last_beat(crc, data)``
     - Register after the 28 data bytes of the last beat
       (``CrcLastBeatWidth`` = 224 bits).
   * - ``crc32_result(crc)``
     - The value carried in the cell, ``crc ^ 0xFFFFFFFF``.
   * - ``CrcFieldLsb``
     - Bit offset (224) of the CRC field, bytes 252 to 255 of the last beat.

A cell is good when ``crc32_result(crc32_last_beat(r7, beat7[223:0]))``
equals ``beat7[255:224]``, where ``r7`` is the register after beats 0 to 6
starting from ``CrcInit``.

Ingress port
------------

.. list-table::
   :header-rows: 1

   * - port or parameter
     - meaning
   * - ``Modules``, ``Ports``, ``PortIndex``
     - ``K``, ``N`` and ``h``.
   * - ``module_index``
     - Input, the IM index ``i``, constant after reset. The fabric port is
       ``p = i*N + h``.
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``, ``s_axis_tlast``
     - AXI4-Stream slave.
   * - ``buffer_write``
     - ``akm_buf_wr_if.writer`` with ``QueueWidth = VoqWidth`` and
       ``TagWidth = 1``. Phase ``h``.
   * - ``admit``
     - ``akm_admit_if.port`` to the VOQ manager.
   * - ``events``, ``regs``
     - Event source and indirect register slave.

Framing
~~~~~~~

A cell starts with the first beat accepted after the previous cell ended and
ends with the beat that carries ``tlast`` or with its eighth beat, whichever
comes first. ``tvalid`` may drop between beats. A cell ended early by
``tlast`` is a framing error. A cell of eight beats without ``tlast`` is a
framing error too, and the port then accepts and drops every following beat
up to and including the next beat with ``tlast``. Those dropped beats are not
counted as cells and raise no event.

Staging
~~~~~~~

Staging holds two cells of eight beats in flops, and each beat position has
an occupied bit. A beat position is free once its beat has been written to
the buffer, and it can be refilled in the cycle in which its old beat is
written. A new cell goes to the slot that the previous cell did not use when
beat 0 of that slot is free, and otherwise to the same slot. This lets a
cell arrive while the older cell in its slot is still being written, so a
gap-free stream of good cells never sees ``tready`` low when the buffer
admits every cell.

``s_axis_tready`` is low during reset and when the beat position that the
next beat would take is still occupied, that is, when both slots hold
unwritten beats at that position. It does not depend on ``s_axis_tvalid``.
While the port drops beats after a missing ``tlast``, ``tready`` is high.

Checks
~~~~~~

The CRC runs over beats 0 to 6 as they arrive. The last beat's CRC is
computed from the input in the cycle ``c`` in which that beat is accepted, and
the comparison and all other checks are decided in cycle ``c+1``. A cell is
discarded for the first of these reasons that applies, and counted once:

#. framing,
#. header parity (the XOR of the 128 bits of bytes 0 to 15 is 1),
#. CRC,
#. destination (byte 0 bits 7:6 not zero, ``j >= K`` or ``h >= N``).

A discarded cell frees its beat positions at the end of cycle ``c+1``.

Admission and write
~~~~~~~~~~~~~~~~~~~

Good cells are admitted in arrival order. An admission is attempted for the
oldest good cell in every cycle in which ``buffer_write.reserve_ready`` is 1
and no admitted cell of the port is waiting for its write, or the waiting
cell writes its beat 0 in that cycle. In that cycle:

* if ``admit.blocked[v]`` is 1 for the cell's VOQ ``v = h_dest*K + j_dest``,
  the cell is discarded with the VOQ-limit count,
* otherwise ``admit.valid``, ``admit.voq = v`` and ``buffer_write.reserve``
  are 1, and the cell is admitted.

A cell waits in staging, counted nowhere, while no attempt is possible. A
good cell whose last beat is accepted in cycle ``c`` is admitted in cycle
``c+1`` when ``reserve_ready`` is 1 and its VOQ is not blocked in ``c+1``,
because at line rate the previous cell has started its write by then. A port
never holds two admitted cells that have not started their write.

The admitted cell is written in the first cycle after the admission cycle
whose slot cycle is ``h`` and the 7 cycles after it, one beat per cycle, with
``first`` and ``queue = v`` on beat 0. ``bad`` and ``tag`` are always 0. The
write therefore starts 1 to 8 cycles after admission.

Counters
~~~~~~~~

Indirect space 1 (``IndIngress``), address bits 11:6 the fabric port ``p``,
bits 5:0 the item. Counters are 32 bits, wrap, and reset to zero.

.. list-table::
   :header-rows: 1

   * - item
     - counts
   * - 0
     - Admitted cells.
   * - 1
     - Framing drops.
   * - 2
     - Header parity drops.
   * - 3
     - CRC drops.
   * - 4
     - Destination drops.
   * - 5
     - VOQ-limit drops.

The addressed port answers with ``rsp_valid`` exactly two cycles after
``req_valid``. A write, or a read of item 6 or above, answers with
``rsp_error = 1`` and data 0. Every other port drives zeros.

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - location
     - detail
   * - ``EvIngressFraming``, ``EvIngressParity``, ``EvIngressCrc``,
       ``EvIngressDest``
     - ``p``
     - Header bytes 0 (bits 7:0) and 1 (bits 15:8).
   * - ``EvIngressLimit``
     - ``p``
     - The VOQ ``v``.

A check failure and a limit drop can happen in the same cycle. Events enter
a two-entry queue, the check failure first, and leave one per cycle starting
in the cycle after the discard. An event that finds the queue full is not
raised. This needs a discard in nearly every cycle, for example a stream of
one-beat cells. The counters count every discard.

Egress port
-----------

.. list-table::
   :header-rows: 1

   * - port or parameter
     - meaning
   * - ``Modules``, ``Ports``, ``PortIndex``
     - ``K``, ``N`` and ``h``.
   * - ``module_index``
     - Input, the OM index ``j``, constant after reset. The fabric port is
       ``p = j*N + h``.
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``,
       ``m_axis_tlast``, ``m_axis_tuser``
     - AXI4-Stream master.
   * - ``buffer_read``
     - ``akm_buf_rd_if.reader``, ``QueueWidth = $clog2(N)`` (at least 1),
       ``TagWidth = ModuleWidth``. Queue ``h``, phase ``h``.
   * - ``freed``
     - ``akm_credit_event_if.producer`` to the credit return.
   * - ``events``, ``regs``
     - Event source and indirect register slave.

The port has a 16-beat FIFO and an output register that drives ``m_axis``.
In every cycle with slot cycle ``h`` it requests its queue when the FIFO
count plus the beats in flight (granted, not yet arrived) plus 8 is at most
16. Both counts are those held at the start of the cycle, so the FIFO count
leaves out the output register, and a beat that arrives in that cycle is
still in flight. A granted read in cycle ``a`` delivers beats in cycles
``a+2`` to ``a+9``. A beat that arrives while the FIFO is empty and the
output register is empty or being taken goes straight into the output
register, so beat 0 of a cell is on ``m_axis_tdata`` in cycle ``a+3``.
Egress is cut-through.
``m_axis_tvalid`` is low during reset, and the output holds its beat until
``m_axis_tready``.

A cell whose ``bad`` is set on its first beat is read and dropped without
leaving. Any other cell leaves in full, and ``m_axis_tuser`` is set with
``tlast`` when ``bad`` was set on any of its beats. ``tuser`` is 0 on other
beats.

Every cell read, sent or dropped, produces one ``freed`` pulse with
``port = h`` and ``source_module`` = the cell's tag (its source IM) in cycle
``a+10``, one cycle after its last beat arrives.

Counters
~~~~~~~~

Indirect space 2 (``IndEgress``), address bits 11:6 the fabric port ``p``,
bits 5:0 the item, with the same answer rules as the ingress port.

.. list-table::
   :header-rows: 1

   * - item
     - counts
   * - 0
     - Cells sent (``tlast`` transfers).
   * - 1
     - Cells sent with ``tuser``.
   * - 2
     - Bad cells dropped before leaving.

Events
~~~~~~

One ``EvEgressBadCell`` per bad cell, in the cycle after its last beat
arrives. Location is ``p``. Detail bits 2:0 are the
source IM and bit 8 is 1 when the cell leaves with ``tuser`` and 0 when it
was dropped.

Link receiver
-------------

.. list-table::
   :header-rows: 1

   * - port or parameter
     - meaning
   * - ``Modules``, ``Ports``, ``Links``
     - ``K``, ``N`` and ``M``.
   * - ``LinkIndex``
     - ``r``.
   * - ``module_index``
     - Input, the OM index ``j``, constant after reset.
   * - ``link``
     - ``akm_link_if.rx`` from the output register of CM(r) for OM(j).
   * - ``notices[K]``
     - ``akm_notice_if.om`` from the OM input register of the notices of
       every IM.
   * - ``buffer_write``
     - ``akm_buf_wr_if.writer``, ``QueueWidth = $clog2(N)`` (at least 1),
       ``TagWidth = ModuleWidth``. Phase ``(r + 5) mod 8``.
   * - ``lost``
     - ``akm_credit_event_if.producer``, cells announced but never received.
   * - ``arrived``
     - ``akm_credit_event_if.producer``, cells written, for the pair
       occupancy.
   * - ``events``
     - Event source.

Timing
~~~~~~

A cell dispatched in data slot ``s`` on LI(i,r) is on ``link`` with beat 0 in
cycle ``8s + r + 4``. The receiver registers the link every cycle and writes
beat ``b`` from that register to the buffer in cycle ``x + b``, where
``x = 8s + r + 5`` is its beat-0 cycle (slot cycle ``(r + 5) mod 8``). The
CRC of beats 0 to 6 runs from the register, and the last beat's CRC is
computed from the register in cycle ``x + 7`` so that the result reaches
``bad`` together with the last beat.

The IM drives the notices of data slot ``s`` in cycle 0 of slot ``s``, and
the OM registers them at its input before any logic, so they are valid on
``notices`` in cycle 1 of slot ``s`` (``NoticeReceiveCycle``). The receiver
stores its claims at the end of that cycle. It keeps the claims of two slots,
indexed by bit 0 of the slot number, because for ``r >= 5`` the beat-0 cycle
of slot ``s`` comes after the claims of slot ``s+1`` are stored.

Notices
~~~~~~~

The notice of IM ``i`` has good parity when the XOR of all its ``valid`` and
``port`` bits and its ``parity`` bit is 0. A notice with bad parity is
ignored by every receiver of the OM. IM ``i`` claims the cell of this link
when its notice has good parity and ``valid[r]`` is 1, and ``port[r]`` is
then the destination port.

Matching
~~~~~~~~

In the beat-0 cycle ``x`` the receiver compares the register with the claims
of slot ``s``. The cell is present when ``valid`` and ``first`` are both 1.

.. list-table::
   :header-rows: 1

   * - claims
     - cell present in cycle ``x``
     - outcome
   * - none
     - no
     - Nothing.
   * - none
     - yes
     - The cell is dropped (not written), ``EvLinkUnexpected``. No credit is
       returned.
   * - one or more
     - no
     - Every claim is a lost cell: ``EvLinkLost`` and one ``lost`` pulse per
       claim.
   * - one or more
     - yes
     - The cell is written with the claim of its sideband source, or with the
       lowest claiming IM when the source made no claim. Its queue is that
       claim's port and its tag that claim's IM. Any other claim is a lost
       cell.

Two or more claims in one slot also raise ``EvNoticeParity`` with detail
bit 8 set. A ``first`` seen in any cycle other than ``x`` and outside a
written cell raises ``EvLinkUnexpected`` with detail bit 8 set. Beats with
``valid`` outside a written cell are dropped without an event.

A written cell is marked bad on the beat where a fault is seen. The buffer
keeps the mark for the life of the cell.

.. list-table::
   :header-rows: 1

   * - fault
     - beats
   * - sideband parity error
     - any beat
   * - source differs from the matched claim
     - any beat
   * - ``valid`` low or ``first`` high
     - beats 1 to 7
   * - ``poison``
     - any beat
   * - CRC mismatch
     - beat 7

In cycle ``x`` the receiver latches the mask of lost claims and the port of
each, and the ``lost`` pulses come from that latch, not from the stored
claims, which the claims of slot ``s+2`` overwrite at the end of cycle
``8s + 17``. They start in cycle ``x+1``, one per cycle in ascending IM
order, with ``port`` and ``source_module`` of the lost claim. ``arrived`` pulses in
cycle ``x+1`` for every written cell, with the queue and tag of beat 0.

The credit of a cell dropped as unexpected (including one whose notice had
bad parity) is not returned. Instead the receiver raises
``EvLinkUnexpected`` and, on ``events.resync_module`` in the next cycle, a
request to resynchronize every port of the OM. The receiver also keeps, with
the claims of each slot, the mask of IMs whose notice had bad parity. An
unexpected cell in cycle ``x`` whose sideband has good parity and names
such an IM is not charged to the CM of the link, because the fault lies on
the notice path. A ``first`` outside cycle ``x`` is always charged.

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - raised in
     - detail
   * - ``EvLinkSideband``
     - Cycle ``x+7``, when any beat had a sideband fault.
     - Bits 2:0 source IM, bits 5:3 port.
   * - ``EvLinkPoison``
     - Cycle ``x+7``, when a beat was poisoned and the sideband was clean.
     - As above.
   * - ``EvLinkCrc``
     - Cycle ``x+7``, when the CRC failed on a clean, unpoisoned cell.
     - As above.
   * - ``EvLinkLost``
     - Cycle ``x``.
     - Bits 7:0 the mask of IMs whose cell was lost.
   * - ``EvLinkUnexpected``
     - The cycle of the beat with ``first``.
     - Bits 2:0 the sideband source, bit 8 set when ``first`` came outside
       cycle ``x``.
   * - ``EvNoticeParity``
     - Cycle 1, when two or more IMs claim this link.
     - Bits 7:0 the mask of claiming IMs, bit 8 set.
   * - ``EvNoticeParity``
     - Cycle 1, receiver ``r = 0`` only, when a notice has bad parity.
     - Bits 7:0 the mask of IMs with bad notice parity, bit 8 clear.

Location is ``{r, j}`` (``r*8 + j``) for all of them. The receiver has five
kinds, each with one pending register: the cell faults (the first three rows, at most
one per cell), ``EvLinkLost``, ``EvLinkUnexpected``, the double claim and
the notice parity error. A bad notice and a double claim in one cycle
are therefore both sent. One event leaves per cycle in the order of the table above, at
the earliest two cycles after the cycle it was raised in.
Each kind can be raised at most once per slot in normal operation, so none
waits more than 4 cycles. A second raise of a kind while its event still
waits, and does not leave in that cycle, is lost and counted.

The charges of the link (the CRC and sideband faults, every lost claim and
every unexpected cell apart from those of a bad notice) are reported on ``events`` in the cycle after the
cycle in which they are raised, independent of the events, as the fault
description sets out. A poisoned cell is not charged.

Credit return
-------------

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``module_index``
     - The OM index ``j``, constant after reset.
   * - ``freed[N]``
     - ``akm_credit_event_if.consumer`` from the egress ports. Bus ``h``
       belongs to port ``h``.
   * - ``lost[M]``
     - ``akm_credit_event_if.consumer`` from the link receivers.
   * - ``arrived[M]``
     - ``akm_credit_event_if.consumer`` from the link receivers.
   * - ``control``
     - ``akm_ctrl_if.unit``, for the resync broadcasts.
   * - ``credit[N]``
     - ``akm_credit_if.om``, the credit bus of egress port ``p = j*N + h``.

``pending_count[h][i]`` (0 to 8) holds the credits of IM ``i`` for port ``h``
not yet sent. Every ``freed`` and ``lost`` pulse adds one at the end of its
cycle, and several can arrive in one cycle. In each cycle every port picks
one IM with ``pending_count > 0`` by round robin from its pointer, which then
moves to one past that IM. The message is registered and is on ``credit[h]``
in the next cycle with ``valid = 1``, ``reply = 0``, ``source = i``,
the port's epoch, ``count = pending_count[h][i]`` and even parity
(``credit_parity``). The sent count is subtracted in the same edge in which
it is registered, and pulses of that cycle stay pending. A pulse in cycle
``t`` can therefore be on the bus in cycle ``t+2`` at the earliest. With no
pending credit the bus is all zeros.

``pair_occupancy[h][i]`` (0 to 8) counts the cells of IM ``i`` for port ``h``
held in this OM. It rises with every ``arrived`` pulse and falls with every
``freed`` pulse, at the end of the pulse's cycle, so a cell written with beat 0
in cycle ``x`` is counted from cycle ``x+2``. Lost cells never enter it. It is kept for the credit
resynchronization snapshot and for the testbench's credit invariant.

Resynchronization
~~~~~~~~~~~~~~~~~

Each port keeps a 2-bit epoch, reset to 0. A resync broadcast on
``control.ctrl`` covers port ``h`` when its scope is every port, when it is
one OM and the index is ``j``, or when it is one port and the index is
``j*N + h``. The broadcasts covering a port in one slot ``t`` are counted,
and the count travels with the slot through five slot registers.

In cycle 5 of slot ``t + 5`` (``S + 3``) the port takes its snapshot. It
advances its epoch by the number of broadcasts of slot ``t``, copies
``pair_occupancy[h][i]`` of every IM as the reply counts, and replaces
``pending_count[h][i]`` of every IM by the pulses of that cycle alone. In the
same cycle it registers the reply of IM 0 instead of a credit, and in the
following ``K - 1`` cycles the replies of IMs 1 to ``K - 1``, each with
``valid = 1``, ``reply = 1``, ``source = i``, the new epoch, the snapshot
count and even parity. The round robin of credits resumes one cycle after the
last reply, because an IM applies a reply in the cycle after it takes it and
would otherwise ignore a credit of its own VOQ right behind the reply. Every
later credit carries the new epoch. The reply of IM ``i`` is
therefore on ``credit[h]`` in cycle ``8(S + 3) + 6 + i``.

The snapshot waits until cycle 5 because of lost credits. The last cells of
the port before the freeze travel in data slot ``S + 1``. On link 7 their
beat-0 cycle is cycle 4 of slot ``S + 2``, and with ``K`` claims the lost
pulses run until cycle 4 of slot ``S + 3``. A lost pulse that came after the
snapshot would return a credit that the reply already covers. Every written
cell is counted in ``pair_occupancy`` from cycle 6 of slot ``S + 2`` at the
latest. A port takes at most one snapshot per slot, and its replies end
before the next one.

Where events meet
-----------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - Fill of a staging beat in the cycle its old beat is written
     - Both take effect. The buffer gets the old beat.
   * - Ingress check failure and limit drop in one cycle
     - Both are counted and both events are queued.
   * - Admission attempt in the cycle the previous cell writes beat 0
     - Allowed. The new cell is written from the next cycle with slot cycle
       ``h``, 8 cycles later.
   * - ``freed`` and ``lost`` for one pair in one cycle
     - Both are added.
   * - A pulse for the pair whose message is sent in that cycle
     - The message carries the count before the pulse, which stays pending.
   * - A pulse in the snapshot cycle
     - It stays pending and is sent with the new epoch after the replies.
   * - Several resync broadcasts covering one port in one slot
     - One snapshot, and the epoch advances by their number.
   * - A lost claim and a new slot's claims in the same receiver
     - Lost pulses of a slot end in the next beat-0 cycle at the latest,
       because there are at most ``K <= 8`` claims per slot. In that cycle
       only the last old claim is left in the latch, and it leaves as the
       lost claims of the new slot are latched.
