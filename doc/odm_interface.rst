ODU demapper interface
======================

``kpf_odu_demapper`` takes the blocks of the receiver's block port, finds the
tributary slots of each bonded group as the note "Tributary slot mapping"
defines them, and extracts the channels carried in them. Each channel leaves
as a stream of 257-bit words, and the justification control of every
multiframe leaves on an event port for the clock recovery downstream. It is
usable without the framers. Everything runs on the 450 MHz core clock, and
the APB port is in the same domain.

Ports
-----

The top has two parameters for unit tests, proofs and layout,
``NUM_PORTS`` (P, 8) and ``NUM_CHANNELS`` (C, 64). The shipped size is 8 and
64, and the top-level tests run at it. Port ``j`` of a vector port occupies
bits ``w(j + 1) - 1`` to ``wj`` for a field of ``w`` bits.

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
   * - ``blk_data_i``
     - in
     - 257P
     - block of port ``j``, block bit 0 in bit ``257j``
   * - ``blk_valid_i``
     - in
     - P
     - port ``j`` presents a block
   * - ``blk_sof_i``
     - in
     - P
     - the block is an OH block
   * - ``blk_err_i``
     - in
     - P
     - the block is errored
   * - ``word_valid_o``
     - out
     - P
     - lane ``j`` presents a word
   * - ``word_chan_o``
     - out
     - 6P
     - channel of the word
   * - ``word_data_o``
     - out
     - 257P
     - the client block, unchanged
   * - ``word_err_o``
     - out
     - P
     - the word is errored
   * - ``evt_valid_o``
     - out
     - P
     - lane ``j`` presents a JC event
   * - ``evt_chan_o``
     - out
     - 6P
     - channel of the JC
   * - ``evt_cm_o``
     - out
     - 14P
     - JC.CM as received
   * - ``evt_d_o``
     - out
     - 10P
     - JC.D as received
   * - ``evt_status_o``
     - out
     - 3P
     - bit 0 CRC8_OK, bit 1 CRC5_OK, bit 2 CM_OK (JC.CM at most ``Pm``)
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
when it is high at that edge, and an output is said to be at the edge at
which it is sampled. The input ports match the block port of
``kpf_rx_framer`` and connect to it by name (``blk_data_o`` to
``blk_data_i`` and so on).

Blocks
------

A block on port ``j`` is taken at an edge when ``blk_valid_i[j]`` is high,
port ``j`` belongs to an enabled group, and the data path is out of reset.
Other blocks are ignored. Port ``j`` belongs to group ``g`` when
``BASE <= j < BASE + NPORT`` in GRP_CFG of ``g`` and EN is set. A GRP_CFG
write that ends its access phase at edge ``W`` applies to the blocks taken at
edge ``W + 1`` and later. There is no ready, and valid may drop between any
two blocks.

A good OH block is an OH block (``blk_sof_i`` high) with ``blk_err_i`` low
and a CRC-16 over bits 0 to 240 that matches bits 241 to 256, computed as the
note "Line format" gives it. The demapper checks the CRC-16 itself, because
the receiver passes CRC-bad OH blocks on unmarked. The FAW, GID and MID of an
OH block are not checked. Member ``q`` of a group is port ``BASE + q``.

Groups
------

Each of the P groups is in one of four states.

.. list-table::
   :header-rows: 1

   * - State
     - Value
     - Meaning
   * - DISABLED
     - 0
     - EN is 0, every block of the group's ports is ignored
   * - HUNT
     - 1
     - waiting for the start of a multiframe on every member
   * - ACQ
     - 2
     - in the first multiframe, slot overhead is taken, no word leaves
   * - RUN
     - 3
     - slot overhead is taken and words leave

Setting EN moves the group to HUNT, and clearing EN moves it to DISABLED from
any state, for the blocks taken at edge ``W + 1`` and later.

HUNT ends at an edge at which every member presents a good OH block, all
with one MFAS whose frame number ``t = MFAS mod 16`` is 0. That block starts
the first multiframe and already belongs to ACQ. Its slot overhead is taken,
JC included. The group goes to RUN at the next multiframe start, whose block
belongs to RUN.

In ACQ and RUN the group keeps an expected MFAS. It is set to the MFAS of
the block that ends HUNT, and it rises by one (modulo 256) at every later
OH block of the group, good or not. The expected MFAS alone gives the frame
number ``t``, the start of each multiframe (``t = 0``) and the slot ``(q, t)``
of each OH block, so an OH block that is not good moves nothing.

