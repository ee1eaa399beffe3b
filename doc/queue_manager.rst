Queue manager
=============

The queue manager ``gt_queue_manager`` keeps the frame descriptors of every
egress queue. Each port owns eight cycle queues (index 0 to 7 is the cycle
ID) and eight best-effort queues (index 8 to 15 is 8 plus the class). Each
port also has two internal lists that its scheduler never sees: a drop list,
which the reclaim engine empties into the buffer manager, and a stale list,
which collects heads removed with the demote operation. Each port has one
detach slot that holds a list taken out of a queue at a boundary.

Every list is a chain of blocks of K = 8 descriptors in the block RAM. In
flops a list keeps only its pointers and counts and the one block it is
filling, its tail block. A visible queue also keeps its next two descriptors
in flops, the ones its scheduler sees, and caches up to four blocks of its
chain in its port's head RAM. No operation copies block contents from one
list to another: a detach hands over pointers, and a demotion re-appends the
descriptors of the detached list one by one through the target's tail block.

The queue manager accepts four enqueues on every clock into any mix of
queues, and one dequeue every second clock on each port, without a stall. A
queue that holds frames never reads as empty (see `Block reads and urgency`_).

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
``peak_valid[4]``        1                  Event, a clock late: a flushed cycle queue was taken
``peak_cycle[4]``        3                  Cycle queue of that event
``peak_cells[4]``        15                 Largest ``queue_cells`` since its last detach
``stale_drop_valid[4]``  1                  Event, a clock late: a head left by ``DEQ_DROP``
``stale_drop_bytes[4]``  14                 Length of that frame
``list_drop_valid``      1                  Event: a detached list went to the drop list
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
``blocks_used``          13                 Blocks outside the free supply
``tail_overflow``        1                  Event, a clock late: a block fill found no room
``block_overrun``        1                  Event, a clock late: a freed block found no room
``ecc_single``           1                  Event: corrected error in a block word or free entry
``ecc_double``           1                  Event: uncorrectable error in a word or entry
``fatal``                1                  Sticky after ``ecc_double`` or an overrun
=======================  =================  ===============================================

Storage
-------

The lists are numbered per port: visible queues 0 to 15, the drop list 16
and the stale list 17, then one slot per port. Each list has the state below
in flops. A block is named by its number in the block RAM, and a position by
a block and an index from 0 to 7.

==========================  ==============================  ====================================
State                       Lists                           Meaning
==========================  ==============================  ====================================
frames, cells, bytes        all                             Counts of the descriptors held
read block, read index      all                             Position of the oldest descriptor
tail block, tail count      queues, drop and stale lists    Block being filled and its fill
tail descriptors (8)        queues, drop and stale lists    Contents of the tail block
last block, last count      slots                           Last block of the chain and its fill
head descriptors (2)        visible queues                  The next two descriptors, and how many
slot ring (4)               visible queues                  Cached blocks: number, bank, valid
fetch block, uncached       visible queues                  First block not cached, chain blocks
                                                            after the cache
read in flight, generation  visible queues                  Block read outstanding, detach count
==========================  ==============================  ====================================

The tail block's number is taken from the free supply when the tail block
starts, so the link of the block before it is known before it is written. A
list's chain runs from its read block through its links to its tail block
(to its last block for a slot). Every block of a visible queue's chain is
full except that its read block may be partly consumed, because a visible
queue is only ever appended to through its tail block. The chain of a slot
also has a partly filled last block, the tail block written at the detach.

Memories
~~~~~~~~

=================  ======================================  ===========================================
Memory             Organization                            Use
=================  ======================================  ===========================================
Block RAM          ``BUF_CELLS / 8 + 288`` words of eight  Every block of every chain. One read and one
                   descriptors, a link and SECDED, 1R1W    write a clock.
Head RAM           Per port five banks of 64 block code    Cached blocks of the 16 visible queues, 4
                   words, 1R1W                             per queue.
Write-back data    Nine RAMs of 68 block code words, 1R1W  Filled blocks on their way to the block
                                                           RAM, one RAM per append source.
Free FIFO          ``BUF_CELLS / 8 + 288`` block numbers   Blocks returned to the free supply
                   with SECDED, 1R1W
=================  ======================================  ===========================================

Word q × 4 + s of a head RAM bank belongs to slot s of queue q. A cached
block is written to the bank of its source, and the slot ring records the
bank. Banks 0 to 3 take the blocks that enqueue lanes 0 to 3 fill for a
short queue, and bank 4 takes block reads and merges. So every block written
into a port's head RAM on one clock goes to its own bank.

