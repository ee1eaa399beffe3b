Queue manager
=============

The queue manager ``gt_queue_manager`` keeps the frame descriptors of every
egress queue. Each port owns eight cycle queues (index 0 to 7 is the cycle
ID) and eight best-effort queues (index 8 to 15 is 8 plus the class). Each
port also has two internal queues that its scheduler never sees: a drop queue,
which the reclaim engine empties into the buffer manager, and a stale queue,
which collects heads removed with the demote operation. That makes 72 queues.

A queue is a linked list of descriptor blocks of K = 8 descriptors. The head
block, a prefetched next block and two tail blocks of every queue are held in
flops. Only full blocks are written to the block RAM, and a block is read
back only to prefetch the next block of a queue. You see the head descriptor
of every queue at its port, and the queue manager accepts four enqueues and
one dequeue per port on every clock without stalling.

Ports
-----

==================  ==========================  =====================================
Port                Kind                        Use
==================  ==========================  =====================================
``clk``, ``rst_n``  input                       Clock, synchronous active-low reset
``enq``             ``gt_enq_if.queue``         Four enqueue lanes from admission
``port_if[4]``      ``gt_queue_port_if.queue``  Heads, dequeue and flush of each port
``acct_move``       ``gt_acct_move_if.queue``   Account moves of detached lists
``reclaim``         ``gt_reclaim_if.queue``     Dropped frames to the buffer manager
``cycle``           ``gt_cycle_if.user``        Bank of each port (demote class)
``cfg``             ``gt_cfg_if.unit``          Demote class, error injection
==================  ==========================  =====================================

The status outputs below are plain ports. Event outputs are high for one
clock per event.

=======================  =================  ===============================================
Output                   Width              Meaning
=======================  =================  ===============================================
``queue_frames[64]``     15                 Frames held by each visible queue
``queue_cells[64]``      15                 Cells of those frames
``queue_bytes[64]``      23                 Bytes of those frames
``peak_valid[4]``        1                  Event, a clock late: a cycle queue was detached
``peak_cycle[4]``        3                  Cycle queue of that event
``peak_cells[4]``        15                 Largest ``queue_cells`` since its last detach
``stale_drop_valid[4]``  1                  Event: a head was removed with ``DEQ_DROP``
``stale_drop_bytes[4]``  14                 Length of that frame
``list_drop_valid``      1                  Event: a detached list went to the drop queue
``list_drop_port``       2                  Its port
``list_drop_reason``     ``drop_reason_e``  ``DROP_BOUNDARY`` or ``DROP_STALE``
``list_drop_frames``     15                 Frames of the list
``list_drop_bytes``      23                 Bytes of the list
``demote_valid``         1                  Event: a detached list was demoted
``demote_port``          2                  Its port
``demote_frames``        15                 Frames of the list
``demote_bytes``         23                 Bytes of the list
``reclaim_valid``        1                  Event: a frame was accepted by ``reclaim``
``reclaim_port``         2                  Its port
``reclaim_bytes``        14                 Its length
``blocks_used``          13                 Blocks not in the free supply
``tail_overflow``        1                  Event, a clock late: a descriptor was lost
``ecc_single``           1                  Event: corrected error in a block or free entry
``ecc_double``           1                  Event: uncorrectable error in a block or entry
``fatal``                1                  Sticky after ``ecc_double`` until reset
=======================  =================  ===============================================

Enqueue
-------

An enqueue lane presented on clock t is registered and written into its queue
on clock t + 1. Enqueues of one clock into one queue are placed in lane order
(pipe 0 first), and every queue holds its descriptors in the order they were
placed. When the descriptor lands in the head block, which happens when the
queue was empty or its head block was the only block in use and had room, the
queue's ``head`` and ``nonempty`` change on clock t + 2. There is no ready,
and every lane is accepted on every clock.

A queue places a descriptor in its head block while nothing follows the head
block. Otherwise it goes into the active tail block. When the active block
fills it becomes the waiting block, and the other tail block becomes active
in the same clock, so four enqueues into one queue on every clock are
absorbed. A waiting block is written to the block RAM at the address that the
queue allocated when it wrote its previous block, and the written block
carries the address of a newly allocated block as its link. The link of a
block is therefore known before the block is written, and no block is read
and written again to join a list.

