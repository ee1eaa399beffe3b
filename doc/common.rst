Common blocks
=============

The units share a small set of building blocks in ``rtl/common``: two RAM
wrappers, a SECDED encoder and decoder, a synchronous FIFO and a
read-modify-write pipeline with forwarding. Every memory of the design is
reached through one of the two RAM wrappers, so the mapping to the PDK's
macros is decided in one place.

RAM wrappers
------------

``gt_ram_sp`` is a one-port RAM and ``gt_ram_1r1w`` has one write port and
one read port. Both take ``DEPTH`` and ``WIDTH`` and derive the address
width as ``$clog2(DEPTH)`` (at least 1). Contents are never reset, so you
must write a word before you rely on it.

.. list-table:: ``gt_ram_sp`` ports
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``en``
     - in
     - 1
     - Access on this clock.
   * - ``we``
     - in
     - 1
     - With ``en``: write ``wdata`` to ``addr``. Without it the access is a read.
   * - ``addr``
     - in
     - ``ADDR_W``
     - Word address, below ``DEPTH``.
   * - ``wdata``
     - in
     - ``WIDTH``
     - Write data.
   * - ``rdata``
     - out
     - ``WIDTH``
     - Read data, valid on the clock after a read.

.. list-table:: ``gt_ram_1r1w`` ports
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - in
     - 1, ``ADDR_W``, ``WIDTH``
     - Write ``wr_data`` to ``wr_addr``.
   * - ``rd_en``, ``rd_addr``
     - in
     - 1, ``ADDR_W``
     - Read ``rd_addr``.
   * - ``rd_data``
     - out
     - ``WIDTH``
     - Read data, valid on the clock after a read.

Timing
~~~~~~

Read data appears on the clock after the read and stays until the next read
(``gt_ram_1r1w``) or the next access of either kind (``gt_ram_sp``). A write
on the one-port RAM leaves ``rdata`` undefined. On ``gt_ram_1r1w`` a read of
the address written on the same clock returns the old word. If you need the
new word, forward it yourself, as ``gt_rmw_pipe`` does.

Keep ``en``, ``wr_en`` and ``rd_en`` low while your unit is in reset. The
bound checker ``gt_ram_checker`` asserts that the address of every enabled
port is known and below ``DEPTH``, and it fires on the random state that a
unit has before its reset takes effect if an enable is not gated.

Macro mapping
~~~~~~~~~~~~~

In simulation both wrappers hold a behavioral array. Under ``SYNTHESIS`` an
array of 4,096 bits or less stays in that form and is built from flops. A
larger array is built from ASAP7 macros, tiled in depth and width. The macro
is picked per instance as the one whose tiling takes the least area, counting
each macro with a 2 um halo on every side. Depth tiling adds a row decode on
the enables and an output mux whose select is registered with the read, so
the read latency stays at one clock. Unused width is tied to zero on writes
and dropped on reads.

.. list-table:: Macros
   :header-rows: 1
   :widths: 20 40 40

   * - Wrapper
     - Macros
     - Examples
   * - ``gt_ram_sp``
     - ``fakeram7_64x21``, ``64x25``, ``64x28``, ``128x64``, ``256x32``,
       ``256x34``, ``64x256``, ``256x256``, ``2048x39``
     - 4,096 x 576 takes 2 x 15 of ``fakeram7_2048x39``. 1,000 x 70 takes
       4 x 3 of ``fakeram7_256x32``.
   * - ``gt_ram_1r1w``
     - ``fakeregfile_32x46``, ``64x64`` (write mask tied high)
     - 4,096 x 18 takes 64 x 1 of ``fakeregfile_64x64``.

The wrapper does not use ``fakeregfile_128x64``. Its M4 supply stripes start
24 nm from its signal pins, and the router left spacing faults at the vias on
those pins, while ``fakeregfile_64x64`` keeps its stripes 72 nm away and routes
clean.

Behavioral models of these macros, with the macros' own pin names, are in
``rtl/common/macros``. They serve the simulation of a synthesized netlist and
are not in the RTL file lists. The layout configuration must list the LEF and
Liberty files of every macro that synthesis instantiates.

SECDED
------