A head RAM word is registered on the clock given below for its write and
reaches the RAM on the next clock, because the code words of the fills come
late in their clock and the banks of the four ports lie far apart. A read on
that next clock of the word being written takes it from the register, so
the queues see every word as written on the clock of its write. The
write-back RAMs are written a clock late in the same way (see `Write-back
buffer`_).

Every filled block is written to the block RAM, a short queue's block
included, so the block RAM always holds every written block of every chain
and the head RAM is only a cache. A block returns to the free supply when
its last descriptor leaves the list (by a dequeue, a merge or reclaim), not
when it is read.

Block code
~~~~~~~~~~

A block is encoded once, on the clock it fills. A merge places its
descriptors through the target's tail block, so a merged block is encoded
in the same way. The code word covers the eight descriptors and the link.
It is cut into seven parts, six of 64 bits and a last one of 44 bits (the
last 32 descriptor bits and the link), and each part carries its own SECDED
check bits, 483 bits in all. Code bit 0 is bit 0 of the block's first
descriptor. The same code word is written into the block's write-back row,
into a head RAM when the block is cached, and from the write-back buffer
into the block RAM, so a block keeps its code from its fill to its last
read.

A block that a redirected head completes is registered on the clock it
fills and encoded on the next clock, because the redirected descriptor comes
from the dequeue port through the head select late in the clock. Such a
block is never cached in a head RAM, and its write-back row is written a
clock after its push (see `Write-back buffer`_).

Every read of the three RAMs is decoded.

==============  =======================================  ===========================================
RAM             Read                                     Use of the decoded word
==============  =======================================  ===========================================
Head RAM        A queue's read of its next head          The corrected descriptors load the head
                position, decoded on the clock the word  descriptors.
                comes out
Write-back      The read of the entry sent to the block  The corrected code word goes to the write
                RAM, decoded on the clock the word       stage, and the corrected block to a block
                comes out                                read that hit the entry.
Block RAM       A block read, decoded on the clock       The corrected block lands.
                after the word comes out
==============  =======================================  ===========================================

A word with a single error is passed on corrected, the bit in error put
right whether it is a data or a check bit. A word with a double error is
passed on as it decodes, with its check bits computed afresh, so its
descriptors stay wrong but its copies hold a valid code word. Either way an
error is found only in the RAM where it arose, and counts once. A block that
lands from a block read is written into the head RAM as its corrected code
word.

Decoding adds no clock to any path. The head RAM word is decoded on the
clock it comes out, and the block read timing below is unchanged, so the
urgency argument holds as it stands.

Enqueue
-------

An enqueue lane presented on clock t is registered and placed into its queue
on clock t + 1. The lane's queue number is decoded before the register, so
every queue has its own registered valid flag for each lane. Enqueues of one clock into one queue are placed in lane order
(pipe 0 first), and every list holds its descriptors in the order they were
placed. If the queue held no descriptor, ``head`` and ``nonempty`` show the
new one on clock t + 2. There is no ready, and every lane is accepted on
every clock.

A list takes up to nine descriptors a clock, in this order: up to four from
the merge lane, the four enqueue lanes, and one redirected head for a drop or
stale list. They are written to the tail block from the tail count on. When
the tail block fills, on the same clock:

* the filled block goes into the write-back buffer, linked to a fresh block
  from the free supply,
* the descriptors past its end start the fresh block as the new tail block,
* for a short visible queue, the filled block is also written into a free
  slot of the queue's head RAM, in the bank of the lane that completed it.

A drop or stale list holds a redirected head in a register for one clock,
because the dequeue that redirects it arrives late in its clock. The head is
written into the tail block on the next clock ahead of that clock's merge
lanes, so the list keeps the order of its requests, and it counts in the
list from the clock after its dequeue like any other placement. A detach on
the clock it waits takes it with the list, as the last descriptor of the
list's last block, which is then full if the tail block held seven.

A visible queue is short while it has no uncached chain block and a slot
that neither a cached block nor a read in flight takes, so that the filled
block is the next block after its cache. A list
fills at most one block a clock, because it holds at most seven descriptors
before the clock and takes at most eight (four merged and four enqueued, or
a held head and four merged) on it. The clock's fills are numbered by their source (enqueue lanes 0 to 3,
the slot operation, the redirect of ports 0 to 3), which picks their
write-back data RAM.

Dequeue and heads
-----------------

``head[i]`` is the oldest descriptor of queue i and ``nonempty[i]`` says it
is valid. The head slots hold data and are not reset, so the head of an
empty queue can be unknown in simulation, and a reader qualifies it with
``nonempty[i]`` before any state takes its value. The scheduler drives the
dequeue from its own register. A dequeue
presented on clock t removes the head on that clock, and ``head`` and
``nonempty`` show the next descriptor from clock t + 1. A port dequeues at
most once every two clocks, and you must not dequeue an empty queue. The
checker asserts both.

