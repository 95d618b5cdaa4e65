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
change only at a slot boundary. The VOQ limit is driven directly from its
register. The CM mask fields are held at zero until masking is built.

STATUS.DRAINED counts slot boundaries with the broadcast enable at 0 and is
set after two, while the enable stays 0. The central arbiter and the dispatch
matcher apply the same rule to their own pointer writes from the same
broadcast, so the units and STATUS agree cycle by cycle. The control
broadcast must therefore reach every unit without added register stages.

IRQ_STATUS.EVENT is set by ``event_logged``. A set and a clearing write in
the same cycle leave the bit set.

Event merge
-----------

.. list-table:: Ports of ``akm_event_merge``
   :header-rows: 1

   * - port
     - content
   * - ``sources[Sources]``
     - ``akm_event_if.sink``, one event per source and cycle.
   * - ``merged``
     - ``akm_event_if.source``, registered, one event per cycle.
   * - ``overflow``
     - Registered pulse, one cycle after an event was lost.

Every source has one holding register. An arriving event fills it, and a round
robin over the full holding registers sends one event per cycle, starting after
the last source served. An event that arrives while its holding register is
full and not emptied in that cycle is lost, and ``overflow`` pulses once for
the cycle, however many sources lost an event in it. An event leaves two cycles
after it arrives when nothing competes, and at most ``Sources + 1`` cycles
after it arrives in any case. The output payload is zero when ``valid`` is
low.

Fault manager
-------------

.. list-table:: Ports of ``akm_fault_manager``
   :header-rows: 1

   * - port
     - content
   * - ``events[Sources]``
     - One merged event lane per module.
   * - ``overflow[Sources]``
     - The overflow pulse of each module's event merge.
   * - ``regs``
     - ``akm_reg_if.slave``, indirect space 9.
   * - ``event_logged``
     - Pulses once for every event taken into the log stage, stored or not.

The class counters look at all lanes directly, before the manager's own merge,
so several events of one class in one cycle all count. The number of matching
lanes per class is registered and added to the 32-bit counter in the next
cycle. The event overflow class adds one for every lane overflow pulse and one
for an overflow of the manager's own merge.

The error log is a ring of 32 entries in flops, filled from the manager's merge
of all lanes. Each entry holds the slot number of the manager's slot timer in
the cycle the entry is written, and the event's code, location and detail. The
ring has a first index and a count. A new event is written at the first index
plus the count while the count is below 32, and otherwise increments
LOG_OVERFLOW. LOG_POP moves the first index and lowers the count. A read of
entry ``e`` selects the ring entry at the first index plus ``e``.

The slot stamp is the slot in which the event reaches the log, which is the
slot of detection or a later one. A CM accept event detected in the last cycle
of a slot is always stamped with the next slot. Without contention an
event is written to the log two cycles after it reaches the manager, and the
module's own merge adds two cycles before that. Each merge adds up to one
more cycle per competing source when several events arrive together.

Indirect answers follow the common rule: the request is registered, the
counter, log word or log state is read in the next cycle, and the answer is
registered in the cycle after. Addresses in space 9 outside the map, and every
write except to LOG_POP, are answered with ``rsp_error``.

Not built yet
-------------

The following parts of fault handling are not in the RTL yet. Their hooks are
in place but they do nothing.

.. list-table::
   :header-rows: 1

   * - function
     - state and extension point
   * - CM masking (automatic at the link error threshold, and by software)
     - ``control.ctrl.mask_update``, ``mask_value`` and ``mask_slot`` are
       driven to zero by the register block. The central arbiter does not
       read them yet.
   * - Link error counts per LC(r,j) (indirect space 8)
     - Nothing answers space 8, so reads end with PSLVERR after the time-out.
       The counts belong in the fault manager, fed by the link events
       (EvLinkCrc, EvLinkSideband, EvLinkLost, EvLinkUnexpected) from the
       class counting stage.
   * - Credit resynchronization control and its time-out
     - No registers. Resync events are logged if a unit sends them.
   * - Starvation watchdog threshold
     - No register. Watchdog events are logged if a unit sends them.
   * - CM mask, effective mask and threshold registers
     - Not in the APB map. Further blocks of indirect space 9 (address
       [11:8] of 2 and above) are answered with ``rsp_error``.
   * - Slot stamp at detection
     - The event carries no slot number, so the stamp is taken at the log, as
       described above.
