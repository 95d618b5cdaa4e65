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
     - CRRD -23 ps, CRRD-OG -34 ps by the synthesis layout estimate
       (-455 ps and -331 ps without buffering of wide nets). CMSD did not
       complete.
     - ``make synth``, one attempt
     - The paths are the ``VOQ_LIMIT`` broadcast into the admission check,
       the reset distribution from the synchronizer to every module, and the
       lowest-set-bit step of the 64-input round-robin arbiter, which
       synthesis builds as a ripple chain. Each has a known fix (a register
       on the limit in each IM, one reset stage per module, a parallel-prefix
       arbiter) that has not been made or measured yet. See the synthesis
       document.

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
   * - ``top_reset_irq``
     - With ``irq`` high when ``rst_n`` falls, ``irq`` stays high until the
       next rising clock edge, although the interface specification requires
       it low while ``rst_n`` is low. ``s_axis_tready``, ``m_axis_tvalid``
       and ``pready`` are low in that cycle.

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
* The reset tests, with an ingress beat and an APB access in the first cycle
  after reset, run for the three builds at ``N = M = K = 4`` only.
* A remask test (mask, unmask and mask the same CM again) does not exist.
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
