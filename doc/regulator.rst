PE regulator
============

The PE regulator ``gt_pe_regulator`` places every DetNet-PE frame of one
ingress pipe in a cycle. Each pipe has its own regulator with 1,024 flows
(``FLOWS_PER_PIPE``, 128 in the layout build). A flow is bound to one egress
port and has a byte contract and a cell contract per cycle in each of the two
table banks. The regulator sees the same parse results and the same cycle
broadcast as the mapper, and it gives its decision on the same clock as the
mapper, so the mapper forwards the regulator's decision for PE frames. The
regulator is part of the default build only. The MPLS-only build leaves the
file out, and its parser drops PE frames.

The flow index of a frame is the ``flow`` field of its sideband. In the layout
build only its low 7 bits are used.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 28 52

   * - Port
     - Kind
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset.
   * - ``parse``
     - ``gt_parse_if.mon``
     - Parse results of the pipe, the same ones the mapper sees.
   * - ``cfg``
     - ``gt_cfg_if.unit``
     - PE window of each port and bank, and ``IFACE_PIPE``.
   * - ``cycle``
     - ``gt_cycle_if.user``
     - Running flag, transmit cycle ID, boundary count, N and bank of every
       port.
   * - ``flow_table``
     - ``gt_table_if.table_owner``
     - Contract and binding accesses from the register block.
   * - ``outcome``
     - ``gt_decision_if.mapper``
     - One decision per PE frame.
   * - ``hold``
     - output, 1 bit
     - The pipe must accept no beat on this clock. High for one clock at
       most once in 1,024 clocks.
   * - ``init_done``
     - output, 1 bit
     - The flow tables are initialized. Low from reset until the sweep below
       ends.

The module has two parameters. ``PIPE`` is the pipe index, compared with
``IFACE_PIPE``. ``FLOWS`` is the number of flows and defaults to
``FLOWS_PER_PIPE``. The testbench uses a smaller value to reach a full sweep
of the scrubber in a short run.

Timing
------

Clock L is the clock on which the frame's last beat is accepted, as in the
parser and mapper guide.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Event
   * - L + 2
     - Decision point. The running flag, transmit cycle ID c, boundary count
       b, N and bank of the frame's port are sampled, with the PE dmin and
       look-ahead of that bank.
   * - L + 3
     - Parse result.
   * - L + 5
     - The flow's counter word, contracts and binding are read (the frame's
       slot).
   * - L + 7
     - Placement, and the charge written back.
   * - L + 8
     - ``outcome.valid`` and ``outcome.decision`` (``LAT_DECISION``).

A decision is given for every parse result of class 9 (DetNet-PE), and for no
other. Decisions keep the order of the frames.

Placement
---------

