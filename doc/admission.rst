Admission
=========

Admission ``gt_admission`` takes the final verdict on every stored frame and
keeps the cell accounts of the buffer. Every allocated cell is charged to
exactly one account: in flight (stored, not yet decided), the DetNet reserve
of a port, the shared pool (with a usage per port and best-effort class), or
reclaim of a port (dropped, not yet freed). An admitted frame becomes an
enqueue request with its descriptor, and a refused frame is released to its
write lane.

Ports
-----

==================  ================================  =========================================
Port                Kind                              Use
==================  ================================  =========================================
``clk``, ``rst_n``  input                             Clock, synchronous active-low reset
``decision[4]``     ``gt_decision_if.admission``      Decision of each pipe's mapper or regulator
``store``           ``gt_store_if.admission``         Stored frames in, verdicts out
``cell_event``      ``gt_cell_event_if.admission``    Allocations, frees, group free counts
``acct_move``       ``gt_acct_move_if.admission``     Moves asked by the queue manager
``enq``             ``gt_enq_if.admission``           Enqueue requests
``cfg``             ``gt_cfg_if.unit``                Reserves, shared pool, alpha, port enable
==================  ================================  =========================================

====================  =================  ============================================
Output                Width              Meaning
====================  =================  ============================================
``drop_valid[4]``     1                  Event: the frame of this pipe was refused
``drop_port[4]``      2                  Its egress port
``drop_reason[4]``    ``drop_reason_e``  Reason (mapper reasons are passed on)
``drop_bytes[4]``     14                 Its length
``admit_valid[4]``    1                  Event: the frame of this pipe was admitted
``inflight_cells``    17                 In-flight account
``reserve_used[4]``   17                 Reserve account of each port
``shared_used``       17                 Shared pool account
``class_used[4][8]``  17                 Usage of each (port, class)
``reclaim_cells[4]``  17                 Reclaim account of each port
``group_floor``       15                 Free cells each group must keep for DetNet
``align_error``       1                  Event: a decision and a stored frame did not
                                         arrive together
====================  =================  ============================================

Accounts are two's complement values of 17 bits. The reclaim account of a port can be briefly negative when a reclaimed frame is
freed before the queue manager's reclaim move for it arrives.

Pipeline
--------

A frame's decision arrives on clock D, ``LAT_DECISION`` (8) clocks after its
last beat. The write lane's ``frame_valid`` pulse for the same frame came
``LAT_WFRAME`` (2) clocks after the last beat, and admission delays it by
``LAT_DECISION - LAT_WFRAME`` (6) clocks to check that the two arrive
together.

=========  ==============================================================
Clock      Step
=========  ==============================================================
D          Decision and delayed ``frame_valid`` paired, request built with
           the length-only cells, prefix sums
D + 1      Check against the accounts, every request charged
D + 2      Verdict and queue to ``store``, drop and admit events,
           refunds of refused requests applied
D + 2 ..   The write lane places the frame and returns its placement
D + 83     record, at most ``PLACE_LIMIT`` (81) clocks after the verdict
D + 88     ``enq`` request with the descriptor from the placement record
=========  ==============================================================

An admitted frame is therefore enqueued ``LAT_ENQUEUE`` (96) clocks after its
last beat, the same for every pipe and frame, so queue order follows decision
order. ``LAT_ENQUEUE`` covers the decision latency, the check, the longest
wait of a short frame in the write lane's staging and the record's return.
Verdicts of one lane come in frame order with ``verdict_valid`` high.
``release_frame`` is high with the verdict of a refused frame, including
frames the mapper or parser dropped, and ``verdict_queue`` is the queue of an
admitted frame.

The descriptor is built as follows.

========================================  ==================================================
Field                                     Source
========================================  ==================================================
``head_cell``, ``start_pos``              Placement record of the lane
``first_beats_m1``, ``cells``             Placement record of the lane
``length``, ``tag``, ``tag_loc``          Decision
``detnet``                                Decision
Queue                                     ``{port, !detnet, index}``, where ``index`` is the
                                          cycle ID for DetNet and the class for best effort
========================================  ==================================================

Admission holds each lane's placement records in a FIFO of 128 and takes the
oldest at each enqueue of that lane. A record can come as early as the clock
after its verdict and is taken ``LAT_ENQUEUE - LAT_DECISION - 2`` (86) clocks
after it, and a lane gives at most one verdict a clock, so no more than 87
records of a lane are ever held. ``align_error`` is raised when a
decision arrives without the delayed ``frame_valid`` of its lane or the
reverse, and when an enqueue finds no placement record. A ``frame_valid``
without a decision is released. A decision without one gives no verdict.

Modules
~~~~~~~

``gt_admission`` takes the decisions off their interfaces, presents the
verdicts and the accounts, and instances three parts, which exchange flat
ports. The package ``gt_admission_pkg`` gives the account width and type.

=============================  ==============================================================
Module                         Contents
=============================  ==============================================================
``gt_admission_verdict``       Pairing, request cells and prefix sums, the checks, the
                               demotion answer, the verdict registers, the settings copies
                               and the group floor