``gt_secded_enc`` and ``gt_secded_dec`` implement a Hsiao code for any
``DATA_W``. The code word is ``{check, data}``, so the data bits pass through
unchanged. The number of check bits is the smallest ``r`` for which
``2^(r-1) - r`` is at least ``DATA_W``, and ``gt_pkg::secded_check_w`` and
``gt_pkg::secded_code_w`` return it and the code width for sizing your RAMs.

.. list-table:: Code widths
   :header-rows: 1

   * - Data bits
     - Check bits
     - Code bits
     - Typical use
   * - 14
     - 6
     - 20
     - Cell links
   * - 16
     - 6
     - 22
     - Free-list entries
   * - 52
     - 7
     - 59
     - Descriptor words
   * - 64
     - 8
     - 72
     - Data lanes

The column of data bit ``i`` in the check matrix is the ``i``-th value of
``r`` bits with odd weight of 3 or more, taking all weight-3 values in
ascending order before weight 5, and so on. Check bit ``j`` is the parity of
the data bits whose column has bit ``j`` set. The matrices are computed by
constant functions in ``gt_pkg``.

.. list-table:: ``gt_secded_dec`` ports
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``code``
     - in
     - ``CODE_W``
     - Code word as read.
   * - ``data``
     - out
     - ``DATA_W``
     - Data with a single-bit error corrected.
   * - ``error_single``
     - out
     - 1
     - One bit was wrong and is corrected (in the data or in a check bit).
   * - ``error_double``
     - out
     - 1
     - The word is uncorrectable. ``data`` is not to be used.

The decoder is purely combinational, so you register around it as your
timing needs. A syndrome that
matches no column and no single check bit is reported as ``error_double``.
This covers every double-bit error and some errors of three or more bits.
The encoder has the ports ``data`` (in, ``DATA_W``) and ``code`` (out,
``CODE_W``).

FIFO
----

``gt_fifo`` is a synchronous FIFO with valid/ready handshakes on both sides.

.. list-table:: ``gt_fifo`` ports
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset.
   * - ``push_valid``, ``push_ready``, ``push_data``
     - in, out, in
     - 1, 1, ``WIDTH``
     - Write side. A word is taken on a clock where both are high.
   * - ``pop_valid``, ``pop_ready``, ``pop_data``
     - out, in, out
     - 1, 1, ``WIDTH``
     - Read side. ``pop_data`` is the oldest word while ``pop_valid`` is high.
   * - ``count``
     - out
     - ``$clog2(DEPTH+1)``
     - Words held.

``push_ready`` is high exactly when ``count`` is below ``DEPTH``. A full FIFO
refuses a push even on a clock with a pop. ``pop_valid`` is high exactly when
``count`` is not zero, and a word pushed on one clock can be popped on the
next. ``push_ready`` and ``pop_valid`` depend only on registers and
``rst_n``, never on the other side's handshake. While ``rst_n`` is low both
are low, and reset empties the FIFO.

When ``DEPTH * WIDTH`` is above 4,096 bits the words are kept in a
``gt_ram_1r1w`` and a three-word output stage of flops reads ahead of the
consumer. A push goes straight to the stage while the RAM holds nothing older
and the stage has room. The behavior at the ports is the same as in the flop
version, with one push and one pop every clock. The RAM read enable does not
depend on ``pop_ready``.

The bound checker ``gt_fifo_checker`` asserts that no push is taken when
full, no pop is given when empty, ``count`` stays within ``DEPTH`` and moves
by the transfers of each clock, a word offered on ``pop_data`` is held until
it is popped, and both handshakes are closed in reset.

Read-modify-write pipeline
--------------------------

``gt_rmw_pipe`` holds a table of ``DEPTH`` words of ``WIDTH`` bits in a
``gt_ram_1r1w`` and lets you read, modify and write one entry every clock,
including the same entry on consecutive clocks. You give a request with an
address. ``gt_pkg::RMW_LATENCY`` (2) clocks later the pipeline presents the
address and the entry's latest value, which includes every write made by
earlier requests, even those still in the pipeline. On that same clock you
return the update combinationally, and it is written and forwarded to every
later request.

