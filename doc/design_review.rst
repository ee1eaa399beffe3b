Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan, and again later from the same two documents.
Each reviewer worked concrete cases through the plan and reported only faults
that could be shown. The table keeps each failing case, its severity, what was
done about it and the test or run that covers it. A case marked open is also
listed under known issues in the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A DetNet load of 50 % in 64-byte frames needs 744 cells a cycle, so a
       2,000-cell reserve fills in under three cycles when it is counted in
       bytes.
     - High
     - Budgets and contracts limit cells per cycle as well as bytes. The
       configuration rule in the admission specification sizes the reserve
       from the cell limits.
     - ``pe_three_times`` (flow over its contract loses only its excess), ``top_budget_9216``, ``top_target_load``
   * - 2
     - With eight bank pairs, 64-byte heads landing on one pair gave a read
       lane one start per 8 clocks against 0.37 needed.
     - High
     - Four groups of four 512-bit banks on a four-clock window rotation. A
       read lane reads up to three positions a clock in the group it owns.
     - ``bm_one_group``, ``top_one_group``. The one-bank phase of ``bm_one_group`` fails (case 10).
   * - 3
     - Frames of a multiple of eight beats used only two of eight free lists,
       which best effort could empty while the accounts showed room.
     - High
     - Every write lane moves to the next group each window, so allocation
       spreads over the four lists whatever the frame lengths.
     - ``bm_free_lists``
   * - 4
     - A forward PTP step left the transmit model in the old time base, so
       committed frames ended after the boundary.
     - High
     - The model is kept relative to the boundary, and a step moves it. A
       committed DetNet frame that now crosses its boundary is dropped before
       it starts or aborted, and counted.
     - ``timer_step_half``, ``tb_egress_ptp_step``, ``top_ptp_step``
   * - 5
     - An interface spread over two pipes passed its budget on each.
     - High
     - Each interface is bound to one pipe by a register. A frame on another
       pipe is dropped and counted.
     - ``top_isolation_iface`` for the budget. No top-level test yet sends an interface on a pipe it is not bound to.
   * - 6
     - The flow contract bank was chosen per port but shared per flow, and the
       copy after a swap overwrote another port's active bank.
     - Medium
     - Each flow is bound to a port and uses that port's bank. Software
       prepares the whole inactive bank, and there is no copy.
     - ``pe_table_race``, ``pe_random``
   * - 7
     - Four tail blocks filling on the same clock overran the single
       descriptor-block write port.
     - Medium
     - Two tail blocks per queue, a write-back buffer of four blocks and a flop
       buffer supplying four free blocks a clock.
     - ``qm_aligned_bursts``, ``qm_adversary``, ``top_burst_64``
   * - 8
     - A Tc swap re-derived the cycle count, so every queued tag looked stale.
     - Medium
     - Tags, counter epochs and swap targets use the boundary count, which
       advances by one at each boundary and is never re-derived.
     - ``timer_swap_tc_phase``, ``timer_swap_n4_n5``, ``top_swap_n4_n5`` (a known failure, see the README)
   * - 9
     - The admission loop of prefix subtract, compare, grant and update took
       about 3.7 ns.
     - Medium
     - Every request is charged when it is checked and a refused one is
       refunded a clock later, so the loop is one four-input add.
     - ``adm_four_pipe_limit``, ``adm_refund_timing``, and ``make synth TOP=gt_admission`` (layout estimate met)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 10
     - Four pipes each send one port a 64-byte frame every 16 clocks, phased
       so that every frame lands in one bank. The port's read lane reads that
       bank three times in 16 clocks, below the arrival rate.
     - High
     - Short frames are held until their verdict and placed by a history of
       their queue's last three banks from each lane (see the review of the
       write placement below).
     - ``bm_same_slot``, ``bm_one_group``, ``bm_adversarial``
   * - 11
     - A pipe sending 480-byte frames keeps using two groups, one group runs
       dry while the accounts show room, and a frame whose last beats were
       never written is enqueued and read.
     - High
     - A write lane accepts a beat only when its cell, and the next cell where a link is due, are already held, so a decided frame is always fully written. Admission refuses best effort when any group's free count falls below its share of the unused reserves and headroom.
     - ``bm_fill_read``, ``adm_group_floor``
   * - 12
     - A swap from N = 8 to N = 4 leaves frames in cycle queues 4 to 7,
       which are never served again and hold reserve cells.
     - Medium
     - The swap flushes every cycle queue at or above the new N, and the scheduler keeps flushing such a queue whenever it refills, by the port's drop or demote rule.
     - ``tb_egress_swap_lower_n``, ``timer_swap_n8_n4``
   * - 13
     - The reserve rule ignored the PE look-ahead, so a flow at three times
       its contract could fill every cycle up to the look-ahead and starve
       other flows of reserve.
     - Medium
     - The configuration rule is now interface cell budgets times (dmax + 1) plus flow cell contracts times (look-ahead + 1) plus the cells of committed frames not yet read, within the reserve.
     - ``pe_three_times``, ``top_isolation_flow``
   * - 14
     - A MAC that holds ``tready`` low before a boundary lets committed DetNet
       frames leave in the next cycle, because the transmit model never sees
       the stall.
     - High
     - The transmit model adds bytes the MAC has not taken. Each DetNet frame is checked again before its first beat and dropped if late, and a started frame that overruns is aborted.
     - ``tb_egress_mac_stall``
   * - 15
     - Demoting one frame at each boundary into a slow best-effort class
       leaves nearly empty descriptor blocks in the chain until the block
       memory runs out while cells are free.
     - High
     - A detached list is merged into its class queue one descriptor at a time through the normal tail block, so only full blocks reach the block memory.
     - ``qm_demote_blocks``

