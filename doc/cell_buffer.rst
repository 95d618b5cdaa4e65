Cell buffer
===========

``akm_cell_buffer`` stores whole cells for up to 8 writers and 8 readers in
16 single-port banks of 288-bit words. The same module is placed in every IM
(writers are ingress ports, readers are links) and every OM (writers are CM
links, readers are egress ports). Beat ``b`` of a cell lies in bank
``2*b + lane``, and a cell occupies one row of one lane, so a cell id is
``{lane, row}`` and each lane holds ``Capacity/2`` rows. The write of a beat,
its SECDED encoding and the enqueue of the cell happen in the cycle the beat is
presented. A read takes one cycle in the bank and one in the SECDED decoder
(``BufReadLatency`` is 2).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``Writers``
     - 8
     - Write ports, at most 8.
   * - ``Readers``
     - 8
     - Read ports, at most 8.
   * - ``Queues``
     - 64
     - Linked-list queues. A ``queue`` value of ``Queues`` or more is
       outside the buffer (see Protocol errors).
   * - ``Capacity``
     - 2,048 (``ImCellCapacity``)
     - Cells, even. Rows per lane are ``Capacity/2``.
   * - ``TagWidth``
     - 1
     - Width of the per-cell tag stored with the cell.
   * - ``OutputMode``
     - 0
     - 0 for the IM (writers reserve rows), 1 for the OM (the reader skips).
   * - ``WriterPhaseOffset``
     - 0
     - Writer ``w`` has phase ``(w + WriterPhaseOffset) mod 8``.
   * - ``ReaderPhaseOffset``
     - 0
     - Reader ``r`` has phase ``(r + ReaderPhaseOffset) mod 8``.
   * - ``IndSpace``
     - 3
     - Indirect space of the counters.

The IM uses both offsets 0 and takes its capacity from the ``ImCapacity``
parameter of ``akm_fabric`` (default ``ImCellCapacity``), so a smaller build
can set its own. The OM uses ``Capacity = 8*K*N``, ``WriterPhaseOffset = 5``
(``ImToOmLatency``) and ``ReaderPhaseOffset = 0``. Writers share no phase, and
neither do readers. The writer and the reader with the same phase are paired.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - use
   * - ``clk``
     - input
     - Core clock.
   * - ``rst``
     - input
     - Synchronous reset, active high.
   * - ``location[9:0]``
     - input
     - Location field of every event, tied by the module (its index).
   * - ``instance_index[2:0]``
     - input
     - Instance number within ``IndSpace``, tied by the module (its index).
   * - ``write_port[Writers]``
     - ``akm_buf_wr_if.buffer``
     - One per writer, parameters ``QueueWidth`` and ``TagWidth`` as the
       buffer's.
   * - ``read_port[Readers]``
     - ``akm_buf_rd_if.buffer``
     - One per reader.
   * - ``status``
     - ``akm_buf_status_if.buffer``
     - ``free_rows_min``, parameter ``RowWidth = $clog2(Capacity/2)``.
   * - ``events``
     - ``akm_event_if.source``
     - Error and statistics events.
   * - ``regs``
     - ``akm_reg_if.slave``
     - Indirect access to the counters.

The buffer contains its own ``akm_slot_timer``. Its slot cycle ``c`` is 0 in
the first cycle after reset and counts modulo 8, as in every other unit. A
writer or reader of phase ``p`` is at beat index ``(c - p) mod 8``, and its
beat-0 cycles are those with ``c = p``.

Writing
-------

A writer presents a cell in 8 consecutive cycles, beat ``b`` in the cycle in
which it is at beat index ``b``.

.. list-table::
   :header-rows: 1

   * - signal
     - sampled
     - meaning
   * - ``valid``
     - every beat
     - Must be 1 on all 8 beats of a cell.
   * - ``first``
     - beat 0
     - 1 with beat 0, 0 with every other beat.
   * - ``queue``, ``tag``
     - beat 0
     - Destination queue and the tag returned to the reader.
   * - ``data``
     - every beat
     - 256 data bits.
   * - ``bad``
     - every beat
     - Sets the cell's bad mark. The mark is sticky for the life of the cell.
   * - ``reserve``
     - any cycle (IM)
     - Reserves one row in each lane for a cell that this writer will
       write. Counted only together with ``reserve_ready``.
   * - ``reserve_ready``
     - output (IM)
     - Registered. The writer may assert ``reserve`` in this cycle. Always
       0 in the OM.