==============  ===================================================
Operation       Result
==============  ===================================================
``DEQ_SEND``    The head leaves the queue manager with the commit.
``DEQ_DROP``    The head moves to the port's drop list and raises
                ``stale_drop_valid``. Its cells move to the reclaim
                account (see Account moves).
``DEQ_DEMOTE``  The head moves to the port's stale list, which is
                later demoted as a list.
==============  ===================================================

``DEQ_DROP`` and ``DEQ_DEMOTE`` apply to cycle queues only. Best-effort
queues are dequeued with ``DEQ_SEND``.

Each visible queue holds its next two descriptors in flops. A dequeue moves
the second one up, and the descriptor after it is loaded from the first of
these sources that holds it:

* a block written into the queue's cache on this clock (a block read that
  lands, or a short queue's filled block), which is written through,
* the queue's tail block, with this clock's placements, while the read
  position is in it,
* the head RAM, read on the clock of the dequeue in the slot that holds it,
  with the word in the flops one clock later.

Each port's head RAM has one read a clock, which the port's dequeue uses.
No other queue of the port ever needs it. A queue asks for the read whenever
its next head position lies in a cached block whose word it does not hold,
without regard to its dequeue, and the head RAM takes the request of the
dequeued queue. The dequeue, which arrives late in the clock, therefore only
selects a request. A queue's heads fall below two only
by a dequeue, whose own read is answered on the next clock, when exactly one
descriptor is wanted and it lies in the block that was read. After reset or
a detach the heads load from the tail block and this clock's placements,
which span two blocks, or straight from a landing block, so the next head
position of a queue that is not dequeued is never in a cached block whose
word is missing. The head RAM read and every block read carry the queue's generation, and a
result whose generation no longer matches is dropped. When the last
descriptor of the read block leaves, the read position moves to the next
cached block, or into the tail block, and the finished block returns to the
free supply.

``nonempty[i]`` is high on every clock on which queue i holds a frame, and
low on every other clock. The frames a queue holds are counted from its
requests: an enqueue counts from its clock t + 2, a dequeue removes its frame
from clock t + 1, a detach empties the queue on the clock it moves, and a
merged descriptor counts from the clock after it is placed. The checker
asserts it against a frame count of its own.

Block reads and urgency
-----------------------

A visible queue asks for a block read while it has a chain block after its
cache and a slot that no cached or incoming block takes. It reads its fetch
block, the first block after its cache, and the block lands in its next
free slot. One read is granted a clock, and the clocks belong to the ports
in turn: on clock c the read goes to port c mod 4 when one of its queues
asks, and otherwise to the merge or reclaim reader.

Among the queues of a port, the grant goes to the one with the fewest
promised descriptors, where the promised count L is the number of cached
descriptors from the read position plus eight while a read is in flight.
Ties go to the lowest queue. The grant is taken on clock c from the
registered state of that clock, so it sees every dequeue up to clock
c − 1.

==============================================  ========================================
Step of a read granted on clock c               Clock
==============================================  ========================================
Block RAM read, write stages matched            c + 1
Block RAM word out, write-back entries matched  c + 2
against the registered block number
Word decoded, or a hit entry's word read and    c + 3
decoded, and registered
Block written into the head RAM (bank 4), the   c + 4
queue's slot ring, fetch block and the head
descriptors updated
==============================================  ========================================

A queue may be granted again on the port's next turn, c + 4, if it still
asks once its read in flight is counted as landed (a slot left and an
uncached block after it), and its fetch block is taken on clock c + 5 from
the link that landed on c + 4.

**No queue that holds frames reads as empty.** Take one port and cut time
into steps of four clocks, each ending with the port's read turn. In a step
the port dequeues at most twice, and the turn grants one read if a queue
asks. For each of the 16 queues define the deficit d = 32 − L. A queue with
an uncached block and a free slot has d ≥ 8 and asks. A queue that does not
ask has d ≤ 7: either its four slots are taken, so only its read block is
partly consumed, or it has no uncached block. In the second case let d be
its read index instead, which is what its deficit will be on the clock a
fill puts a block in its chain, because a short fill goes to the cache
while a slot is free. With this definition a dequeue raises one d by at
most one, a short fill or a finished block only lowers d, and a grant
lowers the largest d by eight whenever the largest is 8 or more. The
deficits therefore play the cup game in which a filler pours at most
p = 2 a step and the emptier takes 8 from the fullest cup.

Let x1 ≥ x2 ≥ … ≥ x16 be the deficits after a turn, and Sk the sum of the k
largest. Then after every turn, for k = 1 to 16,

   Sk ≤ Bk = 8k + 2k(H16 − Hk), with Hk = 1 + 1/2 + … + 1/k.