Review of the write placement
-----------------------------

The write placement was changed so that short frames are spread over the
banks by queue, and the change was reviewed twice: the plan by a reviewer
with only the requirements and the plan, then the buffer manager and
admission specifications by another.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - Forcing a slot whenever a short frame waits restores the fixed
       placement, so the case of row 10 is unchanged at low load.
     - High
     - A short frame that its history refuses waits and the slot idles. It
       is forced only after five refusals or twelve open slots.
     - ``bm_adversarial`` (round robin at low load, no forced start),
       ``top_round_robin_64``
   * - 17
     - Spreading by port lets one cycle queue's 64-byte frames sit in one
       bank while best effort takes the other three positions.
     - High
     - The history is kept per queue, and the verdict names the queue.
       Refused short frames take no cell.
     - ``bm_adversarial`` (DetNet and best effort by phase),
       ``top_bank_pattern_64``, ``top_bank_pattern_128``,
       ``top_bank_pattern_133`` (no DetNet frame lost; best effort fills
       about 92.7 % of the free time, a known issue)
   * - 18
     - 133-byte frames of three beats, all starting in one bank, hold the
       port to 92 % of line rate.
     - Medium
     - Frames of up to three beats are short, fit one cell and are spread.
     - ``bm_adversarial`` (133-byte frames at one phase)
   * - 19
     - A long frame's cell count depends on its write slot, so a flow at its
       exact contract is dropped or not by timing.
     - Medium
     - Budgets, contracts and the reserve charge the length-only count. The
       accounts count the cells taken, corrected at the enqueue.
     - ``adm_random`` (length-only charge and enqueue correction),
       ``bm_random`` (cells taken never above the length-only count),
       ``top_contract_phase`` (a flow at its exact contract in 256-byte
       frames at all 16 phases)
   * - 20
     - A 64-byte frame and a 960-byte frame filling every 16 clocks at full
       pipe rate: each short frame's natural slot repeats its phase, it
       waits past five fit slots behind the long frame and is forced into
       one bank on every lane.
     - High
     - Waits are counted only on open slots (not behind an older long
       frame), and a full staging buffer drops ``tready`` instead of forcing
       a slot. The pipe then runs at 16 beats in 17 clocks for this
       pattern, and nothing is forced.
     - ``bm_adversarial`` (short and 15-beat frames at full rate)
   * - 21
     - Three-beat and two-beat frames alternating leave position 3 of every
       three-beat frame's cell empty, so the lane writes five beats in six
       clocks.
     - Medium
     - None. A short frame fits one cell. The buffer manager specification
       states the rates that stay below one beat a clock.
     - Stated limit, not tested
   * - 22
     - An admitted frame's cells were counted in flight and in its own
       account between its check and its enqueue, so the accounts did not
       add up to the cells allocated.
     - Medium
     - The check moves the length-only charge out of the in-flight account,
       and the enqueue moves the excess back. The admission specification
       lists the account of a cell at every step.
     - ``adm_random``, the admission checker's cell conservation and the
       top-level checker's free + queued + in flight = total in every top test