``gt_admission_accounts``      Deltas of allocations, frees and moves, refunds, and the
                               account registers
``gt_admission_enqueue``       Enqueue delay ring, placement record FIFOs, enqueue excess
                               and the ``enq`` requests
=============================  ==============================================================

Frame cells
-----------

Budgets, contracts and the reserve checks charge a frame the cells its
length alone gives, whatever slot the write lane picks. With
``B = ceil(length / 64)`` stream beats, a frame is charged

* one cell when ``B`` is at most 3 (a short frame always takes one cell),
* ``ceil((B + 3) / 4)`` cells otherwise, which is the most a long frame can
  take (head cell at position 3).

The mapper, the regulator and admission use this count, and so does the
reference model. The accounts themselves count cells actually allocated
(see Charges and refunds).

Admission rules
---------------

Write ``c_k`` for the cells of the request on lane k, ``p`` and ``b`` for its
port and class, and ``X(t)`` for the value of account X at the start of
check clock t. Sums over ``j < k`` run over earlier lanes of the same clock
whose requests were checked against the same account. Requests are checked
in this order of tests, and the first that fails gives the reason.

1. A decision with a drop reason keeps it, and the frame is not charged.
2. A frame to a port whose ``port_enable`` bit is low is refused with
   ``DROP_PORT_DISABLED`` and not charged.
3. A DetNet frame is admitted if
   ``R[p](t) + sum_j c_j + c_k <= reserve_cells[p]``, or refused with
   ``DROP_RESERVE_FULL``.
4. A best-effort frame is refused with ``DROP_POOL_FULL`` unless
   ``S(t) + sum_j c_j + c_k <= shared_cells`` and the group floor holds.
5. It is then admitted if ``C[p][b](t) + sum_j c_j + c_k <= T_k``, or
   refused with ``DROP_CLASS_THRESHOLD``.

The class threshold is ``T_k = alpha_b x F_k`` with
``F_k = max(0, shared_cells - S(t) - sum_j c_j)``, the sum running over every
earlier best-effort request of the clock. ``alpha_log2[b]`` is a code a, with
``alpha = 2 ** (a - 6)``. For a below 6, ``T_k = floor(F_k / 2 ** (6 - a))``
(a right shift), and for a of 6 or more, ``T_k = F_k x 2 ** (a - 6)``. Codes
above 9 act as 9 (alpha = 8).

Charges and refunds
-------------------

Write ``c_k`` for the length-only cells of a request and ``a_k`` for the
cells in its placement record. Every request checked on clock t (rules 3 to
5) moves ``c_k`` from the in-flight account to its own account at the end of
clock t, whatever its verdict. A DetNet request is charged to ``R[p]``, and a
best-effort request to both ``S`` and ``C[p][b]``. A refused request's ``c_k``
moves back to the in-flight account at the end of clock t + 1. So a check on
clock t + 1 still sees the refused cells, and a check on clock t + 2 no
longer does. This keeps the account update free of the verdicts, and the
rules can only refuse more, never admit more.

An enqueue on clock E moves ``c_k - a_k`` (zero or more) from the frame's
account back to the in-flight account at the end of clock E + 1. From then on
the frame's account holds exactly the cells it took. Between its check and
its enqueue it holds ``c_k``, which is never less than ``a_k``. The accounts
together always equal the cells allocated less the cells freed. The in-flight
account can be negative for a while, because a short frame is charged before
its cell is allocated and a long frame is charged more cells than it may take.

Allocations reported on ``cell_event`` on clock t are added to the in-flight
account at the end of clock t + 1. Frees reported on clock t are taken from
the account that ``free_acct`` names at the end of clock t + 1. A free of a
shared cell is taken from ``S`` and from ``C[port][cls]``. A check on clock t
therefore sees allocations and frees reported up to clock t - 2.

The table follows one frame from its first cell to its last free. Every step
moves cells between accounts, so the accounts always add up to the cells
reported allocated less the cells reported freed.

=====================================  ============================================
Step                                   Accounts
=====================================  ============================================
Long frame's cell written, before      In flight + 1 for each cell
its check
Check on clock D + 1, any verdict      In flight - c, frame's account + c
Refusal, end of D + 2                  Frame's account - c, in flight + c
Refused long frame's cells released    In flight - 1 for each cell
Short frame's cell written after its   In flight + 1
verdict, before its enqueue
Enqueue on clock E, end of E + 1       Frame's account - (c - a), in flight + (c - a)
Read lane or reclaim frees a cell      The account of the commit or reclaim - 1
=====================================  ============================================

The frame's account is ``R[p]`` for a DetNet frame and both ``S`` and
``C[p][b]`` for a best-effort frame. Demotion and reclaim moves are described
below. The in-flight account is therefore the cells of frames not yet checked,
plus, for each checked frame not yet enqueued or released, the cells it has
taken less its charge ``c``. Because ``c - a`` is never more than one, it
can be negative by at most one cell for each frame between its check and its
enqueue.

Account moves
-------------

The queue manager asks on ``acct_move``.

