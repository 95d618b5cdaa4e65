Registers
=========

Software reaches the block through one APB4 slave port of 32-bit registers
at byte addresses ``paddr[15:0]``. A small set of plain registers holds
identification, control and interrupts. Everything inside the units (counters,
the error log and the arbiter pointers) is reached through an indirect window,
which is the address register IND_ADDR and the data register IND_DATA. The C
header ``sw/akm_regs.h`` carries every address, field and indirect address
layout given here.

APB access
----------

Every access is a whole-word access. ``pstrb`` and ``pprot`` are ignored, so a
write replaces the whole register. A plain register completes in the first
access cycle (no wait states). IND_DATA holds PREADY low until the addressed
unit answers.

.. list-table:: Access outcomes
   :header-rows: 1

   * - access
     - outcome
   * - read or write of a listed register
     - OKAY. A write takes effect at the end of the access cycle in which
       PREADY is high.
   * - write of a read-only register (RO)
     - OKAY and no effect.
   * - any address not listed, or ``paddr[1:0]`` not zero
     - PSLVERR in the first access cycle (no wait states), read data zero, no
       effect.
   * - transfer during reset
     - PREADY stays low and nothing is accepted. A transfer whose setup phase
       fell into reset is served from its access phase with one wait state.

Reserved bits read as zero and ignore writes.

Register map
------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - content
   * - 0x000
     - ID
     - RO
     - 0x414B_4D01
     - Block identifier.
   * - 0x004
     - BUILD
     - RO
     - build
     - Size and scheme of the build.
   * - 0x008
     - CTRL
     - RW
     - 0x0000_0031
     - Scheduler enable and iteration count.
   * - 0x00C
     - STATUS
     - RO
     - 0x0000_0000
     - Drained flag.
   * - 0x010
     - VOQ_LIMIT
     - RW
     - 0x0000_0080
     - Per-VOQ occupancy limit.
   * - 0x020
     - IND_ADDR
     - RW
     - 0x0000_0000
     - Indirect address.
   * - 0x024
     - IND_DATA
     - RW
     - none
     - Indirect data, with wait states.
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - Interrupt causes.
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - Interrupt enables, bit for bit as IRQ_STATUS.
   * - 0x080
     - CM_MASK
     - RW
     - 0x0000_0000
     - CMs masked by software.
   * - 0x084
     - CM_MASK_AUTO
     - W1C
     - 0x0000_0000
     - CMs masked automatically.
   * - 0x088
     - CM_MASK_EFFECTIVE
     - RO
     - 0x0000_0000
     - CM_MASK or CM_MASK_AUTO.
   * - 0x08C
     - LINK_THRESHOLD
     - RW
     - 0x0000_0010
     - Masking count at which a CM is masked automatically.
   * - 0x090
     - AUTO_MASK_LIMIT
     - RW
     - 0x0000_0001
     - Largest number of CMs masked automatically.
   * - 0x094
     - WATCHDOG_THRESHOLD
     - RW
     - 0x0000_0400
     - Starvation watchdog threshold in slots.
   * - 0x098
     - RESYNC_TIMEOUT
     - RW
     - 0x0000_0010
     - Resync reply timeout in slots.
   * - 0x09C
     - RESYNC_CTRL
     - WO
     - 0x0000_0000
     - A write starts a credit resynchronization. Reads return zero.

.. list-table:: Fields
   :header-rows: 1

   * - register
     - bits
     - field
     - meaning
   * - BUILD
     - 3:0
     - N
     - Ports per IM and OM.
   * - BUILD
     - 7:4
     - M
     - Central modules.
   * - BUILD
     - 11:8
     - K
     - Input and output modules.
   * - BUILD
     - 13:12
     - SCHEME
     - 0 CRRD, 1 CMSD, 2 CRRD-OG.
   * - CTRL
     - 0
     - ENABLE
     - Scheduler enable.
   * - CTRL
     - 5:4
     - ITERATIONS
     - Matching iterations per slot, minus one.
   * - STATUS
     - 0
     - DRAINED
     - The scheduler is drained (see below).
   * - VOQ_LIMIT
     - 9:0
     - LIMIT
     - Occupancy at which a VOQ refuses further cells.
   * - IND_ADDR
     - 15:0
     - ADDRESS
     - Indirect address used by IND_DATA.
   * - IRQ_STATUS
     - 0
     - EVENT
     - An event was taken into the error log stage, stored or not.
   * - IRQ_STATUS
     - 1
     - CM_MASKED
     - A CM was masked automatically.
   * - IRQ_STATUS
     - 2
     - THRESHOLD
     - A CM reached LINK_THRESHOLD and was not masked automatically.
   * - IRQ_STATUS
     - 3
     - LOG_OVERFLOW
     - An event was lost on its way to the error log or because the log was
       full.
   * - CM_MASK, CM_MASK_AUTO, CM_MASK_EFFECTIVE
     - 7:0
     - MASK
     - Bit ``r`` for CM ``r``. Bits ``M`` and above are zero.
   * - LINK_THRESHOLD
     - 15:0
     - THRESHOLD
     - 0 disables automatic masking and threshold events.
   * - AUTO_MASK_LIMIT
     - 3:0
     - LIMIT
     - 0 disables automatic masking.
   * - WATCHDOG_THRESHOLD
     - 15:0
     - THRESHOLD
     - 0 disables the watchdog.
   * - RESYNC_TIMEOUT
     - 7:0
     - TIMEOUT
     - Values below 8 read back as written and act as 8.
   * - RESYNC_CTRL
     - 5:0
     - INDEX
     - Egress port ``p`` for scope 0, OM ``j`` for scope 1, ignored for
       scope 2.
   * - RESYNC_CTRL
     - 9:8
     - SCOPE
     - 0 one port, 1 every port of one OM, 2 every port. Scope 3 starts
       nothing.

