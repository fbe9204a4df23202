Product-code decoder interface
==============================

``kpf_pc_decoder`` takes blocks of the product code of the note "Product
code" as 4-bit soft values, decodes each with four iterations of
Chase-Pyndiah decoding on its rows and columns, and delivers the information
bits of each block with an uncorrectable flag. Everything runs on the 450 MHz
core clock, and the APB port is in the same domain. At r = 7 the decoder
takes one block per 64 cycles with input valid in every cycle, 101.25 Gb/s
of information.

Ports
-----

The widths are given for the parameter ``CODE_R`` (r), with ``N = 2^r`` and
``K = N - r - 1``. At r = 7 the input data is 1024 bits and the output data
240 bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - data path reset, active low, asynchronous
   * - ``preset_ni``
     - in
     - 1
     - register reset, active low, asynchronous
   * - ``in_valid_i``
     - in
     - 1
     - an input beat is present
   * - ``in_start_i``
     - in
     - 1
     - the beat is beat 0 of a block
   * - ``in_data_i``
     - in
     - 8N
     - two rows of soft values
   * - ``out_valid_o``
     - out
     - 1
     - an output beat is present
   * - ``out_start_o``
     - out
     - 1
     - the beat is beat 0 of a block
   * - ``out_end_o``
     - out
     - 1
     - the beat is the last of a block
   * - ``out_uncorr_o``
     - out
     - 1
     - the block is uncorrectable, the same on every beat of the block
   * - ``out_data_o``
     - out
     - 2K
     - two rows of information bits
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes
   * - ``pprot_i``
     - in
     - 3
     - protection, ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 response
   * - ``prdata_o``
     - out
     - 32
     - read data
   * - ``irq_o``
     - out
     - 1
     - interrupt, active high level

Time is counted in rising edges of ``clk_i``. An input is taken at an edge
when it is high at that edge, and an output beat is said to be at the edge at
which it is sampled.

Input
-----

A block is N/2 beats. Beat b carries rows 2b and 2b + 1. The soft value of
row ``2b + e`` and column j sits in ``in_data_i[4(eN + j) + 3 : 4(eN + j)]``,
hard decision in the top bit. Valid may drop between any two beats, and the
decoder has no ready. It keeps up with any valid pattern at r = 7, because
two complete blocks always end at least 64 cycles apart. Below r = 7 a block
is shorter than 64 beats, and complete blocks must end at least 64 edges
apart. Otherwise the outcome is not specified.

A beat is taken at an edge with ``in_valid_i`` high while the decoder is
enabled (CTRL.EN is 1 in the cycle before the edge) and out of reset. Beats at
other edges are ignored. The input follows these rules:

.. list-table::
   :header-rows: 1

   * - State
     - Beat taken
     - Outcome
   * - hunting
     - with ``in_start_i``
     - a block begins, receiving
   * - hunting
     - without ``in_start_i``
     - dropped, no error
   * - idle
     - with ``in_start_i``
     - a block begins, receiving
   * - idle
     - without ``in_start_i``
     - dropped, protocol error
   * - receiving
     - with ``in_start_i``
     - the partial block is dropped, protocol error, a block begins
   * - receiving
     - without ``in_start_i``
     - the next beat of the block; after beat N/2 - 1 the block is complete
       and the state is idle

The input hunts after the data path reset and after every edge at which
CTRL.EN is 0. In that edge a partial block is dropped without an error. A
complete block is never dropped by a disable. It is decoded and delivered.

Decoding schedule
-----------------

The decoder holds up to three blocks in decoding, each in an array of its
own, and up to two complete blocks waiting. Let edge 0 be the first edge at
which a beat can be taken after ``rst_ni`` rises (see Resets). Blocks start at
load edges ``8k`` for k of 1 and up. At load edge 8k array ``k mod 3`` can
take a block. An array that takes a block at edge 8k is busy until edge
``8(k + 24)``, at which it can take the next one.

At each load edge whose array is free, the oldest complete block that has not
started starts there, if the edge that took its last beat is earlier than the
load edge. Blocks therefore start in the order they arrived, at most 24 edges
after their last beat, and a block whose last beat is taken at a load edge
waits for a later one.

A block uses the alpha and beta tables as they stand in the cycle before its
load edge. A register write takes effect at the edge that ends its access
phase, so a write at the load edge itself applies only to later blocks.

Output
------

A block leaves as K/2 beats in consecutive edges, in the order the blocks
arrived. Beat b carries information rows 2b and 2b + 1: information bit
``u[2b + e][c]`` is ``out_data_o[eK + c]``. ``out_start_o`` is high on beat
0, ``out_end_o`` on beat K/2 - 1, and ``out_uncorr_o`` on every beat of an
uncorrectable block. All output fields are zero when ``out_valid_o`` is low.

The first beat of a block that started at load edge L is at edge
``max(L + 200, F + K/2)``, where F is the edge of the first beat of the block
before it, or ``L + 200`` for the first block after a reset. At r = 7 the
first output beat follows the last input beat by at most 232 edges, within
the bound of 256.

Events
------

