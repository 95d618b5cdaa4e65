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
   * - With a CM masked under 80% load, throughput settles to 7/8 of
       capacity within 16 slots.
     - 78.39% (CRRD-OG, software mask), 75.85% (CMSD), 69.97% (CRRD), over
       slots ``S+16`` to ``S+79`` at 64 ports, against 80.49% offered
     - ``make test``, rows ``fault_mask_target_software_*`` and
       ``fault_mask_target_auto_*``
     - The offered 80% is below 7/8 of slot capacity, so the delivered
       throughput cannot reach 7/8 at this load, and the specification
       gives no window (the verification document states the one used).
       No build carries even the offered load within 16 slots: CRRD needs
       deep queues before its pointers desynchronize again, and reaches
       about 75.8% by slots ``S+208`` to ``S+271``. The other half of the
       target, cells lost at most those in flight and each logged, passes
       in every row.
   * - 400 MHz at the slow corner for the full 64-port build
     - CRRD -6.3 ps, CMSD -6.4 ps, CRRD-OG -6.3 ps by the synthesis layout
       estimate (-1,587 ps, -1,374 ps and -1,350 ps without buffering of
       wide nets)
     - ``make synth-crrd``, ``make synth-cmsd``, ``make synth-crrd_og``
     - Two attempts for CRRD and CRRD-OG (-23 ps and -34 ps before the
       changes of the reset tree, the threshold registers and the arbiter)
       and one complete run for CMSD, whose earlier run was stopped when the
       machine ran out of memory. Every path inside the input, central and
       output modules meets. The misses are single top-level wires between
       kept modules (the accept and sideband of one IM link into a CM, and
       ``m_axis_tvalid`` of OM(7) at -1.9 to -2.8 ps), which synthesis gives
       about 42 ps of the cycle and finds to need 44 to 48 ps. Both ends are
       registered with ample slack. See the synthesis document.
   * - ``make pnr`` on the 16-port build
     - IM(0), CM(0) and OM(0) each routed with no unrouted net, no router
       DRC violation, positive setup and hold slack at WC and BC, and
       equivalence proved. The top level with the units as macros reached
       -1,289 ps of setup slack after the clock tree step's repair in the
       first attempt and -3,506 ps after placement in the second.
     - ``make pnr``, two attempts (the second stopped after placement)
     - In the first attempt the worst top-level paths were the credit
       messages from every OM to every IM (about -1.1 ns) and the ingress
       ports of an IM placed far from the pins. The credit bus now has a
       register at the IM input, and the units and port pins have fixed
       places. After placement in the second attempt the worst setup slack
       at WC was -3,506 ps, on the ingress data between the edge pins and
       the IM's own pins on its far sides, and -2.2 ns on the notices from
       every IM to every OM. The IM's pins must face its ingress edge, and
       the notice bus needs a register stage like the credit bus. The
       top's routing, hold timing, equivalence and report checks have never
       run. See the layout document.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - row
     - what fails
   * - ``fault_mask_target_software_crrd``, ``_cmsd``, ``_crrd_og``,
       ``fault_mask_target_auto_crrd``, ``_cmsd``, ``_crrd_og``
     - The 7/8 throughput check of the mask target above. Every other check
       of the runs passes.

Not built or not run
--------------------

* ``make coverage`` has not completed a full run. The top-level
  testbenches fail in Verilator where they pass in the simulator, so they
  give no coverage yet, and the test plan's cover points are not written as
  covergroups. A partial run of 24 cell buffer rows gave 95.4% of lines and
  branches of the buffer's files. Coverage is not part of ``make ci``.
* The proofs are bounded for the cell buffer (input-module mode to 32
  cycles, output-module mode to 26) and for the check that the VOQ manager
  never reads an empty VOQ (48 cycles). Per-VOQ order from admission to
  dispatch has no single proof, and the credit invariant has a proof of the
  output-module side only. The progress proof of the matcher assumes that
  every phase-1 match wins phase 2.
* The whole ``make formal`` target, which starts 22 tasks at once, has run
  only as part of ``make ci``. Each of its files was also run alone.
* ``make model`` checks the credit protocol without the snapshot cycle inside
  slot ``S+3``.
* ``dv/unit/dispatch_matcher/check_survivors.py``, which proves 22 one-line
  changes of the matcher equivalent, is not run by any make target (about 20
  minutes on two jobs).
* The 64-port fill test reaches the fill level that the lane-headroom rule
  predicts, but never a full lane, because the rule blocks a VOQ first. A
  full IM lane is reached only in the cell buffer unit tests.
* The full-size IM buffer (2,048 cells, 1,024-row banks) is not laid out.
  The layout build uses 512 cells per IM.
* No test makes an event get lost on its way and then checks that the credit
  resynchronization it asks for still happens. The request bits are checked
  by latency assertions only.

Weaknesses
----------

* The error log and its merge path hold the events of one failed CM until
  its mask takes effect. A larger burst loses events before the log (at 64
  ports, a burst of bad-CRC discards on every ingress port lost 321 of 384
  events). Each lost event is counted, but it has no log entry.
* The equivalence checks of the routed input and output modules let the
  netlist take any value where the RTL reference holds an unknown. In the
  IM these are 16 unknown defaults in the update logic of registers of the
  cell buffer and the ingress ports (``rd_active``, ``rd_phantom``,
  ``wr_active``, ``writing``), which apply only where the register keeps its
  value. In the
  OM the link receiver reads ``expect_port[match_source]``, which passes
  the end of the array at ``N = M = K = 4`` although the selected source
  is always in range. The check of the CM has no such freedom.
* Three one-line changes of the matcher's generate loops build in the
  simulator but are refused by slang, so ``make lint`` catches them and no
  test does.
