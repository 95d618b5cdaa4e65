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
       no cell in the data slot. The grant counts towards the CM's masking
       count.
   * - accept
     - CM
     - An accept with bad parity (``EvAcceptParity``) or one that differs from
       the grant (``EvAcceptMismatch``) is logged. The crossbar follows the
       CM's own grants. A regular grant without an accept is a mismatch and
       counts towards the CM's masking count.
   * - dispatch notice
     - OM
     - A notice with bad parity is ignored and logged (``EvNoticeParity``)
       in cycle 1 of the data slot, from the OM input register. The cell it
       announced then arrives without a notice.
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

The fault manager keeps a masking count per CM, which decides automatic
masking. Each error that counts is a charge, and it is counted by the unit
that detects it, in the cycle of detection, whatever happens to its event
later. The charges of a cycle reach the fault manager over a path of fixed
latency, separate from the events, so the count never misses one.

.. list-table:: Charges of CM(r)
   :header-rows: 1

   * - error
     - detected by
     - detection cycle ``c``
     - charges
   * - grant with bad parity, or a grant that fits no request
       (``EvGrantParity``, any reason), on LI(i,r)
     - IM ``i``
     - cycle 5 of the phase-2 slot
     - 1
   * - regular grant on LI(i,r) without an accept (``EvAcceptMismatch`` with
       detail bit 15)
     - CM ``r``
     - cycle 7 of the phase-2 slot
     - 1
   * - CRC failure of a cell with no poisoned beat and a clean sideband
       (``EvLinkCrc``) on LC(r,j)
     - OM ``j``
     - ``x + 7``
     - 1
   * - sideband fault (``EvLinkSideband``) on LC(r,j)
     - OM ``j``
     - ``x + 7``
     - 1
   * - lost cells (``EvLinkLost``) on LC(r,j)
     - OM ``j``
     - ``x``
     - 1 for every IM in the event's detail mask
   * - unexpected cell (``EvLinkUnexpected``) on LC(r,j)
     - OM ``j``
     - the cycle in which the receiver's link register holds the cell's
       ``first`` beat (``x`` when aligned)
     - 1, or 0 for an aligned cell whose sideband has good parity and
       names an IM whose notice to OM ``j`` had bad parity in that slot

Here ``x = 8s + r + 5`` is the cycle in which the receiver of LC(r,j) holds
beat 0 of the cells of data slot ``s``. Nothing else charges a CM. In
particular, a bad request, a bad accept, an accept that differs from an open
grant, a poisoned cell, a bad notice, the cells that a bad notice leaves
without a claim and a double claim do not count. A
corrupted regular grant therefore charges its CM twice: once as a grant error
in the IM and once as a regular grant without an accept in the CM.

A charge detected in cycle ``c`` is part of the count from cycle ``c + 4``
on. All charges of one cycle count together, so eight lost cells detected in
the same cycle raise the count by 8. The count is 16 bits wide and saturates.
The link error counts of space 8 take their charges from the same path and
change in the same cycle.

When the count of a CM is at or above a non-zero ``LINK_THRESHOLD`` and the
CM has not crossed since its count was last cleared, the CM crosses the
threshold. One crossing is decided per cycle, lowest CM first, so a CM whose
count reaches the threshold in cycle ``c + 4`` is decided in that cycle
unless a lower CM is decided in it too. The decision masks the CM
automatically (``EvCmMaskAuto``, interrupt ``CM_MASKED``) when it is not
masked already and fewer than ``AUTO_MASK_LIMIT`` CMs are masked
automatically. Otherwise the crossing is only logged (``EvCmThreshold``,
interrupt ``THRESHOLD``). Both events carry the CM as location, the count as
detail and the slot of the decision as slot stamp.

An automatic mask decided in cycle ``c + 4`` changes the effective mask in
cycle ``c + 5``. The fault manager broadcasts the new effective mask with
``mask_update`` in cycle ``c + 6``, and the slot ``t`` of that cycle is the
broadcast slot. The fault manager broadcasts at most one mask change per
slot. When a change was already broadcast earlier in the slot of cycle
``c + 6``, the new one is broadcast in cycle 0 of the next slot instead, and
``t`` is that slot. A write of ``CM_MASK`` whose access completes in cycle
``w`` changes the effective mask in cycle ``w + 1``, and a write of
``CM_MASK_AUTO`` in cycle ``w + 2``. Each change is broadcast by the same rule
in the cycle after.

For example, when the lost cells of data slot ``s`` bring the count of CM(r)
to the threshold, ``c = 8s + r + 5`` and ``c + 6 = 8s + r + 11``, so
``t = s + 1`` for ``r`` up to 4 and ``t = s + 2`` for ``r`` of 5 or more.