At beat 0 the buffer chooses the lane, takes a row from that lane's free list,
sets the cell's ownership bit, stores ``tag`` and the beat's ``bad``, and writes
the encoded beat to bank ``lane``. At the end of that cycle the cell is the tail
of ``queue``. Beats 1 to 7 are written to banks ``2*b + lane`` of the same
row, and a ``bad`` on any of them sets the mark.

Lane choice
~~~~~~~~~~~

The starting writer and the reader at beat 0 in the same cycle are paired
(same phase), and they are the only pair that can touch the same banks. The
writer's lane is decided at beat 0 as follows.

#. If the paired reader is granted in this cycle, the writer takes the lane
   opposite the lane of the cell that the reader starts to read.
#. Otherwise it takes lane 1 if lane 1 has more free rows than lane 0, and
   lane 0 otherwise.

The chosen lane must have a free row. If it has none, which the reservation
and skip rules below rule out, the cell is neither written nor enqueued.

Reservations (IM)
~~~~~~~~~~~~~~~~~

In the IM every cell must be reserved before its first beat. A ``reserve`` in
a cycle with ``reserve_ready`` holds one row in each lane. The writer then
starts the cell at one of its later beat-0 cycles (at least one cycle after the
reserve), and that beat 0 releases both holds while the cell takes its row, so
the lane it is forced into always has room. A writer has at most one reserved
cell that has not started. It may reserve its next cell in the cycle in which
the previous one starts.

``reserve_ready`` is computed at the end of each cycle from the number of
unreserved rows ``U`` of the fuller lane (the lane with fewer unreserved rows)
after that cycle's reserves, starts and frees:

* ``U >= Writers``: offered to every writer.
* ``1 <= U < Writers``: offered to one writer, chosen by a pointer that
  steps through the writers, one per cycle.
* ``U = 0``: offered to none.

Any set of writers reserving in one cycle is therefore covered.
``reserve_ready`` is 0 during reset and is offered to every writer in the first
cycle after reset. During reset ``grant`` is 0 and no beat is taken.
``status.free_rows_min`` is ``U`` as a register, updated every cycle. In the
OM it is the free row count of the fuller lane.

Reader skip (OM)
~~~~~~~~~~~~~~~~

In the OM the writer cannot wait, so the reader yields. A request is refused
(``grant = 0``) when the queue is empty, or when the paired writer starts a
cell in the same cycle and the lane opposite the head cell's lane has no free
row. The writer then takes the lane with the more free rows, which is the head
cell's lane. The reader may ask again at its next beat-0 cycle.

Reading
-------

A reader asserts ``request`` with ``queue`` in its beat-0 cycle ``a``.
``grant`` is combinational in the same cycle and is 0 in every other cycle.

* IM: ``grant = request`` in the beat-0 cycle.
* OM: ``grant = request`` unless the skip rule or an empty queue refuses it.

A granted request dequeues the head cell of ``queue`` at the end of cycle
``a``. Beat ``b`` is read from its bank in cycle ``a + b`` and appears on the
read port in cycle ``a + b + 2``.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``valid``
     - 1 in cycles ``a + 2`` to ``a + 9``.
   * - ``first``, ``last``
     - 1 with beat 0 and with beat 7.
   * - ``data``
     - The beat after SECDED correction.
   * - ``bad``
     - The cell's bad mark, OR an uncorrectable word in this or an earlier
       beat of the cell.
   * - ``tag``
     - The cell's tag, with ``first``.

``bad`` with beat ``b`` includes every ``bad`` that the cell's writer asserted
up to and including cycle ``a + b``. Outside ``valid`` all read-port outputs
are 0.

The cell is freed at the end of cycle ``a + 7``, when its last beat is read:
its ownership bit is cleared and its row is pushed to the tail of its lane's
free list. A bad cell is read and freed like any other. The order in which free
rows are handed out is not part of the interface.

