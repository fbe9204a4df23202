Transmitter interface
=====================

``kpf_tx_framer`` takes up to eight instances of 257-bit blocks, adds the OH
block of every frame, interleaves the instances of each PHY symbol by symbol,
deals the PHY stream over its lanes, inserts the lane markers and drives 32
lanes of 60 bits. It sends the line format of the format specification
(doc/format.rst), which also says what the receiver expects. All ports are in
the core clock domain (``clk_i``, 450 MHz) and are sampled or driven at its
rising edge.

A cycle is named by the rising edge that ends it, so "cycle ``t``" ends at
edge ``t`` and an input "sampled at edge ``t``" is its value in cycle ``t``.
A register written at edge ``t`` shows its new value from cycle ``t + 1``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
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
   * - ``blk_data_i``
     - in
     - 2056
     - block of slot ``s`` in bits ``257s + 256`` to ``257s``, block bit 0
       sent first
   * - ``blk_valid_i``
     - in
     - 8
     - one bit per slot
   * - ``blk_ready_o``
     - out
     - 8
     - one bit per slot, a block is accepted at an edge where valid and
       ready are both high
   * - ``lane_data_o``
     - out
     - 1920
     - lane ``l`` in bits ``60l + 59`` to ``60l``, bit 0 sent first
   * - ``lane_ready_i``
     - in
     - 32
     - one bit per lane, the PMA takes the presented word
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1 and 0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes, must be ``4'hF``
   * - ``pprot_i``
     - in
     - 3
     - ignored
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
     - level interrupt, OR of status and enable

Slices, groups and slots
------------------------

The 32 lanes form 8 slices of 4 lanes, and slot ``s`` belongs to slice ``s``.
A group ``g`` has the GRP_CFG register with EN, KIND, NPHY, BASE, M and GID,
with the same fields, validity rules and drain as the receiver's register of
that name. It has ``I = k * NPHY`` instances and owns slices ``BASE`` to
``BASE + I - 1``. PHY ``p`` of the group has its home slice at
``h = BASE + p * k`` and sends on physical lanes ``4h`` to ``4h + L - 1``.
Its lane 0 is physical lane ``4h``.

Slot ``s`` of the group carries instance ``q = s - h`` of the PHY whose home
slice ``h`` it belongs to. Its OH blocks carry member ID ``s - BASE``, or the
MID of its SLOT_MID register when OVERRIDE is set there. Physical lane
``4 * BASE + n`` sends logical lane ``n`` of the group, and its markers carry
lane number ``n``. There is no lane map.

Lanes of slices that no running group owns send zeros and ignore
``lane_ready_i``. Slots of slices that no enabled group owns keep
``blk_ready_o`` low and ignore ``blk_valid_i``.

Enable and start
----------------

The data path takes a group's configuration two edges after the registers.
For a GRP_CFG write that completes at edge ``E`` (the edge that ends the
access phase), the data path enable of the group changes at edge
``Edp = E + 2``, so it is high from cycle ``E + 3`` on. After the data path
reset, ``Edp`` is the fourth edge at which ``rst_ni`` is sampled high.

The group starts at the first edge ``S`` with ``S >= Edp + 32`` at which
``lane_ready_i`` of lane 0 of every PHY of the group is sampled high. All its
PHYs start at ``S``. Underruns count from the first payload block of the first
frame.

When a write clears EN at edge ``E``, the data path enable falls at edge
``Edq = E + 2``. The group runs normally through edge ``Edq``. At edge
``Edq + 1`` every FIFO, gearbox, skid and counter of its slices is cleared,
and its lanes send zeros from cycle ``Edq + 2`` on. The group is running in
cycles ``S + 1`` to ``Edq + 1``, which is when GRP_STATUS and SLOT_STATUS show
it running and when ready mismatches are counted.

Lane streams
------------