A mask change broadcast in slot ``t`` takes effect at slot ``S = t + 2``.
From slot ``S``:

* phase 1 in every IM excludes the masked link,
* CM(r) issues no grant, so the phase-1 matches of slot ``S-1`` onto link
  ``r`` are lost and their credits return,
* the last data slot that carries cells through CM(r) is ``S``, and the OMs
  take those cells as usual.

Cells in flight on a CM when it is masked are delivered, because the CM
keeps switching its last configurations.

A mask freezes no VOQ and starts no credit resynchronization. The only
service that the mask itself takes is the lost matches of slot ``S-1`` on
link ``r``, at most one per IM. Their cells and credits are back in the slot
sample taken at the end of slot ``S``. The credit of a cell that a failed CM
loses before ``S`` is returned by the OM when the loss is found (see Cell
checks). No pointer moves for a lost match. While the CM is masked, P_L(i,r)
(P_ML(i,r) and P_SL(i,j,r) in CMSD) in every IM and the P_C pointers of CM(r)
keep their values in both pointer sets. A P_V(i,v) that points at ``r`` acts
as one that points at the next enabled link, because link ``r`` never
grants, so the remaining links keep plain round robin.

The charges of a masked CM still count, so a fault that goes on until slot
``S`` keeps raising the count, but a CM crosses only once until its count is
cleared.

Unmasking takes effect the same way. When the effective mask bit of a CM
falls in cycle ``e`` (an unmask by ``CM_MASK``, or a write of 1 to its bit in
``CM_MASK_AUTO`` while ``CM_MASK`` leaves it unmasked), the fault manager
clears the CM's masking count, its link error counts and its crossing in
that cycle, so they are zero from cycle ``e + 1``. Charges detected from
cycle ``e - 2`` on count again, and earlier ones do not. A CM can therefore be
masked, unmasked and masked again any number of times, by software or
automatically, and every automatic mask after an unmask needs a full
``LINK_THRESHOLD`` of new charges. A CM that crossed without being masked
(``EvCmThreshold``) crosses again only after its count is cleared, which a
mask and unmask by software does.

Throughput after a mask
~~~~~~~~~~~~~~~~~~~~~~~

With one CM masked every IM keeps ``M - 1`` of its ``M`` links, so the fabric
can carry at most ``(M - 1)/M`` of its slot capacity, 7/8 at 64 ports. The
requirement masks a CM under 80% load and asks that throughput settle to 7/8
of capacity within 16 slots. At 80% offered load 7/8 of slot capacity is
more than is offered, and no fabric delivers more than it is offered for
long, so the figure is read as the capacity that the fabric keeps. From the
boundary ``S`` the fabric has 7/8 of its capacity, and from slot ``S + 16``
on it carries all that this capacity can carry. The target holds for the
software and the automatic mask, and is met when, over the 64 slots from
``S + 16`` to ``S + 79``, the delivered throughput reaches the bound below.

.. list-table::
   :header-rows: 1

   * - offered load
     - bound on the delivered throughput
   * - 80% uniform Bernoulli
     - The offered throughput of the same slots or 7/8 of slot capacity,
       whichever is smaller.
   * - Full, a cell at every ingress port in every slot
     - 7/8 of the throughput delivered over the 64 slots before the mask is
       written, or before the CM fails for the automatic mask.

Throughput is the number of cells whose first egress beat falls in the
slots, divided by ``P`` times the number of slots. At 80% load the kept
capacity is never the limit, so the full-load case is added to show that the
capacity is kept. Its bound is taken from the same fabric before the mask and
not from slot capacity, because at full load an unmasked fabric delivers less
than its slot capacity by the matching's own losses, which are not a cost of
the mask. The other half of the target, that the cells lost are at most those
in flight on the CM and that each is logged, stands as the requirement gives
it. The verification manual (Fault tests, Mask target) gives the warm-up and
the sampling tolerance with which the bound is checked.

Credit resynchronization
------------------------

A resynchronization restores the credits of one egress port, of every port
of one OM, or of every port. It starts on a credit message with bad parity,
on an unexpected cell, on a reply timeout, or by software through
``RESYNC_CTRL``. The fault manager broadcasts it in one cycle of slot ``t``,
and it takes effect at slot ``S = t + 2``. Every unit keeps a 2-bit epoch per
egress port and advances it for every resynchronization that covers the
port, so the epochs agree without being sent.

