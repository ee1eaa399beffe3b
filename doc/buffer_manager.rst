Buffer manager
==============

The buffer manager ``gt_buffer_manager`` stores every frame of the four
ingress pipes in a shared cell buffer and reads committed frames out to the
four egress ports. The buffer holds ``BUF_CELLS`` cells of 256 bytes (16,384
in the default build, 1,024 in the layout build). It is built from 16
one-port banks of ``BUF_CELLS / 4`` rows, each row 512 data bits plus SECDED
(72,64) on every 64-bit lane. The banks form four groups of four. A cell is
one row of one group, its four 64-byte beat positions are the four banks of
the group, and a cell id is ``{group, row}``.

Four write lanes (one per pipe), four read lanes (one per port), a free list
per group, a cell link RAM per group and a reclaim walker make up the unit.
Every access to a data bank follows a fixed rotation, so the eight lanes
never meet on a bank.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 28 52

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset.
   * - ``ingress[4]``
     - ``gt_axis_if.dst``
     - Ingress pipes. The write lanes drive ``tready``. The parser sees the
       same beats through ``mon``.
   * - ``store``
     - ``gt_store_if.buffer``
     - Frame ends (``frame_valid``) and placement records (``place_valid``,
       ``place_release``, ``place``) to admission, verdicts
       (``verdict_valid``, ``release_frame``, ``verdict_queue``) back.
   * - ``cells``
     - ``gt_cell_event_if.buffer``
     - Allocations per write lane, frees per source with their account, free
       cells per group (``group_free``).
   * - ``commit``
     - ``gt_commit_if.buffer``
     - Frames committed by the scheduler of each port.
   * - ``egress[4]``
     - ``gt_egress_if.buffer``
     - Read data of each port to its rewriter.
   * - ``reclaim``
     - ``gt_reclaim_if.buffer``
     - Dropped frames whose cells must be freed.
   * - ``cfg``
     - ``gt_cfg_if.unit``
     - Error injection (``inject_valid``, ``inject_mem``,
       ``inject_double``). Nothing else is read.
   * - ``init_done``
     - output, 1
     - High from the end of initialization until the next reset. The top
       level drives ``cfg.init_done`` from it.
   * - ``ecc_corrected``
     - output, 12
     - One-clock pulses of single-bit errors: bits 0 to 3 for a data beat
       taken by the rewriter of port 0 to 3, bits 4 to 7 for a link read in
       group 0 to 3, bits 8 to 11 for a free-list entry read in group 0 to 3.
   * - ``ecc_uncorrectable``
     - output, 4
     - One-clock pulse for a data beat with an uncorrectable error, when the
       rewriter of that port takes it.
   * - ``ecc_fatal``
     - output, 8
     - One-clock pulses for uncorrectable pointers: bits 0 to 3 links of group
       0 to 3, bits 4 to 7 free-list entries of group 0 to 3.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Use
   * - ``POOL_DEPTH``
     - 8
     - Cells each write lane holds for each group.
   * - ``INIT_CLOCKS``
     - 32
     - Clocks from the end of reset to ``init_done``.

Each pulse comes one clock after its event. A data beat with errors in
several 64-bit lanes gives one pulse. A beat with
both a corrected lane and an uncorrectable lane pulses only
``ecc_uncorrectable``.

Clock, window and rotation
--------------------------

A free-running count ``t`` starts at 0 on the first clock after the unit leaves reset. The
window is ``m = t / 4`` and the position is ``t mod 4``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lane
     - Group owned in window ``m``
   * - Write lane ``w``
     - ``(w + m) mod 4``. On clock ``t`` it may write only position
       ``t mod 4`` of that group.
   * - Read lane ``r``
     - ``(r + m + 2) mod 4``. On clock ``t`` it may read any of the other
       three positions of that group.

Each bank therefore sees one write or at most one read on every clock. The
link RAM of a group is written only by the write lane that owns the group and
read only by the read lane that owns it, or by the reclaim walker on a clock
where that read lane leaves the read port idle. Free list ``g`` hands cells to
the write lane that owns group ``g`` in the current window.