Free lists
----------

Each lane has its own free list. After reset it hands out the rows of the lane
in ascending order from a counter, until every row has been used once. Freed
rows queue behind the counter in a FIFO, and allocation takes from that FIFO
once the counter has passed the last row. The FIFO storage is therefore never
filled at reset. A lane's free row count is the rows left to the counter plus
the rows in the FIFO, and it starts at ``Capacity/2``.

The FIFO storage has a registered read, so the entry behind the head is read
in the cycle of each pop and is the head from the next cycle. A row pushed into
the place that is read in the same cycle, which happens only when the FIFO is
empty after that cycle's pop, is held in a register instead and is the head
until it is popped. One allocation and one release per cycle are served in
each lane.

Queue operations in one cycle
-----------------------------

At most one writer starts a cell and at most one reader starts a read in any
cycle, so each cycle has at most one enqueue and one dequeue. A dequeue sees
the queue as it was at the start of the cycle, and an enqueue in the same cycle
is appended behind it.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - Enqueue and dequeue of one non-empty queue in one cycle
     - The dequeue takes the old head and the new cell becomes the tail. A
       queue of one cell is left holding only the new cell.
   * - Enqueue into an empty queue and dequeue of it in one cycle
     - The dequeue finds the queue empty (IM: empty read, OM: no grant). The
       new cell is the head from the next cycle.
   * - Dequeues of one queue in two consecutive cycles
     - The first takes the head and the second the next cell, which is the
       head from the next cycle.
   * - Dequeue in the cycle after an enqueue into an empty queue
     - The new cell is read. Each beat is read one cycle or more after it was
       written, so the read is cut-through.

Heads, tails and the second cell of every queue are flops, and the next
pointers are held in a register file (see Storage). A dequeue makes the second
cell the head. When the queue held three cells or more, the next pointer of
that new head is read in the same cycle and becomes the queue's second cell at
the end of the next cycle. A dequeue of the same queue in that next cycle takes
the register file output as the new head and reads the following pointer from
it. An enqueue into a queue of one cell writes its second cell directly. A
next pointer is never read in the cycle in which it is written. The pointer
read is that of the dequeued queue's second cell, and when that cell is also
the tail being written, the queue holds two cells and nothing is read.

SECDED
------

Each 288-bit bank word is four (72,64) Hsiao code words. Code word ``k``
holds data bits ``64*k`` to ``64*k + 63`` in word bits ``72*k`` to
``72*k + 63`` and its 8 check bits in word bits ``72*k + 64`` to
``72*k + 71``. The H matrix columns of the data bits are the 56 weight-3
columns in ascending order, followed by ``8'b0001_1111`` rotated left by 0 to 7.
The check bits have weight-1 columns, so check bit ``j`` is the XOR of the data
bits whose column has bit ``j`` set.

.. list-table::
   :header-rows: 1

   * - syndrome
     - outcome
   * - zero
     - No error.
   * - equal to a data bit's column
     - That bit is inverted. Counted as a single-bit error.
   * - weight 1
     - A check bit was wrong, the data is used as read. Counted as a
       single-bit error.
   * - any other
     - Uncorrectable. The data bits are passed as read and the beat, with
       every later beat of the cell, carries ``bad``.

Counters and events
-------------------

The buffer keeps three 32-bit wrapping counters, reset to zero.

.. list-table::
   :header-rows: 1

   * - item
     - counter
     - counts
   * - 0
     - SBE
     - Code words with a corrected single-bit error, over all readers.
   * - 1
     - DBE
     - Cells that read an uncorrectable word, each once, at its first such
       beat (the cells dropped).
   * - 2
     - leak
     - Double allocations, double frees and conservation mismatches.

A count reaches its counter within 4 cycles of the beat or operation that
caused it.

The counters are read through ``regs`` at ``req_addr[15:12] = IndSpace``,
``req_addr[11:8] = instance_index``, ``req_addr[7:4] = 0`` and
``req_addr[3:0] = item``. The buffer answers a request to its own space and
instance exactly two cycles after ``req_valid`` with ``rsp_valid = 1``. A read
of items 0 to 2 returns the counter with ``rsp_error = 0``. A write, or a read
of any other item, returns ``rsp_rdata = 0`` and ``rsp_error = 1`` and changes
nothing. In every other cycle ``rsp_valid``, ``rsp_rdata`` and ``rsp_error``
are 0.