Events reach the counters and the interrupt status at the edge after the
edge of the event.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge of the event
     - Counters
     - Interrupt status
   * - protocol error
     - the edge that takes the offending beat
     - PROTO_ERRORS + 1
     - PROTO
   * - block delivered
     - its first output beat
     - BLOCKS + 1, CORRECTED_BITS + the block's corrected-bit count,
       UNCORR_BLOCKS + 1 when uncorrectable
     - UNCORR when uncorrectable

Resets
------

Each reset input passes its own synchronizer. With ``L0`` the first rising
edge at which the input is sampled low, the synchronizer sets a block flag at
edge ``L0 + 1`` and asserts its internal reset at edge ``L0 + 2``, also for a
pulse that is high again by then. Its first flop samples the asynchronous
input, and neither the flag nor the internal reset is taken from it. On
release, the internal reset is removed just after the third edge at which the
input is sampled high, and the block flag one edge later. While a block flag
is set, the other domain ignores everything from the domain in reset.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
     - First transfer after release
   * - ``rst_ni``
     - Clears the data path and drops every block in flight, partial,
       waiting, in decoding or leaving. The output is idle, and no events are
       counted. Registers and counters keep their values, and STATUS reads
       zero. After release the input hunts and the load edges start again
       from edge 0.
     - A beat at the fourth edge at which ``rst_ni`` is sampled high
       (edge 0), the first edge after the internal reset is removed, or
       later.
   * - ``preset_ni``
     - Clears the registers, counters and interrupt state. CTRL.EN is 0, so
       the data path acts as after a disable: a partial block is dropped, and
       complete blocks are decoded and delivered, with their events lost
       when they would reach the counters while the internal register reset
       is asserted. From the edge that sets the block flag, the data path
       sees CTRL.EN as 0 and the reset values of the tables. APB transfers
       wait with ``pready_o`` low while the internal register reset is
       asserted.
     - An APB transfer whose setup phase is sampled at the third edge at which
       ``preset_ni`` is sampled high, or later, completes normally. One set up
       from edge ``L0 + 1`` to the edge before waits with ``pready_o`` low and
       then completes.

Registers
---------

APB transfers take exactly one wait state: ``pready_o`` is low in the first
cycle of the access phase and high in the second. A transfer completes with
``pslverr_o`` high, and changes nothing, when its address is not in the map
or when a write has ``pstrb_i`` other than ``4'hF``. Address bits 1 and 0 are
ignored. Writes to read-only and clear-on-read registers are ignored without
error. Unused bits read as zero, and writes to them are ignored. ``prdata_o``
is zero on writes and on transfers answered with
``pslverr_o``. A write takes effect at the edge that ends its access phase.

Counters are 32 bits, saturate at ``32'hFFFF_FFFF`` and clear on read. The
value returned is the one at the edge ending the first access cycle. The
counter is cleared at that edge, and an event at that edge counts toward the
next value. Interrupt status bits are set by their events and cleared by
writing one (W1C) at the edge ending the access phase. An event at that edge
leaves the bit set. ``irq_o`` is high while any status bit and its enable are
both set, and follows them by one cycle.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ID
     - RO
     - ``0x4B50_4344``
     - block identifier
   * - ``0x004``
     - VERSION
     - RO
     - ``0x0001_0000``
     - major in 31:16, minor in 15:0
   * - ``0x008``
     - CTRL
     - RW
     - 0
     - 0: EN
   * - ``0x00C``
     - STATUS
     - RO
     - 0
     - 0: RECEIVING, 1: BUSY
   * - ``0x010``
     - ALPHA
     - RW
     - ``0x8765_4320``
     - alpha(m) in ``4m + 3 : 4m``
   * - ``0x014``
     - BETA
     - RW
     - ``0xFEDC_A864``
     - beta(m) in ``4m + 3 : 4m``
   * - ``0x018``
     - CODE
     - RO
     - r
     - 3:0: r
   * - ``0x020``
     - IRQ_STATUS
     - W1C
     - 0
     - 0: UNCORR, 1: PROTO
   * - ``0x024``
     - IRQ_ENABLE
     - RW
     - 0
     - 0: UNCORR, 1: PROTO
   * - ``0x030``
     - BLOCKS
     - RC
     - 0
     - blocks delivered
   * - ``0x034``
     - UNCORR_BLOCKS
     - RC
     - 0
     - uncorrectable blocks delivered
   * - ``0x038``
     - CORRECTED_BITS
     - RC
     - 0
     - sum of the corrected-bit counts of the blocks delivered
   * - ``0x03C``
     - PROTO_ERRORS
     - RC
     - 0
     - protocol errors

STATUS reads the data path as of the edge ending the first access cycle.
RECEIVING is 1 while a block is partly received. BUSY is 1 from the edge that
takes the last beat of a block until its last output beat, and while any
other block is in flight.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A start of block while a block is partly received
     - The partial block is dropped with a protocol error, and the new block
       begins with this beat.
   * - A beat and a CTRL write at the same edge
     - The beat sees CTRL.EN as it was before the write.
   * - A block's last beat at a load edge
     - The block waits for a later load edge.
   * - An ALPHA or BETA write at a load edge
     - The block that starts there uses the old value.
   * - A counter read and its event at the same edge
     - The read returns the old value, and the event counts toward the next.
   * - A W1C write and the bit's event at the same edge
     - The bit stays set.
   * - A reset during an APB transfer
     - As in Resets.
