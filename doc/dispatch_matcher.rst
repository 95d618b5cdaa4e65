Dispatch matcher
================

``akm_dispatch_matcher`` runs phase 1 of the dispatch scheme in one IM. In
every slot it matches the IM's eligible VOQs to its enabled links LI(i,r),
with up to four iterations of one grant step and one accept step, and it moves
its arbiter pointers at the slot boundary for every regular CM grant of the
previous matching. Every pointer exists in two sets, one per matching parity.
The CRRD and CRRD-OG builds use the link arbiters L(i,r) and VOQ arbiters of
CRRD. The CMSD build uses the master arbiters ML(i,r), the slave arbiters
SL(i,j,r) and the same VOQ arbiters. The schemes follow "Ocena wybranych
algorytmów planowania przepływu pakietów w trzysekcyjnym polu Closa" (Kleban
and Wieczorek, PWT 2005), section 3. Open grants are resolved by the VOQ
manager and never reach the matcher.

The VOQ index is ``v = h*K + j`` for VOQ(i,j,h), so group G(i,j) holds the
VOQs with ``v mod K = j``, and ``h`` is the member index within the group. In
the tables below ``Q = K*N`` is the number of VOQs and ``M`` the number of
links.

The module contains its own ``akm_slot_timer`` and is split into these files:

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``akm_dispatch_matcher``
     - Iteration schedule, accept step, matching state and outputs.
   * - ``akm_matcher_crrd_grant``
     - Grant step of the link arbiters L(i,r) (CRRD and CRRD-OG).
   * - ``akm_matcher_cmsd_grant``
     - Grant step of ML(i,r) and SL(i,j,r) (CMSD).
   * - ``akm_matcher_pointers``
     - Pointer registers of both sets, boundary update and the indirect
       register access.

Every arbiter is an ``akm_rr_arbiter``, which grants the first request at or
after its pointer and wraps to index 0.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``Modules``
     - 8
     - ``K``, IMs and OMs, and groups per IM.
   * - ``Ports``
     - 8
     - ``N``, ports per IM and OM, and VOQs per group.
   * - ``Links``
     - 8
     - ``M``, links per IM (one per CM).
   * - ``Scheme``
     - 0
     - 0 CRRD, 1 CMSD, 2 CRRD-OG. Scheme 2 builds the same matcher as
       scheme 0.

``Q`` must not exceed 64 and ``M`` must not exceed 8.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - use
   * - ``clk``
     - input
     - Core clock.
   * - ``rst``
     - input
     - Synchronous reset, active high.
   * - ``module_index``
     - input
     - ``i``, the IM index, used for the indirect address. Constant after
       reset.
   * - ``match``
     - ``akm_match_if.matcher``
     - Slot sample, link enables and iteration count in, matching out,
       regular grants in for the pointer update.
   * - ``control``
     - ``akm_ctrl_if.unit``
     - Only ``ctrl.sched_enable`` is used, for the drain rule.
   * - ``regs``
     - ``akm_reg_if.slave``
     - Indirect access to the pointers (space 6).

Inputs from the VOQ manager:

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - ``eligible[Q]``
     - The slot sample. It changes only at the edge that ends cycle 7 and is
       held for the whole slot.
   * - ``link_enable[M]``
     - Links that take part in phase 1. Held for the whole slot, like
       ``eligible``.
   * - ``iterations_minus_one``
     - Number of iterations less one. Sampled at the end of cycle 0 and used
       for the rest of the slot (iteration 0 always runs).
   * - ``grant_ok[M]``, ``grant_voq[M]``
     - Regular CM grants of the previous matching, read in cycle 7 only. The
       VOQs of the links with ``grant_ok`` must be distinct and below ``Q``.

Phase 1
-------

Iteration ``t`` (0 to 3) grants in slot cycle ``2t`` and accepts in cycle
``2t+1``. Iterations with ``t`` above the sampled ``iterations_minus_one`` do
nothing. Each step is one registered stage. The grant step starts from the
slot sample and the matched sets, which are all registers, and its grants are
registered for the accept step.

A VOQ is available in a grant step when it is eligible and not yet matched in
this slot. A link requests when it is enabled, not yet matched and its
iteration runs.

CRRD grant step
   Every available VOQ requests every requesting link arbiter L(i,r). L(i,r)
   grants one available VOQ by round robin over ``v`` from P_L(i,r).

CMSD grant step
   G(i,j) requests every requesting ML(i,r) when it holds an available VOQ.
   ML(i,r) grants one such group by round robin over ``j`` from P_ML(i,r).
   SL(i,j,r) of the granted group grants one available VOQ of the group by
   round robin over ``h`` from P_SL(i,j,r). All SL(i,j,r) arbitrate in
   parallel with ML(i,r), and the ML grant selects one result, so the whole
   step fits in one cycle.

Accept step (both schemes)
   VOQ ``v`` accepts one of the links that granted it by round robin over
   ``r`` from P_V(i,v). In CMSD this pointer is P_V(i,j,h), held at index
   ``v``. The accepting VOQ and the accepted link are matched and leave the
   later iterations of the slot. A link whose grant was not accepted stays
   unmatched.

