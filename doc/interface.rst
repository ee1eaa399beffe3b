Interface
=========

Goji-TCQF is seen from outside through one clock, one reset, four ingress
AXI4-Stream pipes, four egress AXI4-Stream ports, the node time from the PTP
unit, one AXI4-Lite control port and one interrupt. Every port is synchronous
to ``clk``. This page gives the ports, their handshakes, the registers and
tables that you program, and the outcome wherever two requests meet on one
address or resource.

Top-level ports
---------------

The top module is ``gt_tcqf_top``. In the names below, ``<i>`` is the ingress
pipe 0 to 3 and ``<p>`` is the egress port 0 to 3, so pipe 2 has ``s2_tvalid``
and port 1 has ``m1_tready``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz. Every port is sampled on its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. Hold it low for at least two clocks,
       because the buffer manager registers it and follows one clock later.
   * - ``s<i>_tvalid``
     - in
     - 1
     - Ingress pipe ``<i>`` beat valid.
   * - ``s<i>_tready``
     - out
     - 1
     - Ingress pipe ``<i>`` ready.
   * - ``s<i>_tdata``
     - in
     - 512
     - Beat data. Byte 0 of the frame is ``tdata[7:0]`` of the first beat.
   * - ``s<i>_tkeep``
     - in
     - 64
     - Byte enables. ``tkeep[k]`` qualifies ``tdata[8k+7:8k]``.
   * - ``s<i>_tlast``
     - in
     - 1
     - Last beat of the frame.
   * - ``s<i>_tuser``
     - in
     - 22
     - Frame sideband, sampled on the first beat (see below).
   * - ``m<p>_tvalid``
     - out
     - 1
     - Egress port ``<p>`` beat valid.
   * - ``m<p>_tready``
     - in
     - 1
     - Egress port ``<p>`` ready, from the MAC.
   * - ``m<p>_tdata``
     - out
     - 512
     - Beat data.
   * - ``m<p>_tkeep``
     - out
     - 64
     - Byte enables.
   * - ``m<p>_tlast``
     - out
     - 1
     - Last beat of the frame.
   * - ``m<p>_tuser``
     - out
     - 1
     - Abort request, meaningful on the last beat only.
   * - ``ptp_ns``
     - in
     - 64
     - Node time, nanoseconds.
   * - ``ptp_frac``
     - in
     - 16
     - Node time, fraction of a nanosecond.
   * - ``ptp_step``
     - in
     - 1
     - High on the clock where the node time jumps.
   * - ``s_axil_awvalid``
     - in
     - 1
     - Write address valid.
   * - ``s_axil_awready``
     - out
     - 1
     - Write address ready.
   * - ``s_axil_awaddr``
     - in
     - 20
     - Write byte address. Bits 1:0 are ignored.
   * - ``s_axil_wvalid``
     - in
     - 1
     - Write data valid.
   * - ``s_axil_wready``
     - out
     - 1
     - Write data ready.
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data.
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write strobes.
   * - ``s_axil_bvalid``
     - out
     - 1
     - Write response valid.
   * - ``s_axil_bready``
     - in
     - 1
     - Write response ready.
   * - ``s_axil_bresp``
     - out
     - 2
     - Write response.
   * - ``s_axil_arvalid``
     - in
     - 1
     - Read address valid.
   * - ``s_axil_arready``
     - out
     - 1
     - Read address ready.
   * - ``s_axil_araddr``
     - in
     - 20
     - Read byte address. Bits 1:0 are ignored.
   * - ``s_axil_rvalid``
     - out
     - 1
     - Read data valid.
   * - ``s_axil_rready``
     - in
     - 1
     - Read data ready.
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data.
   * - ``s_axil_rresp``
     - out
     - 2
     - Read response.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while any unmasked status bit is set.

The AXI4-Lite port has no ``PROT`` signals, and every access is treated alike.

Ingress sideband
~~~~~~~~~~~~~~~~

``s<i>_tuser`` is sampled on the first beat of a frame and ignored on the
others.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - port
     - Egress port of the frame.
   * - 7:2
     - iface
     - Logical ingress interface, 0 to 63.
   * - 17:8
     - flow
     - Flow index within the pipe (DetNet-PE frames).
   * - 21:18
     - class
     - 0 to 7 best effort of that class, 8 DetNet-transit, 9 DetNet-PE,
       10 to 15 errors.

Stream handshakes
-----------------

A beat is transferred on a clock where ``tvalid`` and ``tready`` are both high.
The ingress pipes follow AXI4-Stream: once ``s<i>_tvalid`` is high it must stay
high, with the beat unchanged, until ``s<i>_tready`` takes it. A frame is a run
of beats closed by ``tlast``. Every beat but the last must have all 64
``tkeep`` bits set, and the last beat must have ``tkeep`` set contiguously from
bit 0. A frame may pause between beats. ``s<i>_tready`` is low during reset,
until initialization ends, and while the pipe's write lane has no room. In the
default build it is also low for one clock when the pipe's PE regulator needs
a table slot for its scrubber or a flow table access. That happens only after
1,019 clocks in a row on which a DetNet-PE frame took the slot, so at most
once in every 1,024 clocks, and never with lighter PE traffic.

