Egress scheduler and header rewriter
====================================

Each egress port has a scheduler, ``gt_egress_scheduler``, and a header
rewriter, ``gt_header_rewriter``. The scheduler picks the port's next frame
from its 16 queues, checks that it can leave before the cycle boundary, and
commits it to the port's read lane. The rewriter takes the frame's beats from
the read lane, writes the outgoing cycle into the tag field, checks DetNet
frames once more against their boundary as they reach the MAC, and drives the
MAC stream.

During cycle ``c`` the scheduler serves cycle queue ``c`` strictly first.
Best effort then shares the rest of the cycle by deficit weighted round robin
(DWRR) over eight classes. Every frame, DetNet or best effort, is committed
only if the transmit model says it ends before the next boundary minus the
guard.

Ports
-----

Scheduler (parameter ``PORT``, 0 to 3):

.. list-table::
   :header-rows: 1
   :widths: 18 8 24 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Core clock and synchronous active-low reset.
   * - ``tmr``
     - in
     - ``gt_timer_if.sched``
     - Boundaries and time left from the port's timer.
   * - ``queues``
     - out
     - ``gt_queue_port_if.sched``
     - Heads of the port's 16 queues, dequeue and flush.
   * - ``commit``
     - out
     - ``gt_commit_if.sched``
     - Commits to the read lanes. The scheduler drives slice ``PORT``.
   * - ``cycle``
     - out
     - ``gt_cycle_if.sched``
     - Transmit cycle published to ingress. The scheduler drives slice
       ``PORT``.
   * - ``cfg``
     - in
     - ``gt_cfg_if.unit``
     - Both settings banks of the port.
   * - ``depart``
     - out
     - ``gt_depart_if.sched``
     - Commit log and transmit limits towards the rewriter.
   * - ``stat``
     - out
     - ``gt_port_stat_if.sched``
     - Drop events (stale at head, discarded commit) with their reason.

Rewriter (parameter ``PORT``):

.. list-table::
   :header-rows: 1
   :widths: 18 8 24 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Core clock and synchronous active-low reset.
   * - ``rd``
     - in
     - ``gt_egress_if.rewriter``
     - Read data of the port, with ``meta`` and ``error``.
   * - ``mac``
     - out
     - ``gt_axis_if.src``, ``USER_W = 1``
     - MAC stream. ``tuser[0]`` on the last beat aborts the frame.
   * - ``depart``
     - in
     - ``gt_depart_if.rewriter``
     - Commit log, limits, and the MAC backlog sent back.
   * - ``cfg``
     - in
     - ``gt_cfg_if.unit``
     - DSCP map and demotion marking of both banks.
   * - ``stat``
     - out
     - ``gt_port_stat_if.rewriter``
     - Sent frames and bytes by kind, departure drops, aborts.

Transmit model
--------------

The model counts time in sixteenths of a byte time of the port (written
``u`` below). After reset and whenever the active bank's byte time
``byte_time_fs`` changes, two sequential dividers work out
``rate = floor(4,096,000,000 / byte_time_fs)`` (bytes per ns times 4,096) in
32 clocks, and the drain per clock ``40,000,000 / byte_time_fs = q + f /
byte_time_fs`` as a whole part ``q`` and a remainder ``f`` in 26 clocks. The
scheduler commits nothing while they work. The byte time must lie from 62,500
to 1,048,575 fs (100GbE is 80,000 fs, 25GbE 320,000 fs). Settings in ns are
converted with the rate rounded down where an overstatement would be unsafe,
and rounded up (``rate_up``, ``rate + 1`` when the division leaves a
remainder) where an understatement would be:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Quantity
     - Value in ``u``
   * - drain of clock ``i``, ``r(i)``
     - ``q + 1`` when the running sum of ``f`` passes ``byte_time_fs`` on
       that clock (the sum then drops by ``byte_time_fs``), ``q`` otherwise
   * - drain bound ``r_max``
     - ``q + 1`` if ``f > 0``, else ``q``
   * - guard ``G``, allowance ``A``
     - ``ceil(x_ns * rate_up / 256)``
   * - lead time ``P``
     - ``floor(lead_ns * rate / 256)``
   * - time to the boundary ``R``
     - ``floor(remain_now_ns * rate / 256) - 15 r_max``, not below 0
   * - frame ``W``
     - ``(L + overhead) * 16``, ``L`` the frame's stream bytes

