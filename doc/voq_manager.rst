VOQ manager
===========

``akm_voq_manager`` keeps the accounting of the ``Q = K*N`` virtual output
queues of one input module IM(i). It forms the slot sample for the dispatch
matcher, turns phase-1 matches into requests, handles grants and open grants,
sends accepts, commands the buffer readers and the dispatch notices, and
receives credits. Queue ``v = h*K + j`` is VOQ(i,j,h), and its credits belong
to egress port ``p = j*N + h``.

The manager is split into the modules below. It holds its own slot timer
(``u_slot_timer``), and "cycle ``c``" below is its slot cycle.

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``akm_voq_manager``
     - counters, slot sample, admission check, credit receive, CM mask,
       event register and indirect registers
   * - ``akm_voq_phase2``
     - requests of the running phase 2, grant checks, accepts, dispatch
       commands and notices
   * - ``akm_voq_open_grant``
     - open grant resolution, CRRD-OG build only
   * - ``akm_voq_resync``
     - resynchronization freeze, epochs, replies and reply timeout
   * - ``akm_voq_watchdog``
     - starvation watchdog
   * - ``akm_voq_events``, ``akm_voq_event_class``
     - pending events, slot stamps and the choice of the event to send

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
   * - ``Modules``
     - ``K``, number of input and output modules (3 to 8)
   * - ``Ports``
     - ``N``, ports per module (3 to 8)
   * - ``Links``
     - ``M``, central modules and links per IM (3 to 8)
   * - ``Scheme``
     - 0 CRRD, 1 CMSD, 2 CRRD-OG

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``module_index``
     - input
     - ``i``, index of this IM, constant after reset
   * - ``location``
     - input
     - event location base, ``8*i`` in the input module
   * - ``admit[N]``
     - ``akm_admit_if.manager``
     - admissions per ingress port and the blocked vector
   * - ``buffer_status``
     - ``akm_buf_status_if.monitor``
     - free unreserved rows of the fuller lane
   * - ``match``
     - ``akm_match_if.manager``
     - slot sample, matches, pointer update
   * - ``sched[M]``
     - ``akm_sched_if.im``
     - request, grant and accept of link LI(i,r)
   * - ``dispatch[M]``
     - ``akm_buf_rd_if.requester``
     - read command of buffer reader ``r``
   * - ``notices[K]``
     - ``akm_notice_if.im``
     - dispatch notices to OM(j)
   * - ``credits[K*N]``
     - ``akm_credit_if.im``
     - credit bus of egress port ``p``
   * - ``control``
     - ``akm_ctrl_if.unit``
     - scheduler enable, iterations, VOQ limit, watchdog threshold, resync
       timeout, mask and resync changes
   * - ``events``
     - ``akm_event_if.source``
     - error events
   * - ``regs``
     - ``akm_reg_if.slave``
     - indirect reads of the counters

Counters
--------

.. list-table::
   :header-rows: 1

   * - register
     - width
     - reset
     - content
   * - ``occupancy_count[v]``
     - 10
     - 0
     - cells admitted to the VOQ and not yet counted as read
   * - ``inflight_count[v]``
     - 2
     - 0
     - phase-1 matches awaiting phase 2, plus granted cells not yet counted
       as read
   * - ``credit_count[v]``
     - 4
     - 8
     - credits held for egress port ``p``

The difference ``occupancy_count[v] - inflight_count[v]`` is the number of
uncommitted cells. The in-flight count never exceeds 2, because a VOQ has at
most one phase-1 match awaiting phase 2 and at most one granted cell awaiting
its read.

All three counters of a VOQ are updated at every clock edge from the sum of
the changes listed below, so updates that meet in one cycle add up and the
order among them does not matter. The only exception is the phase-1 match at
the end of cycle 7, which in CRRD-OG depends on the open grants of the same
edge (see `Open grants`_).

.. list-table:: Counter changes at the end of a cycle
   :header-rows: 1

   * - cause
     - cycle
     - occupancy
     - in flight
     - credits
   * - admission (once per ingress port admitting to ``v``)
     - any
     - +1
     -
     -
   * - credit taken from the input register in the previous cycle
     - any
     -
     -
     - +count
   * - dispatch of ``v`` in this data slot
     - 0
     - -1
     - -1
     -
   * - lost request (no regular grant) on ``v``
     - 7
     -
     - -1
     - +1
   * - open grant taken by ``v``
     - 7
     -
     - +1
     - -1
   * - phase-1 match of ``v`` that is not dropped
     - 7
     -
     - +1
     - -1
   * - resync reply registered in the previous cycle
     - any
     -
     -
     - set to ``8 - count``

