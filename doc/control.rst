Control
=======

The control units are the register block ``akm_csr``, which decodes the APB
port and drives the control broadcast, and the fault manager
``akm_fault_manager``, which counts and logs the error events of all modules.
``akm_event_merge`` joins event sources into one lane in every module and in
the fault manager. The registers seen by software are described in the
register reference. This section covers the internals.

Register block
--------------

.. list-table:: Ports of ``akm_csr``
   :header-rows: 1

   * - port
     - content
   * - APB4 (``psel`` to ``pslverr``)
     - Register port, 16-bit byte address, 32-bit data.
   * - ``indirect``
     - ``akm_reg_if.master``, requests to the units.
   * - ``control``
     - ``akm_ctrl_if.master``, the control broadcast.
   * - ``event_logged``
     - From the fault manager, one pulse per event.
   * - ``irq``
     - Registered level interrupt.
   * - ``software_mask``, ``link_threshold``, ``auto_mask_limit``
     - To the fault manager, straight from CM_MASK, LINK_THRESHOLD and
       AUTO_MASK_LIMIT.
   * - ``auto_mask_clear``
     - To the fault manager, registered, the bits written to CM_MASK_AUTO for
       one cycle.
   * - ``resync_request``, ``resync_request_scope``, ``resync_request_index``
     - To the fault manager, registered, one pulse per RESYNC_CTRL write.
   * - ``auto_mask``, ``effective_mask``
     - From the fault manager, read as CM_MASK_AUTO and CM_MASK_EFFECTIVE.
   * - ``mask_update`` to ``resync_index``
     - From the fault manager, registered, passed into ``control.ctrl``
       without a further stage.
   * - ``cm_masked``, ``threshold_crossed``, ``log_overflowed``
     - From the fault manager, pulses that set IRQ_STATUS bits 1 to 3.

A small sequencer serves one transfer at a time. In the idle state it looks at
``psel``. For a plain register it registers the read data and the error flag
and moves to the done state, in which ``pready`` is high. Since this happens
in the setup cycle, a plain access completes in its first access cycle. For
IND_DATA it sends one request on ``indirect`` and waits, counting cycles,
until ``rsp_valid`` arrives or 8 cycles have passed, then moves to the done
state with the answer or with an error. Writes to plain registers take effect
at the end of the done cycle. ``pready`` comes from the state register, which
reset holds in the idle state, so no transfer completes during reset.

``control.ctrl`` carries the scheduler enable, the iteration count and the VOQ
limit. The enable and the iteration count are copied from CTRL at the end of
each slot (including a write in that same cycle), so every unit sees them
change only at a slot boundary. The VOQ limit and the watchdog threshold are
driven directly from their registers, and the resync timeout from its
register raised to 8 when it is lower. Each IM registers these three
thresholds once before it uses them, so the wire from the register block to
the IMs has a whole cycle, and a new value acts one cycle after the register
takes it. The mask and resync fields come from the fault manager's output
registers.

STATUS.DRAINED counts slot boundaries with the broadcast enable at 0 and is
set after two, while the enable stays 0. The central arbiter and the dispatch
matcher apply the same rule to their own pointer writes from the same
broadcast, so the units and STATUS agree cycle by cycle. The enable,
iterations, mask and resync fields must therefore reach every unit without
added register stages.

IRQ_STATUS.EVENT is set by ``event_logged`` and bits 1 to 3 by their
pulses. A set and a clearing write in the same cycle leave the bit set.

Event merge
-----------

.. list-table:: Ports of ``akm_event_merge``
   :header-rows: 1

   * - port
     - content
   * - ``sources[Sources]``
     - ``akm_event_if.sink``, one event per source and cycle, with the
       source's lost events (``dropped``) and masking charges (``charge``) of
       the cycle.
   * - ``merged``
     - ``akm_event_if.source``, registered, one event per cycle, and the sums
       of ``dropped`` and ``charge``.

Every source has a queue of ``Depth`` events (1 in the modules, 2 in the
fault manager). An arriving event joins its queue, and a round robin over the
sources with a queued event sends the head of one per cycle, starting after
the last source served. An event that arrives while its queue is full and
not emptied in that cycle is lost. An event leaves two cycles after it
arrives when nothing competes, and the head of a queue at most ``Sources``
cycles after it reached the head. The output payload is zero when ``valid``
is low.

``merged.dropped`` is registered from the sum of the sources' ``dropped`` and
the number of events the merge lost in the cycle, so every lost event is
counted once. ``merged.charge`` is registered from the sums of the sources'
charges per CM. The link charge of a CM comes from at most one source (its
link receiver), whose kind is passed on, so ``link_kind`` is the or of the
sources' kinds. Both reach the next stage exactly one cycle later, whatever
happens to the events.

Fault manager
-------------