Over any ``n`` clocks the model drains ``n * 40,000,000 / byte_time_fs`` to
within one ``u``, which is exactly the wire time that passes at every byte time
the register accepts, so the busy time never drifts from the wire during a long
busy stretch. The rounding of the conversions is bounded and never accumulates.
``R`` is taken 15 clocks of drain short to cover the pipeline from the timer's
node time to the decision, so the model is conservative by up to 37.5 ns plus
rounding.

The model keeps ``B``, the time from now until the MAC will have finished
every committed frame if it drains at line rate. ``B`` falls by ``r(i)``
every clock and never below 0. The scheduler also keeps ``Q``, the sum of
``W`` over committed frames whose first beat the MAC has not yet taken, and
the rewriter reports ``K``, the wire time of what the MAC has taken and not
yet sent. ``K`` is used two clocks late and a frame leaves ``Q`` a clock
after it enters ``K``, so it is never counted in both. The model's busy time is ``E = max(B, K + Q)``, so
bytes held back by a MAC that does not take them keep the model from
draining.

A frame starts at ``S = max(A, E)`` and ends at ``S + W``. It is committed
only if ``S + W <= R - G`` and ``S < P``. On a commit, ``B`` becomes
``max(B, A, K + Q) + W`` (less the drain of the two clocks it takes), and
``Q`` grows by ``W``. The decision reads ``E`` up to eight clocks old and adds
the ``W`` of every frame committed since, so it never sees less busy time
than there is. Because the model is relative to now, a PTP step changes
``R`` and leaves ``B``, which is the same as moving the model by the step
(see PTP steps below).

Service rules
-------------

The scheduler makes at most one decision every two clocks, because a dequeue
changes the queue heads two clocks after its decision. A decision is made on a clock when
the port's timer runs, no boundary is held or being ordered, the rate is
known, the commit buffer holds at most two entries, the commit log holds at
most 58 and the oldest commit is not a discard. Decisions also pause for 8
clocks after a boundary is taken, after a forward PTP step is reported and
after ``remain_now_ns`` jumps (rises, or falls by more than 8 ns in one
clock), so that no decision uses a limit from before the jump. The dequeue
leaves the scheduler from a register on the clock after the decision, and the
queue manager applies it on that clock. The decision goes in this order:

1. The current cycle queue ``c``, if it is not empty:

   - A head whose tag is not ``b mod 16`` is stale. It is removed by
     ``DEQ_DROP``, or by ``DEQ_DEMOTE`` when the port demotes at boundaries,
     and a drop is reported with reason stale. Stale heads are removed one a
     decision, so one every two clocks (see Stale heads below).
   - A current head that fits is sent (``DEQ_SEND``).
   - A current head that does not fit before the guard, while ``S < P``,
     holds queue ``c`` for the rest of the cycle. The hold is cleared at the
     next boundary and by a PTP step. A head that waits only for the lead
     time does not hold the queue.

2. Best effort, by DWRR over classes 0 to 7, when queue ``c`` is empty or
   held. A class is eligible if its queue is not empty and its head fits.

Deficit weighted round robin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DWRR keeps a pointer ``p`` (a class, 0 after reset), a turn flag (clear after
reset) and a deficit per class (0 after reset), all in bytes of ``L``, the
frame's stream length without the overhead. The quantum of class ``k`` is
``quantum(k)`` from the bank in force. A class is eligible in a decision when
its queue is not empty and its head fits by the transmit model (``S + W <=
R - G`` and ``S < P``). Each decision that reaches best effort takes exactly
one of these steps:

1. If the turn flag is set, ``p`` is eligible and its head has ``L <=
   deficit(p)``, the head of ``p`` is sent and ``deficit(p)`` falls by ``L``.
   The turn stays with ``p``.
2. Otherwise the classes are searched in the order ``p + 1``, ``p + 2``, and
   so on modulo 8, ending with ``p`` itself, or in the order ``p``, ``p + 1``,
   and so on when the turn flag is clear. The first eligible class ``e`` gets
   a turn and ``deficit(e)`` grows by ``quantum(e)``. If the head of ``e`` then
   has ``L <= deficit(e)``, it is sent in the same decision, ``deficit(e)``
   falls by ``L``, ``p`` becomes ``e`` and the turn flag is set. If not, ``p``
   becomes ``e + 1`` modulo 8, the turn flag is cleared and nothing is sent.
