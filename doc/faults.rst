Faults and recovery
===================

The fabric protects every control message with even parity, checks every
cell on its way, and keeps two recovery mechanisms: masking of a failed
central module and resynchronization of the credits of an egress port. The
fault manager counts and logs every event, decides masks and
resynchronizations, and broadcasts them to every unit with a fixed latency.

Message checks
--------------

.. list-table::
   :header-rows: 1

   * - message
     - checked by
     - reaction
   * - request
     - CM
     - A request with bad parity is ignored and logged (``EvRequestParity``).
       The IM sees no grant, so its match is lost and the credit returns.
   * - grant
     - IM
     - A grant with bad parity is treated as no grant and logged
       (``EvGrantParity``). The cell stays queued, and the CM output carries
       no cell in the data slot. The event counts towards the CM's masking
       count.
   * - accept
     - CM
     - An accept with bad parity (``EvAcceptParity``) or one that differs from
       the grant (``EvAcceptMismatch``) is logged. The crossbar follows the
       CM's own grants. A regular grant without an accept is a mismatch and
       counts towards the CM's masking count.
   * - dispatch notice
     - OM
     - A notice with bad parity is ignored and logged (``EvNoticeParity``).
       The cell it announced then arrives without a notice.
   * - credit message
     - IM
     - A message with bad parity is dropped and logged (``EvCreditParity``),
       and the fault manager starts a resynchronization of its port.
   * - link sideband
     - OM
     - Bad parity, a wrong source or a beat out of order marks the cell bad
       and is logged (``EvLinkSideband``).

Cell checks
-----------

An ingress port checks the CRC of every cell and discards a bad one, so a
line card's errors are never charged to a CM. On the way through the fabric,
an uncorrectable SRAM word in an IM poisons the beat on its link. The OM
marks a cell bad when its CRC fails, a beat is poisoned or the sideband
disagrees with the notice, and the egress port discards it or ends it with
``tuser``.

The OM keeps per link LC(r,j) four error kinds, each reported as an event:

.. list-table::
   :header-rows: 1

   * - kind
     - event
     - credit
   * - CRC failure of a cell with no poisoned beat
     - ``EvLinkCrc``
     - returned when the cell is freed
   * - sideband mismatch
     - ``EvLinkSideband``
     - returned when the cell is freed
   * - lost cell (a notice whose cell does not arrive)
     - ``EvLinkLost``
     - returned by the OM at once
   * - unexpected cell (a cell without a good notice)
     - ``EvLinkUnexpected``
     - none: the cell is dropped and a resynchronization of every port of
       that OM starts, because the OM cannot tell a duplicated cell from one
       whose notice was lost

A poisoned cell is logged (``EvLinkPoison``) but not charged to the CM,
because the error was made in the IM buffer.

CM masking
----------

The fault manager adds up, per CM, the four link error kinds of its links,
the bad-parity grants reported by the IMs for its links, and its regular
grants without an accept. When the sum reaches ``LINK_THRESHOLD`` and fewer
CMs than ``AUTO_MASK_LIMIT`` are masked automatically, the CM is masked
(``EvCmMaskAuto``). A crossing beyond the limit is only logged
(``EvCmThreshold``) and raises the interrupt. Software masks and unmasks CMs
through ``CM_MASK``. The effective mask, software and automatic together, is
readable in ``CM_MASK_EFFECTIVE``.

A mask change is broadcast to every unit in one cycle of slot ``t`` and takes
effect at slot ``S = t + 2``. The fault manager sends at most one mask change
per slot. From slot ``S``:

* phase 1 in every IM excludes the masked link,
* CM(r) issues no grant, so the phase-1 matches of slot ``S-1`` onto link
  ``r`` are lost and their credits return,
* the last data slot that carries cells through CM(r) is ``S``, and the OMs
  take those cells as usual.

Unmasking takes effect the same way and clears the CM's error counts. Cells
in flight on a CM when it is masked are delivered, because the CM keeps
switching its last configurations.

Credit resynchronization
------------------------

A resynchronization restores the credits of one egress port, of every port
of one OM, or of every port. It starts on a credit message with bad parity,
on an unexpected cell, on a reply timeout, or by software through
``RESYNC_CTRL``. The fault manager broadcasts it in one cycle of slot ``t``,
and it takes effect at slot ``S = t + 2``. Every unit keeps a 2-bit epoch per
egress port and advances it for every resynchronization that covers the
port, so the epochs agree without being sent.

.. list-table::
   :header-rows: 1

   * - slot
     - IM
     - OM
   * - ``S``
     - The VOQs of the port are frozen: they leave the slot sample taken at the
       end of slot ``S-1`` and take no open grant from slot ``S`` on. Credit
       messages of the port are ignored while frozen. The port's epoch
       advances.
     -
   * - ``S+3``
     -
     - Every cell granted before the freeze has landed, and every lost cell
       of those data slots has been found. In cycle 5 the OM takes a snapshot
       of the occupancy of every pair of the port, discards the port's unsent
       credits, advances the port's epoch, and sends one reply per IM on the
       port's credit bus, in ascending IM order. Credits resume one cycle
       after the last reply, because an IM applies a reply in the cycle after
       it arrives, and carry the new epoch.
   * - reply
     - On a reply of its current epoch the IM sets the VOQ's credits to 8
       minus the reply's count and unfreezes it. A reply of another epoch is
       ignored. After the unfreeze, credit messages of an older epoch are
       ignored.
     -

If a VOQ is still frozen ``RESYNC_TIMEOUT`` slots after ``S``, its IM reports
``EvResyncTimeout`` and the fault manager restarts the resynchronization of
that port with the next epoch. ``RESYNC_TIMEOUT`` is never less than 8 slots,
which covers the snapshot and the replies of every IM. A new
resynchronization of a port that is already being resynchronized restarts it.

The Murphi model of the credit protocol (see the model checking document)
settled the snapshot's wait, the discarding of unsent credits and the
minimum timeout. The snapshot waits until cycle 5 rather than cycle 0 of slot
``S+3`` because a link receiver reports the lost cells of data slot ``S+1``
one per cycle, and the last of them can come as late as cycle 4 of slot
``S+3``.
A snapshot taken earlier would return such a credit twice, once in the reply
and once as a credit of the new epoch.

Starvation watchdog
-------------------

Each IM counts per VOQ the slots in which the VOQ was in the slot sample and
did not get a regular or open grant for a cell. When the count reaches
``WATCHDOG_THRESHOLD`` the IM reports ``EvWatchdog`` once, and the count
starts again at the VOQ's next grant. A threshold of 0 disables the watchdog.

Error log
---------

Every event carries the slot in which it was detected, stamped by the unit
that detected it. The fault manager counts events per class, and its error
log keeps the first 32 events not yet read, with slot, code, location and
detail. Later events while the log is full, and events lost in a merge,
increase the overflow count.