Write lanes
-----------

A write lane takes one beat a clock from its pipe into a staging buffer and
writes one beat a clock from the staging buffer into the bank of the current
slot. The slot is the clock on which a beat is written. Slot ``s`` has
position ``s mod 4`` and lies in the group the lane owns in window ``s / 4``,
so slot phase ``s mod 16`` names one of the 16 banks, and the 16 phases of a
lane are the 16 banks. The lane decides on clock ``t`` what slot ``t + 2``
writes. A beat accepted on clock ``a`` is staged from clock ``a + 1``.

Short and long frames
~~~~~~~~~~~~~~~~~~~~~

A frame of one to three beats (up to 196 bytes with the FCS) is short, and
every other frame is long. A lane knows which it is when the fourth beat or
the last beat is staged.

A short frame always takes exactly one cell. Its beats go to consecutive
positions of one cell, so a two-beat frame starts at position 0, 1 or 2 and a
three-beat frame at position 0 or 1. A short frame is written only after its
verdict, which names its queue. A refused short frame leaves the staging
buffer without taking a cell.

A long frame is written as its beats come, before its verdict. Its head cell
starts at the slot where its first beat is written, at any position, and its
further beats take consecutive slots, so each later cell is filled from
position 0 of the next window. A frame of ``B`` beats whose head cell starts
at position ``p`` holds ``n = min(B, 4 - p)`` beats in its head cell and takes
``1 + ceil((B - n) / 4)`` cells, at most ``ceil((B + 3) / 4)``. If the next
beat is not staged when its slot comes (the source paused inside the frame),
it waits for the same phase 16 slots later, which is the same bank and row, so
a pause never changes where the frame's beats go.

Placement rule
~~~~~~~~~~~~~~

Each lane keeps a history for each of the 64 queues: the phases at which that
queue's last three short frames from this lane started. A decided short frame
is eligible at a slot when

* no frame is being continued in that slot,
* its beats fit the cell from the slot's position,
* the slot's phase is not in its queue's history, and
* the lane holds a cell of the slot's group.

Each slot with no frame to continue starts the oldest frame (in arrival
order) that may start there:

* a long frame may start only when every older frame has been written or
  refused, its first beat is staged and the lane holds a cell of the slot's
  group (and of the next group when the frame goes on past the head cell);
* a short frame may start when it is eligible, or when it is forced and fits.

Once a frame starts, the following slots continue it to its end, and nothing
else starts while a long frame is being written or is paused. If no frame
may start, the slot idles. Younger short frames may overtake an older short
frame that is not eligible, and this is what spreads a queue whose frames
arrive at one phase. Long frames never overtake.

A slot is open when no frame is being continued in it. A decided short frame
is refused by its history at an open slot whose position fits its beats and
whose phase is in its queue's history. It becomes forced

* after its history has refused it at five open slots (``WAIT_LIMIT``), or
* once ``AGE_LIMIT`` (12) open slots have passed since its verdict reached
  the lane.

A forced frame ignores the history and starts at the first open slot where
it fits and is the oldest frame that may start. Slots that continue a frame
do not count towards either limit, so a short frame that waits behind an
older long frame is not forced by that wait. A full staging buffer forces
nothing. It drops ``tready`` instead, so a pipe whose pattern leaves
ineligible slots runs a little slower rather than losing the spread.

On an idle lane a decided short frame is never forced. At most three fit
slots in a row can have a phase in its history, so the fourth is eligible.
A short frame therefore waits on an idle lane at most three slots for one
beat, five slots for two beats and seven slots for three beats (from position
2, two positions that do not fit, then the history at positions 0 and 1, two
more that do not fit, and the history again at position 0). That is three
refusals and seven open slots at most, below both limits. Every decided
frame counts the same open slots, and verdicts come in frame order, so a
frame is forced by age no earlier than every older frame.

Every short frame start updates its queue's history, forced or not, and
long frames do not. Without forced starts, any four consecutive short frames
of one queue from one lane therefore start in four different banks.

