Ingress: parser and mapper
==========================

Each ingress pipe has a parser, ``gt_parser``, and a mapper, ``gt_mapper``.
The parser watches the beats that the pipe's write lane accepts, finds the
frame's tag field and measures the frame. The mapper turns the incoming cycle
of a DetNet-transit frame into its outgoing cycle, checks the window and
charges the interface budget. The two give exactly one decision per frame to
admission, a fixed number of clocks after the frame's last beat is accepted.
Neither unit ever holds the pipe back.

In the default build the PE regulator of the pipe (see the regulator guide)
watches the same parse results and decides every DetNet-PE frame on the clock
of the mapper's decision. The mapper passes the regulator's decision on in
place of its own whenever the regulator gives one, so admission still sees one
decision per frame at ``LAT_DECISION``.

Pipe handshake
--------------

The parser, the regulator and the write lane of a pipe see it through one
internal stream, which the ingress gate builds from the pipe's ports. The
stream is closed for the whole of reset and initialization, and for one
clock on each regulator hold. On a closed clock the internal ``tvalid`` and
the port's ``s<i>_tready`` are both low. On an open clock the internal
``tvalid`` is ``s<i>_tvalid`` and ``s<i>_tready`` is the write lane's
``tready``. A beat is therefore transferred inside on exactly the clocks on
which the port transfers it, and the same beat is transferred on both sides.

The internal stream follows AXI4-Stream with one exception. When the write
lane leaves a beat waiting (``tvalid`` high, ``tready`` low) and the next
clock is a hold, the internal ``tvalid`` is low on the hold clock although no
beat was taken. The source still holds the beat at the port, so on the clock
after the hold the same beat is offered again, unchanged. A hold lasts one
clock and comes at most once in 1,024 clocks, so a waiting beat disappears
for at most one clock and only on a hold. The units act on transferred beats
only, so none of them sees a difference.

Ingress gate
~~~~~~~~~~~~

The ingress gate ``gt_ingress_gate`` is a small unit of the top level that
gates ``tvalid`` and ``tready`` of all four pipes and forms
``cfg.init_done``. It holds the logic that would otherwise sit in the top
level between the units, so it is laid out like any other unit. The beat
itself (``tdata``, ``tkeep``, ``tlast`` and ``tuser``) goes from the ports to
the internal stream without passing through the gate.

Initialization ends when the buffer manager has filled its free lists, every
PE regulator has swept its flow table and the statistics unit has swept its
counters. The gate registers ``init_done``, so the pipes open on the clock
after it rises. It also closes them with ``rst_n`` itself, because the buffer
manager enters reset a clock after ``rst_n``, and ``s<i>_tready`` must be low
on every clock of reset.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Port
     - Kind
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset.
   * - ``port_tvalid``
     - input, 4 bits
     - ``s<i>_tvalid`` of each pipe.
   * - ``port_tready``
     - output, 4 bits
     - ``s<i>_tready`` of each pipe. The write lane's ``tready`` on an open
       clock, low otherwise.
   * - ``lane_tvalid``
     - output, 4 bits
     - ``tvalid`` of the internal stream. ``s<i>_tvalid`` on an open clock,
       low otherwise.
   * - ``lane_tready``
     - input, 4 bits
     - ``tready`` of each write lane.
   * - ``hold``
     - input, 4 bits
     - Regulator hold of each pipe, which closes the pipe for that clock. Tied
       low in the MPLS-only build.
   * - ``buffer_init_done``
     - input, 1 bit
     - The buffer manager's free lists are full.
   * - ``regulator_init_done``
     - input, 4 bits
     - Each PE regulator has swept its flow table. Tied high in the MPLS-only
       build.
   * - ``statistics_init_done``
     - input, 1 bit
     - The statistics unit has swept its counters.
   * - ``init_done``
     - output, 1 bit
     - ``cfg.init_done``, high while all three inputs above are high.

Timing
------