``events`` carries at most one event per cycle, with the ``location`` input in its location field.
When several are raised in one cycle the first in the table below is sent and
the others are lost. ``events.dropped`` gives the number lost in the cycle in
which the sent event appears, and the fault manager adds it to the lost-event
counter. A reader that raises both ECC codes in one cycle counts as two
events. The buffer's own counters count every error.

.. list-table::
   :header-rows: 1

   * - priority
     - code
     - detail
     - raised by
   * - 1
     - ``EvBufferDoubleAlloc``
     - cell id
     - A cell taken from the free list whose ownership bit is set.
   * - 2
     - ``EvBufferDoubleFree``
     - cell id
     - A freed cell whose ownership bit is clear. The row is not pushed.
   * - 3
     - ``EvBufferConservation``
     - sum of free, queued and in-transfer cells
     - The start of a mismatch between that sum and ``Capacity``.
   * - 4
     - ``EvBufferEmptyRead``
     - queue
     - An IM request for an empty queue.
   * - 5
     - ``EvBufferDbe``
     - cell id
     - The first beat of a cell with an uncorrectable word.
   * - 6
     - ``EvBufferSbe``
     - cell id
     - A beat with at least one corrected word.

Among several readers with an ECC event in one cycle, the lowest-numbered reader
wins. An allocation, free or request event is sent two cycles after the cycle
of the operation, and an ECC event one cycle after its beat appears on the read
port. A conservation event follows within 4 cycles of the mismatch.

Cell accounting
---------------

Every cell is exactly one of: free (in a lane's free list), queued (enqueued
and not yet dequeued, including a cell whose later beats are still being
written) or in transfer (dequeued and not yet freed). The sum of the free rows
of both lanes, the queued cells and the cells in transfer is compared with
``Capacity`` every cycle. Reservations do not take rows out of the free lists,
so they are not part of the sum.

The ownership map holds one bit per cell. It is set when the cell is taken from
a free list and cleared when the cell is freed.

Protocol errors
---------------

The buffer relies on its writers and readers for the rules below. The bound
checker (``akm_cell_buffer_checker``) fails on each, and the stated outcome is
only what the RTL happens to do.

.. list-table::
   :header-rows: 1

   * - error
     - outcome
   * - An IM request for an empty queue
     - Granted. The reader delivers 8 beats with ``data = 0``, ``tag = 0`` and
       ``bad = 1``, no bank is read, nothing is freed, and
       ``EvBufferEmptyRead`` is raised.
   * - ``reserve`` without ``reserve_ready``
     - Ignored.
   * - An IM cell started without a reservation
     - Accounted as if it had one, so later reservations may not be covered.
   * - A start whose lane has no free row, or ``queue >= Queues``
     - The cell is dropped silently.
   * - ``valid`` beats not in 8 consecutive cycles, ``first`` off beat 0
     - A beat outside a started cell is ignored. A missing beat leaves the
       row's old content in its bank.
   * - ``request`` outside the beat-0 cycle, or ``queue >= Queues``
     - Not granted.

Storage
-------

Each bank is an ``akm_sram_sp`` of ``Capacity/2`` rows by 288 bits. The
wrapper keeps arrays of 4,096 bits or less in flops. Larger arrays use ASAP7
fakeram7 macros, with the row as the address.

.. list-table::
   :header-rows: 1

   * - rows per lane
     - macros per bank
     - word bits
   * - 257 and more
     - one ``fakeram7_256x256`` and ``fakeram7_256x32`` pair per 256 rows
     - 0 to 255, 256 to 287
   * - 65 to 256
     - ``fakeram7_256x256``, ``fakeram7_256x32``
     - 0 to 255, 256 to 287
   * - 15 to 64
     - ``fakeram7_64x256``, ``fakeram7_64x28``, 4 columns of flops
     - 0 to 255, 256 to 283, 284 to 287