Review of the queue manager storage
-----------------------------------

The queue manager's storage was rebuilt after its per-list flop blocks could
not be synthesized at size. The changed plan was reviewed by one reviewer who
had only the requirements and the plan, and the queue manager specification
was then reviewed by another, who worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - Four short queues each hold seven descriptors in their tail block and
       are dequeued every two clocks. One enqueue each fills all four tail
       blocks on one clock, and the four block reads that would refill the
       heads share one read a clock, so two queues read empty while holding
       six frames. A detach while a block read is in flight lets the read
       land in the emptied queue.
     - Medium (high for the detach race)
     - A short queue's filled block is written into its port's head RAM in
       its fill clock, in the bank of the lane that filled it, so no read is
       needed. Every head RAM read and block read carries the queue's
       generation, which a detach advances, and a read with an old
       generation is dropped.
     - ``qm_short_four`` (one queue of each port and four queues of one
       port, the checker asserting every clock that no queue holding frames
       reads as empty), ``qm_detach_read`` (detaches that meet a read in
       flight are counted and must occur)
   * - 24
     - With block data in flops the write-back buffer needs 48 to 60 blocks
       of about 400 bits, 19,000 to 23,000 flops on top of the list state.
     - Medium
     - The write-back data is held in nine 1R1W RAMs, one per append source,
       with block numbers and valid bits in flops. Its depth of 64 is
       derived in the specification with stale-removal appends, detaches
       and merges, which wait while more than one entry is unsent.
     - ``qm_wb_worst`` (peak checked against the derived bound), and the
       flop count of ``make synth TOP=gt_queue_manager``
   * - 25
     - A port that demotes one 64-byte frame per cycle into an idle class
       while PAUSE holds the MAC for 2,200 cycles adds a short block per
       merge when lists are spliced, and empties the block RAM while only
       2,100 cells are in use. A merged head block that was partly consumed
       sends its first frames again.
     - High
     - A merge re-appends the detached list's descriptors through the
       target's tail block, so a visible queue's chain holds only full
       blocks. A detach hands the read index to the slot, and the merge
       skips the descriptors before it.
     - ``qm_demote_blocks`` (2,200 boundaries with the class queue not
       dequeued, the block count checked on every clock),
       ``qm_demote_partial``
   * - 26
     - With the write-back buffer emptied by the four lanes completing 64
       blocks in 16 clocks and then one block every two clocks, a detach
       that waits for at most one unsent entry moves about 94 clocks late,
       and up to 260 clocks with redirect fills. ``flush_done`` and the new
       cycle at ingress come that much later.
     - Medium
     - A move no longer waits for the write-back buffer. Each port moves at
       most one list between merges, so the depth grows by four entries to
       68 and the free buffer to 78. Merges still wait, and the
       specification states that wait.
     - ``top_long_random`` (``flush_done`` timing at the top level),
       ``qm_wb_worst`` (peak against the bound of 66 unsent), the checker's
       ``a_unsent_bound``. No unit test yet flushes during the aligned
       fills.
   * - 27
     - A bit flipped in a head RAM word or in a write-back row changes a
       descriptor's head cell with no ECC event, so another frame's cells
       are sent and freed. A write-back row is encoded only when it is sent,
       so the error also reaches the block RAM as a valid code word.
     - Medium
     - A block is encoded once when it fills, and the same code word is kept
       in the write-back RAMs, the head RAMs and the block RAM. Every read
       of each RAM is decoded, and errors are reported through the block
       RAM's events, cause and counters. Error injection reaches all three
       RAMs.
     - ``qm_ecc`` (a single and a double error in each RAM, and in a
       redirect fill's write-back entry sent on the clock of its late write,
       with descriptors, event counts and ``fatal`` against the model), the
       block code checker (every fill written as a valid code word of its
       block), ``regs_qm_ecc`` (the corrected and pointer error counters,
       ``ERROR_STATUS``, ``IRQ_STATUS`` and ``HEALTH`` after head RAM and
       write-back injections)
   * - 28
     - A mask of eight full cycle queues after a resynchronization is merged
       out through one slot a port, eight descriptors about every five
       clocks, so ``flush_done`` can come thousands of clocks late.
     - Low
     - The specification states the merge rate and the flush latency it
       gives. Detached-list records per port, so a mask moves in eight
       clocks, are left for a later change.
     - Stated limit, not tested
   * - 29
     - A block read that hits a write-back entry on the clock the entry is
       written could take the old block from the RAM.
     - Low
     - The read compares its block with the two write stages as well, and a
       hit on the write stage takes the encoded word held there for that
       clock. The specification states each case.
     - ``qm_random``, ``qm_urgency`` and ``qm_detach_read`` (reads of blocks
       still in the write-back buffer, every landed descriptor compared with
       the model). No test sweeps the read over each clock of a write.