Waiting blocks leave their queues for the write-back buffer, which writes
one block a clock to the block RAM. On every clock the take arbiter looks at
the registered state of the queues and takes up to five waiting blocks, in
this order:

* every visible queue whose waiting block is urgent, which means that its
  active block holds five or more descriptors (never more than four queues),
* one drop or stale queue, in round-robin order over the eight of them,
* one other visible queue, in round-robin order.

A taken block leaves its queue on the clock it is taken, so lanes placed on
that clock may already fill the other tail block. It carries as its link a
block from the free buffer, which the queue keeps as its next write address.
A waiting block is parked instead of taken when the queue's next block is
empty and no block of the queue is in the RAM, the write-back buffer or a
read. It moves into the next block on the clock it starts to wait, or on the
clock the next block moves into the head, and it never reaches the RAM. So a
block is taken only when another block stands between it and the head. A
taken block reaches the RAM three clocks later at the earliest and stays
visible in the write-back buffer until it is written. The section
`Write-back buffer`_ shows that no descriptor is lost. If one were, it would
raise ``tail_overflow``, and the checker flags it.

Dequeue and heads
-----------------

``head[i]`` is the oldest descriptor of queue i and ``nonempty[i]`` says it
is valid. The scheduler drives the dequeue from its own register. A dequeue
presented on clock t removes the head on that clock, and ``head`` and
``nonempty`` show the next descriptor from clock t + 1. You must not dequeue one queue on two consecutive clocks, and
you must not dequeue an empty queue. Different queues of one port can be
dequeued on consecutive clocks.

==============  ===================================================
Operation       Result
==============  ===================================================
``DEQ_SEND``    The head leaves the queue manager with the commit.
``DEQ_DROP``    The head moves to the port's drop queue and raises
                ``stale_drop_valid``. Its cells move to the reclaim
                account (see Account moves).
``DEQ_DEMOTE``  The head moves to the port's stale queue, which is
                later demoted as a list.
==============  ===================================================

``DEQ_DROP`` and ``DEQ_DEMOTE`` apply to cycle queues only. Best-effort
queues are dequeued with ``DEQ_SEND``.

``nonempty[i]`` is high on every clock on which queue i holds a frame, and
low on every other clock. The frames a queue holds are counted from its
requests: an enqueue counts from its clock t + 2, a dequeue removes its frame
from clock t + 1, a detach empties the queue on the clock it moves, and a
merged descriptor counts from the clock after it is placed. This holds through
block read-back, detach and merge, and the checker asserts it against a frame
count of its own.

When the head block empties, the prefetched next block takes its place in
the same clock. A queue requests a block RAM read for its next block as soon
as that block is empty and the queue has blocks in RAM. Because a waiting
block is parked rather than taken while nothing else stands behind the head,
a queue with blocks in the RAM always has its next block loaded or on its
way, and the head refilled from it holds eight descriptors. A granted read
addresses the RAM on the next clock, the word is registered as it leaves the
RAM and decoded on the clock after, and the block joins its list four clocks
after the grant, on the clock the head may take it. The read must therefore
be granted within 10 clocks of the request, before eight dequeues at least
two clocks apart have emptied the head. A block that is still in the write-back buffer is read from
there, with the same timing. Reads are granted one a clock in three tiers,
each in round-robin order: visible queues whose head holds four descriptors
or fewer, then other visible queues, then the drop, stale and slot lists.

Flush, detach and demotion
--------------------------

The scheduler asserts ``flush_valid`` for one clock with ``flush_mask`` (the
cycle queues to detach), ``flush_demote`` and ``flush_class``. Each port has
one detach slot, a list holder of the same shape as a queue. A queue in the
mask is detached in two steps. On one clock the queue manager picks it, once
the slot is idle and the queue has no prefetch read in flight, and on the next
clock it moves the queue's whole registered state into the slot. The queue
starts that clock empty, so lanes placed in it on that clock already belong
to the emptied queue, and it takes the slot's spare block as its next write
address, so no block is allocated. ``flush_done`` is high for one clock after
the last queue in the mask has moved.