In ACQ and RUN the blocks taken at each edge are checked. The group goes to
HUNT at the first edge that shows any of these:

- lockstep: the members do not all present a block, or do not all present an
  OH block, where at least one presents a block;
- frame length: an OH block that does not come exactly ``40m`` blocks after
  the last one, or a payload block where the OH block is due;
- MFAS: a good OH block on any member whose MFAS differs from the expected
  MFAS.

The block that shows the fault is not used, and neither are later blocks
until HUNT ends again. A group that leaves ACQ or RUN, for HUNT or
DISABLED, restarts its channels and clears the TSO persistence of its slots.
Leaving ACQ or RUN for HUNT counts a sync loss and sets the group's
SYNC_LOSS interrupt. A disable counts nothing.

A group whose ports stop presenting blocks stays in its state. When the
receiver stops a group and starts it again, it starts with an OH block of a
new MFAS at a whole frame, which the frame length or MFAS check sees, so the
group hunts again.

Calendar
--------

In ACQ and RUN the payload blocks of the group are dealt to slots as the
mapping note gives. The first payload block after a multiframe start is slot
0 of round 1, and each payload block of the group steps the slot. Since the
members are in lockstep, all members present the same slot ``s`` at the same
edge. The payload block of slot 15 ends its round.

Slot overhead
-------------

Slot overhead is taken from the OH block of member ``q`` in frame ``t`` of a
group in ACQ or RUN, as the overhead of slot ``(q, t)``. The owner and JC flag
of a slot come from the active map (see Maps and commits).

TSO persistence
  A good OH block gives the slot's TSO value, TSO.VALID with TSO.CHANNEL (bit
  62 is ignored). When the value equals the slot's candidate in all seven
  bits, the candidate's count rises, up to 3. Otherwise the value becomes the candidate with a
  count of 1. A candidate that reaches a count of 3 becomes the accepted TSO
  of the slot. An OH block that is not good leaves the persistence alone. The
  persistence starts empty, with no accepted TSO.

MSIM
  A slot is in MSIM while it has an accepted TSO that differs from its entry
  in the active map. For MSIM, two unassigned values are equal whatever
  their channel bits. A channel is in MSIM while any slot that it owns in the active map is
  in MSIM. A slot with an accepted TSO of a channel but unassigned in the
  active map is in MSIM, and no channel is squelched for it.

JC
  When slot ``(q, t)`` is its owner's JC slot, the OH block carries the JC of
  that channel for the next multiframe. The JC is good when the OH block is
  good, its CRC-8 is right and JC.CM is at most ``Pm``. Otherwise the JC
  fails: an OH block with ``blk_err_i`` or a bad CRC-16 (no JC taken), a bad
  CRC-8, or JC.CM above ``Pm``. The CRC-5 covers JC.D only and never fails a
  JC. A good JC writes Cm_next of the channel and sets its good-JC flag. A
  failed JC counts in the channel's JC_FAILS counter.

Events
  A good OH block at a JC slot leaves a JC event on the event lane of its
  port, with the owner channel, JC.CM and JC.D as received and the three
  status bits, whether the JC is good or not. Other OH blocks leave no
  event.

Channels
--------

Each of the C channels has an entry in the channel table with a state
(waiting or running), Cm in use, Cm_next, the good-JC flag, a held flag, the
accumulator ``acc``, a failed-JC streak, LOJ and its group.

At a multiframe start of its group (the OH block with ``t = 0`` in ACQ or
RUN, the one that ends HUNT included) an entry does, in this order:

1. A channel that the commit applied at this edge restarts (see Maps and
   commits): waiting, Cm, Cm_next and ``acc`` zero, streak, LOJ, held and
   good-JC flag cleared.
2. Otherwise, with the good-JC flag set, it takes ``Cm = Cm_next``, clears
   held and is running.
3. Otherwise a running channel keeps its Cm and sets held. A waiting channel
   stays waiting.
4. ``acc`` becomes ``Cm mod Pm``, which is ``Cm``, or 0 for ``Cm = Pm``, and
   the good-JC flag is cleared.

The JC of the same OH block (a channel whose JC slot has ``s = 0``) is
applied after these steps. It writes Cm_next and sets the good-JC flag for
the next multiframe.

