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

Scheduler modules
~~~~~~~~~~~~~~~~~

``gt_egress_scheduler`` holds the settings in force, the look-ahead of the
cycle queues and the decision, and instances the transmit model and three
parts, which exchange flat ports and share the types of the package
``gt_egress_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``gt_egress_tx_model``
     - Transmit model (see Transmit model below).
   * - ``gt_egress_dwrr``
     - Look-ahead of the best-effort heads, both DWRR searches, the pointer
       and turn, and the deficits.
   * - ``gt_egress_boundary``
     - Boundary ordering with the flushes of ending and orphaned cycle
       queues, the published cycle, the settling of the limit and the
       limits of the departure check.
   * - ``gt_egress_commit``
     - Early commits, the owner of the allowance term, the commit buffer,
       the commit log and the drop reports.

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
     - ``floor(remain_commit_ns * rate / 256) - r_max``, not below 0
   * - frame ``W``
     - ``(L + overhead) * 16``, ``L`` the frame's stream bytes

Over any ``n`` clocks the model drains ``n * 40,000,000 / byte_time_fs`` to
within one ``u``, which is exactly the wire time that passes at every byte time
the register accepts, so the busy time never drifts from the wire during a long
busy stretch. The rounding of the conversions is bounded and never accumulates.

Busy time
~~~~~~~~~

Three amounts make up the model. The rewriter reports ``K``, the wire time
that the MAC has left of the frames whose first beat it has taken. ``Q`` is
the sum of ``W`` over committed frames that have not yet reached the MAC.
A frame reaches the MAC when the MAC takes its first beat, when the
rewriter drops it at departure or when the scheduler discards it. ``B`` is
the allowance term, which covers committed frames that may still be on
their way through the read path while the wire runs dry. ``K`` and ``B``
fall by ``r(i)`` every clock and never below 0. The busy time is
``E = max(B, K + Q)``, so bytes held back by a MAC that does not take them
keep the model from draining.

A frame starts at ``S = max(A, E)`` and ends at ``S + W``. It is committed
only if ``S + W <= R - G`` and ``S < P``. The allowance ``A`` and the time to
the boundary ``R`` are both counted from the clock after the decision, on
which the commit takes effect (see Margin below). On a commit ``Q`` grows by ``W``, and ``B`` changes as
follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case at the commit
     - New ``B``
   * - ``A > K + Q - 4 r_max``
     - ``max(B, A) + W``, and the frame becomes the owner of ``B``
   * - otherwise, while ``B`` has an owner
     - ``B + W``
   * - otherwise
     - 0

The case is decided on ``K`` and ``Q`` as the scheduler reads them when the
commit lands, not on their exact values of the clock after the decision.
``Q`` then holds every commit, and ``K`` is up to four clocks old (three
clocks of registers and the clock on which the rewriter adds a take), so up
to ``4 r_max`` high. A frame can therefore miss becoming the owner when
``A`` exceeds the exact ``K + Q - 4 r_max`` by up to four clocks of drain,
and the older owner then clears ``B`` sooner. Such a frame still has ``A <=
K + Q`` in exact terms, so the frames ahead of it cover its allowance.

Once its owner reaches the MAC, ``B`` is cleared and has no owner. From then
on the model holds the wire time that the MAC has left plus the frames
committed behind it, so a busy stretch carries the allowance only until its
first frames are on the wire. Frames committed while ``K + Q`` already
covers the allowance need no term of their own, because ``K + Q`` and their
own start bound fall at the same rate.

A departure drop or a discard takes the frame's ``W`` out of ``Q``. Because
the frames behind it may then reach the MAC earlier than their start bound
allowed for, ``B`` becomes ``max(B, K + Q)`` with ``K + Q`` taken before the
drop, and the newest frame committed so far becomes its owner. The time of
a dropped frame is therefore given back once every frame committed before
the drop has reached the MAC.

The model's amounts are up to eight clocks old when a decision reads them,
and the decision adds the ``W`` of every frame committed since, so it never
sees less busy time than there is. A commit reaches ``B`` and ``Q`` on the
same clock, and the decision stops adding its ``W`` on that clock, so the
room counts each committed frame once on every clock. ``K`` and ``B`` are
seen up to eight clocks of drain high, so a busy port commits a frame up to
nine clocks (22.5 ns) plus rounding later than the lead time alone would
allow, and never earlier. ``K`` follows the MAC contract: a frame is on the wire from
the clock the MAC takes its first beat, or from the end of the frame ahead
if that is later. Because the model is relative to now, a
PTP step changes ``R`` and leaves ``B``, ``K`` and ``Q``, which is the same
as moving the model by the step (see PTP steps below).