Clock L is the clock on which the last beat of a frame is accepted
(``tvalid`` and ``tready`` both high with ``tlast``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Clock
     - Event
   * - L
     - Last beat accepted. The frame's header and sideband were taken from its
       first beat.
   * - L + 1
     - The parser measures the frame and finds its headers.
   * - L + 2
     - Decision point. The parser reads the tag mode and DSCP map of the bank
       that the frame's egress port shows on this clock, and the mapper samples
       the same port's running flag, transmit cycle ID, boundary count, N and
       bank on this clock.
   * - L + 3
     - Parse result valid on ``gt_parse_if`` (``LAT_PARSE`` = 3).
   * - L + 8
     - Decision valid on ``gt_decision_if`` (``LAT_DECISION`` = 8).

Every bank-dependent setting of a frame (tag mode, DSCP map, interface
enable, offset, budgets, window) comes from the bank shown at the decision
point, so a frame never mixes the two banks of a swap. A pipe takes a new
frame on every clock, and frames of one pipe are decided in arrival order.

Parser
------

Header positions
~~~~~~~~~~~~~~~~

Every field the parser reads lies in the first 38 bytes of the frame, so it
only looks at the first beat. Byte 0 is ``tdata[7:0]`` of the first beat, and
multi-byte fields are in network order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Where
   * - Ethertype
     - Bytes 12 to 13.
   * - VLAN tags
     - Up to two. An ethertype of 0x8100 or 0x88A8 at byte 12 is a tag, and
       the next ethertype is at byte 16. A second tag moves it to byte 20. A
       third tag is not parsed, and the frame then has no tag field.
   * - Layer-3 start
     - Byte 14, 18 or 22 with zero, one or two VLAN tags.
   * - MPLS
     - Ethertype 0x8847 or 0x8848. Label k (0 to 3) starts at layer-3 start
       + 4k. Its TC is bits 3:1 and its bottom-of-stack bit is bit 0 of the
       label's third byte. Label k exists when no label before it has the
       bottom-of-stack bit set.
   * - IPv4
     - Ethertype 0x0800 and version 4. DSCP is bits 7:2 of the header's second
       byte.
   * - IPv6
     - Ethertype 0x86DD and version 6. DSCP is the upper six bits of the
       traffic class, bits 3:0 of the first byte and bits 7:6 of the second.

An IP header behind MPLS labels is not looked at. The DSCP tag mode needs the
IP header directly after the VLAN tags.

Tag field
~~~~~~~~~

The tag mode comes from the interface table entry of (interface, egress port)
in the bank of the decision point. The parser reads it from flops in the
register block, which are written with the entry.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Tag mode
     - Tag present when
     - Incoming cycle
     - Tag location
   * - 0 to 3 (depth k)
     - MPLS and label k exists
     - TC of label k
     - ``TAG_MPLS``, offset of label k
   * - 4 (DSCP)
     - IPv4 or IPv6
     - ``DSCP_TO_CYCLE[dscp]`` of the port
     - ``TAG_IPV4`` or ``TAG_IPV6``, offset of the IP header
   * - 5 to 7
     - never
     - none
     - none

A DetNet-transit frame also needs a valid tag value: in DSCP mode the map
entry must have its valid bit set. The mapper further requires the incoming
cycle to be below N. Best-effort frames carry no tag location
(``TAG_NONE``) and an incoming cycle of 0. A DetNet-PE frame needs the tag
field only, because its cycle is assigned here.

Length and stream checks
~~~~~~~~~~~~~~~~~~~~~~~~

The length is 64 times the number of beats before the last, plus the number of
bytes set in the last beat's ``tkeep``. It counts stream bytes, without the
FCS. ``tkeep`` is bad when a beat other than the last lacks any bit, or when the
last beat's bits are not contiguous from bit 0. A frame of more than 255 beats
is counted as 255 beats and is a giant.

Drop reasons
~~~~~~~~~~~~

The parser gives the first reason that applies, in this order. A dropped frame
still gets its decision, with the reason, at L + 8.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Order
     - Reason
     - Condition
   * - 1
     - bad tkeep
     - A beat breaks the ``tkeep`` rules above.
   * - 2
     - giant
     - Length above 9,212 bytes.
   * - 3
     - runt
     - Length below 60 bytes.
   * - 4
     - bad class
     - Class 10 to 15.
   * - 5
     - PE not built
     - Class 9 in the MPLS-only build.
   * - 6
     - IP not built
     - DetNet frame whose tag mode is DSCP, in the MPLS-only build.
   * - 7
     - no tag
     - DetNet frame whose tag field is absent, or DetNet-transit frame whose
       DSCP has no valid map entry.

Mapper
------

Checks and drop reasons
~~~~~~~~~~~~~~~~~~~~~~~

A frame that the parser dropped keeps the parser's reason. Otherwise the mapper
gives the first reason that applies, in this order.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Order
     - Reason
     - Condition
   * - 1
     - wrong pipe
     - ``IFACE_PIPE`` binds the frame's interface to another pipe. This
       applies to every class.
   * - 2
     - (forward)
     - Best-effort class 0 to 7: forwarded with ``index`` = class and
       ``detnet`` = 0.
   * - 3
     - (regulator)
     - DetNet-PE class. The regulator's decision replaces the mapper's. In
       the MPLS-only build the parser has already dropped the frame as PE not
       built.
   * - 4
     - interface disabled
     - The entry's enable bit is 0.
   * - 5
     - port disabled
     - The port's timer is not running.
   * - 6
     - no tag
     - Incoming cycle not below N.
   * - 7
     - late
     - d below dmin.
   * - 8
     - early
     - d above dmax.
   * - 9
     - over budget
     - The budget slot of the target cycle lacks room for the frame's bytes
       or cells.

Cycle mapping
~~~~~~~~~~~~~

With c the port's transmit cycle ID, b its boundary count and N its cycle
count at the decision point, and o the entry's offset:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Rule
   * - Outgoing cycle
     - (incoming + o) mod N. Offsets of N or more are reduced as well.
   * - Distance d
     - (outgoing − c) mod N.
   * - Target boundary count
     - b + d, modulo 2\ :sup:`32`.
   * - Decision ``index``
     - Outgoing cycle.
   * - Decision ``tag``
     - Target boundary count mod 16.

dmin and dmax come from the port's ``WINDOW`` register. You must keep
0 ≤ dmin ≤ dmax ≤ N − 1.

Budgets
~~~~~~~

Each pipe keeps a budget counter for every (interface, port, target cycle),
in a RAM word per (interface, port) with eight slots. The slot of a target is
its boundary count mod 8, and the slot stores the rest of the boundary count as
its epoch. A slot whose epoch differs from the target's reads as empty, so
counters of past cycles clear themselves without a sweep. A word that has not
been written since reset reads as empty, which a flop per word records.

A frame is charged, in bytes and in cells, when every check before the budget
passes and

- slot bytes + frame length ≤ byte budget, and
- slot cells + frame cells ≤ cell budget.

Frame cells are the cells that the frame's length alone gives, as the
admission specification defines them: 1 for a frame of up to three beats,
and ceil((B + 3) / 4) for a frame of B beats otherwise. Bytes are stream bytes. The charge stays even if admission later
refuses the frame, so admitted bytes never exceed a budget. The counters
live in a read-modify-write pipeline with forwarding, so frames of one
(interface, port) on consecutive clocks, on every clock, see each other's
charges.

Because an interface is bound to one pipe, its budget counters live only in
that pipe's mapper and are exact.

The epoch holds the whole boundary count, so a slot could only be mistaken for
a later cycle after 2\ :sup:`32` boundaries (2.4 hours at Tc = 2 µs) without a
frame of that (interface, port). No scrubber is built.

Interface table
~~~~~~~~~~~~~~~

Each mapper holds its own copy of the offsets and budgets of both banks, in
two RAMs read once per frame. Software writes an entry through the register
block, which writes all four copies and its own shadow for reads. The enable
bits and tag modes of both banks are held in flops in the register block and
are cleared by reset, so an entry that was never written is disabled.

A table write uses the RAM write port, which frames never use, so it never
takes a slot from traffic. A frame decided on the clock a table write lands
may see the old or the new entry, so you change the entries of a bank only
while that bank is inactive, or while its interface carries no traffic.

Counters
--------

Late, early and over-budget decisions are counted per (interface, port) in
the statistics unit, in one counter word per (interface, port) and pipe,
which a read sums over the four pipes. Every drop of the ingress pipes,
these three included, is counted per port and reason from admission's
final verdicts.