The detecting unit requests a resynchronization on a request bit of its own,
one per egress port from an IM and one per OM from a link receiver, and not
through its event, which can be lost. The bit is registered in the cycle after
detection, passes the module's event merge in one more cycle and is
registered again at the input of the fault manager. For a detection in cycle
``c`` the request is held pending in the fault manager from cycle ``c + 4``
until a broadcast covers it, and that broadcast is in cycle ``c + 5`` unless
it waits for a busy port or for other requests (see Service order). A write
of ``RESYNC_CTRL`` whose access completes in cycle ``w`` is pending from cycle
``w + 2`` and is broadcast in cycle ``w + 3`` unless it waits in the same
way. Slot ``t`` is the slot of the broadcast cycle.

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

The IM registers every credit bus at its input before any logic, so a reply
on the bus in cycle ``x`` is taken in cycle ``x + 1`` and applied at the end
of cycle ``x + 2``. With 8 IMs the last reply is on the bus in cycle 5 of slot
``S+4`` and is applied at the end of cycle 7 of that slot.

A port is busy from the broadcast in slot ``t`` to the end of slot
``t + 6``, in which every IM applies the last reply, and the fault manager
broadcasts nothing that covers a busy port. Broadcasts that cover one port
are therefore at least 7 slots apart, and a request for a busy port stays
pending until the port's window has ended. The spacing keeps the 2-bit
epochs from wrapping. Four more resynchronizations behind one whose replies
are still due would bring an IM back to that reply's epoch, and the IM
would take the stale reply, unfreeze and ignore the later one, losing the
credits that the later snapshot discarded.

If a VOQ is still frozen ``RESYNC_TIMEOUT`` slots after ``S``, its IM reports
``EvResyncTimeout`` and the fault manager restarts the resynchronization of
that port with the next epoch. ``RESYNC_TIMEOUT`` is never less than 8 slots,
which covers the snapshot and the replies of every IM, so a restart always
comes after the port's window. The count starts again in the cycle in which
an IM sees a broadcast that covers the port, so a restart that the fault
manager has already sent for another cause (a reply with bad parity, for
example) does not also time out before its own freeze.

The Murphi model of the credit protocol (see the model checking document)
settled the snapshot's wait, the discarding of unsent credits and the
minimum timeout. The snapshot waits until cycle 5 rather than cycle 0 of slot
``S+3`` because a link receiver reports the lost cells of data slot ``S+1``
one per cycle, and the last of them can come as late as cycle 4 of slot
``S+3``.
A snapshot taken earlier would return such a credit twice, once in the reply
and once as a credit of the new epoch.

Service order
~~~~~~~~~~~~~

The fault manager broadcasts at most one resynchronization per cycle. A
pending request is eligible when every port that it covers is free and no
pending wider request covers it. A pending fabric request thus holds back
every other request, and a pending OM request holds back the port requests
of its OM. The requests held back are covered by the wider broadcast, and
no new window starts on the ports of the wider request while it waits, so
it cannot be starved.

Of the eligible requests, the fabric request is broadcast first, then an OM
request, then a port request. The OM requests and the port requests are
each served round robin from a pointer of their own. The request broadcast
is the first eligible one at or after the pointer, counting upwards and
wrapping from the highest index to 0, and the pointer then moves to the
index after it. Both pointers are 0 after reset and move only on a
broadcast of their own scope. The index of a port is the egress fabric port
``p = j*N + h`` and that of an OM is ``j``.

A request that becomes pending in cycle ``p`` is broadcast in cycle
``p + B`` at the latest, whatever the other requests do, including every
other port and OM requesting again as soon as it is served. In the table,
``K`` is the number of OMs and ``N`` the number of ports per OM, and
``W`` = 56 cycles is the longest time from a broadcast to the next one that
may cover the same port (cycle 0 of slot ``t`` to cycle 0 of slot
``t + 7``). The last column is the largest difference between the slot of
the broadcast and the slot in which the request became pending.

.. list-table:: Longest wait of a pending request
   :header-rows: 1

   * - request
     - ``B`` in cycles
     - ``B`` at ``N = K = 8``
     - slots at ``N = K = 8``
   * - fabric
     - ``W``
     - 56
     - 7
   * - OM, with no fabric request pending while it waits
     - ``W + K - 1``
     - 63
     - 8
   * - OM
     - ``2W + K - 2``
     - 118
     - 15
   * - port, with no OM or fabric request that covers it pending while it
       waits
     - ``W + N*K + K - 2``
     - 126
     - 16
   * - port
     - ``3W + N*K + 2K - 5``
     - 243
     - 31

A port request waits at most ``W - 1`` cycles for the window of its port.
While it is eligible, the pointer reaches it after at most one broadcast of
every other port, and an OM broadcast leaves the ports of its OM busy for
at least 49 cycles, so another OM and its ports take at most ``N + 1``
broadcasts before it. An OM request waits at most ``W - 1`` cycles for the
windows of its ports, because no port broadcast starts on them while it is
pending, and then for at most ``K - 1`` other OMs. A fabric request waits
at most ``W - 1`` cycles. A wider request that becomes pending in the last
cycle before a narrower one would be broadcast holds it back and adds its
own wait, which gives the longer bounds.

