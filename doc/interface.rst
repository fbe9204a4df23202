Interface
=========

``kpf_rx_framer`` takes 32 lanes of 60 bits per cycle, sends the symbol stream
through an external decoder, and delivers up to eight instances of 257-bit
blocks. The line format is in the format specification (doc/format.rst). All
ports are in the core clock domain (``clk_i``, 450 MHz) and are sampled or
driven at its rising edge. No port has backpressure.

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
   * - ``lane_data_i``
     - in
     - 1920
     - lane ``l`` in bits ``60l + 59`` to ``60l``
   * - ``lane_valid_i``
     - in
     - 32
     - one bit per lane, word taken when high
   * - ``dec_data_o``
     - out
     - 1920
     - logical lane ``x`` in bits ``60x + 59`` to ``60x``
   * - ``dec_valid_o``
     - out
     - 32
     - one bit per logical lane
   * - ``dec_mtag_o``
     - out
     - 128
     - marker tag of logical lane ``x`` in bits ``4x + 3`` to ``4x``
   * - ``dec_data_i``
     - in
     - 1920
     - returned words, as ``dec_data_o``
   * - ``dec_valid_i``
     - in
     - 32
     - returned valid per logical lane
   * - ``dec_uncorr_i``
     - in
     - 32
     - returned word is uncorrectable
   * - ``blk_data_o``
     - out
     - 2056
     - block of port ``j`` in bits ``257j + 256`` to ``257j``
   * - ``blk_valid_o``
     - out
     - 8
     - one bit per output port
   * - ``blk_sof_o``
     - out
     - 8
     - block is the OH block of its frame
   * - ``blk_err_o``
     - out
     - 8
     - block holds a symbol from an uncorrectable or missing word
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

Slices, groups and ports
------------------------

The 32 lanes form 8 slices of 4 lanes. Slice ``s`` owns physical lanes ``4s``
to ``4s + 3``, logical lanes ``4s`` to ``4s + 3`` and output port ``s``. A
group ``g`` has a configuration register with EN, KIND, NPHY, BASE, M and GID.
It has ``I = k * NPHY`` instances and owns slices ``BASE`` to ``BASE + I - 1``.
A configuration is valid when BASE is a multiple of ``k``, ``BASE + I <= 8``,
no other enabled or draining group owns one of its slices, and ``M >= 4``.

A group's lanes can arrive on any physical lane of its slices. A lane whose
marker carries number ``n`` goes to logical lane ``4 * BASE + n``. PHY ``p``
of the group has its home slice at ``BASE + p * k`` and its logical lanes are
``4 * (BASE + p * k)`` upward. Member ``j`` of the group leaves on output
port ``BASE + j``. Lanes and ports of slices that no enabled group owns carry
no traffic: their inputs are ignored and their outputs stay idle.

Decoder port
------------

The framer sends every deskewed, reordered lane word on the decoder port with
``dec_valid_o`` high, and its marker tag. The tag is ``{present, pos[2:0]}``:
when ``present`` is set, a marker starts at symbol ``pos`` of the word.
Words of marker symbols only are sent too. Lanes of disabled slices, and
cycles without a word, are sent with valid low and all data zero.

The decoder returns each word exactly DEC_LATENCY cycles later: a word sent in
the cycle ending at edge ``t`` comes back on ``dec_data_i`` in the cycle ending
at edge ``t + DEC_LATENCY``, for DEC_LATENCY from 1 to 128. With the word it
returns ``dec_valid_i`` and ``dec_uncorr_i``. The rules are:

- ``dec_valid_i`` may be low for a word that holds marker symbols only. That
  is a normal gap. A word holds marker symbols only when its tag has
  ``present`` with ``pos = 0``, or when the word before it on the lane had
  ``present`` set.
- ``dec_valid_i`` low for a word that holds any payload symbol is a decoder
  error. It adds one to the group's DEC_ERR counter and the word is treated
  as uncorrectable.
- ``dec_uncorr_i`` high marks the whole word uncorrectable. Every block that
  holds a bit of one of its payload symbols leaves with ``blk_err_o`` set.
- Returns in a cycle in which no word was sent, and the returned data of
  marker symbols, are ignored.

The framer keeps its own copy of valid and tags for the return, so the return
never moves alignment. After either reset and after every DEC_LATENCY write it
ignores the return for DEC_LATENCY + 2 cycles. Those words are not counted.

