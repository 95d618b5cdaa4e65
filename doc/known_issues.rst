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
     - 78.39% (CRRD-OG, software mask), 75.85% (CMSD), 69.97% (CRRD), over
       slots ``S+16`` to ``S+79`` at 64 ports, against 80.49% offered
     - ``make test``, rows ``fault_mask_target_software_*`` and
       ``fault_mask_target_auto_*``
     - The offered 80% is below 7/8 of slot capacity, so the delivered
       throughput cannot reach it, and the specification gives no window
       (the verification document states the one used). No build carries
       the offered load within 16 slots either: CRRD needs deep queues
       before its pointers desynchronize again. The other half of the
       target, cells lost at most those in flight and each logged, passes
       in every row.
   * - 400 MHz at the slow corner for the full 64-port build
     - CRRD -6.3 ps, CMSD -6.4 ps by the synthesis layout estimate
       (-1,587 ps and -1,374 ps without buffering of wide nets). CRRD-OG has
       not been run on the current design.
     - ``make synth-crrd`` and ``make synth-cmsd``, one attempt each
     - Every path inside the input, central and output modules meets. The
       misses are top-level wires between kept modules (the accept and
       sideband of an IM link to CM(7), and ``m_axis_tvalid`` of OM(7)),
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
   * - ``fault_mask_target_software_crrd``, ``_cmsd``, ``_crrd_og``,
       ``fault_mask_target_auto_crrd``, ``_cmsd``, ``_crrd_og``
     - The mask target above. Every other check of the runs passes.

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
  proves the input-module mode to a depth of 32 cycles and the
  output-module mode to 26). The proof that the VOQ manager never reads an
  empty VOQ is bounded at 48 cycles. Per-VOQ order from admission to
  dispatch has no single proof, and the credit invariant with the IM side
  has none.
* The reset test with an access in the first cycle after reset runs for the
  CRRD build only, at ``N = M = K = 4``.
* ``make model`` checks the credit protocol without the snapshot cycle inside
  slot ``S+3``.

Weaknesses
----------

* The error log and its merge path hold the events of one failed CM until
  its mask takes effect. A larger burst, such as VOQ limit drops at many
  ports or a stream of discards at an ingress port, loses events. Each lost
  event is counted, but it has no log entry.
* Of the one-line mutants tried on the dispatch matcher (every ``<`` made
  ``<=`` in its four files, and 59 changes of comparisons, logic operators and
  constants in ``akm_matcher_pointers`` and ``akm_dispatch_matcher``), 22 pass
  every matcher unit test. ``dv/unit/dispatch_matcher/check_survivors.py``
  proves each of them equivalent at four small sizes, two only under the rule
  that a VOQ reported with ``grant_ok`` is below ``K*N``. No make target runs
  the script. Three more build in the simulator but are refused by slang.