Staging and ``tready``
~~~~~~~~~~~~~~~~~~~~~~

The staging buffer holds ``STAGE_BEATS`` (32) beats in a ring, in arrival
order, and up to ``STAGE_FRAMES`` (32) frames. Its span is the distance from
the oldest beat not yet written (or refused) to the newest beat. ``tready``
is registered. It rises on the clock after ``init_done`` and is then high
exactly when

* the span and the frames held leave room for two more beats and a frame,
* the list of undecided long-frame cells (64 entries) and frames (32) has
  room, and
* every group's free list holds at least ``FREE_FLOOR`` (152) rows.

The floor is four lanes times 38 cells, more than the 33 cells that the
staged beats of one lane can still take (one per beat and one link), so a
staged frame never waits for a cell once its beats are in. You must size the
headroom of the buffer accounts (cells in neither a reserve nor the shared
pool) to at least 4 x ``FREE_FLOOR`` cells plus the cells of the frames in
flight, or the lanes stop taking beats while the accounts show room.

The lane writes one beat a clock for back-to-back frames of one or two
beats of any one length, for long frames, and for mixes in which a slot
never idles, one 64-byte frame a clock included (``bm_line_rate``). A slot
idles when the oldest waiting short frame is refused there and nothing
younger may start, at most three slots for each short frame. These are the
rates that remain below one beat a clock:

* Back-to-back three-beat frames alone. A cell takes one of them, so the lane
  writes three beats in every four clocks, 0.25 frames a clock, above the
  0.199 that one port takes at 129 to 192 bytes.
* Three-beat and two-beat frames alternating. Position 3 of a three-beat
  frame's cell can take neither, so the lane writes five beats in six
  clocks.
* A short frame and a long frame that fill every 16 clocks exactly (for
  example a 64-byte frame and a 960-byte frame). Every short frame's natural
  slot repeats the phase of the one before, so it waits one slot, and the
  pipe runs at 16 beats in 17 clocks (``bm_adversarial``). It never runs
  below 16 beats in 19 clocks.

In each case ``tready`` drops once the span is full, and no frame is lost.

Bound on the wait
~~~~~~~~~~~~~~~~~

Write ``V`` for the clock a frame's verdict reaches the lane (``LAT_DECISION +
2`` clocks after its last beat), and X for a short frame. Every slot after V
until X starts is one of these:

* a slot that writes a beat of a frame older than X, at most
  ``STAGE_BEATS - 1`` of them, because those beats are all staged,
* an open slot before X is forced, at most ``AGE_LIMIT`` of them,
* a slot that continues a younger short frame which started at such an open
  slot, at most two for each,
* after X is forced, at most three slots until a position where X fits.

So X's last beat is written by ``V + 31 + 12 + 24 + 3 + 3 = V + 73``, within
the ``PLACE_LIMIT`` (81) that admission waits for, including the clocks from
plan to record. A younger frame that starts at a position where X does not
fit ends inside that cell, so it never covers a position where X fits. Younger
long frames never start while X waits. A long frame's last
beat is written at most ``STAGE_BEATS + 3`` clocks after it is accepted. The
free-list floor keeps a cell in every pool whenever a staged frame needs one,
because a pool is refilled in each window of its group as fast as that window
can take cells.

The lane returns placement records in verdict order, so a frame's record
leaves at most one clock after the bound of its own verdict.

Cell pools
~~~~~~~~~~

Each write lane holds a pool of up to eight cells for each group. A frame
takes its cells from the pools when it is planned. A long frame that goes on
past a cell reserves the first cell of the next group's pool and writes its
id as the link of the cell, with the cell's first beat. Nothing else takes
from that pool until the frame's next cell starts, because nothing else
starts while a long frame is in progress. A frame that would need more than
``MAX_FRAME_CELLS`` cells (only a giant, which the parser flags) keeps its
cells up to that limit, and its further beats are taken and not written.