Every lane of a running group sends a stream of words. Word ``w`` of the
stream holds lane symbols ``6w`` to ``6w + 5``, symbol ``j`` of the word in
bits ``10j + 9`` to ``10j``. Lane symbol ``i`` lies in period
``j = i div P`` at position ``r = i mod P``, with ``P = 257M + 12``:

- for ``r < 12`` it is marker symbol ``r`` of the marker with the lane's
  logical number and COUNT ``j mod 256``;
- for ``r >= 12`` it is lane payload symbol ``r - 12`` of frame ``j``, as the
  format specification deals the PHY stream over the lanes.

Frame ``j`` of an instance is its OH block followed by ``40M - 1`` payload
blocks. The OH block has MFAS ``j mod 256``, the group's GID, the slot's MID,
the slot's SLOT_DIAG value in bits 56 to 87, zero in the other reserved bits
and the CRC-16 of the format. Each payload block is the next block of the slot
FIFO, or the replacement block (all 257 bits one) when the FIFO is empty at
the edge at which the block is taken. The marker count and MFAS start at zero
at every start and the stream starts at symbol 0 of a marker.

The OH block of a frame is built at edge ``t``, the edge at which the OH
block of the previous frame of the slot was taken, or ``t = S + 1`` for the
first frame. It carries the SLOT_MID and SLOT_DIAG values that the registers
held in cycle ``t - 2``. A register write that completes at edge ``E`` is
therefore in an OH block built at edge ``E + 3`` or later, and in none built
earlier.

Flow control
------------

Lane side
~~~~~~~~~

Each PHY steps its lanes on the ready of its lane 0. In each cycle, every lane
of the PHY presents on ``lane_data_o`` the oldest word of its stream that lane
0 has not yet taken. Lane 0 takes it when ``lane_ready_i`` of lane 0 is
sampled high, and all lanes of the PHY move to the next word together,
whatever their own ready. A lane whose ready differs from lane 0 in a cycle of
a running group is a ready mismatch (see Counters and interrupts).

Words reach the lane through a pipeline that moves on advances. Per PHY, let
``c`` be the number of stream words that have reached the lane and are not
yet taken (0, 1 or 2), as it stands in a cycle.

- The PHY advances at edge ``t > S`` when ``c <= 1`` in cycle ``t``.
- Word ``w`` reaches the lane at the advance number ``w + 6`` after ``S``
  (the first advance after ``S`` is number 1).
- At each edge, ``c`` rises by one for a word that reaches the lane, and falls
  by one when lane 0 takes a word while ``c >= 1``.

A take while ``c = 0`` takes a word of zeros. This happens only between
``S`` and the word 0 reaching the lane, because ``c`` never falls back to
zero after that. Word 0 reaches the lane at edge ``S + 6`` and is presented
from cycle ``S + 7``. With ``lane_ready_i`` high in every cycle, every lane
takes a new word of its stream in every cycle from then on.

Instance side
~~~~~~~~~~~~~

Each slot holds a FIFO of four blocks. ``blk_ready_o[s]`` in cycle ``t + 1``
is high when all of the following hold:

- the slot's group is enabled in the registers in cycle ``t + 1``, so ready
  falls in the cycle after the edge at which a write clears EN;
- the slot is enabled in the data path in cycle ``t`` (so ready is first high
  in cycle ``Edp + 2``);
- the FIFO holds fewer than four blocks after edge ``t``.

A block is accepted at an edge at which ``blk_valid_i`` and ``blk_ready_o``
of its slot are both high. A block accepted at edge ``t`` can be taken from
the FIFO at edge ``t + 1`` or later. Accepted blocks leave in order.

The block of a frame whose first bit is carried by word ``w`` of the lanes is
taken at advance number ``w + 2`` after ``S``: the OH block at the first
payload symbol of each frame, and for a payload block the FIFO head if the
FIFO held a block before that edge, or else the replacement block. No block
is taken in a word without payload symbols. Every replacement block is one
underrun. Blocks still in a FIFO when the group stops are dropped.