Review of the egress fill change
--------------------------------

The transmit model was changed so that the allowance covers a frame only
until it reaches the MAC, and early commits were added near the boundary.
The changed plan was reviewed by one reviewer who had only the requirements
and the plan. The tests named below are top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - With a 100 ns guard, a 1,518-byte DetNet frame committed to end
       100 ns before its boundary is delayed 150 ns by MAC backpressure on
       the frame ahead and ends 50 ns into the next cycle.
     - High
     - Every DetNet frame, early or not, is checked as its first beat
       enters the rewriter's last stage, with the frames ahead that the MAC
       has not started counted in full. A frame that cannot end in its cycle
       is dropped and counted as left at the boundary, and its time leaves
       the model once the frames committed before the drop have reached
       the MAC.
     - ``top_mac_stall_last_detnet``
   * - 31
     - At 10 µs Tc the head F of the next cycle queue is committed early to
       start at the boundary, and a -5 µs step stretches the cycle. A model
       shifted by the step makes F look already on the wire, so best effort
       and late DetNet frames of the old cycle are committed behind F and
       leave after the boundary. A swap whose ID does not follow would send
       F under the wrong cycle and the old bank's marking.
     - High
     - Early frames are tied to the boundary event. While frames are held
       only the next cycle queue is committed. A step sets the model to the
       later of its value and the new time to the boundary plus the held
       frames. Held frames are dropped at a resynchronization, at a swap
       whose ID does not follow and when a further boundary is taken before
       their release, and their TC or DSCP is written at release from the
       bank then active.
     - ``top_ptp_step_early_fwd``, ``top_ptp_step_early_back``,
       ``top_swap_early_commit``, ``top_mac_stall_held``
   * - 32
     - A presented DetNet frame of one to three beats leaves after its
       boundary when the MAC holds ``tready`` low in front of its first beat
       across the boundary, because every check of the frame was made
       before it was presented.
     - High
     - The last beat of a DetNet frame is checked again as it is loaded into
       the register that drives the MAC, and the frame is aborted there if
       its boundary has passed or it can no longer end before it. A one-beat
       frame, and a last beat held back after it was presented, cannot be
       recalled, so the egress page states how long the MAC may hold a
       presented beat.
     - ``top_mac_stall_last_detnet``, and a known issue for one-beat frames
   * - 33
     - A PTP step reported near the boundary take could set the allowance
       term from the next cycle's time left, and hand it to an early frame
       that had already reached the MAC, so the next cycle's frames no
       longer fit.
     - High
     - The held-frame update applies only from the first early commit until
       the boundary is taken, and never after. The scheduler already worked
       this way, and the egress page now says so.
     - ``top_ptp_step_early_fwd``, ``top_ptp_step_early_back``
   * - 34
     - The early-commit table and the header rewrite section named different
       banks for the marking of an early frame after a swap.
     - Medium
     - The header rewrite section marks every DetNet frame from the bank
       active when its first beat leaves the third stage, which is the
       bank of its own cycle for early and other frames alike.
     - ``top_swap_early_commit``
   * - 35
     - The clock on which ingress sees a new cycle depends on when the queue
       manager answers a detach, which the reference model cannot see, and
       the egress page listed a prefetch condition that the queue manager
       does not have.
     - Medium
     - The egress page now refers to the queue manager page for when the
       detach is answered at ``t0+3`` and drops the prefetch condition.
       A detach no longer waits for the write-back buffer (row 26). A flush
       of several full queues still merges out at the rate of row 28.
     - ``top_long_random`` (boundary timing against the model), the rate of
       row 28 not tested

Review of the egress boundary change
------------------------------------