It holds at reset, where every d is 0. Suppose it holds after a turn, and
let y be the deficits before the next grant, so that the sum of any k of
them has grown by at most 2. If every y is below 8, every Sk is below 8k.
Otherwise the grant lowers y1, the largest. If the new value of y1 is among
the k largest afterwards, Sk ≤ (Bk + 2) − 8 ≤ Bk. If not, the k largest are
y2 to y(k+1), whose sum is at most the sum of the k + 1 largest y less y1,
and y1 is at least their average, so

   Sk ≤ (B(k+1) + 2) × k / (k + 1) = 8k + 2k(H16 − H(k+1) + 1/(k + 1)) = Bk.

So after every turn no deficit is above B1 = 8 + 2(H16 − 1) = 12.76, and
between turns none is above 14. Every queue of a port therefore has L ≥ 18
on every clock. A read in flight lands within four clocks, so at least ten
descriptors are cached and the head descriptors never run dry: a dequeue on
clock t is followed by the head RAM read of that clock, and the next
dequeue of the queue comes on t + 2 at the earliest. The argument holds for
any mix of queues and operations, stale removals and merges included,
because each of them is a dequeue or a fill, and for every port at once,
because ports do not share turns. The bound needs four slots. With two
slots d ≤ 14 would allow L = 2 before a read lands, which the grant latency
does not cover.

Merge and reclaim reads use the turns that no visible queue takes. Each of
them has at most one read in flight.

Write-back buffer
-----------------

The write-back buffer has 68 entries. An entry holds in flops its block
number, its source and whether it is live, and its block code word lies in
row e of its source's RAM, so that the nine fills of one clock never write
one RAM. Free entries are handed out from a ring of entry numbers. Each
clock the buffer sends one live entry towards the block RAM: the entry that
a block read hits on that clock, or otherwise the lowest-numbered live
entry. Only one write-back RAM is read a clock. The entry's code word comes
out on the next clock, the decode stage, where it is decoded and corrected.
It is written on the clock after, and the entry returns to the ring when it
is written. On the clock of the block RAM read, the block number is
compared with the two write stages: a hit on the decode stage takes that
stage's corrected word, and a hit on the write stage, on the clock of its
write, takes the code word held in that stage. On the next clock the
registered block number is compared with the decode stage again and with
every unsent entry, because the block number arrives too late in its own
clock to meet 68 entries. A hit on the decode stage takes its corrected
word, and a hit on an unsent entry sends that entry, whose word is read from
its RAM, decoded and registered on the clock after, in place of the block
RAM word. A block written on the clock before the RAM read is read from the
block RAM.

Every fill's row is written on the clock after its push, from its
registered code word, or for a redirect fill from the code word made on that
clock. If its entry is sent on that clock, the RAM read misses the write, so
the code word being written is registered and taken in place of the RAM
word. A block read can not hit such an entry before the row is written,
because a read of a block filled on clock t reaches its entry match on t + 3
at the earliest.

A freed block may be reused before its entry is written. The block number of
each block that enters the free FIFO is therefore compared with the entries,
and a matching unsent entry is marked dead: it is retired without a write and
never matches a read. A block already in the write stages is written before
its number can come back from the free FIFO to a fill, so its write stays.

A merge is granted only while at most one entry is unsent and at most one
block is pushed on the clock of the grant, so that at most one entry is
unsent on the next clock, when the merge is placed. Merges therefore only
use writes that fills leave free. A detach does not wait. Between two clocks with at most one
unsent entry each port moves at most one list, because its slot must then
be emptied by merges, so detaches add at most four entries to the bound
below.

**Depth.** Let U be the entries not yet sent. Take a clock t0 on which a
slot operation may push, so U ≤ 1 before it, and the clocks t0 + 1 to
t0 + n during which U stays above 1. In those clocks one entry is sent a
clock, and only fills push. Enqueue fills need the seven descriptors that
each of the 64 visible tail blocks may hold at t0 plus four enqueues a
clock, and a lane completes at most one block a clock, so at most
min(4n, 56 + n/2) of them. Redirect fills come from at most one dequeue a
port every two clocks into the 8 internal lists, which hold at most eight
descriptors each at t0 (seven in the tail block and a held redirected head),
so at most min(4n, 8 + n/4). Their sum less n is
largest at n = 16, where it is 64 + 12 − 16 = 60. So U never passes
1 + 1 + 60 + 4 = 66, and with the two sent entries not yet written, at most
68 entries are held. The free supply keeps one block for every fill (see
`Blocks`_), so no fill ever finds the buffer or the free supply empty. If one
did, the block and its descriptors would be lost, ``tail_overflow`` would
rise a clock later, and the checker flags it.