The node time on ``ptp_ns`` and ``ptp_frac`` must advance by nearly the same
amount on every clock between steps: over any 13 clocks the advance may change
by less than one part in 256, frequency corrections included (a PTP unit that
adds its increment on every core clock and corrects it in small steps
does). The cycle timer predicts the node time up to 13 clocks ahead from its
last advance (cycle timer page). A node time taken from a slower counter, which
advances in larger steps on some clocks only, breaks the prediction.

Every frame produces exactly one decision inside the subsystem, whether it is
forwarded or dropped. Its decision point is the second clock after the clock
on which its last beat is accepted: the transmit cycle, boundary count and
table bank that its egress port shows on that clock decide its outgoing cycle,
for every pipe and every frame (the parser and mapper page gives the rules). A
dropped frame is counted by port and reason, and never appears on an egress
port.

On an egress port, a frame's beats are presented on consecutive clocks once
its first beat is presented, as long as ``m<p>_tready`` is high. The MAC must
keep ``m<p>_tready`` high while a frame is in progress. The MAC's fixed
latency from its input to the medium, plus the time during which it holds a
presented beat while no frame that it has taken is still being sent, added
up over any cycle of the port, must stay within 16 clocks (40 ns). This idle
time is counted at the MAC's input, because the transmit model counts a
frame from the take of its first beat or from the end of the frame ahead.
The fixed latency counts once, because
it moves every frame alike. The recommended guard rests on this bound (egress page,
Guard). ``m<p>_tuser`` high on the last beat asks
the MAC to abort the frame.

AXI4-Lite handshakes
--------------------

The control port accepts accesses from the first clock after ``rst_n`` rises,
and holds every ready, ``s_axil_bvalid`` and ``s_axil_rvalid`` low on every
clock on which ``rst_n`` is low. A response that was waiting when reset came
is abandoned. The write address and the
write data are taken independently, each as soon as its holding register is
empty. The block holds one write and one read at a time: ``s_axil_awready``
and ``s_axil_wready`` stay low from the clock after their transfer until the
write response has been taken, and ``s_axil_arready`` stays low until the
read data has been taken. When a whole write and a read are both waiting, the
write is served first, unless it is a table access waiting for initialization.

Latency is counted from the clock on which the last of the access's address
and data is transferred.

.. list-table:: Access latency
   :header-rows: 1
   :widths: 50 50

   * - Access
     - ``bvalid`` or ``rvalid`` after
   * - Register read, read of an address not listed below ``0x80000``
     - 2 clocks
   * - Register write, staging write of a table entry, write to an address
       not listed below ``0x80000``
     - 3 clocks
   * - Interface table read
     - 3 clocks
   * - Interface table write (word 1)
     - 4 clocks. A write that waits for initialization answers 3 clocks
       after the clock on which ``INIT_STATUS`` bit 0 is first set.
   * - Flow table read, contract write (word 1) or binding write
     - 5 or 6 clocks while the pipe carries no DetNet-PE frame, and at most
       2,053 clocks with one on every clock. Counted from the end of
       initialization if later.
   * - Counter read or write, per port and global
     - 5 clocks
   * - Counter read or write, per interface
     - 7 clocks
   * - Counter read or write, per flow
     - 6 clocks
   * - Read or write of an address not listed, from ``0x80000`` up
     - 5 clocks

``s_axil_wstrb`` applies to every plain register. Table entries and swap
targets are written whole, and a write to them with any strobe clear is
written as if every strobe were set.

