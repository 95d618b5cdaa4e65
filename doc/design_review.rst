Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and recomputed its budgets. A
second reading of the plan later added the cases C1 to C4, and the review of
the change to two pointer sets and 2,048-cell input buffers added R15 to R18,
with R13 and R14 revised. The register stage of the dispatch notices at the
OM input, the round-robin service of resync requests and the paragraph on
what a CM mask leaves were reviewed the same way, which added R19 to R25.
A review of the register stage of the resync request lanes at the fault
manager input found no fault of the design and added no row.
Each row gives the failing case, its severity, the fix and the test or run
that covers it. The status column says whether that test exists in the
regression and passes, as of the last ``make test``, and for R19 to R25 as
of the last run of the rows named in the row, one at a time.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18 10

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
     - status
   * - R1
     - A cell counted as eligible 2 cycles after its last beat could have its
       buffer write deferred without bound while its forced lane was full, so
       a granted read popped an empty list.
     - serious
     - An admitted cell reserves a row in each lane until written, so its
       write is never deferred. Cells that cannot be admitted wait uncounted
       in staging. Open grants use the slot sample.
     - Top-level test ``top_fill`` (IM filled by stalled outputs), the
       empty-read assertion of the cell buffer checker, the buffer unit tests
       ``lanes_full`` and ``reserve_exhaust``, and the zero-load latency test
       ``top_single_8``.
     - exists, passes
   * - R2
     - CRRD-OG: holding back a cell for every concurrently requesting VOQ left
       the open grant of the reference's figures 8 and 9 unused.
     - serious
     - An open grant has priority, and a concurrent phase-1 match whose VOQ is
       left without a cell or credit is dropped at the slot's last cycle.
     - ``ex_crrd_og_example`` (figures 8 and 9 at n=m=k=3) and
       ``top_uniform_crrd_og`` against the transaction model.
     - exists, passes
   * - R3
     - CRRD-OG during a resync: a frozen VOQ took an open grant whose cell
       landed after the snapshot, giving the pair 9 credits.
     - serious
     - A frozen VOQ takes no open grant.
     - ``fault_r3_og_frozen``: resync under CRRD-OG load with open grants on
       the frozen port, with the credit assertions.
     - exists, passes
   * - R4
     - One port sending rare bad CRCs made every CM cross its error
       threshold, and the fabric masked itself to zero capacity.
     - serious
     - CRC checked at ingress, poisoned cells not charged to a CM, and
       automatic masking stopped at a register limit.
     - ``top_errors_4`` (bad CRC at ingress counted at the port) and
       ``fault_r4_two_cms`` (errors on two CMs mask only one).
     - exists, passes
   * - R5
     - A CM that corrupted a sideband source bit or stopped driving valid
       made cells vanish or be credited to the wrong pair, silently.
     - serious
     - Dispatch notices from every IM to every OM. The OM detects lost and
       unexpected cells, logs them, charges the CM and returns the credit.
     - ``fault_r5_sideband`` and ``fault_r5_idle``.
     - exists, passes
   * - R6
     - A pointer write raced the pipeline's boundary update and the preloaded
       state was lost.
     - minor
     - Pointer writes are accepted only after the scheduler reports itself
       drained. An early write is refused with ``PSLVERR``.
     - ``ex_pointer_access_crrd`` and ``ex_pointer_access_cmsd``, and the
       matcher unit tests ``matcher_*_pointer_access``.
     - exists, passes
   * - R7
     - The credit invariant left out credits reserved by phase-1 matches, so
       its checker fired on the first cell.
     - minor
     - Reserved credits count as credits in flight.
     - Credit invariant assertion of the top-level checker, in every
       top-level test.
     - exists, passes in every top-level test outside a resynchronization
   * - R8
     - An old-epoch reply unfroze an IM, a short resync timeout restarted
       forever, and a masked CM's counts were never cleared.
     - minor
     - Unfreeze on a reply of the current epoch only, a minimum timeout, and
       unmasking clears the CM's counts.
     - ``fault_resync_parity`` (corrupted credit and reply, timeout restart),
       the credit protocol model (``make model``), and ``fault_mask_in_flight``
       (mask and unmask). A remask test does not exist yet.
     - exists, passes (the remask test does not exist yet)
   * - R9
     - Three builds of 22,000 slots at 64 ports might take 15 to 45 minutes
       in simulation.
     - serious unless measured
     - Measure the simulator's speed first, run the builds in parallel, and
       compute CRCs in the testbench rather than calling out per cell.
     - Simulator speed (about 1,300 cycles per second on the 64-port top) and
       CI run time in the README.
     - measured, see the known issues
   * - R10
     - List state needs a read and a write every cycle and was missing from
       the storage count. The 16-port layout build is far over 40,000 cells.
     - minor
     - List state in flops and counted. The layout may run unit by unit.
     - ``make synth`` cell and flop counts, ``make pnr``.
     - run once, missed by a few tens of picoseconds, see the known issues
   * - R11
     - Eligibility computed in the cycle of the 64-input grant left no
       timing margin.
     - minor
     - Eligibility is registered at the previous slot's last cycle.
     - ``make synth`` timing of the full build.
     - run once, missed by a few tens of picoseconds, see the known issues
   * - R12
     - Switching every crossbar at the global slot boundary cut cells, since
       CM(r)'s cells cross it.
     - minor
     - Each CM switches at its own phase and holds the next configuration.
     - Random 64-port traffic with a new configuration every slot
       (``top_throughput_*``, ``top_single_8``) with the crossbar checker.
     - exists, passes
   * - R13
     - With one pointer set shared by consecutive matchings, the reference's
       examples reproduced only from suitable initial states, and the CRRD
       example only with one cell per VOQ.
     - note
     - With a pointer set per matching parity each set reproduces its
       figure in its first matching whatever the number of cells. The tests
       preload both sets alike (R18). The CRRD-OG example preloads
       P_C(0,1) = 2, because figure 8 gives no pointer values.
     - ``ex_crrd_example`` (also with three cells per VOQ),
       ``ex_cmsd_example``, ``ex_crrd_og_example``, ``model_examples`` and the
       matcher unit tests ``matcher_*_example``.
     - exists, passes
   * - R14
     - No throughput figure existed for the one-slot pointer lag.
     - note
     - The transaction model runs alone at 95% load for all three schemes.
     - Model-only throughput runs (rows ``model_throughput_*``), results in
       the verification document.
     - run: one pointer set CRRD 71.8%, CMSD 77.0%, CRRD-OG 95.0%; two
       sets and 2,048 cells per IM 94.60%, 94.88%, 95.04%
   * - C1
     - A CM whose grants all have bad parity (or are stuck at zero) is never
       masked. Its VOQ keeps matching the same link and losing.
     - serious
     - Bad-parity grants seen by an IM and regular grants without an accept
       count towards the CM's masking threshold.
     - ``fault_c1_bad_grants``.
     - exists, passes
   * - C2
     - Returning a credit for a cell without a notice creates a ninth credit
       when a CM duplicates a cell, so an OM can overflow.
     - serious
     - No credit for a cell without a good notice. The cell is dropped and a
       credit resync of every port of that OM starts.
     - ``fault_c2_unexpected``.
     - exists, passes
   * - C3
     - CRRD-OG: with two admitted cells staged in one port, an open grant
       could read the second one before its write started.
     - serious
     - A port admits its next cell only once the previous cell's write has
       started, and open grants take only cells of the slot sample.
     - ``top_uniform_crrd_og`` and ``top_throughput_crrd_og`` with
       back-to-back cells on every port, and the empty-read assertion.
     - exists, passes
   * - C4
     - Stalled outputs under uniform load fill the shared input buffer and
       stop traffic to every other output. The VOQ limit had no reset value.
     - serious
     - A VOQ is also blocked when it holds as many cells as the fuller lane
       has free rows. ``VOQ_LIMIT`` resets to 128.
     - ``top_stall`` (one stalled output while the others run) and
       ``top_fill`` (half of the outputs stalled).
     - exists, passes
   * - R15
     - With one pointer set, phase 1 of matching ``m+1`` repeats the choices
       of matching ``m`` on pointers without its grants, so CRRD and CMSD
       lose their desynchronization (73.8% and 73.4% measured at 95% load).
       With two sets but 512 cells per IM, CRRD gives 87.2%.
     - serious
     - A pointer set per matching parity in every arbiter, and 2,048 cells
       per IM.
     - ``top_throughput_crrd``, ``top_throughput_cmsd``,
       ``top_throughput_crrd_og``, ``ex_set_alternation`` and the matcher
       unit tests ``matcher_*_set_alternation``.
     - exists, passes (94.47%, 94.87%, 95.00%)
   * - R16
     - A 4:1 macro select stage on the 1,024-row IM banks moves the first
       output beat of the worst case from 56 to 57 cycles. The earlier
       latency test did not sweep the IM links.
     - serious
     - No added stage. The macro pair is known at the reader's beat 0, and
       its one-hot select is registered at the read edge with the macro
       address.
     - ``top_latency_crrd``, ``top_latency_cmsd``, ``top_latency_crrd_og``
       (every IM link by preloaded P_V, every egress port and arrival phase)
       and ``top_single_8``.
     - exists, passes (worst 55 cycles, on link 7)
   * - R17
     - Free lists threaded through the next-pointer array need two reads and
       two writes in a cycle when a writer allocates, a reader dequeues and
       another reader frees, which a 1R1W register file cannot do.
     - minor
     - A free FIFO per lane, separate from the next pointers, each array
       1R1W, and fresh rows from a counter after reset instead of a reset
       fill.
     - Cell buffer unit tests at 2,048 cells (``buffer_im_*``, every writer
       and reader busy), and the bounded cell buffer proof with its cover of
       the handover from the counter to the FIFO.
     - exists, passes
   * - R18
     - A worked-example test that preloads only set 0 reproduces its figure
       only when the first enabled matching is even, which software cannot
       choose.
     - note
     - The tests preload both sets alike and read the after-state from the
       set that moved.
     - ``ex_crrd_example``, ``ex_cmsd_example``, ``ex_crrd_og_example``.
     - exists, passes
   * - R19
     - A faulty CM grants LC(7,j) to 7 or 8 IMs. Receiver 7 sends its lost
       pulses up to cycle ``8s + 20``, after the claims of slot ``s+2``
       replace those of slot ``s`` at the end of cycle ``8s + 17``, so a
       pulse that read the stored claims would return a credit to the wrong
       pair. The plan also had the pulses end one cycle too early at 8 IMs.
     - minor
     - None in the RTL, which already latches the lost mask and the ports of
       the lost claims in the beat-0 cycle and sends the pulses from that
       latch. The documents now say so, and the pulses end in the next
       beat-0 cycle at the latest.
     - ``link_receiver_lost_latch`` (link 7 at 8 IMs, every IM claiming in
       three slots running, the third with every port moved). A copy whose
       pulses read the stored claims fails it.
     - exists, passes
   * - R20
     - IM ``i`` sends 8 cells to OM ``j`` while its notice fails parity.
       Every receiver drops its cell as unexpected and charges its CM, so 8
       healthy CMs are charged for one notice fault, and a stuck notice bit
       would mask one of them.
     - minor
     - The receiver keeps the bad-parity mask of the notices with the claims
       of each slot, and an aligned unexpected cell whose sideband has good
       parity and names an IM of that mask is not charged. The event and the
       OM resync stay, and a misaligned start is still charged.
     - ``link_receiver_bad_notice`` (unit, link 0, charges checked every
       cycle for cells from the IM with the bad notice, from another IM and
       with bad beat-0 parity). The previous RTL fails it with 8 charges.
     - exists, passes
   * - R21
     - In cycle 1 IM 2's notice fails parity while IMs 0 and 1 both claim
       link 0, so receiver 0 raises ``EvNoticeParity`` twice in one cycle.
     - note
     - None in the RTL, where the double claim has a pending register of its
       own, so both events leave. The Ports document now lists the five
       kinds, with the two notice events in the order in which they leave.
     - ``link_receiver_faults_link0``, whose model predicts every event of
       receiver 0, including slots with a bad notice and a double claim.
     - exists, passes
   * - R22
     - The text said that the second claim entry is needed from ``r = 3``,
       but receivers 3 and 4 take beat 0 no later than the cycle that stores
       the claims of the next slot.
     - note
     - Text changed to ``r >= 5``, after the claims of slot ``s+1`` are
       stored. The RTL keeps two entries for every receiver.
     - The claim assertions of the link receiver checker in every
       ``link_receiver_*`` row, ``link_receiver_faults_late`` at ``r = 3``.
     - exists, passes
   * - R23
     - The Registers document still served resync requests lowest index
       first. With port requests 3 and 5 pending and the pointer at 4 it
       names 3, and the RTL broadcasts 5.
     - minor
     - The sentence now gives the round-robin rule.
     - None, the change is to the document only.
     - fixed
   * - R24
     - The load value of the resync busy counter was not stated. A send in
       cycle 6 that loaded 7 over that edge's count-down would hold the port
       a seventh slot, and a fabric request pending from cycle ``8t + 7``
       would wait 57 cycles against the bound of 56.
     - minor
     - None in the RTL, which loads 6 for a send in cycle 6. The Control
       document now gives the value, and the fault manager checker asserts
       the busy window of every port against the broadcasts.
     - ``fault_resync_race``, ``fault_resync_parity``,
       ``fault_resync_burst``. A copy that loads 7 in cycle 6 fails
       ``fault_resync_race`` on the busy window assertion and passes the
       other two.
     - exists, passes
   * - R25
     - A resync restarted for a reply with bad parity is broadcast in slot
       ``t+9`` and applied at the end of ``t+10``. The port's timeout count
       still reaches 8 in cycle 0 of ``t+10`` and starts a third resync.
     - note
     - A change that covers the port clears its timeout count in the cycle
       in which the IM sees it, and no timeout is reported in that cycle.
       The VOQ manager checker asserts that no timeout follows a change seen
       in the slot before. The fault manager still takes a timeout request
       for a busy port.
     - ``fault_resync_parity``, ``fault_resync_race`` and
       ``fault_resync_burst`` run with the change and its assertion. The
       previous RTL passes ``fault_resync_parity`` with the assertion too,
       so no test reaches the case yet.
     - no test for the case, the rows named pass