Flush, detach and demotion
--------------------------

The scheduler asserts ``flush_valid`` for one clock with ``flush_mask`` (the
cycle queues to detach), ``flush_demote`` and ``flush_class``. A queue in the
mask is detached in two steps. On one clock the queue manager picks it, once
the port's slot is idle, and on the next clock it moves it, when the slot
operation of that clock is its own. A moved queue takes at most four
enqueues on the clock of its move, fewer than a block holds, so a move never
meets a fill of the same queue. The move writes the queue's tail block
as the last block of the list (with its fill), hands the read position,
last block, counts and that fill to the slot, and starts the queue again
empty with a fresh tail block. The queue's cache and head descriptors are
dropped and its generation advances, so a block read or head RAM read still
in flight for it is discarded when it lands. Lanes placed in the queue on
the clock of the move already belong to the emptied queue. A queue that
holds no frame is not moved. It is taken on the clock it is picked, and its
peak is still reported. ``flush_done`` is high for one clock after the
last queue in the mask has moved.

Every queue of the mask raises ``peak_valid`` once, a clock after it is
moved or taken, with the largest ``queue_cells`` since its last report. The
checker asserts that every masked queue reports its peak by ``flush_done``.

===============================  =======================================
Event                            Clocks after ``flush_valid`` on clock t
===============================  =======================================
First queue picked               t + 1 at the earliest
First queue moved                t + 2 at the earliest
``flush_done``, slot idle        t + 3, up to t + 6 when other ports
                                 move on the same clocks
``flush_done``, slot busy        the same plus the time to empty the slot
Each further queue in the mask   the time to empty the slot again
===============================  =======================================

The time to empty a slot is set by the merge reader. Each slot has one block
read in flight and one staged block, and a read takes four clocks from its
grant to its landing plus the wait for a free turn, so a slot merges at most
eight descriptors in about five clocks, and the slots of the four ports
share the turns that visible queues leave free. A mask of eight full queues
after a resynchronization therefore holds the port's ``flush_done`` for
about 0.6 clocks a descriptor of the queues in the mask, 1,250 clocks for
2,000 descriptors.

One slot operation runs a clock, over all ports: a move first, in
round-robin order over ports, then a merge. A merge is granted one clock
before it is placed, and only when no slot will ask to move on the clock of
its placement, so moves keep their clocks. A move does not wait for the
write-back buffer, so a port whose slot is idle moves its first queue on
t + 2 and signals ``flush_done`` on t + 3, plus one clock for each other
port that moves on the same clocks (at most three). A merge waits while more
than one write-back entry is unsent, or while the clock of its grant pushes
more than one block. Under the fill rates of the depth
argument that wait can last about 260 clocks, because the unsent count falls
only by one less the fill rate each clock.

The merge reader empties a slot. It reads the slot's chain block by block
into a one-block staging buffer of its own, frees each block as it lands, and
merges the descriptors in order into the tail block of the target, up to
four a clock. The merge lanes are granted and registered on one clock and
placed on the next, so that placement and the write-back allocation start
from flops. Every list that a merge can reach has its own registered valid
flag for each merge lane. A merge takes no more descriptors than the target's tail block
had room for on the clock of its grant. Enqueues of that clock can move the
target's fill, so a merge may complete the tail block and start the next
one, which is a single fill. It skips the descriptors of the first block
before the slot's read index, and those of the last block from its fill on.
A merge is not granted when a block read will land in the target's port on
the clock of its placement, because both would write bank 4 of that head
RAM. The slot's frame count drops on the clock of the placement. Its reads
use turns that no visible queue takes.

A slot's target depends on its list.

====================  =====================  ==========================================
List                  Account move           Target
====================  =====================  ==========================================
Flush with demote     ask to move to shared  granted: best-effort queue ``flush_class``
                                             denied: drop list, then move to reclaim
Flush without demote  move to reclaim        drop list
Stale list            ask to move to shared  granted: best-effort queue of the port's
                                             ``demote_class``, in the bank shown by
                                             ``cycle.bank``; denied: drop list
====================  =====================  ==========================================

A demoted list raises ``demote_valid``. A list sent to the drop list raises
``list_drop_valid`` with ``DROP_BOUNDARY`` for a flush and ``DROP_STALE``
for the stale list. The stale list is detached whenever its port's slot is
idle, no flush of that port is waiting, and the stale list holds frames. A
flush has priority over the stale list.

Because merges go through the target's tail block, a visible queue's chain
holds only full blocks, and a partly filled block exists only as the first
and last block of a slot's list. The repeated demotion of one frame a cycle
into an idle class (design review, queue manager storage, case 18) uses one
block per eight demoted frames.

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
queue before its grant, and it does not merge into the drop list before its
reclaim move has been sent.