3. If no class is eligible, nothing changes.

In step 2, every class that comes before ``e`` in the search order and is
passed over although its queue is not empty, because its head does not fit
by the transmit model, is credited its quantum as if it had taken its turn:
its deficit grows by its quantum in that same decision. A class passed over
because its queue is empty gets nothing and keeps its deficit. Near the end
of a cycle the classes with shorter heads therefore fill the time left, and a
class with a long head loses no share, because it sends its credit once its
head fits again. Deficits hold at 262,143 bytes instead of growing further.
A class loses its turn only through step 2, when its own head is not
eligible or exceeds its deficit, and the class holding the turn is never
among those credited (it is last in the order).

A deficit is cleared only when a send leaves the class's queue empty. The
queue counts as empty when it holds no frame on the second clock after the
decision, so a frame enqueued by then keeps the deficit. No other event
changes a deficit. A queue that reads as empty for a while without a dequeue
keeps its deficit, and so does a class whose quantum is changed by a swap.

Decisions that serve the current cycle queue (a send, or the removal of a
stale head) leave the pointer, the turn flag and every deficit unchanged.
Best effort is served only in a decision where queue ``c`` is empty or held,
or where its head is found not to fit, which holds it in that same decision.
A DetNet frame in a best-effort queue (demoted at a boundary) is served as a
frame of that class like any other. A boundary, a PTP step and a swap leave
the DWRR state as it is, and the rotation goes on in the next cycle from
where it stopped.

Quanta of at least the largest frame give a class at least one frame a turn.
Smaller quanta cost decisions without a send. Over a stretch in which every
class stays backlogged and every head fits, each class receives a share of
the best-effort bytes equal to its quantum over the sum of the quanta, to
within one quantum plus one largest frame per class.

Decision pipeline
~~~~~~~~~~~~~~~~~

Every head is compared one clock before the decision that uses it: the
length against the room of the transmit model and against the class's
deficit and deficit plus quantum, and the current cycle queue's tag against
``b mod 16``. Both best-effort searches are worked out on that clock too.
The only queue whose head cannot be compared ahead is the one dequeued by
the previous decision two clocks earlier (the pending queue), because its
new head shows only on the clock of the next decision. For it the look-ahead
keeps a choice for each value of its three flags (not empty and fits, within
the deficit, within the deficit plus quantum, or for a cycle queue not
empty, stale and fits), and the flags compared on the decision clock pick
one. The order of service is exactly that of the rules above. The classes
that a search passes over are found on the look-ahead clock as well, and the
dequeue leaves from a register, so every path from the heads ends in a
register of the scheduler.

Two effects follow, and both are covered by the model's margins. A queue
that becomes not empty is seen by decisions from the clock after it shows
``nonempty``. The room that a head other than the pending one is compared
with is one clock older, which is why ``R`` is taken 15 clocks of drain
short.

Stale heads
~~~~~~~~~~~

A stale head is a frame decided with the old cycle for ``d = 0`` that reached
the queue manager after its queue was detached at the boundary. Such frames
are enqueued from the clock the queue moves (``m = t0+2``) and were decided
no later than the clock before the new cycle is shown (``m+1``). The decision
to enqueue latency is 8 clocks, so they come from at most 10 decision clocks,
and with one frame a clock on each of the four pipes there are at most 40 of
them. They sit ahead of every frame decided with the new cycle, whose enqueue
comes at ``m+10`` or later, and wait until their queue is current again, at
least N - 1 cycles later.

Removing one every two clocks therefore delays the service of that cycle by
at most 80 clocks (200 ns), against 40 clocks (100 ns) at one a clock. You
must leave this time out of the cycle's DetNet budgets together with the
guard. With the shortest cycle of 2 µs and a 50 % reserve, 200 ns is 10 % of
the cycle and still leaves 40 % for best effort. A window with ``dmin`` of 1
or more produces no stale heads at all. A resynchronization flushes every
queue and can leave more, but it drops the port's DetNet queues anyway.

Orphaned cycle queues
~~~~~~~~~~~~~~~~~~~~~

A cycle queue whose index is at or above the port's N is never current. While
any such queue is not empty, the scheduler flushes it by the boundary rule
(drop or demote), with the same stop and wait as at a boundary but without a
publish. This catches frames queued under a larger N before a swap, and the
ones decided under the old N that reach the queue manager after the swap.