A bank of more than 256 rows is a column of macro pairs, and row ``x`` lies in
pair ``x / 256`` at macro row ``x mod 256``. An IM bank of 1,024 rows has four
pairs. Only the pair that holds the addressed row is enabled for a read or a
write. A one-hot pair select is registered at the read edge, together with the
macro address, so in the cycle after the read the macro outputs pass the pair
select and the bank-to-reader select in one AND-OR, followed by the SECDED
decoder. No register stage is added, and ``BufReadLatency`` stays 2.

The ownership map, bad marks, tags, heads, tails and second cells are flops.
The next pointers and the free-list FIFOs each need one read and one write per
cycle, so they sit in ``akm_regfile``, a wrapper for 1R1W register files with a
registered read. It keeps arrays of 4,096 bits or less in flops and builds
larger ones from ``fakeregfile_128x64`` macros. Entries of 9 to 16 bits are
packed four to a 64-bit macro row, the write mask writes one entry without
reading its row, and one macro holds 512 entries. The output selects are
registered at the read edge, as in the bank wrapper.

.. list-table::
   :header-rows: 1

   * - array
     - entries by bits
     - IM, 2,048 cells
     - OM, 512 cells
   * - next pointers
     - ``2**CellWidth`` by ``CellWidth``
     - 2,048 by 11, 4 macros
     - 512 by 9, 1 macro
   * - free-list FIFO, per lane
     - ``Capacity/2`` by ``RowWidth``
     - 1,024 by 10, 2 macros
     - 256 by 8, flops

The register files were chosen over flops because they are smaller at the
same clock. Synthesis of the IM buffer at 2,048 cells
(``make synth-unit-im_buffer``) gave 218,200 um2 and 11,300 flops with them,
against 239,800 um2 and 53,500 flops for a copy of the buffer with these arrays
written as flops. Both met the 400 MHz clock by the layout estimate.

The simulation model of ``fakeregfile_128x64`` (``dv/sram``) returns x in the
bits that are written in the same cycle as a read of their row, and the stored
value in the other bits. The buffer reads other entries of a row that is being
written, but never the entry itself.

Bit-flip hook
-------------

The simulation models of the bank macros (``dv/sram``) have a task
``flip_bit(row, column)`` that inverts one stored bit at once. The flipped bit
stays until the row is written again. Bank ``k`` of a buffer is
``gen_bank[k].u_ram`` below the buffer instance, and the macros of pair ``p``
are ``gen_pair[p].gen_wide[0].gen_macro.u_macro`` (word bits 0 to 255) and
``gen_pair[p].gen_narrow[0].gen_macro.u_macro`` (word bits from 256), with
``row`` counted within the pair and ``column`` from the macro's bit 0. For
example, data bit 70 of a beat is bit 6 of code word 1, which is word bit 78,
so to flip it in beat 3 of cell ``{1, 529}`` (pair 2, macro row 17):

.. code-block:: systemverilog

   dut.gen_bank[7].u_ram.gen_pair[2].gen_wide[0].gen_macro.u_macro.flip_bit(17, 78);

Bits kept in the wrapper's flops have no hook.

Bound checker
-------------

``dv/bind/akm_cell_buffer_checker.sv`` is attached from the testbench with

.. code-block:: systemverilog

   bind akm_cell_buffer akm_cell_buffer_checker #(
       .Writers(Writers),
       .Readers(Readers),
       .Queues(Queues),
       .Capacity(Capacity),
       .OutputMode(OutputMode),
       .WriterPhaseOffset(WriterPhaseOffset),
       .ReaderPhaseOffset(ReaderPhaseOffset),
       .TagWidth(TagWidth)
   ) u_checker (.*);

It keeps its own model of the queues, ownership, free rows and reservations and
asserts, every cycle: at most one access per bank, no read of a cell that is
not owned, every owned cell either in one queue or in transfer on one reader,
FIFO order in every queue, the tag of each cell back with its first beat,
conservation of cells, no pop of an empty free list and no push into a full
one, unreserved rows of each lane equal to its free rows less the
reservations held, a free row in the lane that a starting writer is forced
into, and the port rules of Protocol errors.