Margin
~~~~~~

The timer shows on ``remain_commit_ns`` the time left as it will stand on the
clock on which a commit decided from it takes effect. A decision on clock
``D`` compares a head on ``D-1`` with a room worked out from
``remain_commit_ns`` of ``D-8`` (two clocks of multiply, one of rounding and
the margin, one for the limit, one for the room and one for the clamp to
bytes), and the commit takes effect on ``D+1``, when the dequeue leaves the
scheduler and the allowance starts. ``remain_commit_ns`` of clock ``x``
therefore gives the time left at the node time of clock ``x+9``, which the
timer predicts 13 clocks ahead of the node time it has registered (see the
cycle timer page). The fixed delays of the timer, the conversion and the
decision are all inside that prediction.

What remains of the margin is one clock of drain (``r_max``). It covers the
only delay that varies, the node time's own advance over the 13 clocks that
the timer predicts. The prediction takes the last advance of the node time,
so a node time that advances faster on the next clocks than on the last one
leaves less time than shown. One clock covers a rise of the advance of up to
one thirteenth (8 %) over the prediction, far more than a frequency
correction of the PTP unit makes. The head of the queue dequeued by the
previous decision is compared on ``D`` itself, but with the same room as the
other heads, so the margin covers it in the same way. The rounding of
``remain_commit_ns`` to whole nanoseconds and of the rate both understate
``R``.

Guard
~~~~~

The guard ``G`` covers what the transmit model cannot see at the ports of
this block. Everything the model does see is already inside ``R`` and ``E``:
the wire time of every frame ahead, the MAC backlog and the fixed delays of
the timer, the decision and the read path. Three things are left:

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Term
     - Value
     - What it covers
   * - ``t_mac``
     - 40 ns
     - The MAC's fixed latency from its input to the medium plus the total
       time in one cycle during which it holds a presented beat while no
       frame that it has taken is still being sent (16 clocks, the MAC
       contract of the interface page). The
       model counts each frame from its take, so every such hold moves the
       frames behind it back, and the holds of one cycle add up.
   * - ``e_cycle``
     - ``200e-6 * Tc``, 4 ns at the longest Tc of 20 us
     - Time error built up within one cycle. The model drains one clock of
       wire time on every core clock, and the boundary is in node time. The
       MAC's transmit clock may run 100 ppm slow (IEEE 802.3) and the core
       clock 100 ppm fast against the node time, so over a busy stretch the
       wire can fall behind the model by 200 ppm of its length. Every
       frame is planned to end by ``R - G``, so with the holds of ``t_mac``
       and the lag below the guard the wire runs idle before every
       boundary, and the lag starts again from zero in each cycle. It
       therefore builds up over at most one cycle.
   * - ``t_dec``
     - 2.5 ns
     - Decision granularity. The model, the departure check and the MAC's
       take of a first beat all act on clock edges, and a frame taken on one
       edge can reach the medium up to one clock later in the MAC's own
       clock.

The guard to program is therefore

``G = t_mac + 200e-6 * Tc + t_dec``, rounded up to whole nanoseconds,

which is 47 ns for the 40 ns MAC of the interface page at any Tc from 2 to
20 us (46.5 ns at 20 us). This is the recommended ``GUARD`` value, and every
top-level test and the chain use it. A MAC that holds a beat longer, or one
with a fixed latency before the medium, needs a larger guard by the same
formula. Stale heads (see Stale heads below) are a cost of the cycle's
DetNet budget, not of the guard.

Read path latency
~~~~~~~~~~~~~~~~~

The allowance must cover the latency from the clock after the decision to
the clock on which the frame's first beat is presented to the MAC. The read
path guarantees it for every bank pattern, because the read lane takes
committed frames in commit order and a discarded commit never waits in front
of them (see the read lane in the buffer manager page):

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Clocks
     - From ``D+1``
   * - Commit pushed into the commit buffer, offered to the read lane
     - 1
     - 1
   * - Two commits ahead taken by the lane, one a clock
     - 2
     - 3
   * - Commit taken to first beat at the lane, lane holding no earlier frame
     - 40
     - 43
   * - Beat taken from the lane to ``mac.tvalid``
     - 6
     - 49

A frame therefore reaches the MAC no later than 49 clocks (122.5 ns) after
``D+1``, or on the clock after the MAC takes the last beat of the frame
ahead, whichever is later, as long as the MAC takes beats at line rate. The
allowance register must hold at least 123 ns. A larger value is safe and
costs best effort only in the first frames of a busy stretch. The lane
holds a commit back only while it fetches 32 frames already, which are
ahead on the wire.