Verdicts and placement records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``store.frame_valid[w]`` pulses ``LAT_WFRAME`` (2) clocks after the clock a
frame's last beat is accepted, for every frame. Admission answers each frame
once, in frame order, with ``store.verdict_valid[w]``, ``release_frame`` set
for a refused frame, and ``verdict_queue`` naming the queue of an admitted
frame. For each admitted frame, and each refused long frame, the lane then
returns in verdict order ``store.place_valid[w]`` with ``store.place[w]``,
and ``place_release`` set for the refused one. A refused short frame gives
no record.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``head_cell``
     - Cell id ``{group, row}`` of the head cell.
   * - ``start_pos``
     - Position of the first beat in the head cell.
   * - ``first_beats_m1``
     - Beats in the head cell, minus one.
   * - ``cells``
     - Cells taken by the frame.

A record leaves at most ``PLACE_LIMIT`` (81) clocks after its verdict, and
every write of the frame is done two clocks after its record leaves.

The lane keeps the cells of undecided long frames in a list, in order. A
refused long frame's cells go back to the free lists from the list, one a
clock while the free list takes them, without reading any RAM. Short frames
never enter the list.

Read lanes
----------

Commits
~~~~~~~

``commit.ready[p]`` is high when ``init_done`` is high and the lane's commit
queue (two entries) has room. It does not depend on ``commit.valid`` or on the
commit. A commit is taken on a clock with both ``valid`` and ``ready`` high.
The lane takes each frame's cells from the descriptor: ``head_cell``,
``start_pos``, ``first_beats_m1``, ``cells`` and ``length`` (stream bytes).
The frame has ``ceil(length / 64)`` beats. Its head cell holds
``first_beats_m1 + 1`` of them from ``start_pos``, each later cell four from
position 0, and the last cell the rest.

Every write of a frame is done before admission enqueues it, so any commit
finds the frame's cells written.

Fetch and reorder
~~~~~~~~~~~~~~~~~

Up to ``NUM_CTX`` (32) frames of a port are fetched at once, each in a context taken in
commit order. A commit with ``discard`` set takes no context and moves to a
four-entry discard queue of the lane, from which the reclaim walker takes
it. Committed frames are therefore fetched in commit order ahead of
reclaim, and a commit never waits for the walker while the discard queue
has room. The scheduler turns at most the four commits of its commit buffer
into discards at a boundary, so the queue holds every discard of one
boundary. On every clock the lane reads the three positions it may read
in its group. Each position goes to the oldest context whose current cell is
in that group and still needs that position. A context moves to its next cell
once every needed position of the current one is read and the link has been
read, which the lane does on the same visit. The frame being sent has the first claim on every position and on the link
port. Because its next cell lies in the next group, which the lane owns in
the next window, it reads one cell a window, four beats in four clocks, for
as long as it lasts. It may buffer up to eight cells, and every other
context up to four before it waits.

Beats are corrected, stored in a reorder buffer and sent in commit order.
The next frame's first beat follows the previous frame's last beat on the
next clock when it has landed. A frame starts when its last cell has been
read and its beats have landed, or when the beats ahead of its current cell
have landed and cover the clocks until that cell can land. After that it
never waits, so ``valid`` never drops inside a frame, whatever ``ready``
does.

Egress timing
~~~~~~~~~~~~~

``egress[p]`` carries one beat per clock with ``valid`` and ``ready``. ``data``
is the stored beat, ``keep`` is all ones except on the last beat, where it
covers ``length mod 64`` bytes (all 64 when that is 0), and ``last`` marks the
last beat. ``meta`` (``tag_loc``, ``cycle_id``, ``rewrite`` of the commit) is
valid from the first beat to the last. ``error`` is set on a beat with an
uncorrectable data error.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Timing
     - Clocks
   * - Commit accepted to first beat, lane holding no earlier frame
     - at most 40
   * - Commit offered to commit accepted, fewer than 32 frames fetched and
       the discard queue not full
     - 0
   * - Gap between frames when the next frame's beats are fetched
     - 0
   * - Gap inside a frame
     - 0

The scheduler's egress latency allowance covers these 40 clocks, the
scheduler's commit buffer and the rewriter's latency. The egress page
(Read path latency) derives its value.

Read rate
~~~~~~~~~