Because a VOQ that receives at least one grant always accepts one, the set of
matched VOQs after an accept step equals the set of VOQs granted so far. The
matcher therefore records a VOQ as matched at its grant step, which makes
``voq_matched`` a register output in cycle 7, when the last accept may still
be in progress.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - signal
     - in cycle 7
     - in other cycles
   * - ``match_valid[r]``
     - Link ``r`` holds a match of this slot. Combinational from the accept
       step when four iterations run, otherwise from registers.
     - Links matched by the accept steps so far, including the step of the
       current odd cycle. Zero in cycle 0.
   * - ``match_voq[r]``
     - The matched VOQ of link ``r`` when ``match_valid[r]`` is set. From
       registers.
     - For a matched link its VOQ. For any other link the VOQ of its latest
       grant, in any slot, or 0 after reset.
   * - ``voq_matched[v]``
     - VOQ ``v`` holds a match of this slot. From registers.
     - VOQs granted by the grant steps so far in this slot. Zero in cycle 0.

Only the cycle-7 values have a meaning for the VOQ manager.

Pointers
--------

.. list-table::
   :header-rows: 1

   * - pointer
     - scheme
     - count per set
     - range
   * - P_L(i,r)
     - CRRD, CRRD-OG
     - ``M``
     - 0 to ``Q-1``
   * - P_ML(i,r)
     - CMSD
     - ``M``
     - 0 to ``K-1``
   * - P_SL(i,j,r)
     - CMSD
     - ``K*M``
     - 0 to ``N-1``
   * - P_V(i,v)
     - all
     - ``Q``
     - 0 to ``M-1``

Each pointer exists as set 0 and set 1. Phase 1 of slot ``s`` (matching
``s``) reads set ``s mod 2`` in all its grant and accept steps. The grants
that arrive in cycle 7 of slot ``s`` belong to matching ``s-1``, so the
boundary update at the end of that cycle moves set ``(s-1) mod 2``, which is
the set that phase 1 of slot ``s+1`` reads next. Each set therefore follows
the reference's steps as if its own matchings ran alone. The slot number comes
from the matcher's own slot timer, and ``phase1_set`` carries its lowest bit.

All pointers of both sets are 0 after reset. At the end of cycle 7, for every
link ``r`` with ``grant_ok[r]`` and ``v = grant_voq[r] = h*K + j``, in set
``(s-1) mod 2``:

.. list-table::
   :header-rows: 1

   * - scheme
     - update
   * - CRRD, CRRD-OG
     - P_L(i,r) = (v+1) mod Q, P_V(i,v) = (r+1) mod M
   * - CMSD
     - P_ML(i,r) = (j+1) mod K, P_SL(i,j,r) = (h+1) mod N,
       P_V(i,v) = (r+1) mod M

The update does not depend on the iteration that made the match. Pointers
never move on a phase-1 match alone, on an open grant or on a lost request,
and set ``s mod 2`` never moves at the end of slot ``s``.

The registers hold the two sets as an active set, which the grant and accept
steps read directly, and a standby set. At every slot boundary the standby
set, with the update applied, becomes the active set, and the active set
becomes the standby set unchanged. The active set is therefore set
``s mod 2`` throughout slot ``s``, and the grant step starts from flops
without a set select in front of the arbiters.

Agreement with the CMs
~~~~~~~~~~~~~~~~~~~~~~

No message carries the set. Every IM and CM derives it from its own slot
timer, and all timers leave reset in the same cycle, so they agree on the slot
number. Phase 2 of slot ``s+1`` in CM(r) serves matching ``s`` and uses P_C
set ``s mod 2``, the set that phase 1 of slot ``s`` used in every IM. The
fabric's bound checker asserts, for every IM and CM, that the IM's
``phase1_set`` in slot ``s`` equals the CM's ``phase2_set`` in slot ``s+1``.

Indirect access
---------------

The pointers are read and written through indirect space 6.

.. list-table::
   :header-rows: 1

   * - address bits
     - field
   * - 15:12
     - 6 (``IndMatcher``)
   * - 11
     - pointer set
   * - 10:8
     - IM index ``i`` (``module_index``)
   * - 7:6
     - kind
   * - 5:0
     - index

.. list-table::
   :header-rows: 1

   * - kind
     - pointer
     - index
     - legal index
   * - 0
     - P_L(i,r), or P_ML(i,r) in CMSD
     - ``r``
     - below ``M``
   * - 1
     - P_V(i,v)
     - ``v``
     - below ``Q``
   * - 2
     - P_SL(i,j,r), CMSD only
     - ``j*8 + r``
     - ``j`` below ``K`` and ``r`` below ``M``
   * - 3
     - none
     - none
     - none

A request in cycle ``T`` that carries space 6 and this IM's index is answered
in cycle ``T+2`` with ``rsp_valid``. Both sets follow the same rules. When the
matcher is not addressed it drives ``rsp_valid``, ``rsp_error`` and
``rsp_rdata`` to zero.