A reply replaces the credit count and ignores every other credit change of the
same edge. None can meet it: the VOQ is frozen, so it has no phase-1 match, no
open grant and no credit message, and its last lost request (from the phase 1
of slot ``S-1``) returns at the end of slot ``S``, three slots before the OM
takes its snapshot.

Admission
---------

``admit[h].valid`` with ``admit[h].voq = v`` adds one to
``occupancy_count[v]`` at the end of that cycle. Several ports can admit to one
VOQ in the same cycle, and each adds one.

``admit[h].blocked[v]`` is the same vector for every port. It is asserted when
``occupancy_count[v] >= voq_limit`` or ``occupancy_count[v] >=
free_rows_min``. It depends on registers and on the two inputs only, never on
the admissions of the same cycle.

Slot sample
-----------

``match.eligible`` is registered at the end of cycle 7 and held for the whole
next slot. It is computed from the counter values after every change made at
that same edge, that is after admissions, credits, lost requests, open grants
and the phase-1 matches of the ending slot. VOQ ``v`` is eligible when

* ``control.ctrl.sched_enable`` is set in cycle 7,
* ``v`` is not frozen in cycle 7 and is not frozen at this edge (see
  `Credit resynchronization`_),
* ``occupancy_count[v] - inflight_count[v]`` after the edge is at least 1, and
* ``credit_count[v]`` after the edge is at least 1.

The sample therefore includes cells admitted in cycle 7 and credits of
messages registered in cycle 6, which were on the bus in cycle 5. A VOQ matched in phase 1 with its last
uncommitted cell or its last credit is not eligible in the next slot. A VOQ
unfrozen by a reply at the end of cycle 7 joins the sample one slot later.

To keep cycle 7 short, the manager precomputes both outcomes for each VOQ from
registers and selects with ``match.voq_matched[v]``, masked by the CRRD-OG
drop vector, which is a register too. The per-link ``match_valid`` and
``match_voq`` feed only the request registers.

Requests
--------

At the end of cycle 7 each link ``r`` with ``match.match_valid[r]`` registers
a request for ``v = match.match_voq[r]``, unless the match is dropped in
CRRD-OG. The request message is driven on ``sched[r].request`` in cycle 0 of
the next slot only, with ``valid = 1``, ``module_index = v mod K`` and even
parity. All its bits are zero in the other cycles and on links without a
request. The manager keeps the VOQ of each request until the end of cycle 7 of
the phase-2 slot.

``match.iterations_minus_one`` is ``control.ctrl.iterations_minus_one``. The
matcher samples it at the slot start.

CM masking
----------

``match.link_enable`` is a register, all ones after reset, that changes only at
the end of cycle 7. A mask change (``control.ctrl.mask_update`` with
``mask_value``) seen in any cycle of slot ``t``, cycle 7 included, is staged at
the end of slot ``t`` and written as ``link_enable = ~mask_value`` at the end of
slot ``t+1``. The phase 1 of slot ``S = t+2`` and every later one therefore
runs without the masked links. When two changes arrive in one slot, the later
one is used. The requests of the phase-1 matches of slot ``S-1`` are still sent
in slot ``S``. The masked CM answers them with no grant, so they are lost and
return their credits like any lost request.

Grants
------

The grant of link ``r`` is registered at the end of cycle 4 (``GrantCycle``)
and checked in cycle 5. Grant inputs outside cycle 4 are not used.

.. list-table::
   :header-rows: 1

   * - grant in cycle 4
     - outcome
   * - ``valid = 0`` and parity good
     - no grant
   * - parity bad (including ``valid = 0`` with ``parity = 1``)
     - no grant, event ``EvGrantParity`` with reason 0
   * - regular, link has a request, grant ``module_index`` equals the
       request's
     - regular grant of the requesting VOQ
   * - regular, link has no request or the module differs
     - no grant, event ``EvGrantParity`` with reason 1
   * - open, CRRD-OG, link has a request
     - open grant for OM(``module_index``)
   * - open, link has no request, or the build is not CRRD-OG
     - no grant, event ``EvGrantParity`` with reason 2

A request without a regular grant is lost. At the end of cycle 7 a lost
request returns its credit and its in-flight count. Grant errors use
``EvGrantParity`` with a reason in the detail field, because a grant that
passes parity but fits no request can only be a corrupted message.

For every regular grant, ``match.grant_ok[r]`` is asserted and
``match.grant_voq[r]`` holds the granted VOQ during cycle 7. Both are zero in
other cycles and for open grants.

Open grants
-----------

In CRRD-OG the open grants of one slot are resolved in cycles 5 and 6. The
candidates use the slot sample of the current slot (the counter values after
the end of cycle 7 of the previous slot, so cells admitted later are never
taken) and this slot's lost requests:

* ``cells(v)`` is the uncommitted count of the sample plus one if the request
  of ``v`` in this slot was lost,