A read lane can read each bank three times in every 16 clocks (the clocks of
its window on that group other than the bank's write clock), 12 reads a
window from one group. A frame whose cells are full uses the four banks of a
group evenly, so every frame of four beats or more is read at 0.75 beats a
clock, above the 0.70 that line rate needs at 69 bytes. Long frames come at
most 0.144 a clock at line rate, below one bank's 0.1875, so their head
positions need no spreading.

Short frames need spreading, because a port at line rate takes 0.372
one-beat frames, 0.211 two-beat frames or 0.199 three-beat frames a clock.
The placement rule bounds how many of one queue's short frames sit in one
bank. In any run of K consecutive short frames of one queue, lane w
contributes k_w of them, and at most ``ceil(k_w / 4)`` of those start in one
bank when none was forced. Over the four lanes one bank therefore holds at
most ``K / 4 + 3 + F`` of them, where F counts the forced starts among them.

A read lane fetches up to ``NUM_CTX`` (32) frames ahead of the one it sends.
At 64 bytes and line rate, 32 frames last 86 clocks, in which the lane reads
every bank at least 12 times even after losing a rotation to its phase, so a
bank may hold up to 12 of every 32 frames. The rule gives at most
32 / 4 + 3 = 11, which leaves room for one forced start of the queue in that
bank. With 16 contexts the same count would be 7 frames in one bank against
3 reads, which is why the depth was doubled. Two-beat and three-beat frames
come slower and give more margin. The rate therefore holds for any arrival
pattern as long as no more than one of any 32 consecutive short frames of a
queue in one bank was forced.

The guarantee is per queue. A port whose scheduler alternates between queues
frame by frame (best-effort classes with quanta below two frames) reads a
stream whose frames from different queues may share a bank, and it holds
only while one bank holds at most 12 of any 32 frames of that stream.

Frees
~~~~~

The lane frees a cell after the last read it needs (the last data position
and the link), and reports it with the commit's ``acct``. A commit with
``discard`` set sends nothing. Its cells are freed by the reclaim walker,
which reports them with the commit's ``acct`` on the reclaim source.

Free lists and reclaim
----------------------

Each group has a free list of row numbers. Rows that have never been used
come from a counter, so nothing has to be written at reset. Freed rows go
straight to an eight-entry flop buffer while it has room, and otherwise to a
RAM FIFO with SECDED. The RAM FIFO is split into two halves of
``BUF_CELLS / 8`` entries, each written by at most one free a clock. A single
free goes to the emptier half and the refill reads the fuller one, so the
halves never differ by more than one entry and never overflow. The flop
buffer refills the write lanes' pools.

Every free source hands in at most one cell a clock. The sources are the read
lanes (0 to 3), the write-lane releases (4 to 7) and the reclaim walker (8).
Each free list takes up to two cells a clock by rotating priority, and a
source that is not served keeps its cell and tries again. A free is reported
on ``cells`` on the clock after the free list takes it, with
``free_cells = 1``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Account reported
   * - Read lane ``r``
     - ``acct`` of the commit.
   * - Release of lane ``w``
     - ``{ACCT_INFLIGHT, egress port of the frame, class[2:0] of the frame}``.
   * - Reclaim walker
     - ``{ACCT_RECLAIM, reclaim.port, 0}`` for a dropped frame, the commit's
       ``acct`` for a discarded one.

``cells.alloc_cells[w]`` reports the cells that lane ``w``'s frames took from
its pools, one clock after the beat that took them was accepted (at most one
a clock).

Admission can keep a floor of free cells in each group from
``cells.group_free``, because a lane whose group is empty stalls its pipe
rather than place a frame elsewhere.

``cells.group_free[g]`` counts the cells of group ``g`` that no frame holds:
the unused rows, the free list and the cells in the four write-lane pools. On
every clock after initialization, the sum of ``group_free`` plus the cells
reported allocated minus the cells reported free, counting every report up to
and including that clock, equals ``BUF_CELLS``. Only an uncorrectable pointer
breaks this, because the cells behind it are lost until reset. Its
``ecc_fatal`` pulse comes no later than the change it makes to
``group_free``.

The reclaim walker takes dropped frames from ``reclaim`` and discarded frames
from the read lanes, one a clock, and frees their cells. It follows the links
through link-RAM reads on clocks where the owning read lane does not read a
link, walks up to four frames at once and frees one cell a clock.
``reclaim.ready`` does not depend on ``reclaim.valid``. It is high after
``init_done`` while a walker is free and either no read lane has a discard
waiting or it is the reclaim port's turn, which comes every fifth clock.

Initialization
--------------

The unit enters and leaves reset one clock after ``rst_n``. It takes
``rst_n`` into registers at its boundary, and every block inside it, common
blocks included, is reset and gated by one of these copies. This is done because
the unit's clock tree is about 1 ns deep and ``rst_n`` arrives 40 % of the
period into the clock, so ``rst_n`` used directly in the logic would start
long cones and reach the outputs, and those paths cannot meet timing across
the unit. Each write lane, read lane and free list has its own copy, and one
more copy serves the rest of the unit, so the fan-out of each copy stays within
its block. ``rst_n`` must be held low for at least two clocks, so that the
unit is in reset for at least one.

While the unit is in reset, it clears all control state and holds ``tready``,
``commit.ready``, ``reclaim.ready`` and ``egress.valid`` low. A frame in
flight is abandoned. After reset the write-lane pools fill from the free lists
for 32 clocks, then ``init_done`` rises and stays high until the next reset.
``init_done`` therefore rises 33 clocks after ``rst_n`` rises. No RAM content is
assumed, because every row is written before it is read.

On the first clock on which ``rst_n`` is low, the unit still runs, and its
registered outputs show that clock on the next one as well. On the first
clock after ``rst_n`` rises, the unit is still in reset. The rest of the chip
is not affected by this, for the reasons in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Receiver and why the delay is harmless
   * - ``tready``
     - The ingress gate closes every ingress pipe while ``rst_n`` is low, in
       both ``tvalid`` and ``tready``, so ``s<i>_tready`` is low on every clock
       of reset and the write lanes take no beat on the first clock. After
       reset the pipes stay closed until the clock after ``init_done``.
   * - ``commit.ready``
     - The egress schedulers are in reset on the first clock, so nothing they
       send is kept. The unit clears the commit a clock later. After reset no
       frame has been admitted, so no scheduler has a commit to present
       before ``init_done``.
   * - ``reclaim.ready``
     - The queue manager is in reset on the first clock. After reset it holds
       no frame to drop until the pipes open.
   * - ``egress.valid``
     - The header rewriters are in reset on the first clock and keep no
       beat. After reset no frame is committed until the pipes open.
   * - ``init_done``
     - It can stay high for the first two clocks of reset, while the ingress
       gate and the register block are themselves in reset. After
       reset it is low until initialization ends.
   * - ``cells`` and ECC pulses
     - Allocation, free and error events of the last running clock can appear
       on the first two clocks of reset, while admission and the register
       block are in reset. After reset ``group_free`` shows every row of the
       group free, as it does through initialization.
   * - ``cfg.inject_valid``
     - This input is a register of the register block, so the earliest
       injection after reset comes on the second clock after ``rst_n`` rises,
       when the unit has left reset.

ECC and error injection
-----------------------

Data beats carry SECDED (72,64) on each 64-bit lane. Links (a cell id) and
free-list entries (a row number) carry SECDED on the word. Single-bit errors
are corrected and pulse ``ecc_corrected``.

* A double error in a data beat sets ``error`` on that beat at the egress,
  which makes the rewriter abort the frame at the MAC, and pulses
  ``ecc_uncorrectable``.
* A double error in a link pulses ``ecc_fatal``. The chain is not followed.
  A read lane sends the rest of the frame, from the next cell on, with
  ``error`` set on every beat and frees no further cell of it. The reclaim
  walker frees the cell it holds and stops that frame.
* A double error in a free-list entry pulses ``ecc_fatal`` and the entry is
  dropped.

A clock with ``cfg.inject_valid`` high arms an injection into ``inject_mem``
when it is ``MEM_DATA``, ``MEM_LINK`` or ``MEM_FREE``. The other memories are
not in this unit.
The next write to that memory, in any group, flips code bit 0, and bit 1 as
well when ``inject_double`` was set. On a clock with several such writes the
lowest group index takes it, and in a free list the first half before the
second. For data, the bits are those of the first 64-bit lane. A new request
replaces an armed one.

Properties checked
------------------

The bound checker asserts these in every simulation. The formal proofs
(``make formal``) prove the first two at a small size with no depth bound,
and follow one chosen cell through a write lane, a read lane and the
reclaim walker (Verification, Formal proofs).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Checked by
   * - No bank gets two accesses in one clock: every lane reaches only the
       group the rotation gives it, writes take the position of the clock,
       a read lane never reads that position, and a group's link read port
       serves its read lane or the walker, never both.
     - ``a_bank_once``, ``a_write_pos_rotation``, ``a_bank_write_owner``,
       ``a_bank_read_owner``, ``a_link_read_owner``,
       ``a_walker_link_port``, the ``bank_access`` proof of the whole unit
       and the ``read_position`` proofs of each read lane (unbounded)
   * - A free list hands out only rows that are free, and its count equals
       the rows it holds.
     - ``free_list_s2`` and ``free_list_s3`` proofs (four rows, two or three
       free sources)
   * - No cell is both free and in use: a refill takes only a cell that no
       pool holds and no frame uses, a write lane takes only a cell of its
       pool, and a free returns only a cell in use.
     - ``a_refill_free_cell``, ``a_take_pooled_cell``, ``a_free_used_cell``
   * - No cell is lost or duplicated: two lanes never take one cell and two
       sources never free one cell on the same clock, and the free counts
       plus the cells reported held equal ``BUF_CELLS``.
     - ``a_take_once``, ``a_free_once``, ``a_cells_conserved``
   * - Every cell has one owner: its free list, the pool of one write lane,
       that lane's frame, the queues, one read lane or the reclaim walker.
       A cell moves only from its owner, a record, commit or drop names
       only cells linked from its head that the previous owner held, and a
       free comes only from the source that owns the cell.
     - ``a_refill_owner``, ``a_take_owner``, ``a_place_owner``,
       ``a_commit_owner``, ``a_reclaim_owner``, ``a_free_owner``, the
       ``read_cells`` and ``reclaim_cells`` proofs (unbounded) and the
       ``write_cells`` proof (20 clocks)
   * - No cell is lost: a read lane or the reclaim walker that holds no
       frame, commit or free owns no cell.
     - ``a_read_idle_empty``, ``a_walker_idle_empty``, and the
       ``read_cells`` and ``reclaim_cells`` proofs
   * - A write lane matches each decided frame's history against the next
       slot's phase a clock ahead, and the match equals the one taken
       against the slot's own phase.
     - ``a_history_hit``

The hand-over of cells between the parts, a refill to the lane that owns
the group and a free to the list of the cell's group, is checked in
simulation only. The bank access proof takes the whole unit, with its lanes
and walker replaced by stand-ins, and no proof of cell ownership across the
whole unit has been run.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests
     - Outcome
   * - Write and read on one bank
     - Never on the same clock, by the rotation.
   * - Two contexts of a read lane on one position
     - The older context (in commit order) reads first.
   * - Read lane and reclaim walker on a group's link read port
     - The read lane reads, the walker waits.
   * - A dropped frame and discarded frames at the reclaim walker
     - One is taken a clock. Top priority rotates over the reclaim port and
       the four read lanes every clock.
   * - More than two frees into one free list
     - Two are taken by rotating priority. The others wait, unreported.
   * - Refill of a pool and a frame taking from it
     - Both happen. The frame takes the oldest cell.
   * - Verdict on the clock of ``frame_valid``
     - Allowed. The verdict applies to the oldest undecided frame.
   * - Commit of a frame whose cells are still being released or freed
     - Cannot happen. Each cell has one owner.
