Central module
==============

``akm_central_module`` of CM(r) holds the central arbiter, which runs phase 2
of the matching for the ``K`` output arbiters LC(r,j), and the crossbar, a
registered ``K x K`` switch of the data links. The CM has no cell storage. The
arbiter follows "Ocena wybranych algorytmów planowania przepływu pakietów w
trzysekcyjnym polu Closa" (Kleban and Wieczorek, PWT 2005), section 3, for the
output arbiters and the open grants.

The module has the parameters ``Modules`` (``K``) and ``Scheme``. Its index
``r`` is the input ``central_index``, which ``akm_fabric`` ties to a constant
for each instance, so that one netlist and one layout serve every CM. The
index must hold its value from the end of reset on. It reaches the mask bit,
the masking charges, the event location, the register decode and the
crossbar switch cycle through logic without a register stage.

Central arbiter
---------------

.. list-table:: Ports of ``akm_central_arbiter``
   :header-rows: 1

   * - port
     - type
     - content
   * - ``central_index``
     - ``logic [2:0]``
     - Index ``r`` of the CM.
   * - ``location``
     - ``logic [9:0]``
     - Event location of the CM, ``r`` in the central module.
   * - ``sched[K]``
     - ``akm_sched_if.cm``
     - Requests, grants and accepts of link LI(i,r), index ``i``.
   * - ``xbar``
     - ``akm_xbar_cfg_if.arbiter``
     - Crossbar configuration of the current data slot.
   * - ``control``
     - ``akm_ctrl_if.unit``
     - Scheduler enable, for the drained state, and mask changes.
   * - ``events``
     - ``akm_event_if.source``
     - Parity and accept events of the CM, one per cycle, with the events
       lost and the CM's masking charges of each cycle.
   * - ``regs``
     - ``akm_reg_if.slave``
     - Indirect space 7, pointers P_C(r,j) of both sets.

The parameters are ``Modules`` (``K``) and ``Scheme``.

Phase 2 runs as a fixed pipeline inside the slot. Every step is registered.

.. list-table:: Phase-2 pipeline
   :header-rows: 1

   * - slot cycle
     - step
   * - 0
     - Requests are captured. A request with bad parity, or with an OM index of
       ``K`` or above, is dropped and raises EvRequestParity. A masked CM
       captures no request.
   * - 1
     - Each LC(r,j) grants one of the requests for OM(j), the first at or after
       P_C(r,j) of the served set in IM order.
   * - 2
     - CRRD-OG only. Outputs ``j`` below ``(K+1)/2`` without a request give
       their open grants.
   * - 3
     - CRRD-OG only. The remaining outputs give their open grants, and the
       grant message of every link is formed with its even parity.
   * - 4
     - Grants are driven on every link. In every other cycle the grant is
       zero.
   * - 7
     - Accepts are checked. At the end of the cycle P_C(r,j) of the served set
       moves and the crossbar configuration of the next data slot is
       registered.

An open grant goes, for each output ``j`` without a request taken in
ascending ``j``, to the first request at or after P_C(r,j) (wrapping in IM
order) that lost its own output arbiter and holds no open grant yet. Since a
link carries one request, every IM receives at most one grant from a CM.

At the end of cycle 7, P_C(r,j) moves to one past the granted IM for every
regular grant, whether or not the IM accepted it. Open grants never move a
pointer. The crossbar configuration is built from all grants, regular and
open, and not from the accepts, so a corrupted accept cannot change what the
crossbar carries. An open grant that the IM declines leaves its output
configured to an idle link, which carries a zero sideband.

Pointer sets
~~~~~~~~~~~~

Every P_C(r,j) exists as set 0 and set 1. Phase 2 in slot ``s`` serves
matching ``s-1`` and uses set ``(s-1) mod 2`` only, both for the output
arbiters and for the open grants, and moves only that set. The set is the
lowest bit of the slot number of the arbiter's own slot timer, inverted, and
``phase2_set`` carries it. No message carries the set. All slot timers leave
reset in the same cycle, so the set that CM(r) serves in slot ``s+1`` is the
set that phase 1 of every IM used in slot ``s``, and the fabric's bound
checker asserts this for every IM and CM.

The registers hold an active set, which the output and open-grant arbiters
read directly, and a standby set. At the end of cycle 7 the active set, with
the regular grants applied, becomes the standby set, and the standby set
becomes the active set. The arbiters therefore start from flops in every
slot. Both sets are 0 after reset.

Masking
~~~~~~~

The arbiter keeps its own mask bit ``masked``, 0 after reset. A mask change
(``control.ctrl.mask_update``) seen in any cycle of slot ``t``, cycle 7
included, is staged at the end of slot ``t``, and ``mask_value[r]`` is written
to ``masked`` at the end of slot ``t+1``. When two changes arrive in one slot,
the later one is used.

From slot ``S = t+2`` on, while ``masked`` is set, the arbiter captures no
request in cycle 0. It therefore issues no regular or open grant, moves no
pointer and configures no crossbar output at the end of cycle 7. Requests
received while masked raise no event, whatever their parity. The requests of
slot ``S``, which come from the phase-1 matches of slot ``S-1``, are lost at
their IMs, which return the credits. The configuration registered at the end
of slot ``S-1`` still carries the cells of data slot ``S``, so data slot ``S``
is the last one that carries cells through CM(r). Accepts are checked as
usual, and since no grant is sent, any valid accept is a mismatch.