The derived guard, the time left at the commit clock and the release of early
frames on the boundary clock were worked through by the verification of the
egress page before and while the RTL landed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - With the lead time at 200 ns and the allowance at 150 ns, a frame
       whose allowance exceeds ``K + Q - 4 r_max`` by 7.8 ns at the clock
       after its decision does not become the owner of ``B``, because the
       owner case reads ``K`` four clocks old, not three as the egress page
       said. The bench then expects a later send than the scheduler makes.
     - Low
     - The egress page states that ``K`` is up to four clocks old in the
       owner case and shows that a frame that misses becoming the owner
       still has its allowance covered by ``K + Q``.
     - ``tb_egress_pace_lead200``, ``tb_egress_owner``
   * - 37
     - An early frame released ahead of its boundary is checked against the
       length of the next cycle counted from now. After the boundary, while
       the release stays open until the limits follow the take, or longer
       when the take waits for an orphan flush, that count starts up to
       13 clocks or more after the cycle did, so the room is overstated.
     - Medium
     - The released frames' limits fall by the drain of every clock since
       the announcement, so they never count the next cycle from later than
       its start (egress page, Departure check).
     - ``tb_egress_steady``, ``tb_egress_mac_stall`` and the other egress
       tests with early frames, which judge every early frame's start and
       end against the boundary it was released into. No test holds the
       take back across a long orphan flush.
   * - 38
     - Two idle-wire holds of 40 ns each, one in front of the frame ahead
       and one in front of a one-beat DetNet frame that passed its check
       with 0.56 ns to spare, put that frame 18 ns past its boundary,
       because the MAC contract bounded each hold and the guard covers one.
     - High
     - The MAC contract bounds the idle-wire holds of one cycle in total to
       40 ns, which the guard's ``t_mac`` covers (interface page, egress
       page, Guard).
     - Contract only. ``top_mac_stall_last_detnet`` holds the MAC longer
       and shows the departure drop of the frame behind.
   * - 39
     - A node time from a 125 MHz counter, advancing 8, 0, 0, 8 ns on
       successive clocks, makes the announcement predict the boundary up to
       55 ns early and leaves ``remain_commit_ns`` uncompensated on clocks
       with no advance.
     - High
     - The interface page requires the node time to advance evenly, within
       one part in 256 over 13 clocks, which the predictions rest on.
     - Input rule only. The timer tests run with an advance jittered by
       300 units of 2^-16 ns and check both predictions.
   * - 40
     - A step of any size on ``u-3`` closes the release, and a released
       early frame of 2 to 15 beats that is already on the wire is aborted
       at its last beat, although the egress page said it leaves as if the
       step came after the boundary.
     - Medium
     - A step closes the release only for early frames not yet started. A
       frame whose first beat passed its check released ahead keeps the
       checks of its release up to its last beat: ``N`` in place of ``R``,
       which goes on falling until the next announcement and takes in
       forward steps from ``s+11``, and an abort only once a boundary past
       its own is taken (rewriter and scheduler RTL, egress page, PTP steps
       and Departure check). It leaves whole and is counted as sent while it
       fits its cycle. A released frame whose last beat is checked from
       ``s+5`` to ``s+10`` does not see the step yet.
     - ``tb_egress_step_release`` (forward and backward steps on each clock
       from ``u-7`` to ``u+7`` with released frames of 1 to 15 beats, in
       both announcement phases, and steps that make a released long frame
       overrun, skip or jump), ``top_ptp_step_near_fwd``,
       ``top_ptp_step_near_back``, ``top_ptp_step_near_long``,
       ``top_ptp_step_early_fwd``, ``top_ptp_step_early_back``.
   * - 41
     - The 1/256 part taken off the announcement moves it to ``u-4`` when
       the node time at ``u`` is less than 0.1 ns past the boundary, while
       both pages said ``u-5``.
     - Low
     - The cycle timer page gives ``u-4`` for that case.
     - ``timer_*`` tests (announcement one clock late allowed)
   * - 42
     - A step after the announcement of a swap point discards the prepared
       swap and holds the boundary for up to two derivations, so a released
       early frame leaves about 375 ns before its boundary is issued, and
       under a broken swap with the wrong ID.
     - High
     - Swap points are never announced, and their early frames wait for the
       take (timer RTL and both pages).
     - ``top_swap_early_commit``, ``tb_egress_swap_lower_n``
   * - 43
     - Port disable after the announcement stops the timer, but the release
       stayed open for every later early frame.
     - Medium
     - The release closes when ``running`` falls (scheduler RTL), and the
       egress page says what happens to the frames already released.
     - Not tested near an announcement.
   * - 44
     - After the take, the timer's next boundary moves on, so released
       frames later in the window were marked from the next boundary's
       bank and checked against its length (half the new Tc at a swap).
     - Medium
     - The scheduler latches the bank and the limits with the announcement
       and keeps them while the release is open (RTL and egress page).
     - ``tb_egress_swap_lower_n``, ``top_swap_early_commit``
   * - 45
     - A lead time below the allowance, or an allowance plus guard plus a
       long frame above Tc, stops every commit outside the early window,
       and the registers gave no rule.
     - Low
     - The ``GUARD`` and ``LEAD`` registers state the rules against Tc.
     - Configuration rule only.
   * - 46
     - The argument for ``e_cycle`` rested on the planning horizon and on
       the MAC taking a first beat only with room, which the MAC contract
       does not promise.
     - Low
     - The Guard section now rests it on the wire running idle before every
       boundary.
     - Argument only.
   * - 47
     - The late release was said to reach the MAC 12 clocks after the take
       (13 by the pipeline), ``X`` was not bounded for a late take, and the
       step limits were closed to ``s+10`` in one place and ``s+9`` in
       another.
     - Low
     - The numbers now agree, and the bound of ``X`` is stated.
     - ``top_ptp_step``, ``top_ptp_step_early_fwd``
   * - 48
     - The cycle timer page gave ``D = Ts - phase`` and ``D = Ts + offset -
       phase`` without defining ``offset``.
     - Low
     - ``offset`` is defined (the time left for a swap derived ahead, 0
       otherwise).
     - ``timer_swap_tc_phase``
   * - 49
     - Whether a step on ``u-8`` stops the release depended on the
       announcement being suppressed on the clock the step derivation
       starts, which the timer page did not say.
     - Low
     - The timer suppresses it from that clock (RTL), and the page says so.
     - ``timer_*`` tests
   * - 50
     - The first answer to row 38 counted the MAC's fixed latency at every
       frame presented to an idle wire, so a MAC that never holds a beat
       broke the contract with nine sparse frames a cycle.
     - Low
     - The fixed latency counts once, and only the holds add up.
     - Contract only.
   * - 51
     - When the take comes later than ``u+8``, a best-effort frame committed
       behind the held early frames can start later than the model says,
       and no departure check sees best effort.
     - Low
     - Not fixed. The egress page states the error (up to 7.5 ns past
       ``R - G`` for a take 3 clocks late), which the guard does not cover.
       It lies in the allowance term of the scheduler's transmit model for
       frames still held at the take, which the fix of row 40 does not
       touch. The page now gives the error as the drain of the clocks the
       late release comes after ``u+21``, which a forward step after
       ``u+7`` also causes, and says that the wait of a take is not bounded
       there. The late release reaches the MAC 12 clocks after the take, not
       13 as the page said, so the bound holds for a take by ``u+9``.
     - Not tested.
   * - 52
     - The even-advance rule exempted frequency corrections, so a servo
       that switches its increment by 0.5 ns fires the announcement up to
       2 clocks early.
     - Low
     - A correction too must change the advance by less than one part in
       256 over 13 clocks (interface page).
     - Input rule only.