Block port
----------

Port ``j`` presents one block when ``blk_valid_o[j]`` is high. ``blk_sof_o``
marks the OH block, which is passed on whole. ``blk_err_o`` marks a block
with at least one symbol from a word that was flagged uncorrectable or
missing. All member ports of a group start in the same cycle, each with an OH
block of the same MFAS, and from then on present their blocks in the same
cycles. Each block that the transmitter sent in a locked instance leaves
exactly once and in order. When a group stops, all its member ports stop in
the same cycle, after a whole block.

Latency and skew
----------------

The time of a block is the cycle in which the latest lane of its PHY presents
the lane word with the block's last bit, or the cycle after the time of the
block before it in its instance, whichever is later. The bit is taken at the
same position of every lane's stream, and the latest lane is the one that
presents it last. The second rule applies when the last bits of two blocks lie
on different lanes of one lane word, because a port presents one block a cycle.

Latency is counted from the time of a block to the cycle in which the block is
presented, minus DEC_LATENCY. With every lane valid in every cycle it is at
most 64 cycles. When the lanes of a PHY also share one bit offset, every block
of the PHY has the same latency of 25 cycles, whatever the bit offset, the lane
skew and the marker at which the PHY was deskewed. In a bonded group this holds
with the time of block j taken as the latest time of block j over the members,
since the members leave together. When the lanes of a PHY have different bit
offsets, the latency of a block can differ from 25 by one cycle.

The lag of a lane is measured at the anchor marker of its PHY (the marker with
the target count). For each lane, ``t`` is the cycle in which the lane
presents marker bit 59, the last bit of marker symbol 5. The lane lag of a
PHY is the largest ``t`` minus the smallest, counted in cycles at full rate.
A lag of up to 128 passes. A lag of 129 or more raises the lane skew alarm.

The skew between PHYs is measured between their deskewed streams, so lane
skew inside a PHY does not add to it. The instance lag of a group is the
number of blocks of the leading member, from its target OH block on, whose
time is earlier than the time of the last member's target OH block. A lag of
up to 512 blocks passes. A lag of 513 or more raises the instance skew alarm.
The lane lag can differ by one cycle from one marker to the next when the
lanes of a PHY have different bit offsets, and the instance lag can then be
off by one block, so tests at the limits give the lanes of each PHY one bit
offset. The requirement of 280 ns of lane skew is 126 cycles, and 1.1 us
between PHYs is 495 cycles or at most 463 blocks.

Receive behaviour
-----------------

Lane lock
~~~~~~~~~

Every lane of an enabled group hunts for SYNC at all 60 bit positions of its
stream, in every valid cycle. The lowest position with an exact 64-bit match
is the candidate, and its marker must pass its check. The lane then expects a
marker every ``P`` symbols. It locks at the second further marker that has an
exact SYNC, passes its check, carries the same LANE, and a COUNT one above the
previous one. Any other marker in that phase sends it back to the hunt.
A lane hunts in the words presented from at most 8 cycles after the edge that
completes the write enabling its group. A marker whose SYNC ends before that
edge is never a candidate.

While locked, the received 120 bits are compared with the expected marker,
built from SYNC, the locked LANE, the expected COUNT (one above the last) and
PAD. Up to MARKER_ERR_MAX bit errors is a hit, and the bit errors of each hit
are added to the lane's BITERR counter. UNLOCK_MISSES consecutive misses drop
lock and restart the hunt. A locked lane also drops lock after 64 consecutive
cycles with ``lane_valid_i`` low. Each loss of lock adds one to the lane's
LOSS counter and sets its interrupt bit. A disable counts no loss of lock. The
expected COUNT advances at every predicted marker, hit or miss.

Lane map and deskew
~~~~~~~~~~~~~~~~~~~

When every lane in a group's slices is locked, the lane numbers are checked.
They must all be below ``4I`` and all different. The map is then committed for
the whole group in one cycle. Otherwise the group's map error is raised, no
PHY of the group is armed, and the check is repeated when the set of locked
lanes changes. A commit that changes the map of a group tears down every PHY
of the group.