Starvation watchdog
-------------------

Each IM counts per VOQ the slots in which the VOQ was in the slot sample and
did not get a regular or open grant for a cell. When the count reaches
``WATCHDOG_THRESHOLD`` the IM reports ``EvWatchdog`` once, and the count
starts again at the VOQ's next grant. A threshold of 0 disables the watchdog.

Error log
---------

Every event carries the slot in which it was detected, stamped by the unit
that detected it. Each unit hands its events to the event merge of its
module, the merges of all modules feed the two merges of the fault manager,
and each of those writes up to one event per cycle into the error log. The log
holds 64 entries with slot, code, location and detail, in the order in which
the events reach it, which need not be the order of their slot stamps.
Software reads and releases them through the registers.

Lost events
~~~~~~~~~~~

An event is lost, and counted, only in these places:

.. list-table::
   :header-rows: 1

   * - place
     - holds
     - an event is lost when
   * - ingress port
     - two events
     - it is raised while both are held and none leaves in that cycle
   * - cell buffer
     - none
     - it is raised in a cycle with other events of the buffer, of which
       one is reported
   * - VOQ manager
     - one event per source (link or VOQ) and class
     - its source and class already hold one that has not left
   * - link receiver
     - one event per kind
     - its kind already holds one that does not leave in that cycle
   * - event merge of a module
     - one event per unit
     - the unit's place is full and is not emptied in that cycle
   * - fault manager merge
     - two events per module
     - the module's places are full and none is emptied in that cycle
   * - error log
     - 64 entries
     - it is full

Every lost event is counted once. The losses before the log add to the fault
counter of class 6 and the losses at the log to ``LOG_OVERFLOW``, so a cycle
that loses three events adds three. Both raise the interrupt
``LOG_OVERFLOW``. A lost event still counts in the masking count and the link
error counts, which take their charges from the detecting units. The class
counters of space 9 count the events that reach the fault manager.

Log depth
~~~~~~~~~

The log and the queues on its way are sized for the failure of one CM under
full load at ``K = M = N = 8``, with the reset values of ``LINK_THRESHOLD``
(16) and ``AUTO_MASK_LIMIT`` (1), starting from an empty log and a masking
count of zero. From data slot ``s0`` on, CM(r) delivers none of the cells it
carries, so every notice of those slots is a lost cell.

Cells. An IM sends at most one cell per data slot on LI(i,r), so CM(r)
carries at most ``K`` = 8 cells per data slot, and 8 at full load.

Events per lost cell. The receiver of LC(r,j) raises one ``EvLinkLost`` per
data slot for every lost claim of its link, and one ``EvNoticeParity`` when
two or more IMs claim the link in one slot, which a CM that grants an output
twice brings about. Each claim therefore adds at most one event, and each
lost cell adds one charge. The credits of lost cells return without events.

Slots. The count reaches 8 with the cells of data slot ``s0`` and 16 with
those of ``s0 + 1``. Those are detected in cycle ``8(s0 + 1) + r + 5``, so the
mask is broadcast in slot ``s0 + 2`` for ``r`` up to 4 and ``s0 + 3`` for
``r`` of 5 or more, and the last data slot ``S`` on CM(r) is ``s0 + 4`` or
``s0 + 5``. Data slots ``s0`` to ``S`` lose cells, six slots at most.

Other events. The fault manager adds one ``EvCmMaskAuto``. The masked CM
raises no request or grant events, and its released phase-1 matches raise
none.

The failure thus logs at most 6 × 8 + 1 = 49 events. At a lower load the
count crosses later, but fewer than ``LINK_THRESHOLD`` cells are lost before
the data slot whose cells cross, and at most five slots of 8 follow up to
``S``, so the failure never logs more than 15 + 40 + 1 = 56 events. The log
holds 64.

On the way, only the receivers of LC(r,j) raise events, at most two per data
slot each, one at a time. Each OM merge passes them on as they come, because
no other unit of the OM raises events in this case. The fault manager takes
the lanes in two merges, each with half of the OMs and each writing one
event per cycle. A merge gets at most one lost and one notice event per OM
and data slot, and at most 8 per data slot in all, because each claim adds
at most one event. It therefore writes the events of each data slot within
the 8 cycles before those of the next, apart from one cycle taken once by
the fault manager's own event, and no OM has more than two events waiting in
its queue of the merge, which is the queue depth.

Bursts beyond this case, such as a stream of discards at every ingress port
or cells that arrive damaged or at the wrong OM, can lose events. Each such
loss is counted as above.
