Verification
============

Transaction model
-----------------

The transaction model (``akm_dispatch_model`` in ``dv/model/akm_model_pkg.sv``)
predicts, slot by slot, which VOQ each link LI(i,r) serves in every data slot.
It was written from the specification (this manual, the interface description
and section 3 of "Ocena wybranych algorytmów planowania przepływu pakietów w
trzysekcyjnym polu Closa", Kleban and Wieczorek, PWT 2005) without reference
to the RTL. One model class covers CRRD, CMSD and CRRD-OG at any
``N``, ``M`` and ``K`` up to 8.

For every IM the model keeps the occupancy, in-flight and credit count of each
VOQ, the slot sample, and the requests of the matching in phase 2. At the end
of cycle 7 of every slot it does the following, in this order:

#. Phase 1 of the ending slot on the sample taken at the start of the slot and
   on the pointers as they were before this edge, with the configured 1 to 4
   iterations (CRRD link and VOQ arbiters, or CMSD master, slave and VOQ
   arbiters).
#. Phase 2 of the previous matching in every CM: one regular grant per output
   LC(r,j) from P_C(r,j), and in CRRD-OG the open grants of the outputs
   without a request, in ascending ``j``.
#. The IM outcome: lost requests return their credit and in-flight count,
   open grants are taken in ascending ``r`` from the sample plus the lost
   requests, and a phase-1 match of a VOQ that took an open grant is dropped
   when that left it no cell or no credit.
#. The pointer moves of every regular grant (P_L and P_V, or P_ML, P_SL and
   P_V, and P_C).
#. The slot sample, after the admissions and credits of the same edge.

The cycle timing of the inputs follows the VOQ manager description.

.. list-table::
   :header-rows: 1

   * - input
     - counted
   * - admission in cycle ``t``
     - occupancy at the end of ``t``, so an admission in cycle 7 is in the
       sample taken at that edge
   * - credit message in cycle ``t`` (``valid``, not ``reply``, good parity,
       ``source`` below ``K``)
     - credits at the end of ``t+1``
   * - scheduler enable
     - the value in cycle 7 applies to the sample taken at the end of that
       cycle
   * - iterations
     - the value in cycle 0 applies to the phase 1 of that slot
   * - dispatch of a cell
     - occupancy and in flight fall at the end of cycle 0 of the data slot

The model does not model CM masking, link enables, the resync freeze and
epochs, the starvation watchdog, or any corrupted request, grant or accept.
It takes admissions as observed, so it does not model the ingress checks, the
VOQ limit or the buffer. A test with any of these must leave the schedule
check disabled.

Schedule checker
~~~~~~~~~~~~~~~~

``akm_schedule_checker`` feeds the model from the fabric every cycle and
compares the predicted dispatch of every link with the read command of the
IM buffer reader, ``read_port[r].request`` and ``.queue``, in slot cycle ``r``
of each data slot. A read request on link ``r`` in any other slot cycle is
also an error.

.. list-table::
   :header-rows: 1

   * - port
     - source in the fabric
   * - ``clk``, ``rst``
     - the clock, and reset (active high)
   * - ``check_enable``
     - held high by tests that the model covers
   * - ``sched_enable``, ``iterations_minus_one``
     - the ``CTRL`` fields in force
   * - ``slot_cycle``
     - slot timer of IM 0
   * - ``admit_valid[i][h]``, ``admit_voq[i][h]``
     - ``admit_port[h]`` of IM ``i``
   * - ``credit_message[p]``
     - credit bus of egress port ``p``
   * - ``read_request[i][r]``, ``read_queue[i][r]``
     - ``read_port[r]`` of IM ``i``

Each mismatch is reported with ``$error`` giving the slot, the IM, the link
and the expected and seen VOQ, up to ``PrintLimit`` messages, and counted. At
the end of the simulation the checker prints the number of compared link
slots, matched cells and mismatches, and fails the test on any mismatch, any
stray read request, or when cells were admitted but no dispatched cell was
compared. Directed tests preload the model with ``preload_matcher`` and
``preload_central``, which take the same IM or CM, kind and index as the
indirect pointer registers.

Worked examples
~~~~~~~~~~~~~~~

``tb_model_examples`` runs the examples of section 3 of the reference at
``N = M = K = 3`` on the model alone, for all schemes and with 1, 2 and 4
iterations. The expected matches are typed from the figures. The pointer
states are the ones that the figures imply, with each arbiter pointing at the
element it chooses. Every pointer not listed is 0.