A PHY arms when its group's map is committed and all its lanes are locked. The
target count is two above the newest count seen on any of its lanes at that
time. Edges are counted here from the marker check that locks the last lane
of the group to lock (see Registers), and they hold whatever ``lane_valid_i``
does after that check. The map is committed at the fourth edge. A PHY arms at
the eleventh edge, seven after the commit, when the commit sets up or moves
its lanes, and also when the PHY is armed at a commit that changes the map,
which tears it down. A PHY that is not armed and whose lanes stay the same
arms at the sixth edge, so two edges after a commit that only swaps lane
numbers within it. The sixth edge also holds for a relock with the map
unchanged, counted from the check that relocks the PHY's last lane. A PHY
torn down by a lane skew or alignment alarm arms again at the sixth edge
after the alarm. A marker checked at or before the third edge before the
arming edge counts as seen, and one checked later does not. Each lane starts writing at its marker with the target count, and is
re-phased by whole symbols so that this marker sits at symbol 0 of its first
written word. When every lane of the PHY has started, the PHY leaves one word
per lane in each cycle in which all its lanes hold one. At every later marker
all lanes of the PHY must carry the tag in the same word, or the alignment
alarm is raised.

A PHY is torn down when one of its lanes loses lock, on a lane skew alarm, on
an alignment alarm, and on a map change. It is re-armed as soon as the arming
condition holds again. A teardown travels with the word stream and puts the
PHY's slots out of frame at once.

Deinterleave and blocks
~~~~~~~~~~~~~~~~~~~~~~~

Slot ``s`` of a PHY with home slice ``h`` and kind ``k`` takes instance
``q = s - h``. It removes the marker symbols, assembles the instance symbols
in order (format specification, PHY kinds and striping) and cuts them into
257-bit blocks. The first block after each marker is the OH block and has
``sof`` set.

Frame and multiframe alignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slot checks the OH block of every frame. An OH block with ``err`` set is
skipped: it counts as neither good nor bad, and no field is captured. For the
other OH blocks, the FAW is good when all 32 bits match, and the CRC is
checked. A CRC mismatch adds one to the slot's CRC_ERR counter, and only a
CRC-good block updates the captured fields (MFAS, GID, MID and RSVD bits 56
to 87).

.. list-table:: Alignment state machines
   :header-rows: 1

   * - Machine
     - Enter the aligned state
     - Leave it
   * - Frame (OOF, IF)
     - 2 consecutive OH blocks with good FAW
     - 5 consecutive OH blocks with bad FAW, or a teardown
   * - Multiframe (OOM, IM)
     - 2 consecutive CRC-good OH blocks in IF, the second with the MFAS
       one above the first
     - 5 consecutive CRC-good OH blocks whose MFAS differs from the expected
       one, or OOF

The frame machine skips an errored OH block, so the OH blocks on either side
of it count as consecutive. The multiframe machine looks only at OH blocks
that arrive while the slot is already IF. The two blocks that enter IM must
be consecutive OH blocks, so an errored or CRC-bad block between them starts
the pair again, and so does the block that ends IM. In IM, errored and CRC-bad blocks neither count as
mismatches nor end a run of them.

In IM, the expected MFAS rises by one at every OH block, whether or not the
block was checked. Every OH block leaving the slot in IM is tagged with the
expected MFAS and with the MID and GID of the last CRC-good block, so an
errored OH block never moves alignment.

Each slot has a frame timer. It adds 6 symbols per cycle and ticks each time
it passes ``P`` symbols, so it ticks once per nominal frame whether frames
arrive or not. LOF is raised when the slot has been OOF for 3 ticks, and
cleared when it has been IF for 3 ticks. LOM is raised and cleared in the same
way from OOM and IM. The ticks restart counting at every change of state.
Because the timer runs free, LOF rises between two and three nominal frames
after the slot went OOF, and the same holds for the other three transitions. A
slot of a disabled group is OOF and OOM with LOF and LOM clear.

Instance alignment
~~~~~~~~~~~~~~~~~~

Each group runs the states WAIT, ARM, FILL and RUN.

- WAIT ends when all member slots are IF and IM, their MIDs are all different
  and below ``I``, and every GID equals the group's GID. When all are IF and
  IM but the IDs fail, the member error is raised.
- ARM takes a target MFAS five above the latest MFAS of the group's first
  slot, and goes to FILL. With ``T`` the time of the OH block that ended
  WAIT, every OH block of the first slot with a time of ``T - 2`` or earlier
  counts toward the latest MFAS, and none with a time after ``T + 8``. After
  an instance skew alarm, ``T`` lies between the time of the leading member's
  513th block and 16 cycles after the last member's target OH block.