* ``credits(v)`` is the credit count of the sample plus one if the request of
  ``v`` in this slot was lost.

VOQ ``v`` can take an open grant when ``cells(v) >= 1``, ``credits(v) >= 1``,
``v`` has no regular grant in this slot and ``v`` was not frozen in cycle 0.
A VOQ unfrozen later in the slot takes no open grant before the next slot. Open grants are taken in
ascending link order. An open grant for OM(j) on link ``r`` takes the lowest
``h`` (lowest ``v``) in G(i,j) that can take one and was not taken by a lower
link. If no VOQ is left, the open grant is unused, and the link sends no
accept and no cell. Credits that arrive during the slot are not used for open
grants.

A taken open grant adds one in flight and takes one credit at the end of
cycle 7. At the same edge, a phase-1 match of a VOQ that took an open grant is
dropped when ``cells(v) = 1`` or ``credits(v) = 1``. A dropped match sends no
request, changes no counter and counts as unmatched for the slot sample. The
phase-1 match of a VOQ without an open grant is never dropped.

In CRRD and CMSD there are no open grants and no drops.

Accepts, dispatch and notices
-----------------------------

In cycle 7 ``sched[r].accept`` is valid on every link that carries a cell in
the next data slot: with ``open = 0`` and the request's module for a regular
grant, with ``open = 1`` and the grant's module for a taken open grant. It
carries even parity and is all zeros in other cycles and on idle links.

The dispatch commands are registered at the end of cycle 7. In the data slot,
``dispatch[r].request`` is asserted with ``dispatch[r].queue = v`` in slot
cycle ``r`` only, and ``queue`` is zero in other cycles. The manager does not
use ``dispatch[r].grant``, which the IM buffer ties to one. Occupancy and
in flight of every dispatched VOQ fall by one at the end of cycle 0 of the
data slot, before any of its beats is read.

In cycle 0 of the data slot, ``notices[j].valid[r]`` is set and
``notices[j].port[r] = h`` for every link ``r`` that carries a cell of
VOQ(i,j,h). ``notices[j].parity`` makes the parity of the valid and port
vectors of that notice even. All bits are zero in the other cycles and on
links that carry no cell to OM(j).

Credits
-------

Every message on ``credits[p]`` is first registered at the IM input
(``credit_message``), with no logic before the register, so a message on the
bus in cycle ``t - 1`` is seen in cycle ``t``. The rules below, and those of
the resynchronization, apply to that registered message.

Every egress port ``p`` has a 2-bit epoch in the IM, 0 after reset. A
registered message is good in cycle ``t`` when ``valid = 1``, ``source = i``,
the parity is good and ``epoch`` equals the epoch of ``p`` in cycle ``t``. A
good message with ``reply = 0`` is a credit when ``v = h*K + j`` is not frozen
in cycle ``t``, and its count is added to ``credit_count[v]`` at the end of
cycle ``t+1``. Every other message is ignored, except a reply (see below).

A message with bad parity is dropped by every IM, and exactly one IM reports
it: the IM whose index equals the received ``source`` field, or IM 0 when that
field is ``K`` or more. The report is event ``EvCreditParity`` with location
``p``.

Credit resynchronization
------------------------

A resync change (``control.ctrl.resync_update``) covers one egress port
(``ResyncPort``, ``p = resync_index``), every port of one OM
(``ResyncModule``, ``j = resync_index``) or every port (``ResyncAll``). A change
seen in any cycle of slot ``t`` is staged at the end of slot ``t``. Changes of
one slot add up. At the end of slot ``t+1``, for every covered port:

* the VOQ of the port becomes frozen from slot ``S = t+2`` on,
* the epoch of the port advances by one (modulo 4), and
* the timeout count of the port clears.

A VOQ that is to be frozen at the end of cycle 7 is left out of the slot sample
taken at that edge. A frozen VOQ is never in the sample and takes no open
grant. Its phase-1 match of slot ``S-1``, if any, still goes through phase 2 in
slot ``S``, and its outcome changes the counters as usual.

A good message with ``reply = 1`` in cycle ``t`` is taken when the VOQ is
frozen in cycle ``t`` and no freeze of its port happens at the end of cycle
``t``. At the end of cycle ``t+1`` the credit count is set to ``8 - count``
(0 for a count of 8 or more) and the freeze clears. A freeze at that same edge
keeps the VOQ frozen. Replies of another epoch and replies to a VOQ that is not
frozen are ignored, as are credit messages of another epoch after the
unfreeze.