At the end of each round ``acc`` steps to ``(acc + Cm) mod Pm``, so that
during round ``j`` it holds ``(j * Cm) mod Pm``. Round ``j`` is data for the
channel when ``acc < Cm``.

A failed JC raises the streak (up to 3), and the third failed JC in a row
raises LOJ. A good JC clears the streak and LOJ.

A payload block of slot ``(q, s)`` taken at edge ``e`` leaves as a word of
its owner channel when all of these hold:

- its group is in RUN for this block;
- the slot is assigned in the active map;
- the channel is running;
- the channel is neither in LOJ nor in MSIM, counting the changes caused by
  OH blocks taken at edge ``e - 4`` and earlier;
- the round is data for the channel.

The word has the block's data unchanged, the channel, and ``word_err_o``
set when the block was taken with ``blk_err_i`` or the channel is held.
Every other payload block, and every OH block, leaves no word. A channel in
LOJ or MSIM, waiting, or of a group not in RUN is therefore squelched.

Maps and commits
----------------

The standby map and the active map each have 16 entries per port, entry
``16j + s`` for slot ``s`` of port ``j``, with a channel number and a valid
bit. Software writes the standby map over APB. The active map is the one in
use, and its entries also carry the JC flag, set on the highest-numbered
entry of each channel within its group.

A commit of group ``g`` (a write of 1 to GRP_COMMIT.COMMIT of ``g``, ending
its access phase at edge ``E``) copies the standby entries of the ports of
``g`` into the active map, in two steps.

The walk
  The walk reads the group's entries, one per edge, from the highest to the
  lowest. One walk runs at a time. The walk of ``g`` starts at edge
  ``S = E + 1`` when no other walk runs, and otherwise at the edge after the
  running walk ends, the lowest-numbered waiting group first. It ends at edge
  ``W = S + 16 * NPORT + 1``. Each channel of the group's standby entries
  must be unclaimed or claimed by ``g``. A channel is claimed by a group
  while the group's active map holds it or a commit of that group has passed
  its walk and not yet been applied. A walk that finds a channel claimed by
  another group rejects the commit at edge ``W``: nothing changes, and
  GRP_COMMIT.REJECTED and the group's COMMIT_REJECT interrupt are set. A
  walk that passes claims its channels for ``g`` at edge ``W``.

The copy
  A passed commit is applied at the first edge ``X >= W + 1`` at which ``g``
  takes the OH block of a multiframe start (the one that ends HUNT included),
  or at which ``g`` is in DISABLED or HUNT after the blocks taken at that
  edge. While the data path is in reset every group counts as DISABLED. The
  blocks taken at edge ``X`` and later use the new entries, so no multiframe
  mixes two maps. In ACQ a commit waits for the multiframe start, because
  the ACQ multiframe already takes JCs for the first multiframe of RUN.
  ACTIVE and GRP_COMMIT.PENDING show the change from edge ``X + 2``, and the
  copy releases at that edge the claims of the channels that left ``g``.

At the copy, every channel whose set of slots in ``g`` changes (added,
removed, resized or moved) restarts, as step 1 of a multiframe start gives.
Channels whose slots stay the same run on untouched, and so do all channels
of other groups.

GRP_COMMIT.PENDING is set from edge ``E`` to the end of the commit (edge
``W`` for a rejected one, ``X + 2`` for an applied one). While it is set,
writes to the standby entries of the ports of ``g``, to GRP_CFG of ``g`` and
GRP_COMMIT writes of ``g`` with COMMIT set are refused with ``pslverr_o``, so
the copy is exactly what the walk checked. A write is refused on the state
that follows the edge ending its first access cycle, which a read sees one
edge later. Writes that complete at edges ``E + 1`` to ``X + 2`` (to ``W``
for a rejected commit) are therefore refused, while reads that complete up to
edge ``X + 3`` (``W + 1``) still return PENDING as 1.

Latency
-------

A block taken at edge ``e`` that leaves as a word is at the word lane of its
port at edge ``e + 6``. A JC event of an OH block taken at edge ``e`` is at
the event lane of its port at edge ``e + 7``. Both are fixed and equal on
every lane. The words of one channel in one cycle are in calendar order by
lane, because all members present the same slot in the same cycle.

