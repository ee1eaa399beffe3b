Cycle timer
===========

Each egress port has its own cycle timer, ``gt_cycle_timer``. It lays a grid
of cycles over the node time, tells the port's scheduler when each cycle
ends, and keeps the port's boundary count. Cycle ``k`` spans
``[phase + k*Tc, phase + (k+1)*Tc)`` in node time and has the ID ``k mod N``.
Phase, Tc and N come from the port's active settings bank.

The timer does not hold ``k``. It holds the time left to the next boundary,
the current cycle ID and the boundary count ``b``. The time left is lowered
every clock by the advance of the node time, and a boundary falls due when it
reaches zero. No division is made in normal operation. A sequential divider
derives the cycle from the time only when the port is enabled, after a PTP
step and at a bank swap.

The boundary count ``b`` is 32 bits wide and advances by exactly one at every
boundary that the timer issues, whatever its kind (normal, skipped after a
step, jump, swap, start). It is never derived from time. Descriptor tags
(``b mod 16``), counter epochs and swap targets all use ``b``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Core clock and synchronous active-low reset.
   * - ``ptp_ns``
     - in
     - 64
     - Node time, whole nanoseconds.
   * - ``ptp_frac``
     - in
     - 16
     - Node time, fraction of a nanosecond in units of 2^-16 ns.
   * - ``ptp_step``
     - in
     - 1
     - High on the clock where the node time jumps.
   * - ``tmr``
     - out
     - ``gt_timer_if.timer``
     - Boundary events, cycle state and step events towards the scheduler.
   * - ``cfg``
     - in
     - ``gt_cfg_if.unit``
     - Both settings banks of the port, ``port_enable``, ``swap_arm`` and
       ``swap_bcount``.
   * - ``stat``
     - out
     - ``gt_port_stat_if.timer``
     - ``resync``, one clock per resynchronization.
   * - ``swap_event``
     - out
     - 1
     - One clock when the port's bank flips.
   * - ``swap_break``
     - out
     - 1
     - One clock when a swap broke the ID sequence and flushed the cycle
       queues.
   * - ``resync_event``
     - out
     - 1
     - Same clock as ``stat.resync``, for the interrupt status.

The parameter ``PORT`` (0 to 3) selects the port's slice of ``cfg``.

Timer interface
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Meaning
   * - ``running``
     - The grid is valid. Rises with the start boundary and falls on the clock
       after ``port_enable`` falls.
   * - ``boundary``
     - A boundary is issued. It is held, with every field below, until the
       clock on which ``boundary_ready`` is high.
   * - ``cycle_id``, ``bcount``
     - ID and boundary count of the cycle that starts at the boundary while
       ``boundary`` is high, and of the running cycle otherwise.
   * - ``n``, ``bank``
     - N and the active bank in force from that boundary on.
   * - ``flush_mask``
     - Cycle queues to flush at the boundary: the ID of the cycle that ends,
       or all eight for a start, a jump or a broken swap.
   * - ``resync``
     - The boundary is a start, a jump or a broken swap.
   * - ``remain_ns``
     - Whole nanoseconds left to the next boundary of the schedule in force,
       16 bits, saturating at 65,535. It reads 0 while the timer is not
       running or ``port_enable`` is low, while a boundary is held and while
       skipped boundaries are being issued.
   * - ``remain_now_ns``
     - The same, less the forward steps whose derivation has not yet taken
       effect, and 0 when that is negative. It is the time left to the end of
       the running cycle in the present node time, because a step that keeps
       the cycle ends it exactly there and one that crosses a boundary leaves
       it none. It follows a step from ``t+5`` (see PTP steps).
   * - ``remain_commit_ns``
     - ``remain_now_ns`` as it will stand 13 clocks of node time later, for
       the scheduler's commits (see Time left at the commit clock). It
       reads 0 whenever ``remain_now_ns`` does.
   * - ``ahead``
     - One clock, 5 clocks before the clock on which a boundary falls due,
       for a boundary that will be issued as a normal boundary (see
       Boundary announcement).
   * - ``ahead_bank``, ``ahead_len_ns``
     - The bank in force from the next boundary on, and the shortest
       length in whole nanoseconds of the cycle it starts, on every clock.
   * - ``step``, ``step_delta_ns``
     - One clock per PTP step, with the size of the step in whole
       nanoseconds (signed, rounded down).