===============================  =======================================
Event                            Clocks after ``flush_valid`` on clock t
===============================  =======================================
First queue picked               t + 1 at the earliest
First queue moved                t + 2 at the earliest
``flush_done``, slot idle        t + 3
``flush_done``, slot busy        t + 3 plus the time to empty the slot
Each further queue in the mask   the time to empty the slot again
Queue with a prefetch in flight  up to 4 clocks later
===============================  =======================================

The slot is emptied by merging its descriptors, in order, into the tail of
its target queue. This is the same path that an enqueue takes, so a demoted
list fills the class queue's blocks completely and no part-filled block ever
reaches the block RAM. The merge moves up to four descriptors a clock, and
never more than the room left in the target's active block, so a block that
it fills leaves the next one short. It pauses while its target queue has a
waiting block, and while more than one block waited on the clock before,
counting the waiting blocks of the queues and the blocks of the write-back
buffer not yet sent to the RAM. It therefore uses only block RAM writes that
enqueues leave free. Slots share one merge lane in round-robin order over
ports. The slot that merges is chosen on the clock before, and it merges
only if these conditions still hold on its own clock.

A slot's target depends on its list.

====================  =====================  ==========================================
List                  Account move           Target
====================  =====================  ==========================================
Flush with demote     ask to move to shared  granted: best-effort queue ``flush_class``
                                             denied: drop queue, then move to reclaim
Flush without demote  move to reclaim        drop queue
Stale queue           ask to move to shared  granted: best-effort queue of the port's
                                             ``demote_class``, in the bank shown by
                                             ``cycle.bank``; denied: drop queue
====================  =====================  ==========================================

A demoted list raises ``demote_valid``. A list sent to the drop queue raises
``list_drop_valid`` with ``DROP_BOUNDARY`` for a flush and ``DROP_STALE``
for the stale queue. The stale queue is detached whenever its port's slot is
idle, no flush of that port is waiting, and the stale queue holds frames.
A flush has priority over the stale queue.

Account moves
-------------

The queue manager sends at most one request a clock on ``acct_move``. All
lists hold cells of a port's reserve, so ``from_shared`` is always low.

=====================  ==============  =======================================
Request                ``to_reclaim``  Answer
=====================  ==============  =======================================
Demote a list          0               ``grant`` or ``deny`` on the next clock
Reclaim a list         1               none
Reclaim dropped heads  1               none
=====================  ==============  =======================================

Cells of heads removed with ``DEQ_DROP`` are summed per port, and the sum is
sent as one reclaim move when the request port is free. Slot requests come
first, in round-robin order over ports. A slot does not merge into a class
queue before its grant, and it does not merge into the drop queue before its
reclaim move has been sent.

Reclaim
-------

The reclaim engine takes the head of each port's drop queue in round-robin
order and offers it on ``reclaim`` with ``valid`` held until ``ready``. It
passes at most one frame a clock, and each frame raises ``reclaim_valid``
with its port and length on the clock it is accepted. The buffer manager
frees the frame's cells and reports them to admission as reclaim frees.

Requests that meet
------------------

=================================================  ==============================================
Case                                               Outcome
=================================================  ==============================================
Enqueues into one queue in one clock               Placed in lane order, pipe 0 first
Merge and enqueues into one queue in one clock     Merge descriptors first, then lanes 0 to 3
Enqueue into a masked queue up to ``flush_valid``  Goes with the detached list
Enqueue into a masked queue after ``flush_valid``  Order is free, either list, up to the clock
                                                   before ``flush_done``
Enqueue on or after the clock of ``flush_done``    Goes into the emptied queue
Dequeue up to the clock of ``flush_valid``         Applied before the detach
Dequeue of a masked queue during a flush           Not allowed (asserted)
Flush while the port's slot is busy                Waits for the slot, ``flush_done`` comes later
Second ``flush_valid`` before ``flush_done``       Not allowed (asserted)
Demotion denied by a full shared pool              List goes to the drop queue, cells move from
                                                   the reserve to reclaim