- In FILL, each slot starts writing its blocks at its OH block whose MFAS equals
  the target. When every slot has started and holds a block, the group goes to
  RUN.
- In RUN, one block of every slot is read in each cycle in which all slots hold
  one. The slot whose MID is ``j`` leaves on port ``BASE + j``.

In ARM, FILL and RUN, the group returns to WAIT, flushes its slots and stops its
ports when a member slot leaves IF or IM, when a teardown arrives, when a
CRC-good OH block changes a slot's MID, or when a CRC-good OH block carries a
GID other than the group's. The last two raise the member error. An instance
lag over 512 raises the instance skew alarm and has the same effect. The group
then aligns again by itself.

Resets
------

Each reset input passes its own synchronizer. With ``L0`` the first rising
edge at which the input is sampled low, the synchronizer sets a block flag at
edge ``L0 + 1`` and asserts its internal reset at edge ``L0 + 2``, also for a
pulse that is high again by then. Its first flop samples the asynchronous
input, and neither the flag nor the internal reset is taken from it. On
release, the internal reset is removed just after the third edge at which the
input is sampled high, and the block flag one edge later. So the internal
reset asserts and releases only just after a clock edge. While a block flag is
set, the other domain ignores everything from the domain in reset.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
     - First transfer after release
   * - ``rst_ni``
     - Clears the data path. Lane and decoder inputs are ignored and all
       output valids are low. Registers and counters keep their values and
       take no events. Blocks presented up to and including edge ``L0 + 1``,
       at which the data path block flag is set, count in PORT_BLK_CNT and
       PORT_ERR_BLK_CNT. Blocks presented later, while the flag is set, do
       not. The status registers read zero. Lanes relock and groups align
       again after release.
     - Lane and decoder words sampled at the fourth edge at which ``rst_ni`` is
       sampled high, and later
   * - ``preset_ni``
     - Clears the registers, counters and interrupt state. Every group is
       disabled and then drains, as after a disable, so the data path flushes
       every group. An APB transfer whose setup phase is sampled at ``L0`` or
       earlier completes normally, and later ones wait with ``pready_o`` low.
     - An APB transfer whose setup phase is sampled at the third edge at which
       ``preset_ni`` is sampled high, or later, completes normally. One set up
       from edge ``L0 + 1`` to the edge before waits with ``pready_o`` low and
       then completes.

Registers
---------

APB transfers take exactly one wait state: ``pready_o`` is low in the first
cycle of the access phase and high in the second. A transfer completes with
``pslverr_o`` high, and changes nothing, when its address is not in the map,
when a write has ``pstrb_i`` other than ``4'hF``, or in the cases given per
register. Writes to read-only registers are ignored without error. Write bits
outside a register's fields are ignored, and the range rules apply to the
field (MARKER_ERR_MAX written with ``0x85`` takes 5, DEC_LATENCY written with
``0x140`` takes 64).

Counters are 32 bits, saturate at ``32'hFFFF_FFFF`` and clear on read. The
value returned is the one at the edge ending the first access cycle. The
counter is cleared at that edge, and an event at that edge counts toward the
next value. Interrupt status bits are set by their events and cleared by
writing one (W1C) at the edge ending the access phase. An event at that edge
leaves the bit set. ``irq_o`` is high while any status bit and its enable are
both set, and follows them by one cycle.