Normal operation
----------------

The node time ``T(t)`` seen on ``ptp_ns`` and ``ptp_frac`` at clock ``t`` is
registered, the advance ``T(t) - T(t-1)`` is taken from the low 32 bits of
the nanoseconds and the fraction, and the time left is lowered by it. All
arithmetic is exact in units of 2^-16 ns. A boundary falls due on the first
clock ``t`` for which ``T(t)`` is at or past the boundary time, and
``boundary`` rises at ``t+4``. When the scheduler takes it, ``b`` advances by
one, the ID advances by one modulo N, and Tc is added to the time left. The
egress page (Boundary latency) gives the clock from which ingress sees the
new cycle.

Time left at the commit clock
-----------------------------

The scheduler decides from a time left that has passed through its own
pipeline, and its commit takes effect 9 clocks after the time left is shown
(see the egress page, Margin). The timer therefore also shows the time left
as it will stand then. With ``a(t) = T(t) - T(t-1)``, the advance of the
node time (on a step clock the last advance without a step),
``remain_commit_ns`` on clock ``x`` is

``floor(TL(x) - 13 * a(x-4))``, 0 when that is negative, 65,535 at most,

where ``TL(x)`` is the time left that ``remain_now_ns`` shows on clock ``x``
before its rounding to whole nanoseconds (the time left at ``T(x-4)``, less
the forward steps not yet taken in). When the node time advances evenly this
is the time left at the node time of clock ``x+9``. ``remain_commit_ns``
follows a step on the same clock as ``remain_now_ns``, and reads 0 on the
same clocks. The advance must stay below 16 ns a clock, and even enough for
the prediction (interface page, the node time).

Boundary announcement
---------------------

The rewriter releases the first frames of a new cycle so that their first
beat reaches the MAC on the clock ``u`` on which the boundary falls due,
the first clock on which the node time is at or past it. The release path
takes 5 clocks (two registers and three pipeline stages, see the egress
page, Early commit near a boundary), so the timer raises ``ahead`` on the
clock ``u-5``. It predicts ``u`` from the last advance: ``ahead`` is high on
the first clock ``x`` since the previous boundary was taken on which

``L(x-5) <= 10 * a(x-5) - floor(10 * a(x-5) / 256)``

where ``L(t)`` is the exact time left to the boundary at the node time
``T(t)``, provided the boundary can be announced on that clock (see below).
That is, the node time of clock ``x+5`` is predicted to be at or past the
boundary. When the node time advances
evenly, ``x = u-5``, or ``u-4`` when the node time at ``u`` is less than
``10 a / 256`` past the boundary (the part taken off, below). A boundary
that cannot be announced on that clock is not announced on a later one,
because its cycle would then be counted from after its start. After a take
or a step outcome, which load the time left anew, the time left must first be
seen above the announcement point. The prediction takes 10 advances less one part in 256,
so a node time that slows down by less than that over the 10 clocks moves
the announcement one clock late, never early. The release is then one
clock late, and no frame is presented before its boundary.

``ahead`` is raised only for a boundary that the timer will issue as a
normal boundary into the next ID modulo N, on the clock it falls due. It is
not raised while the port starts, from the clock on which a step
derivation starts until its outcome has been applied or classified, while
skipped boundaries or a jump are pending, once the boundary has fallen due,
while ``port_enable`` is low, and never for a swap point. A step
after the announcement of a swap point would discard the prepared swap and
hold that boundary for up to two derivations, so the early frames of a swap
point wait for its take. ``ahead_bank`` is the bank in
force from the next boundary (flipped when that boundary is the swap point),
and ``ahead_len_ns`` is Tc of the active bank, or half Tc of the new bank at
the swap point, which is the shortest cycle the swap can start. Both are
registered and follow ``swap_arm`` and the bank count on every clock. A boundary that is not announced still
falls due and is raised as described above.

Note that the announcement cannot be taken back. A PTP step in the clocks
after it does not move the announced boundary, which is raised on ``u+4``
because a step derivation takes 79 clocks, but the frames already released
leave in the time base before the step (the egress page, PTP steps, gives
what leaves). A swap armed for a boundary already announced would turn it
into a swap point after the release has begun. You must arm a swap at least
80 clocks before its boundary, which its derivation needs anyway.