Boundary ordering
-----------------

The scheduler takes a held boundary on any clock where it is not ordering
another boundary or an orphan flush (``boundary_ready`` high), and flushes the
ending queue on that same clock. With ``t0`` the clock on which ``boundary``
and ``boundary_ready`` are both high:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Clock
     - Action
   * - ``t0``
     - No decision. ``flush_valid`` is high for this clock with the timer's
       ``flush_mask`` plus every orphaned queue of the new N that was not
       empty on the clock before, and with the port's boundary action and
       demotion class from the new bank. A dequeue decided at ``t0-1``
       reaches the queue manager on this clock too, and it applies the
       dequeue before the detach. The new ID, ``b``, N and bank are
       latched and the hold is cleared.
   * - ``td``
     - The queue manager pulses ``flush_done``, at ``t0+3`` when its detach
       slot is idle and the mask holds one queue.
   * - ``td+1``
     - ``cycle.boundary[PORT]`` pulses and ``cycle_id``, ``bcount``, ``n``,
       ``bank`` show the new cycle from this clock on.
   * - ``td+2``
     - Decisions may resume with the new cycle, once the 8-clock pause after
       the take has ended (from ``t0+9``).

Boundary latency
~~~~~~~~~~~~~~~~

Let ``u`` be the first clock on which the node time at ``ptp_ns`` and
``ptp_frac`` is at or past the boundary. The timer raises the boundary at
``u+4`` (see the cycle timer page), the scheduler takes it and flushes at
``t0 = u+4``, the queue manager answers at ``td = u+7``, and ``cycle_id``,
``bcount``, ``n`` and ``bank`` show the new cycle from ``u+8``. A frame whose
decision point (ingress page) falls on clock ``u+8`` or later is therefore
mapped with the new cycle, and one whose decision point falls on ``u+7`` or
earlier with the old one. This holds exactly when all of the following are
true at the boundary:

* the scheduler is not ordering another boundary or an orphan flush at
  ``u+4``,
* the queue manager's detach slot of the port is idle and the ending queue
  has no prefetch read in flight at ``t0``, so ``td = t0+3``,
* the mask holds the ending queue only (no start, resynchronization, broken
  swap or orphaned queue that is not empty).

Otherwise the new cycle is shown on the clock after ``flush_done``, whenever
that comes. Skipped boundaries after a PTP step are taken one every 5 clocks
(``td+2`` of one is the ``t0`` of the next), so the ``j``-th skip is shown at
``u'+4+5j`` with ``u'`` the clock its timer raised the first.

Every enqueue decided with the new cycle therefore reaches the queue manager
after the flush. A frame decided with the old cycle for ``d = 0`` that
arrives after the flush waits in the old queue and is removed as stale when
that queue is next current.

When ``running`` falls the scheduler stops deciding at once and clears
``cycle.running[PORT]``. Committed frames still leave.

Commits
-------

A sent frame's commit reaches ``commit.valid[PORT]`` 2 clocks after its
decision, from a four-entry buffer, and is held until ``commit.ready[PORT]``.
A decision is made only while the buffer holds at most two commits, so a
commit is taken by the read lane no later than 4 clocks after its decision
plus one clock for every clock that the lane holds ``ready`` low while a
commit waits. With ``ready`` never low for more than three clocks in a row,
that is at most 13 clocks.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``desc``
     - The head descriptor.
   * - ``acct``
     - Reserve of the port for a cycle queue, shared pool with the class for
       a best-effort queue.
   * - ``cycle_id``
     - The current cycle ID.
   * - ``rewrite``
     - ``REWRITE_CYCLE`` from a cycle queue, ``REWRITE_DEMOTED`` for a DetNet
       frame in a best-effort queue, ``REWRITE_NONE`` otherwise.
   * - ``discard``
     - Set while a ``REWRITE_CYCLE`` commit is held past its cycle's
       boundary (its tag is no longer ``b mod 16``). The read lane frees the
       frame without sending it, and the scheduler reports a drop with
       reason PTP step if a step came after the commit, boundary otherwise.

A commit taken without ``discard`` enters the commit log, which the rewriter
reads as frames arrive (64 entries).

Departure check
---------------

