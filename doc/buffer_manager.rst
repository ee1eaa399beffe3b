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
     - Stored frames (``frame_valid``, ``frame``) to admission, verdicts
       (``verdict_valid``, ``release_frame``) back.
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

A free-running count ``t`` starts at 0 on the first clock after reset. The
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

Slots and placement
~~~~~~~~~~~~~~~~~~~

A write lane plans each beat in the clock it is accepted. The beat gets a
slot, which is the clock on which it will be written, and the slot fixes the
group, position and row. A beat accepted on clock ``t`` is written on clock
``t + d`` with ``2 <= d <= 8``, so every data and link write of a frame is
done eight clocks after its last beat at the latest.

The lane keeps a next slot ``S``. A beat is in time when ``S >= t + 2``.

* The first beat of a frame takes slot ``max(S, t + 2)`` and starts the head
  cell there, at whatever position that slot has. The head cell takes a row
  of the slot's group.
* A later beat in time takes slot ``S``. If that slot has position 0, the
  beat starts the frame's next cell, which is the cell reserved for it (see
  below). Otherwise it goes into the same cell as the previous beat.
* A later beat that is not in time (the source paused inside the frame) takes
  the first slot at or after ``t + 2`` that is ``S`` plus a multiple of 16.
  That slot has the same group and position, so a pause never changes where
  the frame's beats go.

A frame of ``B`` beats whose head cell starts at position ``p`` therefore
holds ``n = min(B, 4 - p)`` beats in its head cell and has
``1 + ceil((B - n) / 4)`` cells. Every cell after the head is filled from
position 0, and every cell but the last holds four beats. Consecutive beats
in time take consecutive slots, so the lane writes one beat a clock for
back-to-back frames of any size, including one 64-byte frame a clock.

When a lane plans the first beat of a cell and the beat is not the last of
its frame, it reserves the first cell of its pool for the next group and
writes that cell's id as the link of the new cell, together with the first
beat. The reservation becomes the frame's next cell if the frame crosses into
the next window. If the frame ends inside the cell, the reserved cell stays
in the pool and the link is never followed.

Cell pools and ``tready``
~~~~~~~~~~~~~~~~~~~~~~~~~

Each write lane holds a pool of up to eight cells for each group. A frame
takes its cells from the lane's pools at planning time, so a beat is accepted
only when its cell, and its next cell where a link is due, are already held.
The stored-frame record is therefore exact when it leaves, and no beat of a
decided frame is ever unwritten. Free list ``g`` refills the pool of the
lane that owns group ``g`` in the current window, one cell a clock.

``tready`` is registered. It rises on the clock after ``init_done`` rises, and
from then on it is high exactly when the lane could plan the next beat,
whatever that beat is:

* for a first beat, the pools of the slot's group and of the next group hold
  a cell each;
* for a later beat whose slot has position 0, the pool of the group after the
  reserved cell's group holds a cell;
* for a later beat, its slot lies within eight clocks;
* the lane's list of undecided cells (64 entries) and of undecided frames (32
  entries) have room.

With frames back to back and cells in every group, ``tready`` stays high. It
drops when a pool that the next beat may need is empty, which in steady
operation means the group's free list is empty. After a pause of the source
inside a frame it stays low until the paused slot comes round again, at most
16 clocks.

A frame that would need more than ``MAX_FRAME_CELLS`` cells (only a giant,
which the parser flags) keeps its cells up to that limit. Its further beats
are accepted and not written, and its record shows ``MAX_FRAME_CELLS``.

Stored frames and verdicts
~~~~~~~~~~~~~~~~~~~~~~~~~~

``store.frame_valid[w]`` is high for one clock ``LAT_WFRAME`` (2) clocks after
the clock the frame's last beat is accepted, with ``store.frame[w]``:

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

The lane keeps every cell of an undecided frame in a list, in order.
Admission answers each stored frame once, in the order of the lane's frames,
with ``store.verdict_valid[w]`` and ``store.release_frame[w]`` set when the
frame is refused. A verdict may come on the clock of its ``frame_valid`` or
later, and at most one per clock. Up to two accepted frames leave the list
each clock. A refused frame's cells go back to the free lists from the list,
one a clock while the free list takes them, starting the clock after the
verdict, without reading any RAM.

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

A commit must come at least nine clocks after the frame's last beat was
accepted, which the decision latency and the queue manager guarantee, so that
every write of the frame has been done.

Fetch and reorder
~~~~~~~~~~~~~~~~~

Up to sixteen frames of a port are fetched at once, each in a context taken in
commit order. A commit with ``discard`` set takes no context and goes to the
reclaim walker. On every clock the lane reads the three positions it may read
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
   * - Gap between frames when the next frame's beats are fetched
     - 0
   * - Gap inside a frame
     - 0

The scheduler's egress latency allowance must cover 40 clocks (100 ns) plus
the rewriter's latency.

Read rate
~~~~~~~~~

A read lane can read each bank three times in every 16 clocks (the clocks of
its window on that group other than the bank's write clock), which is 12
reads a window from one group. A frame whose cells are full uses the four
banks of a group evenly, so any placement of such frames reads at 0.75 beats
a clock, and every frame of four beats or more reaches the 0.70 beats a clock
that line rate needs at 69 bytes. Frames of one to three beats that all sit
in one bank are read at three per 16 clocks (0.19 a clock), and this bound
cannot be raised by placement. Because the write position is the clock
number, a lane writing one 64-byte frame a clock has no slot to spare, and
the target cycle of a DetNet frame is chosen after the frame is written, so
no write-side rotation keeps one cycle queue's frames apart.

The guaranteed rate of a port is therefore line rate for frames of four beats
or more at any placement, and for smaller frames three beats per bank per 16
clocks. With frames spread over the banks, as the write lanes place them in
ordinary traffic, the lane reads well above line rate: about 0.8 frames a
clock for 64-byte frames and 0.95 beats a clock for two-beat frames.

When a port's small frames sit in one bank, the lane reads them slower than
the scheduler's transmit model assumes, and a frame can start
later than the model says. A DetNet load of 50 % of a port in 64-byte frames
(0.186 frames a clock) stays just within the single-bank bound, so the
reserved DetNet rate holds, but best effort in the same bank at line rate
does not. This is a limit of the rotation.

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

Reset clears all control state and holds ``tready``, ``commit.ready``,
``reclaim.ready`` and ``egress.valid`` low. A frame in flight is abandoned.
After reset the write-lane pools fill from the free lists for 32 clocks, then
``init_done`` rises and stays high until the next reset. No RAM content is
assumed, because every row is written before it is read.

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