The regulator gives the first drop reason that applies, in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Order
     - Reason
     - Condition
   * - 1
     - (parser's reason)
     - The parse result carries a drop reason.
   * - 2
     - wrong pipe
     - ``IFACE_PIPE`` binds the frame's interface to another pipe.
   * - 3
     - flow port
     - The flow is bound to another egress port than the frame's.
   * - 4
     - port disabled
     - The port's timer is not running.
   * - 5
     - over contract
     - No offset of the window below has room.

Otherwise the frame is placed. With b, c and N of the frame's port at the
decision point, the window runs from k = PE dmin to k = min(look-ahead,
N − 1). For each k in the window, the counter of the flow for boundary count
b + k is tested:

- counter bytes + frame length ≤ byte contract, and
- counter cells + frame cells ≤ cell contract.

The frame goes to the smallest k that passes both, and the counter of b + k is
charged with the frame's length and cells. The contracts are those of the bank
that the port shows at the decision point. An empty window (PE dmin above the
look-ahead or above N − 1) drops every frame as over contract.

The frame's length is in stream bytes, without the FCS, so a 64-byte frame
counts 60 and a 9,216-byte frame 9,212. Frame cells are the length-only
cells, as for interface budgets: 1 for a frame of up to three beats, and
ceil((B + 3) / 4) for a frame of B beats otherwise. A 9,212-byte frame has 144
beats and counts 37 cells.

.. list-table:: Decision of a placed frame
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``index``
     - (c + k) mod N, the outgoing cycle.
   * - ``tag``
     - (b + k) mod 16.
   * - ``detnet``
     - 1.
   * - ``port``, ``iface``, ``flow``, ``length``, ``tag_loc``
     - From the parse result.
   * - ``drop``
     - ``DROP_NONE``.

A dropped PE frame has the same fields with its drop reason, ``detnet`` = 1,
and ``index`` and ``tag`` of 0. A dropped frame is never charged. A placed
frame stays charged even if admission later refuses it, so the bytes and cells
that reach a cycle queue for one flow and one boundary count never exceed
its contracts.

As an example, take N = 8, PE dmin 1, look-ahead 3, a byte contract of 3,000
and a cell contract of 60. 64-byte frames (60 bytes, 1 cell) of one flow on
every clock fill b + 1 with 50 frames, then b + 2 and b + 3 with 50 each, and
the 151st frame and every later one in that cycle are dropped as over
contract. After the next boundary the window moves by one count, so only
b + 4 has room. A flow sending three times its contract therefore loses only
its own excess, and other flows are not affected.

Counter word
------------

Each flow has one counter word in a read-modify-write pipeline
(``gt_rmw_pipe``) with forwarding, so frames of one flow on consecutive
clocks, up to one frame every clock, see each other's charges. The word holds
eight slots, one per boundary count modulo 8, so the eight counts b to b + 7
always use different slots, whatever N is.

.. list-table:: Slot
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - epoch
     - 9
     - Bits 11:3 of the boundary count the slot belongs to.
   * - bytes
     - 24
     - Bytes charged.
   * - cells
     - 14
     - Cells charged.

A slot is read for a target count t as zero unless its epoch equals bits 11:3
of t. So a slot of a past cycle clears itself when a later cycle reaches it,
without a sweep. Every write of a word rewrites all eight slots for the window
b to b + 7 of the flow's port: a slot whose epoch is that of its count in the
window is kept, and any other slot is written with that epoch and zero counts.
A word is written by every frame that reaches placement (charged or over
contract), by every scrub and by every table access.

Every access samples the boundary count of the flow's port three clocks before
its slot, as a frame does at its decision point, so the counts seen by the
accesses of one flow never decrease in slot order.

Scrubber and epoch width
~~~~~~~~~~~~~~~~~~~~~~~~

A 9-bit epoch and 3 slot bits compare the boundary count modulo 4,096. A slot
last written at count b\ :sub:`w` and read at b\ :sub:`r` can be mistaken for
a count of the window only when b\ :sub:`r` − b\ :sub:`w` + 7 reaches 4,096.
The scrubber bounds b\ :sub:`r` − b\ :sub:`w` by rewriting every word in turn.

Slots that no frame takes are service slots. A service slot carries, in this
order of preference, the initialization sweep, a table access, or the
scrubber's next flow, and a table access and the scrubber take turns when both
wait. When 1,019 clocks pass without a service slot, the regulator raises
``hold`` for one clock, and because no frame's last beat is accepted on that
clock, the slot five clocks later is a service slot. So service slots are at
most 1,024 clocks apart, and the scrubber gets at least every second one.

.. list-table:: Worst sweep
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Value
   * - Clocks between scrubs, worst case
     - 2 x 1,024 = 2,048
   * - Clocks for 1,024 flows
     - 2,097,152 (5.243 ms)
   * - Boundaries in one sweep at Tc = 2 µs
     - 2,622
   * - Largest b\ :sub:`r` − b\ :sub:`w` + 7
     - 2,629
   * - Period of a 9-bit epoch with 3 slot bits
     - 4,096

An 8-bit epoch (period 2,048) would be too short. The margin of 1,467 counts
covers the boundaries that a timer issues early after PTP steps, at most
N − 1 = 7 a step, so up to 209 steps in 5.2 ms. Without a hold, or with the
pipe idle, the scrubber takes far more slots and sweeps in a few thousand
clocks.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Memory
     - Size (default build)
     - Access
   * - Counter words
     - 1,024 x 376 bits
     - ``gt_rmw_pipe``, read at L + 5, written at L + 7
   * - Contracts, one per bank
     - 1,024 x 38 bits, two
     - ``gt_ram_1r1w``, read in the slot
   * - Flow-to-port binding
     - 1,024 x 2 bits
     - ``gt_ram_1r1w``, read in the slot

The contracts and bindings are read and written only in slots, so every
access of a flow is ordered with its frames.

Table access
------------

The register block reaches the flow tables through ``flow_table``, one access
at a time. The regulator takes an access into a service slot, writes the
contract or binding RAM in that slot, and raises ``ack`` two clocks later,
with ``rdata`` for a read. With the pipe idle ``ack`` comes two or three clocks
after ``req``, and with a PE frame on every clock within 2,050 clocks.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - ``table_sel``
     - Bits
     - Meaning
   * - ``TBL_FLOW``
     - [13:0]
     - Cell contract per cycle of flow ``addr`` in bank ``bank``.
   * - ``TBL_FLOW``
     - [37:14]
     - Byte contract per cycle.
   * - ``TBL_FLOW_PORT``
     - [1:0]
     - Egress port of flow ``addr``. ``bank`` is ignored.

``addr`` bits above the flow index are ignored, and unused ``rdata`` bits read
as 0. An access with another ``table_sel`` is acknowledged and has no effect.
A binding write also clears the flow's counters, because they were kept for
the old port's boundary counts.

You change a flow's contracts in the inactive bank and swap, as for every
banked table, and you change a binding only while the flow carries no
traffic.

Reset and initialization
------------------------

Reset clears the control state and abandons frames and table accesses in
flight. After reset the regulator sweeps its tables, one flow a clock, and
gives every flow zero contracts in both banks, binding to port 0 and empty
counters, so a flow that you have not programmed drops its frames as over
contract or flow port. ``init_done`` rises when the sweep ends (1,024 clocks,
128 in the layout build). The top level holds the ingress pipes until every
unit's initialization is done. A table access waits for the end of the sweep.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Frames of one flow on consecutive clocks
     - Charged in arrival order, each against the counters left by the ones
       before it.
   * - A table access and frames of the same flow
     - A frame whose decision is given on or before the clock of the access's
       ``ack`` uses the old entry, and every later frame the new one.
   * - A contract lowered below what a cycle already holds
     - The charges stay. Later frames do not fit that cycle.
   * - A binding write and frames of the flow in flight
     - Frames decided on or before the ``ack`` are checked and charged against
       the old binding. Later frames see the new binding and empty counters.
   * - The scrubber and frames of the same flow
     - Not visible. A scrub keeps every slot of the window.
   * - A boundary during a frame's regulation
     - The frame uses the cycle of its decision point.

Over-contract counters
----------------------

Every frame that the regulator drops as over contract is also counted for its
flow, in a 64-bit counter that you read at ``0x48000 + 0x10000q + 8f`` (see
the interface guide, section "Counters"). The counters sit in the statistics
unit (``gt_flow_counters``, one per pipe), which takes the pipe's decisions
from the mapper and counts those with reason 8. The flow index is that of the
decision, so in the layout build it is the low 7 bits of ``flow``, as for the
tables. The counters are part of the default build only.

Each pipe keeps its counters in a RAM of one 64-bit word per flow, with an
increment pipeline that takes one drop every clock. A mirror RAM takes the
same writes and serves register reads, so a read never delays a drop.

.. list-table:: Increment pipeline
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Step
   * - D
     - Decision with reason 8 (L + 8).
   * - D + 1
     - The counter word of the flow is read.
   * - D + 2
     - The newest count is chosen: that of a drop of the same flow one, two
       or three clocks ahead, else the RAM word.
   * - D + 3
     - The low 32 bits are incremented, and their carry is kept beside the
       count.
   * - D + 4
     - The carry is added to the high 32 bits, and the count is written to
       both RAMs.

A drop of the same flow on the next clock takes the count from the clock
D + 3 step, and one two clocks later takes the count with its carry still
apart. The carry is added only at D + 4 because a 64-bit carry chain does not
fit the clock. Two carries of one flow are never in flight together, since
the second needs 2\ :sup:`32` more drops.

.. list-table:: Memories per pipe
   :header-rows: 1
   :widths: 30 30 40

   * - Memory
     - Size (default build)
     - Access
   * - Counters
     - 1,024 x 64 bits
     - ``gt_ram_1r1w``, read at D + 1, written at D + 4
   * - Mirror
     - 1,024 x 64 bits
     - ``gt_ram_1r1w``, read by the register block, written at D + 4

After reset each unit writes 0 to every word of both RAMs, one flow a clock,
alongside the regulator's own sweep, and the top level holds the pipes until
this sweep is done too. A read issued during the sweep returns 0. A read of a
flow counter is answered 6 clocks after its address, and it counts a drop
whose last beat was accepted 11 or more clocks before that address.

Configuration rule
------------------

A flow that sends more than its contract fills every cycle from PE dmin to its
look-ahead, and the cycle being sent still holds its frames, so the flows of
a port can hold their cell contracts times (look-ahead + 1) in the port's
reserve. For each port you must keep

``sum(interface cell budgets) x (dmax + 1) + sum(flow cell contracts) x (pe_lookahead + 1) + L <= reserve_cells``

where the flow sum runs over the flows of all four pipes bound to the port,
and L is the allowance for committed frames not yet read. The admission guide
states the same rule, with L, in its section "Configuration rule for
reserves". The regulator does not check it.

Checker and tests
-----------------

The bound checker ``gt_pe_regulator_checker`` asserts that every PE parse
result gives one decision five clocks later and nothing else does, that a
decision keeps the frame's port, flow, length and parser drop, that a frame
is charged exactly when it is placed, to one slot inside its window, that a
charged slot never exceeds the contracts read in the same slot, that ``hold``
is at least 1,024 clocks from the previous one and is honored, that service
slots are at most 1,024 clocks apart once initialized, and that every table
access is acknowledged within 2,050 clocks.

The bound checker ``gt_flow_counters_checker`` keeps its own count of every
flow and asserts that each over-contract drop is written four clocks after
it with the count of all drops of its flow so far, also for drops of one flow
on consecutive clocks, that the sweep writes only zeros for exactly one clock
per flow, that no drop arrives before the sweep ends, and that a read returns
the count last written. The register test ``regs_flow_counters`` checks the
counters at the top level against the drops that the testbench caused (see
the verification plan).

The unit testbench ``dv/regulator/tb_pe_regulator.sv`` checks every decision
and every table read against a model that keeps each flow's counters by full
boundary count, without epochs. It drives the cycle broadcast itself, with
boundaries every few clocks to cross many epochs quickly, and it honors
``hold`` as the top level does. Each test also fails if its case was not
reached. The tests ending in ``_small`` and ``pe_epoch_saturated`` use 16
flows (``TB_PE_SMALL``), and the others the default size.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``pe_same_flow_64``
     - 64-byte frames of one flow on every clock across many boundaries.
   * - ``pe_three_times``
     - One flow at three times its contract among flows within theirs. The
       others are never dropped and always get PE dmin.
   * - ``pe_jumbo``
     - 9,212-byte frames against a byte contract of 9,211 and then 9,212,
       and a cell contract of 36 and then 37.
   * - ``pe_epoch_alias``
     - Idle flows across more than two epoch periods of boundaries, then
       frames to counts that alias their old charges.
   * - ``pe_epoch_saturated``
     - The same with a PE frame on every clock, so the scrubber runs on
       held slots only. A sweep spans about 2,730 boundaries, close to the
       2,622 of the design point, so an 8-bit epoch fails this test.
   * - ``pe_table_race``, ``pe_table_race_small``
     - Contract and binding writes and reads to flows that send on every
       clock, and bank swaps.
   * - ``pe_wrong_port``
     - Frames to ports other than their flow's, mixed with bound ones.
   * - ``pe_random``, ``pe_random_small``
     - Random flows, lengths, ports, windows, bank swaps, stopped timers,
       wrong pipes and parser drops.
   * - ``pe_reset``
     - Reset in mid-traffic, and a table access on the first clock after
       reset.
   * - ``pe_window_write``
     - PE dmin and look-ahead of the active bank changed every one to five
       clocks while four flows send on every clock, so that frames meet a
       change on every clock around their decision point.