Unmasking works the same way. The first requests captured are those of slot
``S'``.

Accept check
~~~~~~~~~~~~

An accept with bad parity raises EvAcceptParity and is not compared. Otherwise
it is compared with the grant sent on the same link.

.. list-table::
   :header-rows: 1

   * - grant sent
     - accept that matches
   * - regular grant for OM(j)
     - valid, not open, OM index ``j``
   * - open grant for OM(j)
     - valid, open, OM index ``j``, or not valid (declined)
   * - none
     - not valid

Any other accept raises EvAcceptMismatch. A regular grant that the IM does
not accept (for example because the grant arrived with bad parity) is
therefore reported as a mismatch, with detail bit 15 set. Each such grant is
charged to CM(r) on ``events`` in the cycle after it is found, whether its
event is lost or not.

Events
~~~~~~

Each link has one holding register for its request event and one for its
accept event, and ``akm_event_merge`` sends them out one per cycle. At most
``2K`` events arise per slot against 8 cycles of output, so with ``K = 8`` a
CM that fails on most links every slot loses events. The merge counts every
lost event on ``events``, and the fault manager adds them up.

.. list-table:: Event details of the CM
   :header-rows: 1

   * - code
     - detail bits
   * - EvRequestParity
     - [11] request valid, [10:8] OM index, [7] parity bit, [2:0] IM ``i``
   * - EvAcceptParity, EvAcceptMismatch
     - [15] regular grant without accept (grant valid and not open, accept not
       valid), [14] grant valid, [13] grant open, [12:10] grant OM index, [9]
       accept valid, [8] accept open, [7:5] accept OM index, [4] accept parity
       bit, [2:0] IM ``i``

Unlisted detail bits are zero. The location is the ``location`` input, which
is ``r`` in the fabric.

Pointer access
~~~~~~~~~~~~~~

P_C(r,j) of either set is read and written through indirect space 7 as the
register reference describes, with ``address[11]`` selecting the set. The
request is registered, the pointer of the addressed set is read or written in
the next cycle, and the answer follows one cycle later. A write never changes
the other set. The drained
state is computed in the arbiter from ``control.ctrl.sched_enable`` with its
own slot timer, by the same rule as STATUS.DRAINED. A write that is accepted
never meets a pointer update, because no grant exists once the scheduler is
drained. If one did, the written value would win.

Crossbar
--------

.. list-table:: Ports of ``akm_crossbar``
   :header-rows: 1

   * - port
     - type
     - content
   * - ``central_index``
     - ``logic [2:0]``
     - Index ``r`` of the CM.
   * - ``cfg``
     - ``akm_xbar_cfg_if.crossbar``
     - Per output ``j``: valid and the selected IM.
   * - ``link_in[K]``
     - ``akm_link_if.rx``
     - Link LI(i,r) from each IM.
   * - ``link_out[K]``
     - ``akm_link_if.tx``
     - Link LC(r,j) to each OM.

Each output ``j`` is a register loaded every cycle with the data and sideband
of the selected input link, or with zeros when the output is not configured.
The sideband, parity included, is passed on unchanged.

A cell of data slot ``s`` is on LI(i,r) with beat 0 in absolute cycle
``8s+r+3`` and is captured by the output register at the end of cycles
``8s+r+3`` to ``8s+r+10``. The arbiter presents the configuration of data
slot ``s`` during slot ``s``. The crossbar copies it in slot cycle 1 and makes
the copy active at the end of slot cycle ``(r+2) mod 8``, so the new
configuration is in force from slot cycle ``(r+3) mod 8``. For ``r`` of 5 and
above the switch falls in slot ``s+1``, which the copy covers. The load cycle
is ``central_index`` plus a constant, taken modulo 8 by truncation, and is
compared with the slot cycle of the crossbar's own slot timer. Slot cycle 1 is
the only copy point that works for every ``r`` from 0 to 7. Elaboration checks
it for every value that ``central_index`` can take (0 to 7, whatever the number
of CMs in the build) and stops with an error if the package latencies change
so that it no longer fits.

After reset no output is configured, so every output carries zeros until the
first configuration takes effect.

Checks
------

The bound checkers compare the grants in every slot with a reference of the
output arbiters and open grants written from the matching rules on the served
set, check that grants appear only in the grant cycle with even parity, that
the crossbar configuration changes only at the slot boundary, that the served
set moves only by the regular grants at the slot boundary and the other set
not at all, except by taken register writes, and that indirect answers come
exactly two cycles after the request with the pointer of the addressed set.
While masked, the arbiter holds no captured request, sends no grant and
configures no crossbar output, and ``masked`` changes only at the slot
boundary. Both checkers assert that ``central_index`` does not change after
reset.
The crossbar checker keeps the configurations of three data slots and checks
that the one in force matches the capture window above in every cycle, and
that every output equals the selected input of the previous cycle.