Reclaim
-------

The reclaim engine takes the oldest descriptor of each port's drop list in
round-robin order over ports and offers it on ``reclaim`` through a
two-entry buffer, with ``valid`` held until ``ready``. It passes at most one
frame a clock, and each frame raises ``reclaim_valid`` with its port and
length on the clock it is accepted. The buffer manager frees the frame's
cells and reports them to admission as reclaim frees.

A drop list's descriptors are taken from a one-block staging buffer per
port, refilled by a block read of the list's read block, or straight from
the tail block while the read position is in it. A staged block returns to
the free supply when it is read.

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
Detach while the queue's block read is in flight   The read lands with an old generation and is
                                                   dropped; the block stays in the slot's chain
Block read of a block still in the write-back      Served from the write-back entry
buffer
Flush while the port's slot is busy                Waits for the slot, ``flush_done`` comes later
Second ``flush_valid`` before ``flush_done``       Not allowed (asserted)
Demotion denied by a full shared pool              List goes to the drop list, cells move from
                                                   the reserve to reclaim
=================================================  ==============================================

Blocks
------

The block RAM holds ``BUF_CELLS / 8 + 288`` blocks (2,336, or 416 in the
layout build). A block word holds eight descriptors and the link, with
SECDED on each 64-bit part of it.

Every queue, drop list and stale list owns its tail block (72 blocks). A
frame holds at least one cell, so at most ``BUF_CELLS`` descriptors exist,
and all blocks but a list's read block and tail block are full, except the
first and last block of a slot's list. The blocks outside the free supply
are therefore at most ``BUF_CELLS / 8`` full blocks, 72 tail blocks, 72 read
blocks, 8 slot blocks, the 4 blocks freed by dequeues on the clock before
and the 52 freed blocks that may wait to enter the free FIFO,
2,256 in all (336 in the layout build). ``blocks_used`` counts them, reads
72 when the queue manager is empty and its return queue has drained, and the
checker asserts that it never passes the bound. With the 78 blocks of the
free buffer that makes at most 2,334 of 2,336 blocks (414 of 416), so the
free FIFO never overflows and never runs dry while a block is free.

Free supply
~~~~~~~~~~~

Fills and detaches take their fresh blocks from a free buffer of 78 block
numbers in flops, up to ten a clock. The buffer is filled four a clock from a
counter of never-used blocks after reset, then one a clock from the free
FIFO, so the queue manager needs no initialization. Each take pushes one
write-back entry, and each write returns an entry while the buffer gains a
block, so once filled the free buffer and the held write-back entries
together stay at 78 or more, and at least ten blocks are free for every
clock.

A block freed by a dequeue is returned on the clock after the dequeue,
because the dequeue decision leaves no time to reach the return queue in the
same clock. The queue registers only that its read block finished, and takes
the block number from its slot ring on the next clock, which still holds it
because the landings and short fills of the dequeue's clock go to other
slots. Freed blocks enter a return queue of 52 block
numbers in flops, which writes one a clock into the free FIFO. A port frees a block only when one of
its dequeues finishes a read block, so at most once every two clocks, and
its 16 queues start with at most 16 nearly finished read blocks, so the
ports free at most min(2n + 4, 64 + n/4) blocks in n clocks. A merge or reclaim read, which frees its block, is
issued only while the return queue holds eight or fewer, and at most four
reads are in flight, so the queue never holds more than 8 + 4 + 38 = 50.
This delays every port by the same clock, so the ports' bound holds for the
blocks entering the queue as well.

Errors
------

The queue manager reports four kinds of error. Each event output is high on
every clock with such an event, and ``fatal`` stays high from the clock
after its cause until reset. Nothing but reset clears the damage.

===================  ==========================  =============================================
Output               Cause                       State unreliable until reset
===================  ==========================  =============================================
``ecc_single``       A word read from the block  None, the word is corrected.
                     RAM, a head RAM or a
                     write-back RAM, or a free
                     FIFO entry, has a one-bit
                     error
``ecc_double``       The same with an            The word is used as it decodes, so the
                     uncorrectable error         descriptors and the link of a block can be
                                                 wrong and the list that holds it can be
                                                 corrupted. A wrong free entry hands out a
                                                 wrong block and can corrupt any list. Sets
                                                 ``fatal``.
``block_overrun``    A freed block finds the     The block never returns, so ``blocks_used``
                     return queue full, which    is one too high. Sets ``fatal``. Raised a
                     its bound rules out         clock later.
``tail_overflow``    A fill found no write-back  The filled block's descriptors are lost and
                     entry or free block, which  the list's chain is broken. Does not set
                     the depth argument rules    ``fatal``.
                     out. Raised a clock later