CTRL reads back the written value at once. The units see a new ENABLE and
ITERATIONS from the next slot boundary on, and both hold for whole slots.
VOQ_LIMIT applies from the second cycle after the write.

Every IRQ_STATUS bit is set by hardware and cleared by writing 1. When
hardware sets a bit in the same cycle as software writes 1 to it, the bit
stays set, so no cause is missed. The ``irq`` output is
``|(IRQ_STATUS & IRQ_ENABLE)``, registered, and is a level.

CM masking
----------

The effective mask is CM_MASK or CM_MASK_AUTO. It follows a write of CM_MASK
in the next cycle and a write of CM_MASK_AUTO in the cycle after that. The
fault manager broadcasts a changed effective mask to every unit, never twice
in one slot, and the units apply it two slot boundaries later. Software
clears an automatic mask by writing 1 to its bit in CM_MASK_AUTO. The
masking count, the threshold crossing and the automatic masks follow the
section CM masking of the fault description, which also gives the cycle of
each broadcast and the clearing of a CM's counts when its effective bit
falls.

Credit resynchronization
------------------------

A write of RESYNC_CTRL requests a resynchronization, as do the events
``EvCreditParity`` and ``EvResyncTimeout`` (of port ``p``, the event's
location) and ``EvLinkUnexpected`` (of every port of the receiving OM). A
port index outside the fabric or an OM index of ``K`` or above starts
nothing. The fault manager keeps pending requests per port, per OM and for
the whole fabric and broadcasts one per cycle, the whole fabric first, then
the OMs and then the ports. The OMs and the ports are each served round
robin, from the first eligible request at or after a pointer that then
moves past the request sent (Faults and recovery, Service order). A broadcast removes
every pending request that it covers, and a request that arrives in the
cycle of its broadcast stays pending for one more. The broadcast carries
the scope and index of RESYNC_CTRL.

Drained state and pointer writes
--------------------------------

The scheduler is drained once the enable seen by the units (CTRL.ENABLE from
the slot boundary after the write) has been 0 for two complete slots. A write
of 0 in slot ``s`` therefore gives STATUS.DRAINED = 1 from the first cycle of
slot ``s+3``. From then on no matching is in progress and no arbiter pointer
moves. STATUS.DRAINED is 1 exactly while this holds, and every unit with
pointers applies the same rule to accept or refuse a pointer write. Setting
CTRL.ENABLE to 1 clears the drained state from the first cycle of the next
slot.

A pointer write (spaces 6 and 7) while the scheduler is not drained is refused.
The unit decides by STATUS.DRAINED in the second access cycle of the IND_DATA
write, the cycle after it receives the request. A refused write leaves the
pointer unchanged and ends with PSLVERR. A pointer read is always allowed.

Every arbiter pointer exists twice, as set 0 and set 1, and ``address[11]``
of spaces 6 and 7 selects the set. Matching ``s`` (phase 1 in slot ``s``)
reads and moves set ``s mod 2`` only. Software cannot choose the parity of the
first matching after the scheduler is enabled, so a preload that must hold for
the next matching writes both sets alike. After a run, the state left by a
matching is read from its own set.

Indirect access
---------------

Software writes the indirect address to IND_ADDR and then reads or writes
IND_DATA. Each IND_DATA access sends one request to the units. Exactly one
unit owns each indirect address and answers exactly two cycles after the
request, with ``rsp_error`` for an access that it refuses. The register block
then completes the transfer, so a normal indirect access has three wait
states. If no unit answers within 8 cycles of the request, the transfer
completes with PSLVERR after nine wait states and reads zero.

.. list-table:: Indirect access outcomes
   :header-rows: 1

   * - access
     - outcome
   * - read of a counter, pointer or log word
     - OKAY with the value.
   * - write of a pointer while drained
     - OKAY. The pointer takes the written value before the next matching.
   * - write of a pointer with a value outside its range (for P_C, ``K`` or
       above)
     - PSLVERR, no effect.
   * - write of a pointer while not drained
     - PSLVERR, no effect.
   * - write of a counter or other read-only indirect address
     - PSLVERR, no effect.
   * - an address inside an owned range that holds nothing
     - PSLVERR, no effect.
   * - an address that no unit owns (for example CM index ``M`` or above)
     - PSLVERR after the time-out.