.. list-table::
   :header-rows: 1

   * - request
     - answer
   * - read, legal kind and index
     - ``rsp_rdata`` is the value of the pointer in the addressed set in cycle
       ``T+1``, zero-extended. ``rsp_error`` is 0.
   * - read, illegal kind or index
     - ``rsp_error`` 1, ``rsp_rdata`` 0.
   * - write, legal kind, index and value, matcher drained in cycle ``T+1``
     - The pointer of the addressed set takes the value at the end of cycle
       ``T+1``, and the other set is unchanged. ``rsp_error`` 0,
       ``rsp_rdata`` 0.
   * - write, illegal kind or index, a value at or above the pointer's range
       (all 32 bits compared), or the matcher not drained
     - Refused. No pointer changes. ``rsp_error`` 1, ``rsp_rdata`` 0.

The matcher is drained in a cycle when ``control.ctrl.sched_enable`` is 0 in
that cycle, in every earlier cycle of the current slot, and in every cycle of
the two complete slots before it. Slot 0 after reset never counts as one of
the two. The register block changes the enable only at slot boundaries, and
then this is the same condition as its STATUS.DRAINED. A STATUS read that
completes in cycle 0 of the slot in which the enable returns to 1 still
returns 1, because the register block samples it in the setup cycle, while
the matcher already refuses writes in that cycle. A write taken there would
land between the grant steps of a running phase 1.

The drain rule guarantees that no ``grant_ok`` is pending: the last matching
made before the disable has its phase 2 and its pointer update in the first
of the two complete slots at the latest. If ``grant_ok`` arrives in cycle 7
while a write is taken at the same edge, the boundary update is applied
first and the write then overrides the pointer it names. The bound checker
treats such a ``grant_ok`` as an error of the VOQ manager.

Timing
------

Every path starts and ends at a register, except ``match_valid`` in cycle 7,
which leaves the accept step to the VOQ manager's request registers. The
longest paths at full size are:

* the CRRD grant step, a 64-input round robin from the registered sample and
  matched set to the registered grants and granted index,
* the CMSD grant step, an 8-input ML and 64 parallel 8-input SL arbiters, the
  ML selection and the granted index,
* the accept step, 64 8-input VOQ arbiters and an OR over the VOQs per link,
  which then feeds ``match_valid``.

Worked examples
---------------

The examples of figures 2 to 4 (CRRD) and 5 to 7 (CMSD) of the reference, at
``N = M = K = 3``, imply the pointer states below. Pointers not listed may
hold any value. The smallest preload, from reset, is the one in the last
column.

.. list-table::
   :header-rows: 1

   * - figures
     - sample
     - pointers implied
     - preload
   * - 2 to 4 (CRRD)
     - VOQ(i,0), (i,3), (i,4), (i,6)
     - P_L(i,0) and P_L(i,1) in {7, 8, 0}, P_L(i,2) in {1, 2, 3},
       P_V(i,0) in {0, 2}
     - P_L(i,2) = 1
   * - 5 to 7 (CMSD)
     - VOQ(i,0,0), (i,0,1), (i,1,2), that is ``v`` = 0, 3, 7
     - P_ML(i,0) and P_ML(i,1) in {2, 0}, P_ML(i,2) = 1, P_SL(i,0,0) and
       P_SL(i,0,1) in {2, 0}, P_V(i,0,0) in {0, 2}
     - P_ML(i,2) = 1

With one iteration the CRRD example matches L(i,0) to VOQ(i,0) and L(i,2) to
VOQ(i,3), and the second iteration matches L(i,1) to VOQ(i,4). The CMSD
example matches L(i,0) to VOQ(i,0,0) and L(i,2) to VOQ(i,1,2), and the second
iteration matches L(i,1) to VOQ(i,0,1). The preload is written to both sets,
because the parity of the first matching after the scheduler is enabled is not
under software control, and the pointer moves are read from the set of the
example's matching.

Bound checker
-------------

``dv/bind/akm_dispatch_matcher_checker.sv`` holds the checker and the
``bind`` statement that attaches it to every ``akm_dispatch_matcher``. It
asserts:

* in cycle 7, at most one VOQ per link and one link per VOQ, matches only on
  enabled links and eligible VOQs, and ``voq_matched`` equal to the set of
  matched VOQs,
* ``phase1_set`` equal to the parity of the slot as the checker counts it,
* every pointer of both sets in its range, and P_SL zero in the CRRD builds,
* every change of a pointer in set ``(s-1) mod 2`` explained by ``grant_ok``
  in cycle 7 of slot ``s``, with the value of the update rule, or by a taken
  write to that set, with its value, and no other change in either set,
* the answer two cycles after an addressed request, zero when not addressed,
  the read value of the addressed set, and the outcome of the table above,
  with the drain rule computed by the checker itself,
* on the inputs, ``eligible`` and ``link_enable`` held through the slot,
  distinct in-range ``grant_voq``, and no ``grant_ok`` while drained.