``fatal``            ``ecc_double`` or an        Every list, ``blocks_used`` and the
                     overrun                     buffer's free cells.
===================  ==========================  =============================================

A single and a double error are both found by the decode of a read (see
`Block code`_) and raised as below. Errors found on one clock raise each
event once, so they count once.

=================  ==============================================  ===============================
Memory             Raised                                          How often
=================  ==============================================  ===============================
Block RAM          On the clock the block lands, c + 4 for a read  Once for every block read
                   granted on clock c                              that finds the error
Write-back RAM     Two clocks after the entry is sent, the clock   Once, when the entry is sent
                   after its word is decoded
Head RAM           Two clocks after the read, the clock after its  Once for every word written
                   word is decoded                                 into the head RAM, on the first
                                                                   read that finds the error
Free FIFO          On the clock the entry moves into the free      Once for every entry
                   buffer
=================  ==============================================  ===============================

A head RAM word is read for each descriptor it gives to the head
descriptors, so one flipped bit would be found up to eight times. A flag for
each word of each port, cleared when the word is written and set when a
read finds an error in it, keeps the later reads of the word from raising
the event again. The word is still corrected on every read.

An entry that is retired unwritten, because its block was freed first, is
never read, so an error in it is never seen. A block RAM word is read again
by a second block read of the same block, for example by the merge reader
after the queue that had read it into its cache was detached, and each such
read counts its error again.

Error injection
~~~~~~~~~~~~~~~

When ``cfg.inject_valid`` is high, one bit (two with ``inject_double``) of
the next write to the memory chosen by ``inject_mem`` is flipped. The
flipped bits are code bits 0 and 1, which are bits 0 and 1 of the block's
first descriptor (``detnet`` and the low bit of ``tag_loc``). The injection
stays armed until that write.

=================  ==================================  ===========================================
``inject_mem``     Next write                          When the error is seen
=================  ==================================  ===========================================
``MEM_BLOCK``      Block RAM                           When that block is read back from the block
                                                       RAM
``MEM_HEAD``       Head RAM, in the lowest port that   When a queue reads that word from the head
                   writes its head RAM on that clock,  RAM
                   and in it the lowest bank
``MEM_WRITEBACK``  Write-back RAM, in the lowest       When the entry is sent towards the block
                   source that pushes on that clock    RAM
=================  ==================================  ===========================================

A block that a short queue caches is dequeued from the head RAM and never
read back from the block RAM. A visible queue reads a block from the block
RAM only if the block was filled while the queue's four slots were taken,
for example the fifth block of a queue that nothing has dequeued yet. Any
read of a head RAM word finds its error. The flipped bits belong to the
block's first descriptor, which a queue takes from the head RAM only if it
reaches the block after the block was cached, for example in its second
block. The first descriptors of a queue's first block are taken from the
tail block before it fills. A write-back entry is sent within a few clocks
of its push unless fills keep the buffer busy.

With a single error every descriptor leaves unchanged. With a double error
the block's first descriptor leaves with bits 0 and 1 flipped when it is
taken from the word in error, and the queue manager is fatal.

Properties checked
------------------

The bound checker ``gt_queue_manager_checker`` asserts the properties below
in every simulation that contains the queue manager. The formal proofs
(``make formal``) prove the same assertions at a small size, on the whole
unit to a bounded depth and on one visible queue to a deeper bound
(Verification, Formal proofs).

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Property
     - Checked by
   * - A followed descriptor leaves every list it enters (a queue, a drop
       or stale list, a slot) exactly once, at its place in order, and
       appears on no other lane or pop. It is neither lost nor duplicated
       through enqueue, dequeue, detach, merge, redirect and reclaim.
     - ``a_order_pop``, ``a_order_lane``, ``a_order_left``,
       ``a_order_held``, the ``qm_queues`` and ``qm_flush`` proofs, and
       the ``k2_order`` proof of one queue
   * - Each visible queue counts the descriptors placed in it less those
       dequeued, and all lists and slots together hold what entered less
       what left.
     - ``a_frames_match``, ``a_frames_conserved``, the ``qm_queues`` and
       ``qm_flush`` proofs, and ``k2_heads``
   * - No queue that holds frames reads as empty, and no empty queue shows
       a head.
     - ``a_never_hidden``, the ``qm_queues`` and ``qm_flush`` proofs, and
       ``k2_heads``
   * - Blocks in use, unsent write-back entries and the return queue stay
       within their bounds, and a fill always finds a block.
     - ``a_block_bound``, ``a_unsent_bound``, ``a_return_bound``,
       ``a_no_tail_overflow``, ``a_free_fifo_room``, ``a_wb_hit_one`` and
       the ``qm_queues`` and ``qm_flush`` proofs
   * - Every queue of a flush reports its peak once, by ``flush_done``, and
       no queue is dequeued on the clock it moves.
     - ``a_peak_of_masked``, ``a_peak_before_done``, ``a_no_pop_at_move``
       and the ``qm_flush`` proof