Starting a port
---------------

A port starts when ``port_enable`` is set and its active bank holds N from 3
to 8 and Tc from 2,000 to 20,000 ns. With ``t`` the first clock on which
``port_enable`` is seen high, the timer runs one derivation on the node time
``T(t-3)`` and raises a start boundary at ``t+72`` (later only in the first
3 clocks after reset, while the time pipeline fills). With that boundary
``b`` advances by one, the ID is ``k' mod N`` for the grid position ``k'``
of ``T(t-3)``, every cycle queue is flushed and ``running`` rises. When
grid boundary ``k'+1`` falls due before the start boundary is taken, the
start boundary is followed at once by a normal boundary into
``(k'+1) mod N``.
Settings out of range keep the port stopped. Clearing ``port_enable`` stops
the timer at once, and queued frames stay where they are. ``b`` keeps its
value across a stop and is cleared only by reset. The start boundary is never
a swap point.

Derivation
----------

The divider takes a snapshot time ``Ts`` and computes
``D = Ts - phase``, ``k' = D div Tc`` one quotient bit a clock over the whole
nanoseconds of ``D``, ``k' mod N`` alongside it, and the time from ``Ts`` to
grid boundary ``k'+1``. That time keeps the fraction of ``Ts``, so the time
left after a derivation is exact in units of 2^-16 ns like every other. You
must keep ``phase`` at or below the node time.

A step derivation takes 76 clocks from the clock that starts it to the clock
its result takes effect: 4 clocks to form ``D``, 64 quotient clocks, and 8
clocks to finish and classify. This is within the bound of 80 clocks for a
derivation. The classification takes the gap between the old and the new time
left on one clock and adds the step sum to it on the next two (see Datapath).
The previous schedule keeps
running meanwhile, in the time base it had before any step that started the
derivation. A boundary of that schedule that falls due in the last 5 clocks
of a step derivation is raised once the outcome has taken effect, up to 5
clocks late.

PTP steps
---------

A step is seen on the clock ``t`` where ``ptp_step`` is high. The timer
reports it on ``tmr.step`` at ``t+4`` with
``step_delta_ns = floor(T(t) - T(t-1) - a)``, where ``a`` is the last advance
seen on a clock without a step, and starts a derivation at ``t+3`` with
``Ts = T(t)``. The outcome takes effect at ``t+79``, and a skipped or jump
boundary is raised at ``t+80``. The old schedule keeps counting on the
advance alone, as if no step had been made, and ``remain_ns`` follows it.
``remain_now_ns`` instead drops by every forward step from ``t+5`` until the
outcome takes effect. When the derivation ends, the
timer compares the new grid position ``k'`` with the cycle ``k`` it is in
(``k`` counts the skipped boundaries still to be issued):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``k'``
     - Outcome
   * - ``k`` or ``k - 1``
     - The cycle is kept and ends at grid boundary ``k + 1`` in the new time,
       so it is stretched, never repeated. ``b`` and the ID do not change.
       That boundary rises 4 clocks after it falls due in the new time, but
       not before ``t+80``.
   * - ``k + 1`` to ``k + N - 1``
     - The ``k' - k`` skipped boundaries are issued one after another, each
       on the clock after the scheduler took the previous one (7 clocks
       after, when another step's outcome waits to be classified), each a normal
       boundary that flushes the queue of the cycle that ends. The time left
       is then that to grid boundary ``k' + 1``.
   * - anything else
     - One jump boundary is issued with ``resync`` set and every cycle queue
       in ``flush_mask``. ``b`` advances by one, the ID becomes
       ``k' mod N``, ``stat.resync`` and ``resync_event`` pulse once.

The transmit model of the scheduler is kept relative to the current time, so
a step moves the boundary and leaves the model's own busy time alone, which
is the same as moving the model by the size of the step. The scheduler takes
its time left from ``remain_commit_ns``, so it sees a forward step 5 clocks after
it happened rather than when the derivation ends.

Bank swap
---------

Software arms a swap with ``swap_arm`` and a target count ``swap_bcount``.
The swap happens at the boundary after which ``b`` equals the target. There
the active bank flips, and the new bank's N, Tc and phase take effect. The
cycle that starts there ends at the first boundary of the new grid that is at
least Tc/2 (new Tc) after the swap boundary, and takes the ID that the new
grid gives that cycle. Continuity holds when the new ID equals the old ID
plus one, modulo the old N. When it does not, every cycle queue is flushed
(``resync`` is set on that boundary and ``swap_break`` pulses). No
resynchronization is counted for a swap.

The divider prepares a normal swap in advance. Once ``b + 1`` equals the
target, the divider is free and no skipped or jump boundary is pending, it
derives the new grid for the time of the next boundary. A swap boundary that
falls due before its derivation has ended is held until it ends. A swap to a
bank whose N or Tc is out of range is not made. Its boundary is a normal
boundary, announced like any other, and the bank does not flip.
The inactive bank must not change once the swap is armed, because the
derivation may already have read it. The swap is decided as the boundary is
raised. Clearing ``swap_arm`` cancels the swap and discards any prepared
result when the write's ``s_axil_bvalid`` rises before the clock on which
the boundary is raised, that is no later than 3 clocks after the boundary
falls due, or later while the boundary is held for its derivation. A later
write finds the swap made.

To change N without loss, you pick a target where both the old and the new ID
sequences restart at 0. Frames queued for IDs at or above a smaller new N are
flushed by the scheduler (see the egress page).

Datapath
--------

The timer runs on the 400 MHz core clock. Its datapath is arranged so that a
carry runs through at most about 32 bits in one clock, and comparisons and
selects read registered values or the halves of one short sum. Every output
changes on the same clock relative to node time as in the timing given
above, so the datapath adds no latency at any port.

Modules
~~~~~~~

``gt_cycle_timer`` selects the settings of both banks and instances three
parts, which exchange flat ports. The package ``gt_timer_pkg`` holds the
time kept in halves, the divider states and the adders that the parts share.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``gt_timer_measure``
     - Node time pipeline, the advance of each clock and the step
       measurement. It drives ``step`` and ``step_delta_ns`` of the timer
       interface.
   * - ``gt_timer_derive``
     - Start of each derivation, the divider, the step sum and the
       classification of a step.
   * - ``gt_timer_schedule``
     - Time left and its candidates, the time elapsed since a snapshot, the
       boundary count and the held boundary. It drives the rest of the timer
       interface.

Time kept in halves
~~~~~~~~~~~~~~~~~~~

The time left, the new time left that follows a derivation, the time
elapsed since the snapshot and the advance are each 40 bits in units of
2^-16 ns, kept as two 20-bit halves and a 3-bit signed carry. The carry out
of the lower half of one clock's sum is registered and added to the upper
half on the next clock, so the value is

``(upper + carry) * 2^20 + lower``

and no carry crosses the two halves within a clock.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Next value
   * - ``remain``
     - Lowered by the advance every clock. At a boundary it takes Tc, at a
       start or an outcome the derived time left, at a kept cycle the step
       sum less, and at a swap the swap result less the elapsed time.
   * - ``remain_new``
     - Lowered by the advance, and set to the derived time left when a
       derivation ends.
   * - ``elapsed``
     - Raised by the advance, and set at a snapshot.
   * - ``adv_q``
     - The advance of the node time, or the last normal advance on a step
       clock.

Each candidate next value is formed beside the others from registered
halves: the lower halves of up to three terms pass one carry-save layer into
a 23-bit sum, whose top 3 bits become the new carry, and the upper halves
and the carries of the terms pass one or two carry-save layers into a 20-bit
sum. The select between candidates comes last.

A boundary falls due when the time left is at or below zero. This is read
from the halves without adding the carry: with a carry of ``k`` the time
left is negative when the upper half is below ``-k``, and its upper part is
zero when the upper half equals ``-k``. Both are found by comparing the
upper half with small constants. ``remain_ns`` is taken from the whole time
left, which adds the carry to the upper half in one chain ahead of the
saturation. ``remain_now_ns`` takes the halves, the pending carry and the
forward part of the step sum through one carry-save layer into one 50-bit
sum in three slices, ahead of its saturation. ``remain_commit_ns`` adds a
fourth term, ``13 a``, through a second carry-save layer into a sum of its
own. ``13 a`` and the announcement's ``10 a - floor(10 a / 256)`` are
formed from the low 20 bits of the registered advance and registered, so
each reaches its sum from a flop. The announcement registers the difference
of the time left and its term on one clock and compares it with zero on the
next.

Derivation datapath
~~~~~~~~~~~~~~~~~~~

``D = Ts + offset - phase`` (``offset`` is the time left to the next
boundary for a swap derived ahead of it, and 0 otherwise, which gives the
``D`` of Derivation above) is formed over 80 bits by one carry-save layer
and three slices of 28, 28 and 24 bits on three clocks, each slice taking the
registered carry of the slice below. The quotient is then formed as described
under Derivation. The
time to the next grid boundary is split at the binary point, so the
nanoseconds ``Tc - r - (f != 0)`` and the fraction ``-f`` are formed apart
(``r`` is the remainder, ``f`` the fraction of ``D``, and ``r < Tc``).

The classification keeps the gap between the new and the old time left in a
20-bit lower half with its borrow and a 30-bit upper half that already holds
the carries of both times. On the next clock the step sum is added to both
halves at once, and on the one after that the borrow and the carry of the
lower half are added to the upper half. The distance is then compared with
the multiples ``j * Tc`` for ``j`` from -1 to 7, which are registered from
the divider's Tc well before the classification.

Step measurement
~~~~~~~~~~~~~~~~

The step ``T(t) - T(t-1) - a`` is measured over 80 bits on two clocks. On the
first clock the three terms pass one carry-save layer and the pair is added
in four 20-bit slices at once, each without the carry of the slice below. On
the second clock each slice takes the carry from below. A carry passes a
slice only when the slice is all ones, so each carry is found from the carry
out of the slice below and an AND of that slice rather than by its chain.

The step sum is added in three slices of 17, 17 and 16 bits in the same way,
within one clock. Its sign is found from the top slice taken without its
carry, and the forward part of the sum, which the view of ``remain_now_ns``
takes away, is registered beside the sum.

Boundary count
~~~~~~~~~~~~~~

``b + 1`` and ``b + 2`` are kept in registers beside ``b``, so ``bcount`` and
the swap target comparisons read registered values only.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Step while a derivation runs
     - The derivation restarts with the new ``Ts``. The steps add up, and the
       outcome is classified once, against the schedule that ran before the
       first of them.
   * - Step while the port starts
     - Up to the clock on which the start boundary would be raised, the start
       derivation restarts with the new ``Ts``, and the start boundary rises
       72 clocks after the restart. A step seen once the start boundary is
       raised is an ordinary step, classified after that boundary is taken.
   * - Step while a boundary is held or due
     - The boundary of the old schedule is issued as usual. The step is
       classified against the state after it.
   * - Step while skipped boundaries are issued
     - The remaining skips stay pending and count in ``k``, and a skip held
       when the outcome is ready is issued as usual. The next skip waits
       until the outcome is classified and rises 7 clocks after the held one
       was taken. If ``k'`` passes ``k + N - 1`` with ``k`` counting the
       pending skips, those are dropped and the jump comes next. Otherwise
       the new skips are added behind them. At most 31 skipped boundaries
       can be pending, and an outcome that would leave more is a jump.
   * - Step while a swap derivation runs or its result waits
     - The swap result is discarded and the step derivation runs. The swap
       derivation is run again afterwards, so a swap boundary may be held for
       up to two derivations (152 clocks).
   * - Skipped boundary or jump reaching the swap target
     - The swap is derived from the time at which that boundary is issued
       (not the grid time), the boundary is held until the derivation ends,
       the remaining skips are dropped, and the swap boundary is issued in
       their place. A jump that is also a swap flushes every queue and
       counts a resynchronization.
   * - ``port_enable`` cleared during a derivation
     - The derivation is abandoned and ``running`` falls.
   * - ``port_enable`` cleared while a boundary is held
     - ``boundary`` falls on the first clock on which ``port_enable`` is seen
       low, without being taken, and ``b`` keeps its value. This is the only
       case where it does.
   * - Swap target at or below the current ``b``
     - No swap happens until ``b`` wraps (2^32 boundaries).