A change of LOJ or MSIM caused by an OH block taken at edge ``e`` acts on the
payload blocks taken at edge ``e + 4`` and later. Counters, status registers
and interrupt status bits change at edge ``e + 6`` for an event of the block
taken at edge ``e``. For a GRP_CFG write ending at edge ``W`` they change as
for a block taken at edge ``W + 1``.

Resets
------

Each reset input passes its own synchronizer, as in the framers. With ``L0``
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
     - Clears the data path: every group to DISABLED (HUNT again for the
       enabled ones once out of reset), every channel restarted, the TSO
       persistence cleared and every block in flight dropped. Word and event
       lanes are idle while the internal reset is asserted, and until the
       first word of a block taken after release. Registers, maps, claims and
       counters keep their values. GRP_STATUS, CHAN_STATUS and SLOT_STATUS
       read zero while the block flag is set. A pending commit is applied at
       once, since every group counts as DISABLED.
     - A block at the fourth edge at which ``rst_ni`` is sampled high, or
       later.
   * - ``preset_ni``
     - Clears the registers, both maps, the claims, pending commits, the
       counters and the interrupt state while the internal register reset is
       asserted, from edge ``L + 1``, where ``L`` is the edge that sets the
       block flag. The data path sees every EN as 0 from edge ``L``, so
       every group is disabled as by a GRP_CFG write ending at edge ``L``.
       Because the maps are empty from edge ``L + 1``, the blocks taken at
       edge ``L`` and later leave no word and no event, and CHAN_STATUS
       shows every channel restarted from edge ``L + 5``. Events of the
       data path are lost while the internal register reset is asserted,
       and count again from the first edge after it is removed. APB
       transfers wait with ``pready_o`` low while the internal register
       reset is asserted.
     - An APB transfer whose setup phase is sampled at the third edge at which
       ``preset_ni`` is sampled high, or later, completes normally. One set up
       from edge ``L0 + 1`` to the edge before waits with ``pready_o`` low and
       then completes.

Registers
---------

APB transfers take exactly one wait state: ``pready_o`` is low in the first
cycle of the access phase and high in the second. A transfer completes with
``pslverr_o`` high, and changes nothing, when its address is not in the map,
when a write has ``pstrb_i`` other than ``4'hF``, or when a write is refused
by the rules below. Address bits 1 and 0 are ignored. Writes to read-only and
clear-on-read registers are ignored without error. ``prdata_o`` is zero on
writes and on transfers answered with ``pslverr_o``. A write takes effect at
the edge that ends its access phase.

Counters are 32 bits, saturate at ``32'hFFFF_FFFF`` and clear on read. The
value returned is the one at the edge ending the first access cycle. The
counter is cleared at that edge, and an event at that edge counts toward the
next value. Status registers read their value at the same edge. Interrupt
status bits are set by their events and cleared by writing one (W1C) at the
edge ending the access phase. An event at that edge leaves the bit set.
``irq_o`` is high while any status bit and its enable are both set, and
follows them by one cycle.

.. list-table:: Register map (``g`` group 0 to 7, ``e`` map entry 0 to 127, ``c`` channel 0 to 63)
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ID
     - RO
     - ``0x4B4F_444D``
     - block identifier
   * - ``0x004``
     - VERSION
     - RO
     - ``0x0001_0000``
     - major in 31:16, minor in 15:0
   * - ``0x008``
     - SIZE
     - RO
     - P and C
     - 7:0 ports, 15:8 channels
   * - ``0x010``
     - IRQ_STATUS
     - W1C
     - 0
     - 7:0 SYNC_LOSS of group ``g`` in bit ``g``, 15:8 COMMIT_REJECT of
       group ``g`` in bit ``8 + g``, 16 LOJ, 17 MSIM
   * - ``0x014``
     - IRQ_ENABLE
     - RW
     - 0
     - as IRQ_STATUS
   * - ``0x020``
     - WORDS
     - RC
     - 0
     - words delivered
   * - ``0x024``
     - ERR_WORDS
     - RC
     - 0
     - words delivered with ``word_err_o``
   * - ``0x100 + 16g``
     - GRP_CFG
     - RW
     - ``0x0004_0100``
     - 0 EN, 6:4 BASE, 11:8 NPORT, 23:16 M
   * - ``0x104 + 16g``
     - GRP_COMMIT
     - W, RO
     - 0
     - write: 0 COMMIT; read: 0 PENDING, 1 REJECTED
   * - ``0x108 + 16g``
     - GRP_STATUS
     - RO
     - 0
     - 1:0 STATE
   * - ``0x10C + 16g``
     - SYNC_LOSS
     - RC
     - 0
     - sync losses of the group
   * - ``0x200 + 4e``
     - MAP
     - RW
     - 0
     - standby entry: 5:0 CHANNEL, 8 VALID
   * - ``0x400 + 4e``
     - ACTIVE
     - RO
     - 0
     - active entry: 5:0 CHANNEL, 8 VALID, 9 JC
   * - ``0x600 + 4e``
     - SLOT_STATUS
     - RO
     - 0
     - 5:0 TSO channel, 7 TSO valid (of the accepted TSO), 8 ACCEPTED, 9 MSIM
   * - ``0x800 + 4c``
     - CHAN_STATUS
     - RO
     - 0
     - 13:0 CM in use, 16 RUNNING, 17 HELD, 18 LOJ, 19 MSIM, 22:20 GROUP,
       23 CLAIMED
   * - ``0x900 + 4c``
     - JC_FAILS
     - RC
     - 0
     - failed JCs of the channel