.. list-table:: Responses
   :header-rows: 1

   * - Access
     - Response
   * - Any address listed in the register map
     - OKAY (``2'b00``)
   * - Write to a read-only register or counter
     - OKAY, the write is ignored
   * - Any address not listed, including the whole flow-table range in the
       MPLS-only build
     - SLVERR (``2'b10``). A read returns 0 and a write is ignored.

A register write takes effect on the clock ``s_axil_bvalid`` rises, and the
units see the new value from that clock on.

Register map
------------

Addresses are byte addresses on the 20-bit AXI4-Lite address. Every register
is 32 bits wide. Fields not listed read as 0 and ignore writes. ``p`` is an
egress port, ``b`` a table bank, ``f`` an interface and ``r`` a drop reason.

.. list-table:: Regions
   :header-rows: 1

   * - Range
     - Contents
   * - ``0x00000`` to ``0x000FF``
     - Global registers
   * - ``0x00100`` to ``0x0017F``
     - Swap control and status, ``0x20`` per port
   * - ``0x00200`` to ``0x002FF``
     - Error status, health and buffer occupancy
   * - ``0x10000`` to ``0x11FFF``
     - Banked port settings, ``0x800`` per port and ``0x400`` per bank
   * - ``0x20000`` to ``0x21FFF``
     - Interface table, ``0x1000`` per bank
   * - ``0x40000`` to ``0x7FFFF``
     - Flow tables and over-contract counters of the PE regulators,
       ``0x10000`` per pipe
   * - ``0x80000`` to ``0x806FF``
     - Counters per port, global counters and queue peaks
   * - ``0x90000`` to ``0x91FFF``
     - Counters per interface and port

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00000``
     - ``ID``
     - RO
     - ``0x47544346``
     - Identifies the block.
   * - ``0x00004``
     - ``BUILD``
     - RO
     - build
     - [0] PE regulator built. [1] IP (DSCP) built. [2] layout sizes.
       [31:16] flows per pipe, meaningful only with bit 0 set. The
       MPLS-only build has no flow tables and reads 1,024 here.
   * - ``0x00008``
     - ``INIT_STATUS``
     - RO
     - 0
     - [0] initialization done.
   * - ``0x0000C``
     - ``PORT_ENABLE``
     - RW
     - 0
     - [3:0] port ``p`` enabled.
   * - ``0x00010``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt status, see below. Writing 1 to a bit clears it.
   * - ``0x00014``
     - ``IRQ_MASK``
     - RW
     - ``0x00000FFF``
     - A bit set masks the status bit of the same position.
   * - ``0x00018``
     - ``INJECT``
     - RW
     - 0
     - [0] go, always reads 0. [3:1] memory. [4] double-bit error.
   * - ``0x0001C``
     - ``SHARED_CELLS``
     - RW
     - 0
     - [14:0] cells of the shared best-effort pool ([10:0] in the layout
       build).
   * - ``0x00020 + 4p``
     - ``RESERVE_CELLS``
     - RW
     - 0
     - [14:0] DetNet reserve of port ``p`` in cells ([10:0] in the layout
       build).
   * - ``0x00030``
     - ``ALPHA``
     - RW
     - 0
     - [4c+3:4c] ``alpha_log2`` of best-effort class ``c``. α is
       2 ** (code − 6), so code 0 is 1/64 and code 9 is 8.
   * - ``0x00040 + 4k``
     - ``IFACE_PIPE``
     - RW
     - 0
     - k = 0 to 3. [2j+1:2j] is the pipe that interface 16k + j is bound to.

``irq`` is high from the clock after a status bit is set, and low from the
clock after the last unmasked bit is cleared or masked. For a write to
``IRQ_STATUS`` or ``IRQ_MASK`` that is the clock after ``s_axil_bvalid``
rises. The bits of ``ERROR_STATUS`` and ``ERROR_MASK`` (see `Errors and
occupancy`_) drive ``irq`` by the same rule, so ``irq`` is high while any
unmasked bit of either status register is set.

``INJECT`` arms error injection. A write with bit 0 set flips one bit, or two
with bit 4 set, on the next write to the memory chosen by bits 3:1.

.. list-table:: Injection targets
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Target
     - Effect
   * - 0
     - Frame data
     - The next beat written to any data bank.
   * - 1
     - Cell links
     - The next link written, in any group.
   * - 2
     - Buffer free lists
     - The next row number written to a free-list RAM.
   * - 3
     - Descriptor blocks
     - The next descriptor block written to the block RAM.
   * - 4
     - None
     - Nothing is armed. The counters are kept without SECDED.
   * - 5
     - Error reporting
     - No memory is changed. On the clock ``s_axil_bvalid`` rises, the
       lost-descriptor, block-overrun and pairing events are each raised
       once, as their units would raise them. Bits 0, 1 and 3 of
       ``ERROR_STATUS`` read as set, and their counters have counted one,
       from the second clock after that. Bit 4 is ignored, and nothing is
       left armed.
   * - 6
     - Head RAMs
     - The next descriptor block written into a queue manager head RAM.
   * - 7
     - Write-back RAMs
     - The next descriptor block written into the queue manager's
       write-back buffer.
   * - 6, 7
     - None
     - Nothing is armed.

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - Bit
     - Set when
   * - 3:0
     - Port ``p`` timer resynchronized after a PTP step, or a swap on port
       ``p`` broke the cycle ID sequence and flushed its DetNet queues.
   * - 7:4
     - Port ``p`` swapped its table bank.
   * - 8
     - A single-bit memory error was corrected.
   * - 9
     - A double-bit error was found in frame data (the frame was aborted).
   * - 10
     - A double-bit error was found in a pointer (fatal until reset).
   * - 11
     - Initialization finished.

Swap control
~~~~~~~~~~~~

Each port has four registers at ``0x00100 + 0x20p``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 8 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``SWAP_CTRL``
     - RW
     - 0
     - [0] arm. While set, the port swaps bank at the boundary into the cycle
       whose boundary count is ``SWAP_TARGET``.
   * - ``0x04``
     - ``SWAP_TARGET``
     - RW
     - 0
     - Boundary count of the swap.
   * - ``0x08``
     - ``PORT_STATUS``
     - RO
     - 0
     - [0] timer running. [1] active bank. [6:4] transmit cycle ID.
       [11:8] N in force.
   * - ``0x0C``
     - ``BCOUNT``
     - RO
     - 0
     - Boundary count of the transmit cycle.

Errors and occupancy
~~~~~~~~~~~~~~~~~~~~

These registers report errors that leave state unreliable, and the use of
the cell buffer and the descriptor blocks.

.. list-table::
   :header-rows: 1
   :widths: 18 20 8 8 46

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00200``
     - ``ERROR_STATUS``
     - W1C
     - 0
     - Error causes, see below. Writing 1 to a bit clears it.
   * - ``0x00204``
     - ``ERROR_MASK``
     - RW
     - ``0x0000000F``
     - [3:0] A bit set masks the ``ERROR_STATUS`` bit of the same position.
   * - ``0x00208``
     - ``HEALTH``
     - RO
     - 0
     - [0] queue state unreliable. [1] buffer cells lost. [2] admission
       accounts unreliable. Each bit is set by its error and cleared only by
       reset.
   * - ``0x00210 + 4g``
     - ``FREE_CELLS``
     - RO
     - see text
     - [15:0] free cells of group ``g``.
   * - ``0x00220 + 4p``
     - ``RESERVE_USED``
     - RO
     - 0
     - Cells charged to the DetNet reserve of port ``p``.
   * - ``0x00230 + 4p``
     - ``RECLAIM_USED``
     - RO
     - 0
     - Cells of port ``p`` dropped at a boundary and not yet freed.
   * - ``0x00240``
     - ``SHARED_USED``
     - RO
     - 0
     - Cells charged to the shared best-effort pool.
   * - ``0x00244``
     - ``IN_FLIGHT``
     - RO
     - 0
     - Cells in flight, see below. Two's complement.
   * - ``0x00248``
     - ``BLOCKS_USED``
     - RO
     - see text
     - [15:0] descriptor blocks outside the block free supply.
   * - ``0x0024C``
     - ``GROUP_FLOOR``
     - RO
     - see text
     - [15:0] free cells that best effort leaves in every group, a quarter
       of the unused part of every reserve plus the cells that neither the
       reserves nor the shared pool take.
   * - ``0x00280 + 0x20p + 4c``
     - ``CLASS_USED``
     - RO
     - 0
     - Cells charged to the shared pool by best-effort class ``c`` of port
       ``p``, demoted frames included.

The accounts (``RESERVE_USED``, ``RECLAIM_USED``, ``SHARED_USED``,
``IN_FLIGHT`` and ``CLASS_USED``) read as 32-bit two's complement values.
Only ``IN_FLIGHT`` is ever negative, and only for a few clocks. After
initialization ``FREE_CELLS`` reads 4,096 in every group (256 in the layout
build), ``GROUP_FLOOR`` reads the same while no reserve or pool is set, and
``BLOCKS_USED`` reads 72, the tail blocks that the queue lists own after
reset. Later, with nothing queued, it reads 72 again once the blocks freed by
the last dequeues have returned to the free supply, a few clocks after the
last frame leaves its queue.

Cell occupancy
^^^^^^^^^^^^^^

Every cell of the buffer is in exactly one of three states, and the cells in
them add up to the buffer size (16,384, or 1,024 in the layout build):

.. code-block:: none

   sum FREE_CELLS + (sum RESERVE_USED + SHARED_USED + sum RECLAIM_USED) + IN_FLIGHT = total

Free
  No frame holds the cell. It is a row of its group never used since reset,
  a row on the group's free list, or a cell that a write lane holds ready for
  its next frame.

Queued
  The cell is charged to an admitted frame, from the frame's verdict until
  the cell is freed after its last read. DetNet frames are charged to their
  port's reserve, best-effort frames to the shared pool under their (port,
  class), and demoted frames move from the reserve to the shared pool under
  the demotion class. A list dropped at a boundary moves to
  ``RECLAIM_USED`` of its port until the reclaim walker frees it. A queued
  cell may already be on its way to the MAC.

In flight
  ``IN_FLIGHT`` counts the cells of frames that have no verdict yet, plus,
  for each frame between its verdict and its enqueue, the cells it has
  taken less the cells it was charged. A frame is charged at its verdict
  with the cells that its length gives (one for up to three beats, else
  ceil((beats + 3) / 4)), which is never less than the cells it takes, and
  when it is enqueued the difference moves from its account back to
  ``IN_FLIGHT``. A short frame (one to three beats) takes its one cell only
  when it is placed, after its verdict. ``IN_FLIGHT`` can therefore be
  negative, by at most one cell for each frame between its verdict and its
  enqueue. A refused frame's charge returns one clock after its verdict,
  and its cells stay in flight until its write lane frees them. A refused
  short frame never takes a cell.

So from its verdict to its enqueue an admitted frame's account holds the
frame's length-only count, and from then on exactly the cells it took.

The cells that the queue manager holds in its queues are never more than
the account of their kind: the cycle queues of port ``p`` hold at most
``RESERVE_USED[p]`` cells, and best-effort queue ``c`` of port ``p`` at most
``CLASS_USED[p][c]``. ``SHARED_USED`` is always the sum of the 32
``CLASS_USED`` registers.

Each register is sampled on one clock of the read, and the units update
them on different clocks (a cell is reported allocated, free or charged up
to three clocks after the event). Two registers read one after the other
therefore do not show one instant, and the sum above is exact from software
only while no frame is stored, decided, freed or moved, for example after
ingress has stopped and every port has drained. Within one register a read
can see these values between two updates:

* A frame is charged to its reserve or to the shared pool in the clock its
  verdict is taken, and a refused frame's cells are given back one clock
  later. For that clock the account includes the refused cells, and
  ``RESERVE_USED[p]`` can exceed ``RESERVE_CELLS[p]``, or ``SHARED_USED``
  can exceed ``SHARED_CELLS``, by the cells of the frames refused on that
  clock.
* A demotion is charged to ``SHARED_USED`` and ``CLASS_USED`` one clock
  before it leaves ``RESERVE_USED``, so the cells count twice for one
  clock. A refused demotion is charged to the shared pool for one clock and
  then taken back, and ``SHARED_USED`` can exceed ``SHARED_CELLS`` by its
  cells for that clock.

Apart from these, ``RESERVE_USED[p]`` never exceeds ``RESERVE_CELLS[p]`` and
``SHARED_USED`` never exceeds ``SHARED_CELLS``, so best effort never holds a
reserved cell. Both rules assume that you change these settings only while
the traffic they affect is stopped.

Error causes
^^^^^^^^^^^^

Each cause sets its ``ERROR_STATUS`` bit and counts in its counter (see
`Counters`_). An event and a write of 1 to the same bit on one clock leave
the bit set.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - Bit
     - Cause
     - Meaning and what follows
   * - 0
     - Lost descriptor
     - A descriptor found no room in its queue's tail blocks and was
       discarded. Its frame never leaves and is not counted as dropped, and
       its cells stay charged and are never freed. ``HEALTH`` bit 0 is set,
       and the queue and the buffer accounts are unreliable until reset.
   * - 1
     - Block overrun
     - A descriptor block returned to the block free list found it full and
       was lost. The queue manager enters its fatal state.
   * - 2
     - Queue manager fatal
     - Set on the clock the queue manager enters its fatal state, after an
       uncorrectable error in a descriptor block (read from the block RAM, a
       head RAM or a write-back RAM) or a block free-list entry, or a block
       overrun. The state lasts until reset, so the bit is set
       only once. A queue that read a bad block stops following its
       chain, so its later frames never leave and their cells and blocks are
       never freed. ``HEALTH`` bit 0 is set until reset.
   * - 3
     - Pairing error
     - Admission received a decision without a stored frame, or a stored
       frame without a decision, on some pipe. Verdicts and accounts are
       unreliable from then on, and ``HEALTH`` bit 2 is set until reset.

An uncorrectable error in a cell link or a buffer free-list entry sets
``IRQ_STATUS`` bit 10 and ``HEALTH`` bit 1, because the cells behind the
pointer are lost until reset. An uncorrectable error in a descriptor block
or a block free-list entry sets ``IRQ_STATUS`` bit 10 and ``ERROR_STATUS``
bit 2. Every such error counts once in the pointer error counter.

Descriptor blocks carry SECDED in all three queue manager memories: the
block RAM, the head RAMs that cache the first blocks of each queue, and the
write-back RAMs that hold filled blocks until they are written to the block
RAM. A corrected error in any of them sets ``IRQ_STATUS`` bit 8 and counts
in the corrected error counter, once for each block read from the block
RAM, once for each write-back entry and once for each block written into a
head RAM, however often the block is read. Errors that the queue manager
finds on one clock count once.

No traffic reaches bits 0, 1 and 3 in a correct design. The queue manager
and admission are sized so that they cannot happen, and no memory injection
causes them. ``INJECT`` code 5 raises all three at once so that you can test
the reporting path (status bits, mask, ``irq`` and counters). It sets no
``HEALTH`` bit and changes no other state. If a unit raises one of these
events on the same clock, the counter counts one.

To reach bit 2 and the pointer error counter through the descriptor-block
memory, the flipped bits must land in a block that the queue reads back from
the RAM. A cycle queue keeps its first four filled blocks in its head RAM and
reads a later block from the RAM only when a cached block has emptied, so
those four blocks must be written before the injection is armed. The frame
counts below hold only for a cycle queue that has taken no frame since
reset, because after other traffic its tail block is part-filled and the
block boundaries move. You therefore start from reset:

#. Enable port ``p`` with N of at least 4, a window with dmax of at least 2,
   a reserve of at least 40 cells, and an interface entry of the transit pipe
   with budgets that admit every frame below.
#. Early in a cycle, send 32 DetNet-transit frames of 64 bytes to port
   ``p``, all with an incoming cycle that gives d = 2. They fill the four
   blocks that the cycle queue caches.
#. Once the last of them has been accepted (100 clocks later is enough),
   write ``INJECT`` with code 3 and bit 4 set (``0x17``), and send at least
   8 more such frames within the same cycle. Frames 33 to 40 fill the fifth
   block, which is written to the RAM with two bits flipped and is not
   cached. No other queue may fill a block in between.
#. When that cycle is sent, the first cached block empties and the bad block
   is read into its place. ``ERROR_STATUS`` bit 2, ``IRQ_STATUS`` bit 10 and
   ``HEALTH`` bit 0 are set, and the pointer error counter counts one. The
   first 32 frames leave in order. The descriptors of the bad block are used
   as they decode, so the frames after them can leave changed or not at
   all, and the queues and accounts are unreliable until reset.

With a single bit (``INJECT`` = ``0x07``) in step 3 the error is corrected:
every frame leaves unchanged, ``IRQ_STATUS`` bit 8 is set and the corrected
error counter counts one.

The head RAM and write-back RAM codes reach a block that is never read from
the block RAM:

* With ``INJECT`` code 6 (``0x0D``, or ``0x1D`` for two bits) written after
  the first 8 frames of step 2 have been accepted, frames 9 to 16 fill the
  second cached block with the flipped bits. The error is found when frame
  9 reaches the head of the queue.
* With ``INJECT`` code 7 (``0x0F``, or ``0x1F`` for two bits) written before
  step 2, the first block that any queue fills is stored in the write-back
  buffer with the flipped bits. The error is found when that entry is
  written to the block RAM, a few clocks later. The copy in the head RAM
  is not changed, so every frame leaves unchanged even with two bits.

A single bit sets ``IRQ_STATUS`` bit 8 and the corrected error counter
counts one, and every frame leaves unchanged. Two bits set ``ERROR_STATUS``
bit 2, ``IRQ_STATUS`` bit 10 and ``HEALTH`` bit 0, and the pointer error
counter counts one. With code 6 frame 9 is then handled from its descriptor
as it decodes, with bits 0 and 1 flipped (its DetNet mark and the low bit of
its tag location).

Unit outputs left open
^^^^^^^^^^^^^^^^^^^^^^

A few unit outputs are not used at the top level, because no register or
counter needs them.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - Output
     - Reason
   * - Admission
     - ``drop_bytes``
     - Drops are counted in frames only. The top-level checker reads it.
   * - Admission
     - ``admit_valid``
     - Admitted frames are counted when sent.
   * - Queue manager
     - ``queue_frames``, ``queue_bytes``
     - Queue depth is reported as the peak cells of each cycle queue. The
       top-level checker reads ``queue_cells``.
   * - Queue manager
     - ``stale_drop_valid``, ``stale_drop_bytes``
     - The scheduler reports the same drop with reason stale, and it is
       counted there.
   * - Queue manager
     - ``list_drop_bytes``, ``demote_bytes``
     - Dropped and demoted lists are counted in frames only.
   * - Queue manager
     - ``reclaim_valid``, ``reclaim_port``, ``reclaim_bytes``
     - The frames of a dropped list are counted when the list is dropped,
       not when the reclaim walker takes them.

Banked port settings
~~~~~~~~~~~~~~~~~~~~

Each port has two banks of settings at ``0x10000 + 0x800p + 0x400b``. The
active bank of a port is shown in ``PORT_STATUS``. Both banks are readable and
writable at all times, and writes to the active bank take effect at once, so
you normally write the inactive bank and then arm a swap. Every field resets
to 0.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Offset
     - Name
     - Fields
   * - ``0x000``
     - ``CYCLE``
     - [3:0] N, 3 to 8. [30:16] Tc in ns, 2,000 to 20,000.
   * - ``0x004``
     - ``PHASE_LO``
     - Phase in ns, bits 31:0.
   * - ``0x008``
     - ``PHASE_HI``
     - Phase in ns, bits 63:32.
   * - ``0x00C``
     - ``WINDOW``
     - [2:0] dmin. [10:8] dmax. [18:16] PE dmin. [26:24] PE look-ahead.
   * - ``0x010``
     - ``GUARD``
     - [15:0] boundary guard in ns, 47 recommended for the MAC of the egress stream rules (egress page, Guard, gives the formula). [31:16] egress latency allowance ``A`` in ns, at least 123 (egress page, Read path latency). ``A`` must stay below the lead time, and ``A`` plus the guard plus the longest frame's wire time below Tc, or no frame is committed outside the early window.
   * - ``0x014``
     - ``LEAD``
     - [15:0] lead time of the transmit model in ns. The lead time plus the longest frame's wire time must stay below Tc (739 ns for a 9,216-byte frame at 100 Gb/s).
   * - ``0x018``
     - ``WIRE``
     - [7:0] overhead bytes per frame. [31:12] byte time in fs (80,000 at
       100 Gb/s).
   * - ``0x01C``
     - ``BOUNDARY``
     - [0] demote at boundary (0 drops). [6:4] demotion class. [10:8]
       best-effort TC of demoted frames. [21:16] best-effort DSCP of demoted
       frames.
   * - ``0x020 + 4c``
     - ``QUANTUM``
     - c = 0 to 7. [15:0] DWRR quantum of best-effort class ``c`` in bytes.
   * - ``0x040 + 4k``
     - ``CYCLE_TO_DSCP``
     - k = 0 to 7. [5:0] DSCP written for outgoing cycle ``k``.
   * - ``0x100 + 4d``
     - ``DSCP_TO_CYCLE``
     - d = 0 to 63. [2:0] incoming cycle of DSCP ``d``. [3] valid.

Interface table
~~~~~~~~~~~~~~~

The interface table has one entry per (interface, egress port) in each bank,
at ``0x20000 + 0x1000b + 0x20f + 0x8p``. An entry is two words. A write to
word 0 is held in a staging register and has no effect alone. A write to word
1 writes the whole entry, with word 0 taken from the staging register, to the
table. The staging register is shared by all entries and resets to 0. Reads
return the entry as it is in the table. After reset every entry has enable and
tag mode 0, and its offset and budgets read as unknown until written.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - [0]
     - enable
   * - 0
     - [6:4]
     - tag mode. 0 to 3 is the MPLS label depth of the cycle ID, 4 is DSCP.
       5 to 7 are treated as missing tag.
   * - 0
     - [10:8]
     - cycle offset, 0 to N − 1
   * - 0
     - [29:16]
     - cell budget per cycle
   * - 1
     - [23:0]
     - byte budget per cycle

Flow tables
~~~~~~~~~~~

In the default build the PE regulator of each pipe holds a byte and a cell
contract per cycle for every flow in each bank, and the egress port that the
flow is bound to. The tables of pipe ``q`` start at ``0x40000 + 0x10000q``.
``f`` runs from 0 to the number of flows per pipe less one (``BUILD``
[31:16]), and the address of a higher flow, or any other address of the
range, answers SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 36 8 12 44

   * - Address
     - Word
     - Bits
     - Field
   * - ``0x40000 + 0x10000q + 0x2000b + 8f``
     - 0
     - [13:0]
     - cell contract per cycle
   * - ``0x40004 + 0x10000q + 0x2000b + 8f``
     - 1
     - [23:0]
     - byte contract per cycle
   * - ``0x44000 + 0x10000q + 4f``
     -
     - [1:0]
     - egress port of the flow
   * - ``0x48000 + 0x10000q + 8f``
     -
     - [63:0]
     - over-contract counter of the flow (see `Counters`_)

A contract is written like an interface entry. A write to word 0 is held in a
staging register of its own, shared by every flow of every pipe, and a write
to word 1 writes both contracts of the flow in bank ``b``. A read of either
word, and a binding read, return the value held in the regulator. A binding
write also clears the flow's counters.

After initialization every flow has contracts of 0 in both banks and is bound
to port 0, so the frames of a flow that you have not programmed are dropped
as over contract or flow port. A flow uses the bank that its port shows. You
change contracts in the inactive bank and swap, and you change a binding
only while the flow carries no traffic. A flow table access is served by the
regulator in a table slot, so its response waits for a slot that no PE frame
takes (see the access latency above).

Counters
~~~~~~~~

Every counter is 64 bits wide and counts from 0 after reset. It is read as a
low word at its address and a high word at the address + 4. Reading a low
word copies the counter's high word into one latch, and reading any high word
returns that latch, so you read the low word first. Counters are read-only and
never wrap in practice.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Address
     - Counter
   * - ``0x80000 + 0x100p + 8r``
     - Frames dropped with egress port ``p`` and drop reason ``r`` (table
       below). r = 0 is not a reason, and its address reads 0 and answers
       OKAY. r = 22 to 31 answer SLVERR as addresses not listed.
   * - ``0x80400 + 0x40p + 0x10k``
     - Frames sent on port ``p`` of kind ``k`` (0 DetNet, 1 demoted, 2 best
       effort)
   * - ``0x80408 + 0x40p + 0x10k``
     - Bytes sent on port ``p`` of kind ``k``, in stream bytes
   * - ``0x80500 + 8p``
     - Resynchronizations of port ``p``
   * - ``0x80520 + 8p``
     - Frames demoted on port ``p``. Every demoted list counts, whether it
       is a list of a boundary or of an orphaned queue, or the stale heads
       removed by demotion.
   * - ``0x80540``
     - Corrected single-bit memory errors
   * - ``0x80548``
     - Double-bit errors in frame data
   * - ``0x80550``
     - Double-bit errors in pointers
   * - ``0x80560``
     - Clocks on which a descriptor was lost (``ERROR_STATUS`` bit 0)
   * - ``0x80568``
     - Descriptor blocks lost to a full block free list (bit 1)
   * - ``0x80570``
     - Clocks with a pairing error in admission (bit 3)
   * - ``0x80600 + 0x40p + 8c``
     - Peak cells of cycle queue ``c`` of port ``p`` since this counter was
       last read. Reading the low word clears it.
   * - ``0x90000 + 0x80f + 0x20p``
     - Late frames of interface ``f`` to port ``p``
   * - ``0x90008 + 0x80f + 0x20p``
     - Early frames of interface ``f`` to port ``p``
   * - ``0x90010 + 0x80f + 0x20p``
     - Over-budget frames of interface ``f`` to port ``p``
   * - ``0x48000 + 0x10000q + 8f``
     - Frames of flow ``f`` of pipe ``q`` that the PE regulator dropped as
       over contract (reason 8). Default build only.

.. list-table:: Drop reasons
   :header-rows: 1
   :widths: 8 30 62

   * - r
     - Name
     - Frame dropped because
   * - 1
     - runt
     - it is shorter than 60 stream bytes
   * - 2
     - giant
     - it is longer than 9,212 stream bytes
   * - 3
     - bad tkeep
     - a beat's ``tkeep`` breaks the stream rules above
   * - 4
     - bad class
     - its class is 10 to 15
   * - 5
     - no tag
     - a DetNet frame lacks the tag field its interface entry names, or the
       tag value is not a valid cycle
   * - 6
     - PE not built
     - it is DetNet-PE and the regulator is absent
   * - 7
     - IP not built
     - its interface entry names DSCP in the MPLS-only build
   * - 8
     - over contract
     - its flow is over its contract in every allowed cycle
   * - 9
     - flow port
     - its flow is bound to another port
   * - 10
     - late
     - its distance d is below dmin
   * - 11
     - early
     - its distance d is above dmax
   * - 12
     - over budget
     - its interface budget for the target cycle has no room
   * - 13
     - interface disabled
     - its interface entry is disabled
   * - 14
     - wrong pipe
     - its interface is bound to another pipe
   * - 15
     - reserve full
     - its port's DetNet reserve has no room
   * - 16
     - pool full
     - the shared pool has no room
   * - 17
     - class threshold
     - its best-effort class is over its dynamic threshold
   * - 18
     - boundary
     - it was left in its cycle queue at the boundary
   * - 19
     - stale
     - it reached the head of its queue after its cycle ended
   * - 20
     - PTP step
     - a PTP step moved its end past the boundary
   * - 21
     - port disabled
     - its port is disabled or its timer is not running

Interface counters are kept per pipe and summed when read, so they stay exact
when an interface is bound to another pipe. Over-contract drops of a DetNet-PE
flow are counted both per port and reason and in the flow's own counter, which
lies in the flow-table range of its pipe. ``f`` runs up to the number of flows
per pipe less one (``BUILD`` [31:16]), and a higher flow answers SLVERR, as does
the whole range in the MPLS-only build. The flow is the one whose contracts
the regulator used, so in the layout build a frame is counted under the low 7
bits of its ``flow`` field. Flow port drops (reason 9) are not counted per
flow, and a binding write does not clear the flow's counter. Drops
per port and reason count admission's final verdicts, the frames of lists
dropped at a boundary, and the scheduler's and rewriter's drops and time
aborts. A frame aborted for an uncorrectable data error is counted neither
as sent nor as dropped, only by the double-bit data error counter. Sent
frames and bytes are counted when the last beat of a frame that is not
aborted is taken by the MAC. A counter includes an event at most four clocks
after it. A flow counter read includes a drop when its address is transferred
11 or more clocks after the clock on which the frame's last beat was
accepted.

Reset and initialization
------------------------

Reset clears every register and counter to its reset value, clears the
interface enable bits and tag modes of both banks, and abandons frames and
accesses in flight. It drops ``m<p>_tvalid`` within a frame without a last
beat, and a beat that a pipe still holds is taken as the first beat of a
frame once the pipes open. AXI4-Stream gives an interface one reset for
both ends, so you must reset the MACs' stream inputs and the sources of the
ingress pipes with ``rst_n``. RAM contents are not cleared. Budget counter words and
interface counter words read as zero until written after reset, so no sweep
is needed. After reset the buffer fills its free lists, and in the default
build every PE regulator writes the reset value of each flow and the
statistics unit writes 0 to every flow counter (1,024 clocks, 128 in the
layout build). A flow counter read before its sweep ends returns 0.
``INIT_STATUS`` bit 0 and interrupt bit 11 show when all of these are done.
Until then the ingress pipes are held off, and interface table
writes and flow table accesses wait, while every other access completes at
once. The ingress pipes open on the clock after ``INIT_STATUS`` bit 0 is
first set, which is the clock on which interrupt bit 11 is set. Every port starts disabled, and you program a port's settings and
interface entries before you enable it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A write and a read waiting on the same clock
     - The write is served first, then the read, which sees the written
       value. A table access still waiting for initialization lets the other
       access go first.
   * - An interrupt event and a write of 1 to the same ``IRQ_STATUS`` or
       ``ERROR_STATUS`` bit on one clock
     - The bit stays set.
   * - A peak report and the read that clears the same peak on one clock
     - The peak holds the report.
   * - A counter read while its counter is counting
     - The low and high words come from one value, read on one clock of the
       access. Events on later clocks show in the next read.
   * - A write of a port's active bank while traffic flows
     - Frames whose decision point is before the clock on which
       ``s_axil_bvalid`` rises use the old value, and later ones the new.
   * - A write of an interface table entry of the active bank while its
       interface carries traffic
     - A frame decided within the write's four clocks may see the old or the
       new entry. Write the inactive bank and swap instead.
   * - A flow table write and frames of the same flow
     - A frame whose last beat is accepted before ``s_axil_bvalid`` rises
       may see the old or the new entry, and every later frame sees the new
       one. A binding write clears the counters that the later frames see.
   * - Word 0 writes of two flows before a word 1 write
     - The flow staging register is shared, so the contract written gets
       the last word 0, as for interface entries.
   * - Word 0 writes to two different entries before a word 1 write
     - The staging register is shared, so the entry written gets the last
       word 0. Write word 0 and word 1 of one entry back to back.
   * - Frames of one (interface, port) and target cycle on consecutive clocks,
       on one pipe
     - Charged in arrival order, each against the budget left by the ones
       before it.
   * - Frames of one interface on two pipes
     - Frames on the pipe the interface is not bound to are dropped as wrong
       pipe, and budgets see only the bound pipe.
   * - Frames of the four pipes decided on the same clock
     - Independent, except in admission, which checks them in pipe order.
   * - A swap at the boundary of a frame's decision point
     - The frame uses whichever bank its port shows at its decision point, for
       every setting.
   * - Two ``INJECT`` writes with go before the chosen memory is next written
     - Each write sends one request to the memory's unit, which applies its
       own rule.
