Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the block as it stands. A test listed here is marked as a known
failure in the regression table, so that it runs in every regression without
failing it.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - measured by
     - reason
   * - CRRD at 95% uniform load, 64 ports, 4 iterations, delivers at least
       94% of slot capacity over 20,000 slots after 2,000 warm-up slots.
     - 71.8% in the transaction model
     - model-only run, see the verification document
     - Phase 1 of matching ``s+1`` runs on pointers that do not yet include
       the grants of matching ``s``, as the specification requires. The
       pointers therefore lose the desynchronization that CRRD relies on,
       and the CMs see many conflicts. The IM buffers fill and admission
       limits then discard cells. The figure does not change with more
       credits. A copy of the model without the pointer delay reached 87%.
   * - CMSD, same target
     - 77.0% in the transaction model
     - as above
     - As for CRRD.

Features not built yet
----------------------

* CM masking, credit resynchronization, the starvation watchdog and the
  per-link error counts, as the faults document specifies.
* The register block's thresholds, mask, resynchronization and watchdog
  registers.

Weaknesses
----------

* Events that a unit holds while it sends an earlier one are stamped with
  the slot in which they are sent, not the slot in which they were detected.
* The merge of several units' events into one lane counts cycles with a lost
  event, not lost events, in its overflow count.