.. list-table::
   :header-rows: 1

   * - scheme and figures
     - cells
     - preloaded pointers
     - expected links 0, 1, 2
   * - CRRD, figures 2 to 4
     - one each in VOQ(0,0), VOQ(0,3), VOQ(0,4), VOQ(0,6)
     - P_L(0,2) = 3
     - VOQ 0, VOQ 4 (second iteration, idle with 1 iteration), VOQ 3
   * - CMSD, figures 5 to 7
     - one each in VOQ(0,0,0), VOQ(0,0,1), VOQ(0,1,2)
     - P_ML(0,2) = 1, P_SL(0,1,2) = 2
     - VOQ 0, VOQ 3 (second iteration, idle with 1 iteration), VOQ 7
   * - CRRD-OG, figures 8 and 9
     - IM 0 port 1, IM 1 port 2, IM 2 port 5, and IM 1 port 8 during the
       next slot
     - P_C(0,1) = 2
     - IM 0 VOQ 3, IM 1 VOQ 8 by an open grant for OM(2), IM 2 VOQ 7, all
       on link 0

The CRRD and CMSD examples check the phase-1 matches, the dispatch two slots
later and the pointer moves. With one cell per VOQ no CM conflict arises, so
the dispatch equals the phase-1 matches. The CRRD-OG example also checks that
P_C(0,0) and P_C(0,1) move by one while P_C(0,2) and the pointers of IM 1
stay, that the concurrent phase-1 match of VOQ(1,8) is dropped and leaves its
link idle, and that the losing cell of VOQ(1,6) is dispatched two slots
later. Run with::

  tools/simulate --filelist dv/model/model.f --top tb_model_examples --seed 1

Model-only throughput
~~~~~~~~~~~~~~~~~~~~~

``tb_model_only`` drives the model at ``N = M = K = 8`` with uniform
Bernoulli traffic and 4 iterations. Every ingress port offers a cell per
slot with the given probability to a uniformly chosen egress port. An IM
refuses a cell when it already holds 512 cells or the VOQ holds 128 (the
reset ``VOQ_LIMIT``), and it counts a cell until it is dispatched. The output
modules are modelled by their timing alone: beat 0 of a cell dispatched on
link ``r`` is written in the OM ``ImToOmLatency`` cycles after its IM read,
the egress reader of OP(j,h) starts one cell per slot in slot cycle ``h`` and
no earlier than 2 cycles after that write, and the credit message is on the
bus 12 cycles after the egress read of beat 0 (the freed pulse 10 cycles
after the read, and the earliest message 2 cycles after the pulse). Delivered throughput is the number of
cells started by egress readers in the measured slots divided by
``64`` times the number of measured slots.

.. list-table:: 95% load, 2,000 warm-up and 20,000 measured slots, seed 1
   :header-rows: 1

   * - build
     - delivered
     - refused cells
     - lost requests per regular grant
     - target
   * - CRRD
     - 71.83%
     - 296,793 of 1,216,397
     - 0.39
     - 94%, not met
   * - CMSD
     - 76.96%
     - 231,266 of 1,216,397
     - 0.30
     - 94%, not met
   * - CRRD-OG
     - 95.03%
     - 0
     - 0.52
     - 94%, met

Each figure was measured with::

  tools/simulate --filelist dv/model/model.f --top tb_model_only --seed 1 --plusarg scheme=crrd

with ``scheme`` set to ``crrd``, ``cmsd`` or ``crrdog``. A run takes about
2 seconds. The ``load``, ``iterations``, ``warmup``, ``slots`` and
``traffic_seed`` plusargs change the traffic, and ``ports``, ``links`` and
``modules`` set ``N``, ``M`` and ``K``. At the layout size
(``N = M = K = 4``, same load and slots) the three builds deliver 76.71%
(CRRD), 71.40% (CMSD) and 95.07% (CRRD-OG).

At 80% and 90% load the same runs deliver 71.82% and 71.85% (CRRD) and
73.55% and 76.56% (CMSD), so both builds saturate below the offered load and
the IM buffers fill. Conflicts in the CMs are the limit. Phase 1 of matching
``s+1`` runs on pointers that do not include the grants of matching ``s``, so
consecutive matchings repeat the same choices, and the desynchronization of
the pointers that section 3 of the reference relies on is lost for every
other matching. Runs of modified copies of the model, kept outside the
repository, with the same traffic and slots support this. With 64 credits
per pair CRRD still delivered 72.19%. With phase 1 seeing the pointer moves
of the previous matching, which the slot pipeline cannot do, CRRD delivered
87.40% and CMSD 94.82%. A separate, simplified implementation of the two
schemes (no credits, arrivals counted at the slot start, 500 warm-up and
3,000 measured slots), also kept outside the repository, gave 72.21% for CRRD
and 76.47% for CMSD with the lag and 87.76% for CRRD without it. In CRRD-OG
every lost request received an open grant, 96% of them were taken, and the
open grants fill the outputs that the conflicts leave free.