Service rules
-------------

The scheduler makes at most one decision every two clocks, because a dequeue
changes the queue heads two clocks after its decision. A decision is made on a clock when
the port's timer runs, no boundary is held or being ordered, the rate is
known, the commit buffer holds at most two entries, the commit log holds at
most 58 and the oldest commit is not a discard. Decisions also pause for 8
clocks after a boundary is taken, after a forward PTP step is reported and
after ``remain_commit_ns`` jumps (rises, or falls by more than 8 ns in one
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
among those credited (it is last in the order). A turn without a send ends
its decision, so the classes passed over between two sends can be judged in
several decisions, each against the room of its own decision, and a
boundary can fall between them.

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

Over a window the error of each share can be bounded, and the quanta chosen
to keep it small. While every class stays backlogged, each class is
credited once a round, by its turn or by being passed over, so over any
window the classes receive the same number of quanta to within one. The
bytes that a class sends in the window are its quanta less the change in
the credit it holds. A class holds less than one largest frame ``L`` after
its turn and at most ``L`` plus its quantum during it. At the end of a cycle
a class whose head no longer fits is also credited once for every round that
the classes that still fit take, so it can hold more there. Over a window of
``T`` best-effort bytes, with ``q`` the sum of the quanta and
``s(k) = quantum(k) / q``, the bytes of class ``k`` differ from ``s(k) T`` by
at most

``L (1 + 6 s(k)) + quantum(k) (3 - 2 s(k))``

plus the credit gathered at the cycle ends on either side of the window. To
hold every class within 2 % of its share, choose the quanta in proportion to
the shares and make their sum as small as the decisions allow. A round takes
up to eight decisions without a send, and a decision is made every two
clocks, so ``q`` must be at least
``16 t_clk L_min / ((L_min + overhead) t_byte - 2 t_clk)``, which is 1,400
bytes at 100GbE with 60-byte frames. A class then stays within 2 % of its
share when the share is at least ``L / (0.02 T - 6 L - 3 q)``. Over 50 cycles
of 10 us with DetNet on half of each cycle, ``T`` is about 2.96 MB, and with
``L`` of 1,518 bytes and ``q`` of 2,304 bytes (quanta of 64 (k + 1) bytes)
every share must be at least 3.5 %. No choice of quanta guarantees 2 % to a
smaller share over such a window, because the credit that can be held at
the window's ends alone is more than that.

Decision pipeline
~~~~~~~~~~~~~~~~~

Every head is compared one clock before the decision that uses it: the
length against the room of the transmit model and against the class's
deficit and deficit plus quantum, and the current cycle queue's tag against
``b mod 16``. Both best-effort searches are worked out on that clock too.
The credits of the classes that a decision passes over are written into
their deficits at the end of the next clock, which is the look-ahead clock of
a decision two clocks later. On that clock the look-ahead compares such a
class's head with its deficit plus quantum as that credit leaves it. The turn
never rests on a class passed over, so the head of the turn needs no such
view. A quantum written to the active bank reaches the look-ahead of the other
classes a clock after the write.
The only queue whose head cannot be compared ahead is the one dequeued by
the previous decision two clocks earlier (the pending queue), because its
new head shows only on the clock of the next decision. For it the look-ahead
keeps a choice for each value of its three flags (not empty and fits, within
the deficit, within the deficit plus quantum, or for a cycle queue not
empty, stale and fits), and the flags compared on the decision clock pick
one. The pending head is compared with the room that the look-ahead used,
which is the transmit model's room on the look-ahead clock less the frame of
the previous decision if it sent one. Every head of one decision, the
current cycle queue's included, is thus judged against one room, and two
heads of one length always get the same verdict. The pending queue's head
length and tag are taken as zero while it is empty, and every flag compared
ahead is 0 for an empty queue, so no value of an empty queue's head slot
reaches a flag or a decision. The order of service is exactly that of the
rules above. The classes that a search passes over are found on the
look-ahead clock as well, and the dequeue leaves from a register, so every
path from the heads ends in a register of the scheduler.

Two effects follow, and both are covered by the model's margins. A queue
that becomes not empty is seen by decisions from the clock after it shows
``nonempty``. The room that the heads are compared with is one clock older
than the decision, and the margin (see Margin above) counts from that older
room.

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

Early commit near a boundary
----------------------------

Without help the wire would restart one read latency after each boundary,
because the first frame of the new cycle can only be committed once the
boundary is taken. The scheduler therefore commits the first frames of the
next cycle queue before the boundary, and the rewriter holds them until the
timer announces the boundary. With ``u`` the first clock on which the node
time is at or past the boundary, the first beat of the first held frame is
presented to the MAC on ``u`` itself. With ``b`` the current boundary count,
``c`` the current cycle ID and ``n = (c + 1) mod N`` the next cycle queue, a
frame goes through these steps:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Rule
   * - Window
     - The early window opens on the first decision of cycle ``c`` for
       which ``R <= A`` and ``E <= R``, that is, the boundary is no more
       than the allowance away and every committed frame ends before it.
       No frame of cycle ``c`` can be committed in the window, because any
       frame would start at ``A`` or later. A decision that removes a stale
       head or holds queue ``c`` still comes first. The conditions are tested at
       every decision until the first early commit. From then on the
       window stays open until the boundary is taken, whatever a PTP step
       does to ``R``.
   * - Commit
     - In the window the head of queue ``n`` is committed (``DEQ_SEND``,
       ``REWRITE_CYCLE``, cycle ID ``n``) if its tag is ``(b + 1) mod 16``
       and ``H < A``, where ``H`` is the wire time of the frames already
       committed early in this window. The first frame is therefore always
       taken, and the early frames add up to less than ``A`` plus one
       frame. Nothing else is committed
       until the boundary is taken, and a head of queue ``n`` with another
       tag waits for the new cycle. The decisions of the window are at
       least four clocks apart.
   * - Hold
     - The rewriter holds an early frame with its first beat in the third
       stage while the release is closed. The stages behind stop, the
       frames ahead still leave, and ``rd.ready`` is low meanwhile.
   * - Release
     - The timer raises ``tmr.ahead`` on clock ``u-5`` for a boundary that
       it will issue as a normal boundary into cycle ID ``n`` (see the cycle
       timer page, Boundary announcement). The scheduler registers it as
       ``depart.release_open``, with the tag ``(b + 1) mod 16`` of the released
       frames as ``depart.release_tag``. The release is high from ``u-4``
       to the clock ``t0+6`` after the take on ``t0`` (see Boundary
       ordering), unless a step or a stop closes it sooner, and the rewriter
       registers it once more, so the release is open at the third stage
       from ``u-3`` to ``t0+7``. An early frame whose tag is the release
       tag is released ahead while the release is open. It is not held in
       front of the last stage after the take, as other DetNet frames are
       until the limits follow. The held frame then
       moves on every clock: it is in the fourth stage on ``u-2``, is
       checked as it moves into the last stage on that clock, is in the last
       stage on ``u-1`` and in the register that drives the MAC on ``u``.
       Early frames that reach the third stage later move on without a hold
       and are presented after ``u``. No early frame is presented before
       ``u``. The 5 clocks of the announcement are exactly the two
       registers of the release and the three stages from the third stage
       to the MAC.
   * - Late release
     - When the boundary is not announced (a step derivation runs or its
       outcome waits, or the boundary is a skip, a jump, a start or a swap
       point), or a step or a stop of the timer closed the release (see PTP
       steps), the frame stays held until the scheduler reports the
       boundary into ``b + 1`` and the departure limits have followed it,
       9 clocks after the take. It is checked as it moves into the last
       stage on the clock after, ``t0+10``, and reaches the MAC on
       ``t0+12``, or on ``s+14`` after a forward step that closed the limits
       if that is later, or later still when the take waits.
   * - Marking
     - The frame's TC or DSCP is worked out as it leaves the third stage,
       from the cycle ID ``n`` and the bank in force from the boundary
       (``depart.bank_next``, the ``tmr.ahead_bank`` that the scheduler
       latches with the announcement, when it is released ahead, the active
       bank otherwise).
   * - Check
     - The frame is checked like every DetNet frame (see Departure check),
       against cycle ``b + 1``. Released ahead, its time is checked against
       the length of the cycle that the boundary starts (see Departure
       check).
   * - Drop
     - An early frame is dropped and counted, and never sent, if the
       boundary into ``b + 1`` is a resynchronization, if that boundary's
       cycle ID is not ``n`` (a swap whose ID does not follow), if a further
       boundary was taken before its release (skipped boundaries after a
       forward step), or if it fails the departure check. None of these
       boundaries is announced, so such a frame is still held when the
       boundary is taken. The reason is PTP step if a step came after its
       commit, boundary otherwise. An early commit that is still in the
       commit buffer when its tag is neither ``b`` nor ``b + 1`` is
       discarded there instead.

Early frames enter ``Q`` like every commit. Each one sets ``B`` to
``max(B, R0 + X + H) + W`` and becomes its owner, where ``R0`` is the time to
the boundary without the margin (``floor(remain_commit_ns * rate / 256)``),
``X = 24 r_max`` covers the clocks from the boundary to the release and
``H`` is taken before the frame. ``R0`` reaches ``B`` 6 clocks after the
``remain_commit_ns`` it comes from, so it understates the time to the
boundary by 3 clocks. ``X`` covers these 3 clocks and a late release up to
21 clocks after the boundary, which holds when the take comes by ``u+9``
and no forward step comes after ``u+7``. A later take (a boundary raised up
to 5 clocks late after a step derivation, or one that waits for another
boundary or an orphan flush) or a later forward step releases the held
frames after ``B`` has drained past them. DetNet frames committed behind
them are then caught by the departure check, but a best-effort frame can
end past ``R - G`` by the drain of the clocks the release comes after
``u+21`` (7.5 ns for a take 3 clocks later), which the guard does not
cover. This page does not bound the wait of a take behind another boundary
or an orphan flush. From the first early commit until the
boundary is taken, ``B`` is also set to ``max(B, R0 + X + H)`` on every
clock on which ``remain_commit_ns`` has settled (no jump for 8 clocks, as
for the decision pause), with the newest commit as its owner. A PTP step in
that time therefore never makes a held frame look as if it were already on
the wire. From the take on, ``R0`` belongs to the next boundary and is no
longer used, and ``B`` keeps the value it had, so the frames committed after
the boundary start behind the held ones. A swap takes effect at the boundary
the frames wait for and does not move them.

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
* the queue manager answers the detach at ``td = t0+3``, which the queue
  manager page states the conditions of,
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

The timer shows no time left while ``port_enable`` or ``running`` is low, so
the scheduler then keeps the departure limits it had before the stop and
lowers them by ``r(i)`` every clock and by every forward PTP step, as if the
cycle ran on in node time. A committed DetNet frame is therefore checked
against the end of its own cycle, and it leaves whole and is counted as sent
unless it can no longer end before that. The limits follow the timer again
from the sixth clock after ``running`` rises with the start boundary, which
moves ``b`` on, so a frame of an earlier cycle is discarded, dropped at
departure or aborted by the tag rules if it has not passed the check of its
last beat by then.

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
       boundary (its tag is no longer ``b mod 16``, or for an early commit
       neither ``b`` nor ``b + 1`` modulo 16). The read lane frees the
       frame without sending it, and the scheduler reports a drop with
       reason PTP step if a step came after the commit, boundary otherwise.

A commit taken without ``discard`` enters the commit log, which the rewriter
reads as frames arrive (64 entries).

Departure check
---------------

Every DetNet frame that leaves a cycle queue (``REWRITE_CYCLE``) is checked
as its first beat moves to the last pipeline stage, which is the last point
before the beat can be presented to the MAC. The frame is dropped, and its
beats never reach the MAC, if its tag is no longer ``b mod 16`` or if

``K + U + W > R - G - 4 r_max``

where ``U`` is the sum of ``W`` over the frames that passed the check
point ahead of it and whose first beat the MAC has not taken yet (at most
three, in the last stage and the output buffer). A frame held up by MAC
backpressure on the frame ahead is therefore checked with that frame's
whole wire time, and is dropped if it can no longer end before its
boundary. A checked first beat does not enter the last stage on the clock
after another first beat entered it, so that ``U`` holds every frame ahead.
The drop is reported with reason PTP step if a step came after the commit,
boundary otherwise. It is returned to the scheduler with the frame's ``W``,
which leaves ``Q`` (see Busy time). A frame that passes is presented to the
MAC and cannot be withdrawn.

An early frame released ahead of its boundary (see Early commit near a
boundary) reaches the last stage while the limits still belong to cycle
``b``, and its last beat can pass before they follow the new boundary. While
``depart.release_open`` is high, such a frame (``early`` set, tag equal to
``depart.release_tag``) is checked against the cycle that the boundary
starts instead: it is dropped if ``K + U + W > N - G - 4 r_max``, where ``N``
is ``floor(tmr.ahead_len_ns * rate / 256)`` as the scheduler latches it
with the announcement (``depart.bound_next``), the length of that cycle, less
the drain of every clock since the announcement and less every forward PTP
step since, converted with ``rate_up`` (a step counts as at most 65,535 ns).
A forward step reaches ``N`` in the rewriter's checks from ``s+11``. ``N``
goes on falling after the release closes, until the next announcement. The cycle
starts 5 clocks after the announcement, or later, so ``N`` counts it from no
later than its start, before ``u`` and after it alike, and the check errs on
the safe side however long the frame takes to leave, except in the clocks
that a forward step takes to reach ``N`` (see PTP steps).

A frame whose first beat passes this check is released ahead up to its last
beat. For the abort checks below it uses ``N`` in place of ``R`` on every
later beat, even when the release closes meanwhile (after a PTP step, when
``running`` falls, or when the limits follow the boundary). In place of the
tag check it is aborted once a boundary past its own is taken (``b`` is
neither its tag nor its tag less 1, modulo 16), which only a skipped or jump
boundary after a PTP step can do while it leaves. Every other frame is
checked against ``b`` and ``R`` as before, whatever the release.

``K`` falls by ``r(i)`` every clock, never below 0, and grows by ``W`` on the
clock the MAC takes a frame's first beat, when that frame also leaves ``U``.
On that clock, or on the clock of a drop, ``W`` leaves ``Q``. The rewriter
registers the limits from the scheduler once more at its input, so the check
uses limits one clock older than the scheduler's. This is covered by the
``4 r_max`` of the check and the margin of ``R``.

A ``REWRITE_CYCLE`` frame is aborted (``tuser[0]`` on its last beat) if,
when its last beat moves to the last pipeline stage, its tag is no longer
``b mod 16`` or ``K > R`` (``K + W > R`` for a one-beat frame). The flag is
then held with the beat, as the stream rules require. Any frame with
``error`` on one of its beats is aborted as well.

The last beat is checked once more as it is loaded into the register that
drives the MAC, where it is not yet presented. The frame is aborted there if
its tag is no longer ``b mod 16`` or if ``K > R``, with ``W`` added to ``K``
for a one-beat frame and for a two-beat frame whose first beat the MAC takes
on that clock. A frame of two or more beats whose first beat the MAC holds
back across the boundary is therefore aborted.

Note that a beat once presented cannot be withdrawn or changed. A one-beat
DetNet frame that the MAC holds back with ``tready`` low across its boundary
after it was presented therefore leaves late. The last beat of a longer
frame cannot be held, because the MAC keeps ``tready`` high within a frame. The guard
covers a hold of up to ``t_mac`` (see Guard), and a MAC that holds a beat
longer breaks the boundary. The check also assumes that a frame ahead whose
first beat is presented starts on the wire when the MAC takes it, so a MAC
that holds ``tready`` low before a first beat while its wire runs idle for
longer than ``t_mac`` can still make the frame behind it late.
An aborted frame counts as a drop of reason PTP step or boundary when the
time check aborted it, and is not counted as sent.

PTP steps
---------

The timer's derivation after a step takes about 75 clocks, but the scheduler
and rewriter do not wait for it. The timer shows on ``remain_commit_ns`` the time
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
       after ``remain_commit_ns`` has settled.
   * - ``s+5``
     - ``remain_commit_ns`` shows the time left in the new time base, and
       ``depart.release_open`` falls (for a step in either direction). The
       departure limits read 0 from ``s+5`` to ``s+9``: a ``REWRITE_CYCLE``
       frame that was not released ahead is aborted if its last beat enters
       the last stage meanwhile, unless ``K`` is 0, and a one-beat frame
       always is. A first beat that
       enters at ``s+5`` is still checked against the old limit.
   * - ``s+6``
     - A ``REWRITE_CYCLE`` frame whose first beat is next to enter the last
       stage is held there until ``s+12``. The rewriter sees the release
       closed: an early frame whose first beat has not entered the last
       stage is held, in the third stage or in front of the last stage,
       until its late release (see Early commit near a boundary).
   * - ``s+10``
     - The limits follow the new ``R``, for the abort check at once.
   * - ``s+12``
     - Held frames are checked against the new limits, which the rewriter
       has registered once more, and dropped if they no longer fit.

The hold stops the four stages in front of the last one, never a frame that
has started, so the MAC still sees every frame on consecutive clocks. A
``REWRITE_CYCLE`` frame whose last beat entered the last stage by ``s+4`` is
not recalled, because nothing can be withdrawn from the MAC. Such a frame
ends at most ``K`` after ``s+5``, and ``K`` stays below the lead time ``P``
plus one frame. Every other DetNet frame of the old cycle leaves before the
boundary in the new time base, or is dropped or aborted and counted with
reason PTP step.

In the same way, an early frame released ahead is not recalled once its
first beat has moved into the last stage, which the first one does on
``u-2`` (``u-1`` when the announcement comes on ``u-4``). A step on one of
the clocks from ``u-7`` to ``u`` (``u-6`` to ``u`` when the announcement
comes on ``u-4``) therefore cannot stop it, and its first beat is presented
on ``u`` (``u+1``) of the time base before the step. A step on ``u-7`` when
the announcement would come on ``u-4`` suppresses it (cycle timer page,
Boundary announcement), and every early frame then takes the late release.

The step closes the release only for the early frames whose first beat has
not yet moved into the last stage. A frame already started keeps the checks
of its release up to its last beat (see Departure check), after a step of
either direction on any clock. Neither its tag nor the limits of the old
boundary, nor the limits that read 0 after a forward step, can abort it. It
leaves whole, in the cycle it was released for, as long as it still fits
that cycle: its last beat is aborted only if ``K`` has passed ``N``, which
takes in forward steps, or if a boundary past its own has been taken, or if
one of its beats carries ``error``. A frame that leaves whole is marked with
cycle ID ``n`` from the bank latched with the announcement and is counted as
a sent DetNet frame. A frame aborted by the time check is counted as a drop
of reason PTP step (boundary when no step came after its commit), like every
DetNet frame that a forward step makes overrun after it started. Within the MAC contract its time check can fail
only after a forward step.

The early frames not yet started stay held, in the third stage or in front
of the last stage, and take the late release. They are checked once the
scheduler has taken the boundary into ``b + 1`` and the limits have followed
it, with the released frames ahead of them in ``K`` and ``U``, and are sent,
or dropped with reason PTP step. A step on ``u-8`` or earlier holds every
early frame in this way.

A step near the boundary never delays the boundary itself. The timer raises
it at ``u+4`` on its old schedule, because a step derivation ends 79 clocks
after the step and swap boundaries are never announced, so cycle ``b + 1``
starts on ``u`` as the port counts cycles and the released frames are the
first ones in it. How the cycle ends depends on the outcome of the step
derivation at ``s+79`` (cycle timer page, PTP steps), with ``d`` the time
from ``u`` to ``s+79``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step of ``x`` ns
     - Cycle ``b + 1``
   * - Forward, ``x < Tc - d``
     - Kept, and it ends ``x`` sooner. A step before ``u`` also puts the
       node time on ``u`` ``x`` past the boundary.
   * - Backward, ``x < Tc + d``
     - Kept, and stretched to its end in the new time base. The released
       frames start up to ``x`` before the boundary of the new time base.
   * - Forward, larger
     - Ended by skipped boundaries from ``s+80``, or by a jump past
       ``N - 1`` cycles.
   * - Backward, larger
     - Ended by a jump with ``resync``, raised at ``s+80``.

The transmit model needs no rule of its own for these frames. Each one is in
``Q`` until the MAC takes its first beat and in ``K`` from then on, and a
step changes ``R`` only. The frames committed after the take therefore start
behind the wire time that the released frames have left, and a DetNet frame
among them is checked at departure with that time ahead of it.

Note that a forward step reaches ``N`` 7 clocks after ``tmr.step``. A
released frame whose last beat is checked from ``s+5`` to ``s+10`` is
checked against ``N`` without the step, so a forward step larger than the
time left of cycle ``b + 1`` less that frame's ``K`` lets it end in the next
cycle, counted as sent. Its ``K`` at the last beat is at most its own wire
time less the time the MAC took to take its beats.

Header rewrite
--------------

Byte ``i`` of a frame is ``tdata[8*(i mod 64)+7 : 8*(i mod 64)]`` of beat
``i div 64``. ``o`` is ``meta.tag_loc.offset``. The new value is ``meta.cycle_id``
(MPLS) or ``CYCLE_TO_DSCP[meta.cycle_id]`` (IP) for ``REWRITE_CYCLE``, and the
port's best-effort TC or DSCP for ``REWRITE_DEMOTED``. A ``REWRITE_CYCLE``
frame is marked from the bank active when its first beat leaves the third
stage, or for an early frame released ahead of its boundary from the bank
latched with the announcement (``depart.bank_next``). For an early frame that is the bank of the cycle it was released into,
and every other DetNet frame leaves in the cycle it was committed in or is
dropped, so it is marked from the bank of that cycle. A ``REWRITE_DEMOTED``
frame is marked from the bank that was active when it was committed. ``REWRITE_NONE`` frames and every TTL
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
for up to 6 clocks while a DetNet frame waits to enter the last stage (see PTP
steps), up to 8 clocks after a boundary and while an early frame waits for
its release in the third stage (see Early commit near a boundary),
and for one clock when a DetNet frame's first beat would follow
another first beat into the last stage (see Departure check). ``rd.ready``
is low meanwhile. The departure limit is registered at the rewriter's input,
so no path runs from an input port to the room of the check.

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

Five properties of the scheduler are proved by ``make formal`` (proof
``scheduler``, task ``bmc``) with the transmit model left free, so they hold
whatever the model decides, and are checked as assertions in every simulation.
The proof is bounded at 24 clocks from reset, and its task ``cover`` shows a
DetNet send from the cycle queue, an early dequeue of the next cycle queue and
a class passed over whose credit lets the next search find it by the 11th
clock, and a commit waiting behind two others by the 17th. The queue manager
is assumed to keep each head and ``nonempty`` unchanged except on the clock
after a dequeue of that queue reaches it, while the queue is empty, and for a
cycle queue from a flush until the clock after ``flush_done``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - DetNet in its cycle
     - A ``DEQ_SEND`` from a cycle queue names the current cycle queue and
       its head carries the tag ``b mod 16``, or, in the early window, names
       the next cycle queue and its head carries ``(b + 1) mod 16``. A
       ``REWRITE_CYCLE`` commit offered to the read lane without ``discard``
       carries ``b mod 16``, or ``(b + 1) mod 16`` when it was committed
       early.
   * - Early window
     - Nothing but the next cycle queue is dequeued with ``DEQ_SEND`` once
       a frame has been committed early, until the boundary is taken. That
       the early frames of one window add up to less than ``A`` plus one
       frame is checked in simulation only, because the proof leaves ``A``
       free.
   * - Commit reach
     - A commit has at most two commits ahead of it when it is pushed, and
       is taken by the read lane within 2 clocks of the clock after its push
       plus the clocks that ``ready`` was low meanwhile.
   * - DWRR turn
     - The turn flag is never set while ``p`` is a class passed over in the
       previous decision.
   * - DWRR look-ahead
     - The deficit plus quantum that the look-ahead compares a class's head
       with, credited for a class passed over in the previous decision, equals
       the class's deficit plus quantum on the clock of the decision that
       follows. The class of the previous decision is left out, because its
       flags are compared on the decision clock. A class whose deficit is
       cleared on the look-ahead clock is left out, because its queue is empty.
       A class not passed over whose quantum changed on the look-ahead clock
       is left out, because the look-ahead still uses the previous quantum.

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
       limits from ``s+5`` to ``s+9`` (see PTP steps). After that each frame
       is checked against the new ``R``, dropped if it no longer fits, or
       aborted if it overruns after it started.
   * - MAC holds ``tready`` low near a boundary
     - ``Q`` stops draining, so ``E`` stays up and the scheduler commits
       nothing that would end late. Frames already committed are checked
       at departure with the frames ahead that the MAC has not started
       (``U``), and a DetNet frame that can no longer end in its cycle is
       dropped and counted as left at the boundary.
   * - Owner of ``B`` dropped or discarded
     - ``B`` takes ``K + Q`` from before the drop, and the newest commit
       becomes its owner, so no frame behind the dropped one is counted
       short.
   * - Discarded commit in front of committed frames
     - The discard waits in the read lane's discard queue, and the frames
       behind it are fetched at once, within the allowance.
   * - PTP step after a boundary is announced
     - ``depart.release_open`` falls at ``s+5``. Early frames not yet in the
       last stage at ``s+6`` wait for their late release. A frame already
       there is presented on ``u`` and leaves whole (see PTP steps).
   * - Swap armed for a boundary already announced
     - Not allowed (cycle timer page, Boundary announcement). A swap
       boundary is never announced, so its early frames take the late
       release.
   * - Port disabled with committed DetNet frames
     - The departure limits go on falling from their value before the stop
       (see Boundary latency). The frames leave whole in their cycle, or are
       dropped or aborted once it has ended or the start boundary of a
       restart has been taken.
   * - Port disabled after a boundary is announced
     - ``running`` falls and closes the release. Early frames whose first
       beat has moved into the last stage leave whole, and the others wait in the
       rewriter until the port runs again and their boundary is taken, or
       are dropped by the rules of the late release.
   * - Boundary announced while another boundary or an orphan flush is
       ordered
     - The release goes ahead and the early frames reach the MAC on ``u``.
       ``depart.release_open`` stays high until the limits follow the boundary
       after its take.
   * - Swap that lowers N
     - Queues at or above the new N are flushed at the swap boundary and
       whenever they fill again.
   * - Boundary during an orphan flush
     - Taken after the orphan flush ends.