.. list-table:: ``gt_rmw_pipe`` ports
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset.
   * - ``req_valid``, ``req_ready``, ``req_addr``
     - in, out, in
     - 1, 1, ``ADDR_W``
     - Request, taken when both are high. ``req_ready`` is low only in reset
       and on a clock taken by a table access.
   * - ``rsp_valid``, ``rsp_addr``, ``rsp_data``
     - out
     - 1, ``ADDR_W``, ``WIDTH``
     - Read data of the request taken two clocks earlier. ``rsp_data`` comes
       from a register.
   * - ``wr_valid``, ``wr_data``
     - in
     - 1, ``WIDTH``
     - Update of the entry in ``rsp_addr``, on a clock with ``rsp_valid``.
       Leave ``wr_valid`` low to keep the entry.
   * - ``cfg_req``, ``cfg_we``, ``cfg_addr``, ``cfg_wdata``
     - in
     - 1, 1, ``ADDR_W``, ``WIDTH``
     - Table access from the register block.
   * - ``cfg_ack``, ``cfg_rdata``
     - out
     - 1, ``WIDTH``
     - One-clock acknowledge, with the entry's value for a read.

.. list-table:: Timing of one request
   :header-rows: 1

   * - Clock
     - Step
   * - t
     - Request taken. The RAM is read.
   * - t + 1
     - RAM word arrives. The write of clock t, which the read missed, and
       the write of clock t + 1 are merged in, newest first.
   * - t + 2
     - ``rsp_valid``, ``rsp_addr`` and ``rsp_data``. The update on
       ``wr_valid``/``wr_data`` is written to the RAM and forwarded.

The pipeline carries only the address. Delay any other fields of the request
(a frame's length, for example) by two clocks in your own unit. Put as much
logic as your budget allows between ``rsp_data`` and ``wr_data``, because
that path ends in the RAM write port and a 2:1 forwarding mux.

Table accesses
~~~~~~~~~~~~~~

Raise ``cfg_req`` with ``cfg_we``, ``cfg_addr`` and ``cfg_wdata`` and hold
them until ``cfg_ack``. Drop or change them on the clock after the
acknowledge. The access takes the next clock on which ``req_valid`` is low.
After ``STEAL_AFTER`` clocks of waiting (default 1,023) it takes the slot
anyway, and ``req_ready`` is low for that one clock. A stolen slot is
followed by at least ``STEAL_AFTER`` clocks with ``req_ready`` high, so with
the default the request port loses at most one clock in 1,024.

A table access runs through the pipeline like a request, in slot order.
``cfg_ack`` is high exactly two clocks after the slot is taken. A read
returns the value with every earlier write included, and a write is forwarded
to every later request.

Reset
~~~~~

While ``rst_n`` is low, ``req_ready``, ``rsp_valid`` and ``cfg_ack`` are low
and nothing is written. Requests in flight are lost. A table access that is
still held on ``cfg_req`` is served after reset. Table contents survive a
reset but are never initialized, so you must write every entry before you
rely on it.

The bound checker ``gt_rmw_pipe_checker`` asserts that updates come only with
read data, that a table access is held until it is acknowledged, and the
spacing of stolen slots.

Tests
-----

Each block has a self-checking testbench in ``dv/common``, run by
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``tb_secded``
     - Widths 64, 14, 16 and 52. On 40 to 200 words each (all zeros, all
       ones, random), every single-bit error of the code word is corrected
       and flagged, every double-bit error is flagged as uncorrectable, and
       sums of code words decode as the sum of their data.
   * - ``tb_fifo``
     - Flop FIFOs of depth 1, 4, 5 and 64 and RAM-backed ones of 300 x 20 and
       4,096 x 14 against a queue model, under random push and pop rates
       that fill and drain them, with resets under traffic and a push on the
       first clock after reset.
   * - ``tb_rmw_pipe``
     - Tables of 16, 1,024 and 4 entries (``STEAL_AFTER`` 7, 1,023 and 0)
       against a model that applies updates in slot order, with addresses
       repeated from the last three requests, table reads and writes,
       stolen slots, the latency of every result and resets under traffic.
   * - ``tb_ram``
     - Both wrappers at flop and macro sizes against an array model, with
       fills, random accesses, held read data and reads of the word being
       written.
   * - ``tb_ram_macro``
     - The same testbench with ``SYNTHESIS`` defined and the macro models,
       so the tiling, row decode and output mux are checked.