.. list-table:: Ports of ``akm_fault_manager``
   :header-rows: 1

   * - port
     - content
   * - ``events[Sources]``
     - One event lane per module, each from the module's event merge.
   * - ``regs``
     - ``akm_reg_if.slave``, indirect spaces 8 and 9.
   * - ``event_logged``
     - Pulses once for every cycle in which events reach the log, stored or
       not.
   * - ``log_overflowed``
     - Pulses once for every cycle in which an event was lost before the log
       or at the log.
   * - mask, threshold and resync ports
     - To and from the register block, as listed there.

The lanes are the IMs (0 to ``K-1``), the CMs (``K`` to ``K+M-1``) and the
OMs (``K+M`` to ``2K+M-1``), in the order in which the top level connects
them. Port resync requests are taken from the IM lanes and OM resync
requests from the OM lanes, each beside the lane's events. The masking
charges are taken from every lane.
``akm_fault_masking`` holds the masking counts, the link error counts, the
crossings and the mask broadcast.

The class counters look at all lanes directly, before the manager's merges,
so several events of one class in one cycle all count. The number of matching
lanes per class is registered and added to the 32-bit counter in the next
cycle. The event overflow class adds the lost events that both merges report
(their own and those of every lane), registered in the same way. The lost
count of every lane is registered at the manager's input before it enters a
merge, because it comes across the die from its module, so the events that a
module's merge loses reach the overflow class one cycle after those that the
manager's merges lose in the same cycle.

Two merges of queue depth 2 take the lanes: one the IMs and the first
``K/2`` OMs, the other the CMs, the remaining OMs and the manager's own
threshold events. The error log is a ring of 64 entries in flops. In each
cycle the first merge's event is written at the first index plus the count
and the second merge's event after it, each while the count is below 64.
An event that finds the log full increments LOG_OVERFLOW. LOG_POP moves the
first index and lowers the count. A read of entry ``e`` selects the ring
entry at the first index plus ``e``.

The slot stamp is carried in the event from the unit that detected it.
Without contention an event is written to the log two cycles after it
reaches the manager, and the module's own merge adds two cycles before that.

Link error counts
~~~~~~~~~~~~~~~~~

The link charges of each OM lane are registered per CM with their kind. In
the next cycle the counter of LC(r,j) of that kind adds the charge through one
adder per link, because a link receiver raises one kind per cycle. The
counters are 32 bits and wrap.

Masking
~~~~~~~

The charges of each CM are added over all lanes in the cycle they arrive,
registered, and added to its 16-bit saturating masking count in the next
cycle, which is the cycle ``c + 4`` of the fault description. A count at or
above a non-zero LINK_THRESHOLD crosses in that cycle unless the CM has
crossed already. Crossings wait in a pending set, and one is decided per
cycle, lowest CM first, against the automatic masks of the previous
decisions. Its event and interrupt pulse are registered. The effective mask
is the software mask or the automatic mask, limited to the ``M`` CMs of the
build. A register holds the last broadcast value, which drives
``mask_value``. When the effective mask differs from it, ``mask_update`` is
raised in the next cycle with the new value, unless a broadcast was raised
earlier in the slot of that next cycle. A change seen in the last cycle of a
slot is therefore always broadcast in cycle 0 of the next slot, and that
broadcast counts as the slot's one. A CM whose effective bit falls has its
masking count, crossing, pending crossing and link error counts cleared in
that cycle, and the charges registered in that cycle are not added.

Resync requests
~~~~~~~~~~~~~~~

Requests from the lanes and from RESYNC_CTRL set bits in three pending sets:
one bit per fabric port, one per OM and one for the whole fabric. A 3-bit
counter per fabric port holds the port busy for 7 slots after a broadcast
that covers it (Faults and recovery, Credit resynchronization). The counter
counts down at the end of cycle 6 of each slot, because a send is broadcast
in the next cycle and so counts in that cycle's slot. It is loaded at the
end of the cycle of the send with 7, or with 6 for a send in cycle 6, whose
edge is also a count-down edge. A port covered by a broadcast in slot ``b``
is therefore free again from cycle 7 of slot ``b+6``, 48 to 55 cycles after
the broadcast, and the next broadcast that covers it comes at most 56
cycles after the cycle in which its request became pending. A request is ready when its ports are free and no wider request that
covers it is pending. Two round-robin arbiters, one over the OMs and one
over the fabric ports, each pick the first ready request at or after their
pointer. Each cycle the whole fabric, else the OM pick, else the port pick
is registered onto ``resync_update``, ``resync_scope`` and
``resync_index``, and every pending bit that it covers is cleared. The
pointer of the scope sent moves to the index after it. Bits set in the
same cycle, and requests that are not ready, stay pending, so no request
is lost. The index of a port
request is the egress fabric port ``p = j*N + h`` and that of an OM request
is ``j``. A lane request is registered at the input of the fault manager,
because the lanes cross the die, and sets its pending bit in the cycle after
that.

Indirect answers follow the common rule: the request is registered, the
counter, log word or log state is read in the next cycle, and the answer is
registered in the cycle after. Addresses in spaces 8 and 9 outside the map,
and every write except to LOG_POP, are answered with ``rsp_error``.