Status registers read their value at the edge ending the first access cycle.
A counter, status register or interrupt bit shows a data path event or status
change at most three edges after the edge at which it takes place, and the
edge within that bound is free. That edge is the one given for the event in
this specification, or else the edge at which the event shows at the ports
(for a block, the edge at which it leaves on the block port). A lane checks
each marker at the third edge after it presents the second word after the one
in which the marker starts, and a lock, a loss of lock through misses and the
marker's bit errors take place at that check. A change that reaches the
ports through the data path can show in the registers first, as RUN does in
GRP_STATUS one edge before the first blocks leave.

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
     - ``0x4B50_4652``
     - block identifier
   * - ``0x004``
     - VERSION
     - RO
     - ``0x0001_0000``
     - major in 31:16, minor in 15:0
   * - ``0x010``
     - MARKER_ERR_MAX
     - RW
     - 3
     - 6:0, 0 to 120, larger values refused
   * - ``0x014``
     - UNLOCK_MISSES
     - RW
     - 4
     - 3:0, 1 to 15, zero refused
   * - ``0x018``
     - DEC_LATENCY
     - RW
     - 16
     - 7:0, 1 to 128, other values refused
   * - ``0x01C``
     - DRAINING
     - RO
     - ``0xFF``
     - 7:0, group ``g`` is draining
   * - ``0x020``
     - IRQ_STATUS0
     - W1C
     - 0
     - lane skew alarm of group ``g`` in bit ``g``, alignment alarm in
       ``8 + g``, map error in ``16 + g``, member error in ``24 + g``
   * - ``0x024``
     - IRQ_ENABLE0
     - RW
     - 0
     - enables of IRQ_STATUS0
   * - ``0x028``
     - IRQ_STATUS1
     - W1C
     - 0
     - instance skew alarm of group ``g`` in bit ``g``, decoder error in
       ``8 + g``, LOF raised on slot ``s`` in ``16 + s``, LOM raised in
       ``24 + s``
   * - ``0x02C``
     - IRQ_ENABLE1
     - RW
     - 0
     - enables of IRQ_STATUS1
   * - ``0x030``
     - IRQ_STATUS2
     - W1C
     - 0
     - loss of lock on lane ``l`` in bit ``l``
   * - ``0x034``
     - IRQ_ENABLE2
     - RW
     - 0
     - enables of IRQ_STATUS2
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
     - state in 1:0 (WAIT 0, ARM 1, FILL 2, RUN 3), all lanes locked in 4,
       map committed in 5, map error in 6, member error in 7, PHYs armed in
       15:8 by home slice, PHYs released in 23:16 by home slice
   * - ``0x108 + 16g``
     - GRP_SKEW_CNT
     - RC
     - 0
     - lane and instance skew alarms
   * - ``0x10C + 16g``
     - GRP_DEC_ERR_CNT
     - RC
     - 0
     - decoder errors, one per lane word
   * - ``0x200 + 4l``
     - LANE_STATUS
     - RO
     - 0
     - locked in 0, LANE in 12:8, symbol phase (0 to 9) in 19:16, COUNT in
       31:24 (all zero while not locked; the phase is the bit of the lane
       word at which a symbol starts)
   * - ``0x280 + 4l``
     - LANE_BITERR_CNT
     - RC
     - 0
     - marker bit errors of hits
   * - ``0x300 + 4l``
     - LANE_LOSS_CNT
     - RC
     - 0
     - losses of lock
   * - ``0x400 + 32s``
     - SLOT_STATUS
     - RO
     - 0
     - IF in 0, IM in 1, LOF in 2, LOM in 3, expected MFAS in 15:8 (zero
       while OOM)
   * - ``0x404 + 32s``
     - SLOT_OH
     - RO
     - 0
     - captured MFAS in 7:0, GID in 15:8, MID in 23:16, valid in 31
   * - ``0x408 + 32s``
     - SLOT_RSVD
     - RO
     - 0
     - captured RSVD bits 56 to 87
   * - ``0x40C + 32s``
     - SLOT_CRC_ERR_CNT
     - RC
     - 0
     - OH CRC errors
   * - ``0x410 + 32s``
     - PORT_ERR_BLK_CNT
     - RC
     - 0
     - blocks left on port ``s`` with ``blk_err_o``
   * - ``0x414 + 32s``
     - PORT_BLK_CNT
     - RC
     - 0
     - blocks left on port ``s``

A write to GRP_CFG of an enabled group with EN clear disables the group and
changes nothing else. Any other write to an enabled group is refused. A write
that sets EN on a disabled group is refused when the written configuration is
not valid. Clearing EN starts a drain of 256 cycles for that group. During the
drain, writes to that group's GRP_CFG and writes that set EN on a group owning
one of its slices are refused. DEC_LATENCY writes are refused while any group
is enabled or draining. With ``E`` the edge that completes the write clearing
EN, the drain rules refuse writes that complete at edges ``E + 1`` to
``E + 256``, and no write from ``E + 257`` on. A write that leaves EN clear on
a disabled group that is not draining only stores the fields.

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
   * - GRP_CFG write and the last drain cycle
     - The write is refused if the drain is still running at the edge that
       ends the access phase
   * - Counter at ``32'hFFFF_FFFF`` and event
     - The counter holds