The timeout count of a frozen VOQ increases at the end of every cycle 7. In
cycle 0 of a slot, a frozen VOQ whose count is at least ``T``, where ``T`` is
``control.ctrl.resync_timeout`` or 8, whichever is larger, reports
``EvResyncTimeout`` and clears its count. The first report comes in cycle 0 of
slot ``S+T``, and another follows every ``T`` slots until the fault manager
restarts the resync. A resync change that covers the port also clears the
count at the end of the cycle in which it is seen, and no report is made in
that cycle, so a restart that is already on its way is not followed by
another one before its freeze lands.

Starvation watchdog
-------------------

Each VOQ keeps a 16-bit count of waiting slots. At the end of cycle 7 of every
slot:

* a VOQ that took a regular grant (``voq_regular``) or an open grant in this
  slot clears its count and may report again,
* otherwise a VOQ that is in the slot sample of this slot adds one to its
  count, which saturates at 65535.

``EvWatchdog`` is reported at that edge when the count after it reaches
``control.ctrl.watchdog_threshold``, the threshold is not 0, and the VOQ has not
reported since its last grant. A threshold lowered below a running count
reports at the next waiting slot.

Events
------

Each source keeps a pending bit and, from the cycle that sets it, the slot
number of that cycle and the detail of its event. A second error of a source
whose event is still pending is lost, and the pending event keeps the first
stamp and detail. The number of events lost in a cycle is reported on
``events`` in the cycle after. Every grant error is also charged to its CM on
``events`` in the cycle after its detection, whether its event is lost or
not. In the same way every credit error and reply timeout requests a
resynchronization of its egress port on ``events.resync_ports``.

.. list-table::
   :header-rows: 1

   * - class
     - sources
     - detected in
   * - grant
     - link ``r``
     - cycle 5
   * - credit parity
     - egress port ``p``
     - the cycle of the message
   * - resync timeout
     - egress port ``p``
     - cycle 0
   * - watchdog
     - VOQ ``v``
     - cycle 7

Every class loads one pending source into its own head register in the cycle
after the head is empty, taking sources in round robin from the one after
the last taken. The heads take turns by round robin as well, and the event
chosen is registered on ``events``, so one event leaves per cycle. An event is
on the bus at the earliest three cycles after its detection.

.. list-table::
   :header-rows: 1

   * - code
     - location
     - detail
   * - ``EvGrantParity``
     - ``location + r`` (``8*i + r``, so ``r`` is the location modulo 8)
     - bits 7:6 reason (0 parity, 1 regular grant without a matching request,
       2 open grant without a request or outside CRRD-OG), bits 5:0 the grant
       message (valid, open, module, parity)
   * - ``EvCreditParity``
     - ``p``
     - bits 2:0 the reporting IM
   * - ``EvResyncTimeout``
     - ``p``
     - bits 2:0 the reporting IM
   * - ``EvWatchdog``
     - ``64*i + v``
     - ``v``

Indirect registers
------------------

The manager answers reads in space 5 (``IndVoq``). The address holds the space
in bits 15:12, the IM index in bits 11:8, the kind in bits 7:6 and ``v`` in
bits 5:0.

.. list-table::
   :header-rows: 1

   * - kind
     - value (zero-extended)
   * - 0
     - ``occupancy_count[v]``
   * - 1
     - ``credit_count[v]``
   * - 2
     - ``inflight_count[v]``

The answer comes exactly two cycles after ``req_valid`` and returns the
counter value held during the cycle after the request. A write, kind 3 or
``v >= Q`` is answered with ``rsp_error = 1`` and zero data. When the request
is not addressed to the manager, ``rsp_valid``, ``rsp_error`` and
``rsp_rdata`` are zero.

Reset
-----

Reset is synchronous. Every credit count resets to 8, ``link_enable`` to all
ones and every other register to zero, so after reset no VOQ is eligible or
frozen, every epoch is 0 and no message is sent. The first
slot sample is taken at the end of cycle 7 of slot 0.

Checks
------

``akm_voq_manager_checker`` is bound to every instance from the testbench
side. It asserts:

* occupancy at most the IM capacity, in flight at most 2 and at most the occupancy,
  credits at most 8,
* every dispatched VOQ holds a cell and a VOQ is dispatched at most once per
  data slot,
* requests only in cycle 0, grants only in cycle 4, accepts only in cycle 7,
  notices only in cycle 0, and a dispatch request on link ``r`` only in slot
  cycle ``r``,
* even parity of every request, accept and notice,
* ``voq_matched`` consistent with the per-link matches, each VOQ matched on
  at most one link, and only eligible VOQs matched,
* no frozen VOQ in the sample, matched, or taking an open grant (frozen in
  cycle 0 of the slot or later), credit messages ignored while frozen, a reply
  only to a frozen VOQ and never together with another credit change, a
  timeout only in cycle 0 and while frozen,
* ``link_enable`` changed only at the end of cycle 7,
* the indirect answer two cycles after an addressed request.
