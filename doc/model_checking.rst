Model checking
==============

Two Murphi models check the protocols whose state is read and written in
different slots. ``make model`` compiles them with Rumur and runs each to
completion. Both finish in under two minutes and report no error. They run
outside the regular CI.

Credit and resynchronization messages
-------------------------------------

``dv/murphi/credit_resync.m`` models one egress port shared by two IMs with
2 credits per pair, a credit bus of 3 messages in order, and 2-bit epochs.
Phase-1 matches reserve credits, phase 2 returns them or sends the cell, cells
land in the OM and are freed, and the OM sends credit messages that carry a
count. Any message at the head of the bus can be corrupted and dropped, which
requests a resynchronization. A resynchronization freezes both IMs and moves
them to the next epoch, the OM takes its snapshot once every cell reserved
before the freeze has finished phase 2 and landed, and a reply of the current
epoch sets the credits to the reservation minus the count and unfreezes the
IM. A lost reply is recovered by the timeout, which restarts the
resynchronization with the next epoch.

The model checks that credits, reservations, cells on the link, OM occupancy,
pending credits and current-epoch messages add up to the reservation outside
a resynchronization, that credits never exceed the reservation, that the OM
never holds more than the pair's reservation, and that no state deadlocks.

Writing the model settled three rules, which the specification keeps:

* The OM snapshot waits until every phase-1 match made before the freeze has
  finished phase 2 and every granted cell has landed. Taking the snapshot
  when only the link is empty gives a pair one credit too many (the model
  finds this in under 1,000 states).
* The OM discards credits that are pending but not yet sent when it takes the
  snapshot, because the reply's count already covers them. Keeping them also
  breaks conservation.
* The reply timeout must not expire while a reply of the current epoch is
  still on its way, so its minimum is the reply latency.

It also showed that ignoring credits while frozen is not needed for
correctness, because the bus keeps its order and the reply of a snapshot
always precedes the credits of the new epoch. The IM keeps the rule anyway.

The model leaves out the slot timing of the freeze (the agreed slot ``S`` and
the snapshot at ``S+3``), the other ports, and more than one cell per credit
message beyond the count field. It has no dispatch notices and no cell lost
on a CM link, so the cycle in which an OM takes its notices does not appear
in it.

VOQ slot pipeline
-----------------

``dv/murphi/voq_pipeline.m`` models the two VOQs of one group in one IM with
two links, 2 credits per pair and up to 3 cells per VOQ, in CRRD-OG, one slot
per step. In each slot it runs the readers of the data slot, starts the writes
of the cells admitted in the previous slot, frees cells in the OM, applies the
phase-2 outcome of the previous matching, takes open grants on links whose
request lost, applies the phase-1 matches of the slot with the dropped-match
rule, admits new cells early and late in the slot, and takes the slot sample.
Arrivals, grants, open grants, frees and the phase-1 choices among eligible
VOQs are free choices.

It checks that no reader pops a cell whose write has not started, that no VOQ
dispatches beyond its occupancy, that a VOQ sends at most one cell per data
slot, that credits are conserved per pair, and that cells in flight never
exceed the occupancy.

Writing the model confirmed that an open grant may take only cells that the
slot sample counted. With the live occupancy instead, a cell admitted early
in the phase-2 slot is granted and read in the next slot before its write has
started, which is the failure the model finds. The specification states the
sample rule, and the top-level CRRD-OG tests with back-to-back cells on every
port cover it.

The model leaves out the pointer state (the choice of VOQ is free), the
cycle-level order inside a slot beyond the order given above, and the
resynchronization freeze.