Reset
-----

The unit enters and leaves reset one clock after ``rst_n``. It takes
``rst_n`` into registers at its boundary, and every block inside it, common
blocks included, is reset and gated by one of these copies. No logic cone,
RAM enable or output of the unit starts at the ``rst_n`` port. This is done
because ``rst_n`` arrives 40 % of the period into the clock and would
otherwise have to spread across the whole unit, through RAM enables and
FIFO gates, within the rest of that clock. The copies below hold the same
value, and each one keeps its fan-out within its own part.

=====================  ==================================================
Copy                   Parts it resets and gates
=====================  ==================================================
``queue_rst_n[p]``     The 16 visible queues, the drop list and the stale
                       list of port p, and its ``stale_drop_valid``
``head_rst_n[p]``      The head RAM of port p
``store_rst_n``        The block store (block RAM, free FIFO, returns)
``wb_rst_n``           The write-back RAM and its entries
``detach_rst_n``       The detach slots, merges and account moves
``unit_rst_n``         Enqueue registers, read arbiter and tracking,
                       reclaim, error reporting
=====================  ==================================================

While the unit is in reset, it empties every list and slot, clears every
count and event, and returns block ownership to its reset state: list i owns
block i as its tail block. RAM contents are never read before they are
written. ``rst_n`` must be held low for at least two clocks, so that the unit
is in reset for at least one. On the first clock after power-up the reset
registers hold no known value, so a RAM of the unit can be read or written at
any row, even one past its depth. This is harmless because no RAM content is
assumed. The queue manager accepts enqueues from the
second clock after ``rst_n`` rises.

On the first clock on which ``rst_n`` is low, the unit still runs, and its
registered outputs show that clock on the next one. On the first clock after
``rst_n`` rises, the unit is still in reset and its outputs keep their reset
values. The rest of the chip is not affected by this, for the reasons in the
table below. Every unit that drives this one takes ``rst_n`` directly, except
the buffer manager, which takes it one clock late as this unit does.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Other side and why the delay is harmless
   * - ``enq``
     - Admission is in reset from the first clock of ``rst_n``, so its lanes
       are low on the unit's own reset clock and nothing is lost. After
       reset no frame reaches admission until the ingress pipes open, more
       than 30 clocks after the buffer manager leaves reset, so no enqueue
       comes while the unit is still in reset.
   * - ``deq_valid``, heads and ``nonempty``
     - The egress schedulers are in reset on the first clock of ``rst_n`` and
       ignore the heads shown then. They register their dequeues, so the
       dequeue they present on the unit's reset clock comes from their own
       reset state and is low. After reset the heads are not valid and every
       queue reads as empty, so no scheduler dequeues before the unit runs.
   * - ``flush_done``, ``peak_valid``, ``acct_move.req``
     - A flush of clock t0 is answered on t0 + 3 at the earliest. An answer
       that is due on the first clock of ``rst_n`` is shown to the
       schedulers and admission while they are in reset, and a later one is
       cleared by the unit's own reset. After reset no flush can come while
       the unit is still in reset, because a port's start boundary comes at
       least 72 clocks after ``port_enable`` is set.
   * - ``reclaim``
     - The buffer manager enters and leaves reset on the same clocks as this
       unit, so both sides of the handshake are in reset together.
   * - Drop, demote and reclaim events, ``ecc_single``, ``ecc_double``,
       ``tail_overflow``, ``block_overrun``
     - Events of the last running clock can appear on the first clock of
       ``rst_n``, while the register block and the statistics are in reset.
       After reset they are low.
   * - ``fatal``, ``blocks_used``, ``queue_cells``, ``queue_frames``,
       ``queue_bytes``
     - They keep their values of the last running clock for one clock more,
       while every receiver is in reset, and show their reset values from
       then on, through the receivers' first clock after reset.
   * - ``cfg.inject_valid``
     - This input is a register of the register block, so the earliest
       injection after reset comes on the second clock after ``rst_n``
       rises, when the unit has left reset.

Limits
------

* A port dequeues at most once every two clocks, which the scheduler's
  decision rate guarantees.
* The block RAM takes one read and one write a clock. Visible queues use a
  read every eight dequeues, so merges and reclaim keep at least three
  turns in four under full dequeue load.
* A list merges at up to four descriptors a clock, so a long list held in a
  slot delays the next flush of its port.