The rewriter checks each ``REWRITE_CYCLE`` frame as its first beat moves to
the last pipeline stage. The frame is dropped, and its beats never reach the
MAC, if its tag is no longer ``b mod 16`` or if ``K + W > R - G - 4 r_max``. The drop is
reported with reason PTP step if a step came after the commit, boundary
otherwise. A frame that passes is presented to the MAC and cannot be
withdrawn.

``K`` falls by ``r(i)`` every clock, never below 0, and grows by ``W`` on the
clock the MAC takes a frame's first beat. On that clock, or on the clock of a
drop, ``W`` leaves ``Q``.

A ``REWRITE_CYCLE`` frame is aborted (``tuser[0]`` on its last beat) if,
when its last beat moves to the last pipeline stage, its tag is no longer
``b mod 16`` or ``K > R`` (``K + W > R`` for a one-beat frame). The flag is
then held with the beat, as the stream rules require. Any frame with
``error`` on one of its beats is aborted as well.

Note that a beat once presented cannot be withdrawn or changed. A one-beat
DetNet frame that the MAC holds back with ``tready`` low across its boundary
therefore leaves late, and a longer frame is aborted only if its last beat
reaches the last stage after the time check fails. The MAC contract (no
pause while a frame is presented) closes this case.
An aborted frame counts as a drop of reason PTP step or boundary when the
time check aborted it, and is not counted as sent.

PTP steps
---------

The timer's derivation after a step takes about 75 clocks, but the scheduler
and rewriter do not wait for it. The timer shows on ``remain_now_ns`` the time
left in the present node time from the clock after it reports the step, so a
forward step of ``x`` ns lowers ``R`` by ``x`` at once, and to 0 when the
step crosses the boundary. A backward step leaves ``R`` as it was until the
derivation lands, which errs on the safe side. With ``s`` the clock on which
``ptp_step`` is high and the step is forward:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Clock
     - Action
   * - ``s+4``
     - ``tmr.step`` is high. No decision is made from ``s+5`` until 8 clocks
       after ``remain_now_ns`` has settled.
   * - ``s+5``
     - ``remain_now_ns`` shows the time left in the new time base. The
       departure limits read 0 from ``s+5`` to ``s+9``: a ``REWRITE_CYCLE``
       frame whose last beat enters the last stage meanwhile is aborted
       unless ``K`` is 0, and so is a one-beat frame. A first beat that
       enters at ``s+5`` is still checked against the old limit.
   * - ``s+6``
     - A ``REWRITE_CYCLE`` frame whose first beat is next to enter the last
       stage is held there until ``s+11``.
   * - ``s+10``
     - The limits follow the new ``R``, for the abort check at once.
   * - ``s+11``
     - Held frames are checked against the new limits and dropped if they no
       longer fit.

The hold stops the four stages in front of the last one, never a frame that
has started, so the MAC still sees every frame on consecutive clocks. A
``REWRITE_CYCLE`` frame whose last beat entered the last stage by ``s+4`` is
not recalled, because nothing can be withdrawn from the MAC. Such a frame
ends at most ``K`` after ``s+5``, and ``K`` stays below the lead time ``P``
plus one frame. Every other DetNet frame of the old cycle leaves before the
boundary in the new time base, or is dropped or aborted and counted with
reason PTP step.

Header rewrite
--------------

Byte ``i`` of a frame is ``tdata[8*(i mod 64)+7 : 8*(i mod 64)]`` of beat
``i div 64``. ``o`` is ``meta.tag_loc.offset``. The new value is ``meta.cycle_id``
(MPLS) or ``CYCLE_TO_DSCP[meta.cycle_id]`` (IP) for ``REWRITE_CYCLE``, and the
port's best-effort TC or DSCP for ``REWRITE_DEMOTED``, from the bank that was
active when the frame was committed. ``REWRITE_NONE`` frames and every TTL
are left unchanged.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Tag kind
     - Change
   * - MPLS
     - Byte ``o+2`` bits 3:1 (the TC of the label at ``o``) take the 3-bit
       value.
   * - IPv4
     - Byte ``o+1`` bits 7:2 take the DSCP, bits 1:0 (ECN) are kept. The
       header checksum at bytes ``o+10`` (high) and ``o+11`` is updated as
       ``HC' = ~(~HC + ~m + m')`` in ones' complement (RFC 1624, equation 3),
       where ``m`` and ``m'`` are bytes ``o`` and ``o+1`` before and after.
   * - IPv6
     - Byte ``o`` bits 3:0 take DSCP bits 5:2, byte ``o+1`` bits 7:6 take
       DSCP bits 1:0. ECN is kept.
   * - none
     - No change.