A demotion (``to_reclaim`` low) presented on clock t is checked on clock t,
after the four lanes of that clock, as if it were a fifth best-effort request
of ``cells`` cells for port ``port`` and class ``cls``. It must pass rules 4
(without the group floor) and 5. It is charged to ``S`` and ``C`` at the end
of clock t, and ``grant`` or ``deny`` is high on clock t + 1. With a grant,
``R[port]`` drops by ``cells`` at the end of clock t + 1. With a deny, the
charge is refunded at the end of clock t + 1. Until then the list's cells are
counted in both accounts, which can only refuse more.

A reclaim move (``to_reclaim`` high) is never refused and gets no answer.
At the end of clock t + 1 its cells leave ``R[port]`` (or ``S`` and
``C[port][cls]`` when ``from_shared`` is high) and join ``RC[port]``.

Group floor
-----------

Cells are allocated from four group free lists by a fixed rotation, so one
group can run dry while the accounts still show room, and a write lane then
skips windows on that group. To keep every group able to take its share of
DetNet traffic, a best-effort frame is refused with ``DROP_POOL_FULL`` when
any group's free count is below the group floor

``G = (sum_p max(0, reserve_cells[p] - R[p]) + H) / 4`` (rounded down),

with headroom ``H = max(0, BUF_CELLS - sum_p reserve_cells[p] - shared_cells)``.
A check on clock t uses ``group_free`` as reported on clock t - 1 and the
reserve accounts as they stood at the start of clock t - 3. The buffer
manager reports each group's free cells on ``cell_event.group_free``. Best effort thus keeps each group's quarter of the
unused reserves and of the headroom free. It cannot stop DetNet frames alone
from favouring one group, which stays a limit of the buffer's rotation.

Configuration rule for reserves
-------------------------------

A reserve refuses in-contract DetNet frames when the cells that budgets and
contracts allow at one time exceed it. Transit frames of a port are accepted
for target cycles up to ``dmax`` ahead, and PE frames up to the look-ahead
ahead, and each of those cycles and the one being sent can hold a full
budget or contract. For each port you must keep

``sum(interface cell budgets) x (dmax + 1) + sum(flow cell contracts) x (pe_lookahead + 1) + L <= reserve_cells``

where L is the cells of committed frames not yet read, at most one cell per
frame the egress lead time can hold (``lead_ns`` divided by 6.72 ns, the
time of a 64-byte frame at 100 Gb/s, rounded up).

The rule that multiplies both kinds by ``dmax + 1`` is not enough. With
N = 8, ``dmax`` = 2, a look-ahead of 7 and a 2,000-cell reserve, a PE flow
with a 200-cell contract sent at three times its contract in 64-byte frames
fills every cycle from k = 0 to 7, which holds 8 x 200 = 1,600 cells. That
rule allowed interface budgets of up to 466 cells a cycle (200 x 3 + 466 x 3
<= 2,000), and those interfaces then found only 400 cells for three cycles.
The design review's case is therefore correct, and the rule above replaces
the one in the architecture. Admission does not check the rule, because it
is a property of the tables.

Requests that meet
------------------

==========================================  =======================================
Case                                        Outcome
==========================================  =======================================
Four requests on one account in one clock   Checked in pipe order, each against the
                                            account less earlier lanes' cells
Demotion and lane requests in one clock     Demotion checked after the four lanes
Free and check of one account in one clock  The free is seen from two clocks later
Refund and new charge in one clock          Both applied, the account update is one
                                            sum
==========================================  =======================================

Settings
--------

``port_enable``, ``reserve_cells``, ``shared_cells`` and ``alpha_log2`` are
copied into flops on every clock, also during reset, so a change takes effect
one clock later. You change them only while the traffic they affect is
stopped.

Reset
-----

Reset clears every account, the alignment delay and every output. A
decision or record presented in the first clock after reset is handled
normally.

Properties checked
------------------

The bound checker ``gt_admission_accounts_checker`` keeps a ledger of every
account from the unit's interfaces alone, following the timing of Charges
and refunds and of Account moves, and asserts in every simulation that the
unit's accounts equal it. The accounts are compared modulo 2 to the power
of their width. The formal proofs (``make formal``) prove the same
assertions at a small size (Verification, Formal proofs).

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Property
     - Checked by
   * - Every account equals the cells charged at the check, refunded at a
       refusal, corrected at the enqueue, allocated, freed and moved.
     - ``a_inflight_ledger``, ``a_reserve_ledger``, ``a_shared_ledger``,
       ``a_class_ledger``, ``a_reclaim_ledger``, and the
       ``accounts_inflight``, ``accounts_reserve``, ``accounts_shared``,
       ``accounts_class`` and ``accounts_reclaim`` proofs for traffic with
       several events a clock, which rest on the ``accounts_lemmas`` proof
   * - Every charged request, and no other, is admitted or refused for its
       accounts.
     - ``a_admit_charged``, ``a_charged_answered`` and the ``answers``
       proof
   * - Every demotion gets exactly one answer, on the clock after it is
       asked.
     - ``a_demotion_answered`` and the ``answers`` proof