Entries, groups and channels beyond the parameters P and C are not in the
map. GROUP in CHAN_STATUS is the group that claims the channel, and reads 0
while CLAIMED is 0. Claims change at edge ``W`` of a passed walk and at edge
``X + 2`` of a copy.

Writes are refused with ``pslverr_o`` in these cases:

- GRP_CFG with NPORT of 0, BASE + NPORT above P, or M below 4;
- GRP_CFG while the group's commit is pending;
- GRP_CFG that sets EN while EN is already set and changes any other field;
- GRP_CFG that sets EN with ports shared with another group that is
  enabled, claims a channel or has a commit pending;
- GRP_CFG that changes BASE or NPORT while the group claims a channel;
- GRP_COMMIT with COMMIT set while the group's commit is pending, or while
  the group's ports are shared with another group that is enabled, claims a
  channel or has a commit pending;
- MAP of an entry of a port of a group whose commit is pending (by the
  group's BASE and NPORT, enabled or not).

A write of GRP_COMMIT with COMMIT clear does nothing. A commit of a group that
is disabled is walked and applied at once. REJECTED clears at edge ``E`` of
the group's next accepted commit.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Edge
     - Counters
     - Interrupt
   * - word delivered
     - the edge at which the word is at its lane
     - WORDS + 1, ERR_WORDS + 1 when errored (up to P a cycle)
     -
   * - sync loss
     - ``e + 6`` for the block taken at ``e`` that sends the group to HUNT
     - SYNC_LOSS of the group + 1
     - SYNC_LOSS of the group
   * - failed JC
     - ``e + 6`` for its OH block taken at ``e``
     - JC_FAILS of the channel + 1
     - LOJ when it raises LOJ
   * - slot enters MSIM
     - ``e + 6`` for the OH block taken at ``e`` that changes the accepted
       TSO, or ``X + 6`` for a copy at edge ``X`` that changes the slot's
       entry
     -
     - MSIM
   * - commit rejected
     - ``W``
     -
     - COMMIT_REJECT of the group

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A JC in the OH block that starts a multiframe (JC slot with ``s = 0``)
     - The multiframe start takes Cm_next and clears the good-JC flag first.
       The JC then writes Cm_next and sets the flag, for the next multiframe.
   * - A commit and a multiframe start at one edge
     - The copy applies at the first multiframe start at or after ``W + 1``.
       A start at an earlier edge runs on the old map.
   * - A commit and the block that ends HUNT
     - The block and its multiframe use the new map when ``X`` is at that
       block or earlier.
   * - A disable under traffic
     - Blocks taken at edge ``W`` and earlier leave their words. Blocks taken
       later are ignored, and the group's channels restart.
   * - A block and a GRP_CFG write at the same edge
     - The block sees the old configuration.
   * - A commit request while another group's walk runs
     - It waits. Waiting walks start lowest group first.
   * - A standby write while the entry's group has a pending commit
     - Refused with ``pslverr_o``.
   * - A fault and a multiframe start in the same block
     - The fault wins. The group goes to HUNT, and nothing of the block is
       used.
   * - A counter read and its event at the same edge
     - The read returns the old value, and the event counts toward the next.
   * - A W1C write and the bit's event at the same edge
     - The bit stays set.
   * - A reset during an APB transfer, or an access in the first cycle after
       a reset
     - As in Resets.