Head empties as its waiting block would be taken   The block is parked in the next block and
                                                   not taken, ``nonempty`` stays high
=================================================  ==============================================

Blocks
------

The block RAM holds ``BUF_CELLS / 8 + 128 + 84`` blocks (2,260, or 340 in
the layout build). A block word holds eight descriptors and the link, with
SECDED on each 64-bit part of it. Every queue and every slot owns one allocated
block that has not been written yet (76 blocks). Takes draw their links from
a free buffer of 84 entries in front of the block free list. It is filled four
blocks a clock from a counter of never-used blocks after reset, and then one
block a clock from a free FIFO with SECDED on each entry. Each prefetch read
returns its block to the FIFO. So the queue manager needs no initialization.

Every block in the RAM is full, because only full tail blocks are written and
detached lists are merged descriptor by descriptor. A frame holds at least
one cell, so at most ``BUF_CELLS`` descriptors exist and at most
``BUF_CELLS / 8`` blocks are in the RAM. With the 76 owned blocks that is at
most 2,124 of 2,176 blocks (204 of 256 in the layout build), and block
allocation never fails. ``blocks_used`` counts every block outside the free
FIFO and the free buffer. The checker asserts that no block is taken without
room in the write-back buffer and the free buffer, and that ``blocks_used``
never passes this bound. The 84 extra blocks keep the free FIFO from running
dry while the free buffer is refilled.

This settles the repeated-demotion case of the design review. If a detached
list were appended whole, each boundary would close the class queue's
part-filled tail block and add the list's own part-filled head and tail
blocks. With one best-effort frame a cycle and one demoted frame at each
boundary, two blocks holding one descriptor each would be used per cycle, and
the 2,100 spare blocks would be gone after about 1,050 cycles while about
6,000 shared cells were still free. The case is therefore correct for whole
appends. Merging gives one block per eight descriptors whatever the pattern,
so no admission check on blocks is needed.

Write-back buffer
-----------------

The write-back buffer holds 84 blocks with their addresses. It sends the
oldest block towards the RAM on every clock where it holds one that has not
been sent, encodes it on the next clock and writes it on the clock after
that. The entry is freed when the RAM is written.

**No tail overflows.** A visible queue receives at most four enqueues a
clock, and merges pause while its block waits. It can therefore lose a
descriptor only on a clock where its block waits, its active block holds five
or more descriptors and the block is not taken. A block that fills passes at
most four descriptors on to the other tail block, because a merge stops at
the end of the block and at most four enqueues follow it. A queue becomes
urgent only through an enqueue placed while its block waits, so the four
enqueue lanes make at most four queues urgent on one clock, and the take
arbiter takes all of them on the next clock. A drop or stale queue receives
at most one descriptor a clock while its block waits (one redirected head,
merges pause), and it starts waiting with at most one descriptor in its
active block. The round robin over the eight takes it within eight clocks,
before a ninth descriptor can reach it. Both rules hold while the buffers
have room for five takes, which the next argument shows.

**Worst backlog.** Let W be the blocks in the write-back buffer, V the
waiting blocks of the 72 queue lists and A the descriptors in their active
blocks, and let P = 8 (W + V) + A. Every descriptor placed in a tail block
adds one to P. A block that fills or is taken leaves P unchanged, and a RAM
write or a waiting block that is parked or moves into its head removes
eight. A detach only removes from P.

Take the last clock t0 on which the buffer held no block that had not been
sent. No block was taken on the clock before, so every waiting block on t0
filled on that clock, and V is at most 9 (four enqueue lanes, four
redirected heads and one merge). W is at most 2, the blocks on their way to
the RAM, and A is at most 72 × 7 = 504. So P(t0) is at most 592. On every
later clock the buffer sends a block, so RAM writes fall behind the clocks
by at most two, and at most eight descriptors a clock are placed outside
merges (four enqueues and four redirected heads). Without merges P stays at
most 592 + 16 = 608. A merge runs only after a clock with at most one
waiting or unsent block, when P is at most 8 × 4 + 504 = 536, and it adds at
most 12 on its own clock. P therefore never passes 608, and W never passes
76.