Latency and slip
----------------

With ``lane_ready_i`` high on every lane and ``blk_valid_i`` high on every
slot in every cycle, every block is in the lane word that carries its last
bit at most 32 cycles after it was accepted. The count is from the edge at
which the block was accepted, or from ``S`` for a block accepted before the
group started, to the edge at which lane 0 of its PHY takes that word. The
blocks accepted during the start delay wait for ``S`` by design, because they
fill the FIFOs for the first frame.

Bonded PHYs stay aligned only while lane 0 of every PHY takes words at the
same rate. For every PHY, the group counts its advances since ``S`` minus
those of its first PHY. At the first edge at which that difference is above
256 or below -256 for any PHY, the group's slip alarm is raised. It stays
raised until the group stops, and the group keeps sending. The framer does not
correct a rate difference between bonded PHYs. Software restarts the group
with a disable and an enable.

Resets
------

Each reset input passes its own synchronizer, as in the receiver. With ``L0``
the first rising edge at which the input is sampled low, the synchronizer sets
a block flag at edge ``L0 + 1`` and asserts its internal reset at edge
``L0 + 2``, also for a pulse that is high again by then. Its first flop
samples the asynchronous input, and neither the flag nor the internal reset is
taken from it. On release, the internal reset is removed just after the third
edge at which the input is sampled high, and the block flag one edge later.
While a block flag is set, the other domain ignores everything from the domain
in reset.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
     - First transfer after release
   * - ``rst_ni``
     - The data path runs through edge ``L + 2``, where ``L`` is the first
       edge at which ``rst_ni`` is sampled low, and is cleared just after
       it, so ``blk_ready_o`` is low and every lane sends zeros from cycle
       ``L + 3``. Blocks in the FIFOs are lost. Registers and counters keep
       their values, count data path events up to edge ``L`` and take none
       after, and the status registers read zero. Every enabled group
       starts again after release as if just enabled, with ``Edp`` at the
       fourth edge at which ``rst_ni`` is sampled high.
     - A block accepted at edge ``Edp + 2`` or later. Lane words as the
       start rule gives them.
   * - ``preset_ni``
     - With ``L`` the first edge at which ``preset_ni`` is sampled low, the
       data path enable of every group falls at edge ``Edq = L + 2``, so
       every group stops as after a disable, and no event of the stop is
       counted. The registers, counters and interrupt state are cleared just
       after edge ``L + 2``, so ``blk_ready_o`` and ``irq_o`` are low from
       cycle ``L + 3``. After release every group is disabled and drains.
     - An APB transfer whose setup phase is sampled at the third edge at which
       ``preset_ni`` is sampled high, or later, completes normally. One set up
       from edge ``L0 + 1`` to the edge before waits with ``pready_o`` low and
       then completes.

Registers
---------