Every rewritten byte must lie in the first 192 bytes of the frame. IPv4 and
IPv6 rewriting exists only when the build has IP support
(``gt_pkg::IP_EN``). In the MPLS-only build IP frames pass unchanged.

Rewriter timing
---------------

The rewriter is a five-stage pipeline followed by a two-entry output buffer.
The pipeline advances as a whole while the buffer holds fewer than two beats,
so ``rd.ready`` depends on registered state only and ``mac.tready`` drives
nothing but the buffer. The buffer keeps its oldest beat in the register that
drives ``mac.tvalid``, ``mac.tdata``, ``mac.tkeep``, ``mac.tlast`` and
``mac.tuser``, and reloads it from its second entry only when it is full.
Every MAC output therefore comes straight from a flop (``mac.tvalid`` is also
held low while ``rst_n`` is low), and no path runs from ``mac.tready`` to an
output. A beat taken from the read lane reaches ``mac.tvalid`` 6 clocks later. The read lane must present a frame's beats on
consecutive clocks once its first beat is valid, and the rewriter then
presents them to the MAC on consecutive clocks as long as ``mac.tready`` is
high. After a forward PTP step the four stages in front of the last one stop
for up to 5 clocks while a DetNet frame waits to enter the last stage (see PTP
steps), and ``rd.ready`` is low meanwhile.

Statistics
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Source and clock
   * - Drop, stale
     - Scheduler (``drop_valid``), clock after the ``DEQ_DROP``.
   * - Drop, boundary or PTP step
     - Scheduler (``drop_valid``), clock after a discarded commit is taken.
       Rewriter (``depart_drop_valid``), clock after the departure drop.
       Rewriter (``abort_valid``), clock after the last beat of a
       time-aborted frame is taken.
   * - Sent, kind and bytes
     - Rewriter (``sent_valid``), clock after the last beat of a frame that
       is not aborted is taken. Kind 0 DetNet, 1 demoted, 2 best effort.
       Bytes are ``L``.

Proofs
------

Two properties of the scheduler are proved by ``make formal`` (proof
``scheduler``, task ``bmc``) with the transmit model left free, so they hold
whatever the model decides, and are checked as assertions in every
simulation. The proof is bounded at 24 clocks from reset, and its task
``cover`` shows a DetNet send from the cycle queue by the 11th clock and a
commit waiting behind two others by the 17th. The queue manager is assumed to
keep each head and ``nonempty`` unchanged except on the clock after a
dequeue of that queue reaches it, while the queue is empty, and for a cycle queue from a
flush until the clock after ``flush_done``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - DetNet in its cycle
     - A ``DEQ_SEND`` from a cycle queue names the current cycle queue and
       its head carries the tag ``b mod 16``. A ``REWRITE_CYCLE`` commit
       offered to the read lane without ``discard`` carries ``b mod 16``.
   * - Commit reach
     - A commit has at most two commits ahead of it when it is pushed, and
       is taken by the read lane within 2 clocks of the clock after its push
       plus the clocks that ``ready`` was low meanwhile.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Boundary while a dequeue is in flight
     - No decision is made at ``t0``. A dequeue decided at ``t0-1`` reaches
       the queue manager with the flush, and the queue manager applies it
       before the detach.
   * - Boundary while a commit waits for ``ready``
     - A DetNet commit is turned into a discard. A best-effort commit goes
       out.
   * - Stale head and a discard on the same clock
     - No decision is made while the oldest commit is a discard, so the two
       drop events never share a clock.
   * - PTP step with committed DetNet frames
     - Nothing is recalled from the MAC. A forward step closes the departure
       limits from ``s+5`` to ``s+10`` (see PTP steps). After that each frame
       is checked against the new ``R``, dropped if it no longer fits, or
       aborted if it overruns after it started.
   * - MAC holds ``tready`` low near a boundary
     - ``Q`` stops draining, so ``E`` stays up and the scheduler commits
       nothing that would end late. Frames already committed are checked
       at departure.
   * - Swap that lowers N
     - Queues at or above the new N are flushed at the swap boundary and
       whenever they fill again.
   * - Boundary during an orphan flush
     - Taken after the orphan flush ends.