The bound is not reached, because W grows only through takes and the take
arbiter takes at most two blocks a clock that are not urgent. A block
becomes urgent only after five more descriptors reach its queue, so the four
enqueue lanes make less than one urgent block a clock. The test
``qm_wb_worst`` drives the sequence behind the bound as far as the lanes
allow. It brings every visible queue to a full head, a loaded next block and
seven descriptors in its active block, and every drop queue to the same
shape with reclaim held. Then on every clock each enqueue lane closes an
active block or makes a waiting block urgent, and every port drops a head
into its drop queue. The write-back buffer peaks at 40 blocks
(``make test TESTS=qm_wb_worst``), and the checker asserts on every clock
that it never holds more than 76. The free buffer has as many entries as the write-back buffer. A take
moves one block from it to the write-back buffer, and every RAM write is
matched by a refill on the same clock, so once it has filled after reset the
free buffer holds at least as many blocks as the write-back buffer has room
for.

Errors
------

The queue manager reports four kinds of error. Each event output is high on
every clock with such an event, and ``fatal`` stays high from the clock
after its cause until reset. Nothing but reset clears the damage.

===================  ==========================  =============================================
Output               Cause                       State unreliable until reset
===================  ==========================  =============================================
``ecc_single``       A prefetched block word or  None, the data is corrected. Raised on the
                     a free FIFO entry has a     clock the block is loaded, or the clock the
                     one-bit error               entry moves into the free buffer.
``ecc_double``       The same with an            For a block, the queue that read it drops
                     uncorrectable error         that block and every block behind it in the
                                                 RAM. Its ``queue_frames``, ``queue_cells``
                                                 and ``queue_bytes`` still count the lost
                                                 frames, ``nonempty`` can be low while they
                                                 are not zero, and the lost blocks never
                                                 return, so ``blocks_used`` stays high. The
                                                 frames' cells are never reclaimed. For a free
                                                 entry, a wrong block number is handed out
                                                 and any list can be corrupted. Sets
                                                 ``fatal``.
free block overrun   A block returned by a       The block never returns to the free supply,
(no output)          prefetch read finds the     so ``blocks_used`` is one too high. Sets
                     free FIFO full, which the   ``fatal``. It can only follow corrupted
                     bound on ``blocks_used``    block numbers.
                     rules out
``tail_overflow``    A descriptor placed in a    The frame is neither sent nor reclaimed, so
                     list found both tail        its cells stay allocated in the buffer and in
                     blocks full, which the      admission's accounts. The queue's counts and
                     write-back argument rules   ``nonempty`` leave it out and stay correct.
                     out. Raised on the clock    Does not set ``fatal``.
                     after the loss, once for
                     any number of lost
                     descriptors on one clock
``fatal``            ``ecc_double`` or a free    Every queue, ``blocks_used`` and the
                     block overrun               buffer's free cells.
===================  ==========================  =============================================

``blocks_used`` is the number of blocks outside the free FIFO and the free
buffer: the 76 blocks owned by lists, blocks in the RAM and blocks in the
write-back buffer. It is registered, so it follows a change by one clock, and
reads 76 from the first clock after reset when the queue manager is empty.

When ``cfg.inject_valid`` is high with ``inject_mem`` equal to ``MEM_BLOCK``,
one bit (two with ``inject_double``) of the next block write is flipped.

Reset
-----

Reset empties every queue and slot, clears every count and event, and
returns block ownership to its reset state. No lane is lost in the first
clock after reset, because the queue manager accepts enqueues from then on.

Limits
------

* At most five waiting blocks are taken a clock, and the block RAM writes
  one a clock.
* A list merges at up to four descriptors a clock, so a long list held in a
  slot delays the next flush of its port.
* One queue can be dequeued at most every second clock.
* ``nonempty`` relies on each prefetch read of a visible queue being granted
  within 10 clocks of its request. Round-robin order grants a request within
  as many clocks as there are requests waiting in its tier and the tiers
  above it, so the rule is met while at most ten visible queues wait for a
  read at once. A scheduler that drains more queues than that at the same
  time, each as fast as allowed, can make a head run empty for a few clocks,
  and the checker flags every such clock.