Counters are 32 bits wide, wrap at 2^32 and are not cleared by reads.

Indirect map
------------

``address[15:12]`` selects the space. Module and port indexes are those of the
architecture: IM ``i``, CM ``r``, OM ``j``, VOQ ``v = h*K + j``, fabric port
``p = i*N + h`` on ingress and ``p = j*N + h`` on egress.

.. list-table::
   :header-rows: 1

   * - space
     - address[11:0]
     - content
     - access
   * - 1 ingress
     - [11:6] port ``p``, [5:0] counter
     - 0 accepted cells, 1 framing drops, 2 header parity drops, 3 CRC drops,
       4 destination drops, 5 VOQ limit drops
     - RO
   * - 2 egress
     - [11:6] port ``p``, [5:0] counter
     - 0 cells sent, 1 cells sent with ``tuser``, 2 bad cells discarded before
       leaving
     - RO
   * - 3 IM buffer
     - [11:8] IM ``i``, [3:0] counter
     - 0 single-bit errors, 1 double-bit errors, 2 leak events
     - RO
   * - 4 OM buffer
     - [11:8] OM ``j``, [3:0] counter
     - as space 3
     - RO
   * - 5 VOQ
     - [11:8] IM ``i``, [7:6] kind, [5:0] ``v``
     - kind 0 occupancy, 1 credits, 2 in flight
     - RO
   * - 6 matcher
     - [11] set, [10:8] IM ``i``, [7:6] kind, [5:0] index
     - kind 0 P_L or P_ML (index ``r``), 1 P_V (index ``v``), 2 P_SL (index
       ``j*8 + r``)
     - RW when drained
   * - 7 central
     - [11] set, [10:8] CM ``r``, [2:0] ``j``
     - P_C(r,j)
     - RW when drained
   * - 8 link
     - [11:8] CM ``r``, [7:4] OM ``j``, [3:0] kind
     - link error counts of LC(r,j), kind 0 CRC, 1 sideband, 2 lost,
       3 unexpected
     - RO
   * - 9 fault
     - [11:8] 0, [7:0] class
     - event counters, see below
     - RO
   * - 9 fault
     - [11:8] 1, [7:0] offset
     - error log, see below
     - see below
   * - 9 fault
     - [11:8] 2, [7:0] CM ``r``
     - masking count of CM ``r``
     - RO

In space 7, ``address[7:3]`` must be zero and ``j`` below ``K``. A pointer
read returns the pointer in the low bits and zero above them.

The fault manager owns spaces 8 and 9 whole. In space 8 an address with
``r`` of ``M`` or above, ``j`` of ``K`` or above or a kind of 4 or above
holds nothing, and so does an address of space 9 outside the map above.
Link error counts are 32 bits and are cleared when their CM is unmasked.

Fault counters
~~~~~~~~~~~~~~

Classes 0 to 5 count the events of their class that reach the fault
manager, so two events of one class in the same cycle count two. An event
lost before it reaches the fault manager is not counted there. Class 6
counts every event lost before the error log, in a unit, in a module's event
merge or in the fault manager's merge, one for each event.

.. list-table::
   :header-rows: 1

   * - class
     - counts
   * - 0
     - request parity errors at a CM
   * - 1
     - grant parity errors at an IM
   * - 2
     - accept parity errors at a CM
   * - 3
     - accept mismatches at a CM
   * - 4
     - dispatch notice parity errors at an OM
   * - 5
     - credit message parity errors at an IM
   * - 6
     - events lost before the error log

Error log
~~~~~~~~~

The error log keeps up to 64 entries in the order in which the events reach
it. Up to two events are stored per cycle. An event that arrives when 64
entries are held is not stored and increments LOG_OVERFLOW instead, and of
two events that find room for one, the second is not stored. Entry ``e``
counts from the oldest entry (``e = 0``), and software removes entries by
writing LOG_POP, so a log can be read completely and then released.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - content
   * - 0x00
     - LOG_COUNT
     - RO
     - Entries held, 0 to 64.
   * - 0x01
     - LOG_OVERFLOW
     - RO
     - Events not stored because the log was full.
   * - 0x02
     - LOG_POP
     - RW
     - A write of ``n`` removes the ``min(n, LOG_COUNT)`` oldest entries. Reads
       return zero.
   * - 0x40 + 2e, ``e`` 0 to 63
     - ENTRY(e) word 0
     - RO
     - [15:0] slot stamp, [21:16] event code, [31:22] location.
   * - 0x41 + 2e, ``e`` 0 to 63
     - ENTRY(e) word 1
     - RO
     - [15:0] detail, [31:16] zero.

The slot stamp is the slot in which the unit detected the event, and for
``EvCmMaskAuto`` and ``EvCmThreshold`` the slot of the fault manager's
decision. An entry at or beyond LOG_COUNT reads as zero. A pop and a new event in the
same cycle are both applied. The event codes are those of the C register
header. The location and detail of each event are given with the event in
the ports, cell buffer, central module, VOQ manager and fault descriptions.
Code 0x21 (``AKM_EV_RESYNC_START``) is never logged.