APB transfers take one wait state, and reads, writes, PSLVERR, counters and
interrupts follow the receiver's rules: ``pslverr_o`` is high and nothing
changes for an address outside the map, a write with ``pstrb_i`` other than
``4'hF``, and the cases given per register. Writes to read-only registers
are ignored without error. Counters are 32 bits, saturate, and clear on read
with the value at the edge that ends the first access cycle. Interrupt status
bits are W1C and ``irq_o`` follows status and enable by one cycle. A counter,
status register or interrupt bit shows a data path event at most three edges
after the edge at which the event shows at the ports. For a block taken from a
slot (client, OH or replacement block), the edge at which the event shows at
the ports is the edge of its take. Status registers read their value at the
edge ending the first access cycle.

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
     - ``0x4B50_4654``
     - block identifier
   * - ``0x004``
     - VERSION
     - RO
     - ``0x0001_0000``
     - major in 31:16, minor in 15:0
   * - ``0x01C``
     - DRAINING
     - RO
     - ``0xFF``
     - 7:0, group ``g`` is draining
   * - ``0x020``
     - IRQ_STATUS
     - W1C
     - 0
     - underrun on slot ``s`` in bit ``s``, ready mismatch of group ``g`` in
       ``8 + g``, slip alarm of group ``g`` in ``16 + g``
   * - ``0x024``
     - IRQ_ENABLE
     - RW
     - 0
     - enables of IRQ_STATUS, bits 23:0
   * - ``0x100 + 16g``
     - GRP_CFG
     - RW
     - 0
     - EN in 0, KIND in 2:1, NPHY in 7:4 (1 to 8), BASE in 10:8, M in
       23:16, GID in 31:24
   * - ``0x104 + 16g``
     - GRP_STATUS
     - RO
     - 0
     - running in 0, slip alarm in 1
   * - ``0x108 + 16g``
     - GRP_MISMATCH_CNT
     - RC
     - 0
     - cycles with a ready mismatch in a running PHY of the group
   * - ``0x10C + 16g``
     - GRP_SLIP_CNT
     - RC
     - 0
     - slip alarms raised
   * - ``0x400 + 32s``
     - SLOT_STATUS
     - RO
     - 0
     - running in 0, OH sent in 1, FIFO level (0 to 4) in 6:4, MFAS of the
       last OH block taken in 15:8 (zero before the first)
   * - ``0x404 + 32s``
     - SLOT_MID
     - RW
     - 0
     - MID in 7:0, OVERRIDE in 8
   * - ``0x408 + 32s``
     - SLOT_DIAG
     - RW
     - 0
     - OH bits 56 to 87
   * - ``0x40C + 32s``
     - SLOT_BLK_CNT
     - RC
     - 0
     - client blocks taken from the FIFO
   * - ``0x410 + 32s``
     - SLOT_OH_CNT
     - RC
     - 0
     - OH blocks taken
   * - ``0x414 + 32s``
     - SLOT_UNDERRUN_CNT
     - RC
     - 0
     - replacement blocks taken

Unused bits read as zero. IRQ_ENABLE bits 31:24 read as zero. SLOT_MID and
SLOT_DIAG can be written at any time. GRP_CFG follows the receiver's rules: a
write to an enabled group with EN clear disables it and changes nothing else,
any other write to an enabled group is refused, a write that sets EN with a
configuration that is not valid is refused, and a disable starts a drain of
256 cycles during which writes to the group's GRP_CFG and writes that set EN on
a group owning one of its slices are refused. Every group drains after the
register reset.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
     - Interrupt bit
   * - A client block taken from a slot FIFO
     - SLOT_BLK_CNT
     -
   * - An OH block taken
     - SLOT_OH_CNT
     -
   * - A replacement block taken
     - SLOT_UNDERRUN_CNT
     - underrun of the slot
   * - A cycle of a running group in which a lane of one of its PHYs has
       ``lane_ready_i`` other than the PHY's lane 0
     - GRP_MISMATCH_CNT, one per cycle
     - ready mismatch of the group
   * - The slip alarm raised
     - GRP_SLIP_CNT
     - slip alarm of the group

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Counter read and event at the same edge
     - The read returns the old value, the event counts toward the next
   * - W1C write and event at the same edge
     - The bit stays set
   * - Counter at ``32'hFFFF_FFFF`` and event
     - The counter holds
   * - GRP_CFG write and the last drain cycle
     - The write is refused if the drain is still running at the edge that
       ends the access phase
   * - A write clearing EN at edge ``E`` and a block accepted at ``E``
     - The block is accepted. It is sent if the gearbox takes it by edge
       ``Edq = E + 2``, and dropped otherwise
   * - A SLOT_MID or SLOT_DIAG write and the building of an OH block
     - The rule of Lane streams decides the frame that first carries the
       new value
   * - Lane 0 ready and another lane's ready of a PHY differ
     - Every lane of the PHY moves on lane 0, and the mismatch is counted
