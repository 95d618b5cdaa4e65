Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the block as it stands. A failing test is marked as a known
failure in the regression table ``dv/tests.txt``, so that it runs in every
regression without failing it, and the regression fails if it starts to pass
until this list is updated.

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
     - 73.79% (transaction model alone: 71.8%)
     - ``make test``, row ``top_throughput_crrd``
     - Phase 1 of matching ``s+1`` runs on pointers that do not yet include
       the grants of matching ``s``, as the specification requires. The
       pointers lose the desynchronization that CRRD relies on, the CMs see
       many conflicts, and the IM buffers fill. Two runs of modified copies of
       the model, kept outside the repository, showed that more credits do not
       help (64 credits per pair: 72.2%) and that even without the pointer
       delay CRRD reaches only about 87%.
   * - CMSD, same target
     - 73.43% (model: 77.0%)
     - ``make test``, row ``top_throughput_cmsd``
     - As for CRRD. Without the pointer delay the model reached 94.0%.
   * - With a CM masked under 80% load, throughput settles to 7/8 of
       capacity within 16 slots.
     - 58.98% (software mask), 44.92% (automatic mask), mean over slots
       ``S+16`` to ``S+79``
     - ``make test``, row ``fault_mask_target`` (``N = M = K = 4``)
     - At this size one masked CM leaves 3/4 of the capacity, so the figure
       cannot be reached there, and the test has not been run at 64 ports,
       where CRRD already saturates near 74% with every CM in service. The
       other half of the target, cells lost at most those in flight and each
       logged, is checked by the same test.
   * - 400 MHz at the slow corner for the full 64-port build
     - CRRD -6.3 ps, CMSD -6.4 ps, CRRD-OG -6.3 ps by the synthesis layout
       estimate (-1,587 ps, -1,374 ps and -1,350 ps without buffering of
       wide nets).
     - ``make synth-crrd``, ``make synth-cmsd`` and ``make synth-crrd_og``,
       one attempt each
     - Every path inside the input, central and output modules meets. The
       misses are top-level wires between kept modules (the accept and
       sideband of an IM link to a CM, and ``m_axis_tvalid`` of OM(7)),
       which synthesis gives about 42 ps of the shared slack and finds to
       need up to 48 ps. The earlier paths (the ``VOQ_LIMIT`` broadcast, the
       reset distribution and the ripple arbiter) were changed in the RTL.
       See the synthesis document.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - row
     - what fails
   * - ``top_throughput_crrd``, ``top_throughput_cmsd``
     - The throughput target above. Every other check of the runs passes.
   * - ``fault_mask_target``
     - The mask target above.

Not built or not run
--------------------

* ``make pnr`` (layout, equivalence of the routed netlist, gate-level test)
  has not been written or run.
* ``make coverage`` exists but has not completed a full run. The top-level
  testbenches fail in Verilator where they pass in the simulator (two causes
  were fixed, and the rebuild was not finished), so they give no coverage
  yet. A partial run of 24 cell buffer rows gave 95.4% of lines and branches
  of the buffer's files. Coverage is not part of ``make ci``.
* The unbounded proof of the cell buffer did not finish (``make formal``
  proves it to a depth of 32 cycles). The output-module mode of the buffer
  has no proof.
* The reset test with an access in the first cycle after reset runs for the
  CRRD build only, at ``N = M = K = 4``.
* A remask test (mask, unmask and mask the same CM again) does not exist.
* ``make model`` checks the credit protocol without the snapshot cycle inside
  slot ``S+3``.

Weaknesses
----------

* The error log keeps 32 unread entries. Under a burst of events, such as
  VOQ limit drops of a hot port or many lost cells after a CM failure, later
  events only raise the overflow count, so not every lost cell has a log
  entry unless software reads the log in time.
* The merge of several units' events into one lane counts cycles with a lost
  event, not lost events, in its overflow count.
* A second grant error from a link whose first is still waiting in the VOQ
  manager's event queue is merged into it, which undercounts the grant
  faults that count towards masking a CM.
* An ingress port holds two events. A stream of discards in almost every
  cycle loses events, although the counters count every discard.
* A blind mutation run of the dispatch matcher's unit testbench left seven
  survivors, six of them ``<`` changed to ``<=`` in pointer comparisons. They
  have not been examined for equivalence.