Review of the design against the pages at clock edges
-----------------------------------------------------

The RTL was later read against the cycle timer, egress, ingress and
interface pages, with cases placed on every clock near a boundary, a register
write or a counter read.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 53
     - ``PORT_ENABLE`` cleared with ``bvalid`` on ``u+4`` of a boundary, or
       on the clock of the start boundary: the scheduler takes the boundary
       while the timer drops it without advancing ``b``, so one count is
       used for two cycles after a restart.
     - High
     - The timer shows a held boundary and its fields only while
       ``port_enable`` is high, so both sides drop it on the same clock
       (timer RTL, cycle timer page).
     - ``timer_stop_boundary``, ``top_stop_boundary``
   * - 54
     - A swap disarmed on ``u+3``, or a forward step of 9 to 195 ns 76 to 80
       clocks before the boundary, lets ``ahead`` rise on or after the
       clock the boundary falls due, and the next cycle is counted from the
       late announcement.
     - Medium
     - A boundary is announced only on the first clock its prediction
       holds, never once it has fallen due, and is otherwise left to the
       late release (timer RTL, cycle timer page).
     - ``timer_ahead_swap``, ``timer_ahead_step``, ``top_ahead_late``
   * - 55
     - ``PORT_ENABLE`` cleared under a committed 4,000-byte DetNet frame: the
       zero time left of a stopped timer reaches the departure limits, and
       the frame is aborted at its last beat or dropped at its check.
     - High
     - While the port is stopped the scheduler keeps the limits it had and
       lowers them by the drain and by forward steps, so a committed frame
       is judged against the end of its own cycle (scheduler RTL, egress
       page, Boundary latency).
     - ``tb_egress_port_stop``, ``top_stop_commit``
   * - 56
     - Eight classes backlogged with 109-byte frames: the room falls by a
       whole frame for one clock after a commit, seven classes are credited
       at once as passed over, and a class sends more than its deficit
       allows.
     - Medium
     - The held-back total of the transmit model takes a commit on the
       clock it reaches the allowance term, and the recent commits are
       counted over five clocks, so every commit counts once (scheduler
       RTL).
     - ``tb_egress_dwrr_room_109``, ``tb_egress_dwrr_room_77``. The
       top-level tests ``top_dwrr_order_109``, ``top_dwrr_order_77``, their
       ``_spread`` forms and ``top_layout_dwrr_order_77_spread`` replay the
       order after cut cycles, but they pass on the unmended transmit model.
   * - 57
     - A DetNet frame committed at the edge of its fit fires
       ``a_detnet_fits``, which was one clock of drain stricter than the
       fit rule.
     - Low
     - The assertion checks the rule of the egress page exactly.
     - ``tb_egress_detnet_edge``
   * - 58
     - A peak report on the clock a clearing read picks the value is in
       neither the value read nor the new peak. An interface counter read on
       the clock its word is first written returns the RAM's old content.
     - Medium
     - The peak is cleared on the pick clock and a report of that clock
       starts the new peak. The written flag of an interface counter word is
       taken on the read clock (statistics RTL).
     - ``top_peak_read``
   * - 59
     - A ``WINDOW`` write with ``bvalid`` on ``L+3`` reaches a frame whose
       decision point is ``L+2``.
     - Medium
     - The mapper registers the window of both banks of every port with the
       cycle state on ``L+2`` (mapper RTL). The PE regulator already did.
     - ``top_window_decision``, ``top_pe_window_decision``,
       ``pe_window_write``
   * - 60
     - The head of the queue dequeued by the previous decision was compared
       with the room of the decision clock, and every other head with the
       look-ahead's room a clock older, so heads of one length could get
       different verdicts in one decision. With that head moved to the
       look-ahead's room (``la_avail``), cases were worked clock by clock: a
       start on an idle wire, a DetNet head at the end of a cycle, the
       decisions after a boundary take, a start, a stop, a forward PTP step
       and a swap, a turn without a send, a stale drop, a gap of more than
       two clocks and the first early commit. The older room is never unsafe
       for that head, because its commit takes effect on the clock after the
       decision as the others' do, and a take, a step, a stop or a jump of
       the time left pauses the decision that would follow it. The change
       left the egress testbench reading the scheduler's ``avail_len``, which
       is gone, so none of its tests builds, ten mutant rows report no build
       and mutant ``m20`` lost its line. The Verification page (Reference
       model) and the C reference model still give that head a room one
       clock newer, with a clock of tolerance and a DWRR slack that accept
       the old order.
     - High
     - The scheduler compares the pending head with ``la_avail`` (scheduler
       RTL, egress page, Margin and Decision pipeline). The egress testbench
       and the model's replay judge every head of a decision against one
       room, ``m20`` was moved to its line and the ten rows build again, and
       the Verification page and the C reference model give that head the
       same room, one clock of drain short of the time to the boundary.
       Mutants ``m65`` to ``m68`` put the pending head on the decision
       clock's room and each kind of head one byte short of its room.
     - ``top_dwrr_one_room_start``, ``top_dwrr_one_room_end``,
       ``tb_egress_one_room_start``, ``tb_egress_one_room_end``,
       ``tb_egress_one_room_detnet``, ``tb_egress_exact_fit``,
       model case ``case_fit_margin``
   * - 61
     - A class passed over in decision ``D-2`` is credited its quantum in
       its deficit registers at the end of ``D-1``, while the look-ahead for
       decision ``D`` compares the heads with the deficits on ``D-1``. If the
       room rises between the two look-ahead clocks (a guard written lower,
       or a drop at departure that returns wire time), the search of ``D``
       can find that class and test its head against its deficit plus
       quantum without the credit. Class 0 with a 1,500-byte head, deficit
       1,200 and quantum 200 is passed over on clock 9249 and credited to
       1,400. On clock 9251 the rules send it with 1,600, but the scheduler
       tests 1,400 and takes a turn without a send, and the frame leaves
       two decisions later.
     - Low
     - The look-ahead compares the head of a class that the previous
       decision passed over with that class's deficit plus quantum as its
       credit leaves it (DWRR search RTL, egress page, Decision pipeline).
       The turn never rests on a class passed over, which a bound assertion
       checks, so the head of the turn keeps its plain deficit. Mutants
       ``m69`` and ``m70`` drop the credit from that view and invert it.
     - ``tb_egress_credit_next_1500``, ``tb_egress_credit_next_1000``, the
       scheduler proof (DWRR turn, DWRR look-ahead) and the assertion
       ``a_la_view``
   * - 62
     - A lower quantum written to the active bank while best effort flows can
       wrap a deficit. The look-ahead judges a head against a deficit plus
       quantum built from the quantum of two clocks before the decision,
       while the write after a send subtracts the head from one rebuilt from
       the quantum of the decision clock. Class 1 with quantum 3,200, deficit
       0 and a 1,485-byte head is found and sent on clock 3968 after its
       quantum was written to 1,000 on clock 3967, and its deficit becomes
       1,000 - 1,485, which wraps to 261,659. The class then keeps the turn
       for over two cycles of 10 µs. The rules give either a send that leaves
       1,715 or a turn without a send that leaves 1,000.
     - Medium
     - Open. Only the best-effort shares depart, and a swap cannot cause it,
       because no decision is made in the 8 clocks after a swap. The deficit
       write must use the deficit plus quantum that the look-ahead judged.
     - None yet
   * - 63
     - The head RAM and write-back RAM words of the queue manager are written
       to their macros a clock after the fill, from registers, and a read on
       that clock takes the word from the register. The review worked a read
       on the fill clock (never made, because a queue takes a word it fills
       directly), a read on the late write's clock, a match in another bank,
       a landing and a fill of one slot on two clocks running, reset in the
       middle, error injection, the error flag cleared a clock later, and the
       write-back RAM's fill sources beside its redirect sources.
     - None found
     - No change. Dropping the head RAM bypass fails 12 of the 17 queue
       manager tests and dropping the write-back bypass of the fill sources
       fails ``qm_random`` and ``qm_ecc``. Removing the clear of a word's
       error flag on its write is caught by no test (Known issues).
     - ``qm_urgency`` (mutant ``m71``), ``qm_ecc``, ``qm_random``
   * - 64
     - The buffer manager's ``cells.group_free`` comes from a register loaded
       with the sum of the free lists' and write lanes' counts of the next
       clock, in place of the sum of their current counts. The review worked
       reset entry and exit, the pool fill, a push and a pop of one group on
       one clock, pool refills, reclaim frees, a fatal ECC drop and its
       ``ecc_fatal`` pulse, and saturation, and proved the old and new free
       list equal at the formal size (unbounded, the old count against the
       new next count a clock later).
     - None found
     - No change. The ``ecc_fatal`` pulse still leads the drop of
       ``group_free`` by one clock.
     - ``bm_errors``, ``bm_reset``, the buffer proofs, mutants ``m01``,
       ``m03``, ``m06`` and ``m35`` on their new lines
   * - 65
     - The logic of ``gt_tcqf_top`` between its units (the register that opens
       the pipes a clock after initialization, the gating of each pipe's
       ``tvalid`` and ``tready`` by reset, that register and the regulator
       hold, and the end of initialization) is the unit
       ``gt_ingress_gate``, so that it is laid out. The review proved the
       old top's logic and the new unit with the top's wiring equal by
       induction.
     - None found
     - No change
     - every ``top_*`` and ``regs_*`` test
