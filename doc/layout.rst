Layout
======

The design is laid out unit by unit on ASAP7 at 2222 ps (450 MHz). Each unit
is synthesized as its own top, placed and routed with the stock OpenROAD flow
scripts, and its routed netlist is proved equal to its RTL with the RAM
macros compared at their pins. ``make pnr`` runs all of it and the gate-level
runs of ``doc/gate_level.rst``, and fails if any unit misses any check.

Settings
--------

``pnr/config.mk`` holds the flow settings of every unit and
``syn/kpf_framer.sdc`` the constraints of both blocks, with separate minimum and maximum
delays on every port. The reset false path of the SDC applies only at the
top, where each reset input passes its own synchronizer. A unit laid out
alone gets its ``rst_ni`` from a synchronizer flop, so there it is timed like
any other input. Every unit is timed at the slow (WC) and fast (BC) corners.

A unit passes when:

- every net is routed and the router leaves no DRC violation,
- no setup or hold slack is negative at either corner,
- its routed netlist is proved equal to its RTL.

``pnr/report.py`` reads the flow's reports and prints one line per unit. It
fails on a missing report, a missing section or a line it cannot parse.
``make pnr PNR_UNITS='am_lock csr'`` runs a subset, and ``PNR_GATE=0`` leaves
out the gate-level runs.

Sizes
-----

The full design is about 458,000 cells with 193 RAM macros. A unit under
40,000 cells at full size is laid out at full size. A larger one runs at a
reduced size set by its parameters in ``pnr/units.mk``, with its RTL
otherwise unchanged. The counts are from synthesis of each unit alone. The
kpf_lane_deskew count is from before its lane FIFOs began to work out their
counts for both values of the read strobe, and was not taken again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at full size
     - Size laid out
   * - kpf_am_lock
     - 5,229
     - full, one lane
   * - kpf_lane_deskew
     - 61,859
     - LANES=8, FIFO_DEPTH=128, LAG_MAX=128 (8 macros)
   * - kpf_lane_xbar
     - 63,467
     - LANES=16
   * - kpf_dec_port
     - 13,821
     - full (1 macro)
   * - kpf_deinterleave
     - 8,056
     - full, one slot
   * - kpf_oh_extract
     - 3,072
     - full, one slot
   * - kpf_inst_align
     - about 40,000 with 160 macros
     - SLICES=2, FIFO_DEPTH=128, LAG_MAX=128 (10 macros)
   * - kpf_csr
     - 22,384
     - full
   * - kpf_cfg_sync
     - 1,204
     - full
   * - kpf_reset_sync
     - 8
     - full

kpf_inst_align is near 40,000 cells but holds 160 macros, which would need a
die many times larger than any other unit. It runs with two slots and
128-block FIFOs. At that size a group with more instances than slots is
checked only against the slots that exist, which is enough for layout but
is not the behaviour of the full design.

Notes on the flow
-----------------

- The RAM macros are placed in two columns at the left and right core edges
  with their pins facing inward (``pnr/macros.tcl``). Where the macro placer
  put them inside the die, the router left over a thousand spacing faults at
  their M4 pins.
- Hold is repaired by the flow. kpf_dec_port has thousands of registered
  input ports and needs more hold buffers than the flow's repair inserts, so
  ``pnr/hold.tcl`` repeats the repair after clock tree synthesis without
  that limit. About 27,000 of its 50,000 cells are hold buffers. The minimum
  input delay of 40 ps is taken from the clock edge at the port, while the
  registers see the latency of the clock tree, so every input path is padded
  by about that latency. A chip-level budget for the decoder interface would
  remove most of them.
- Pins go on M4 and M6 (horizontal) and M5 and M7 (vertical), one track
  apart, because kpf_deinterleave (2,404 ports) and kpf_dec_port (8,498)
  have more ports than one layer each way holds around their dies.
- The flow writes the routed netlist without fill and tap cells, so the
  equivalence check needs no handling of them.
- The equivalence check runs in the mode that leaves registers free rather
  than paired one to one. Where the reference of the RTL holds an unknown
  value, it would be taken as don't care and the summary would say so. No
  unit needs that in the last run.

Transmitter
-----------

The transmitter is laid out the same way, unit by unit at 2222 ps, from the
same ``pnr/config.mk``. ``make pnr-tx`` runs its units (``PNR_TX_UNITS`` in
``pnr/units.mk``) and the gate-level runs of ``make gate-tx``, and fails if
any unit misses any check of the receiver's list above. A unit named
``tx_*`` is synthesized from ``rtl/kpf_tx_framer.f``, every other unit from
the receiver's list. Both blocks take their constraints from
``syn/kpf_framer.sdc``. kpf_reset_sync is shared, so it is laid out once for
both blocks under the name ``reset_sync``.

The transmitter has no RAM macros, so its own units are sized by
utilization, and kpf_reset_sync keeps its fixed die. Every unit is far
under 40,000 cells, so every unit runs at full size with its default
parameters. A unit that the top repeats is laid out as one
instance.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances in the top
     - Cells after synthesis
     - Size laid out
   * - kpf_tx_timer
     - 8, one a slice
     - 538
     - full, slice 0
   * - kpf_tx_blk_source (with kpf_tx_fifo and kpf_tx_oh_build)
     - 8, one a slot
     - 4,545
     - full, slot 0
   * - kpf_tx_gearbox
     - 8, one a slot
     - 7,337
     - full
   * - kpf_tx_lane_mux
     - 1
     - 8,552
     - full
   * - kpf_tx_marker
     - 32, one a lane
     - 768
     - full, lane 0
   * - kpf_tx_csr
     - 1
     - 12,004
     - full
   * - kpf_tx_cfg_sync
     - 1
     - 2,125
     - full
   * - kpf_reset_sync
     - 2
     - 8
     - full

Results
~~~~~~~

The figures are from two runs of ``make pnr-tx`` with ``PNR_CORES=2``, on a
machine shared with other jobs. The first ran before the VERSION register
went to 1.0, one unit at a time. The second ran on the RTL of release 1.0,
four units at a time, and gave the same figures for every unit but
kpf_tx_csr. Its row is from a later run of that unit alone
(``build/pnr/tx_csr/equivalence.done``), after its APB phases and read
registers moved into kpf_apb_completer and its interrupt registers into
kpf_csr_irq. The tx_timer and tx_cfg_sync rows are from a later run of
those two units alone
(``make PNR_GATE=0 PNR_TX_UNITS="tx_timer tx_cfg_sync" pnr-tx``), after the
configuration copy began to keep a slice's fields from its last enable, and
the reset_sync row from a run of that unit alone
(``make PNR_GATE=0 PNR_UNITS=reset_sync pnr``) after the synchronizer took
its fourth flop. kpf_tx_blk_source has changed since its row, for the MFAS
of the OH blocks, and was not laid out again. Every unit passed, and so did
both gate-level runs.
Slack is in ps and the times are in seconds. Cells and area
leave out fill, decap and tap cells, so the cell counts include the hold
buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Synthesis, layout, check (s)
   * - tx_timer
     - 658
     - 92.6
     - 545.3
     - 15.8
     - 787.5
     - 12.9
     - 0
     - equivalent
     - 1, 58, 3
   * - tx_blk_source
     - 6,041
     - 767.0
     - 759.2
     - 34.0
     - 803.2
     - 14.2
     - 0
     - equivalent
     - 1, 45, 2
   * - tx_gearbox
     - 9,810
     - 1,327.1
     - 279.1
     - 39.2
     - 570.9
     - 14.0
     - 0
     - equivalent
     - 2, 66, 3
   * - tx_lane_mux
     - 21,588
     - 2,500.6
     - 1,004.3
     - 25.6
     - 1,269.1
     - 11.3
     - 0
     - equivalent
     - 2, 75, 6
   * - tx_marker
     - 975
     - 125.5
     - 731.7
     - 36.6
     - 1,133.2
     - 19.1
     - 0
     - equivalent
     - 1, 50, 1
   * - tx_csr
     - 14,177
     - 2,015.8
     - 146.3
     - 56.8
     - 505.7
     - 15.6
     - 0
     - equivalent
     - 7, 298, 28
   * - tx_cfg_sync
     - 5,120
     - 624.8
     - 1,238.0
     - 21.3
     - 1,374.7
     - 7.6
     - 0
     - equivalent
     - 1, 66, 2
   * - reset_sync
     - 12
     - 1.7
     - 1,309.6
     - 15.0
     - 1,412.3
     - 8.8
     - 0
     - equivalent
     - 1, 50, 1

Every net was routed, the filled layouts of all eight had no DRC violation
either, and no check needed unknown values taken as don't care. The whole
run took 12 minutes 42 seconds, of which the gate-level runs (see the
gate-level notes, section Transmitter) took about 5.

Notes on the transmitter
~~~~~~~~~~~~~~~~~~~~~~~~

- Hold repair sets the cell counts of three units. kpf_tx_lane_mux registers
  its 8 chunk inputs straight into its lane registers and got 7,846 hold
  buffers of its 21,588 cells. kpf_tx_cfg_sync got 1,415 and kpf_tx_gearbox
  1,125. The cause is the 40 ps minimum input delay against the clock tree
  latency, as for kpf_dec_port. In the full transmitter these inputs mostly
  come straight from registers of the neighbouring units, so a budget at
  the unit ports would remove most of them.
- The worst setup path of kpf_tx_csr runs from ``pwdata_i`` to
  ``pslverr_o`` without a register, because the refusal of a write depends
  on its address and data. With 660 ps of input and of output delay it keeps
  146.3 ps at WC. Synthesis of the full transmitter estimates 5.0 ps for the
  same kind of path, the least margin in the block.
- We also ran ``make BUILD=build-pnr PNR_CORES=2 PNR_GATE=0
  PNR_UNITS=oh_extract pnr`` after the change of the rules, to see a
  receiver unit through them (passed, 4,746 cells, setup 546.8 ps and hold
  31.6 ps at WC). The other receiver units were not run again.
- Not run: a layout of the whole transmitter, and simulation of the routed
  unit netlists.

Decoder
-------

The decoder is laid out unit by unit like the framers, from the same
``pnr/config.mk`` and ``syn/kpf_framer.sdc``. ``make pnr-pcd`` runs its units
(``PNR_PCD_UNITS`` in ``pnr/units.mk``) and fails if any unit misses any
check of the list above. A unit named ``pcd_*`` is synthesized from
``rtl/kpf_pc_decoder.f``, and kpf_reset_sync is the shared ``reset_sync``.

Every decoder unit runs at r = 5 (``CODE_R=5``), with N = 32 and arrays of
32 x 32 positions. At r = 7 the array alone is about 628,000 cells, far over
the 40,000 of the framers' rule, and the size of each unit follows from N
with its RTL otherwise unchanged. The decoder has no RAM macros, so every
unit is sized by utilization. The full size is synthesized and timed whole
by ``make synth-pcd`` (see the README's measured results).

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances in the top at r = 5
     - Cells after synthesis
     - Registers
   * - kpf_pcd_csr
     - 1
     - 1,100
     - 232
   * - kpf_pcd_sched
     - 1
     - 878
     - 220
   * - kpf_pcd_siso (with its four stages)
     - 4, one a line
     - 21,625
     - 4,605
   * - kpf_pcd_out
     - 1
     - 6,581
     - 1,850
   * - kpf_pcd_in
     - 1
     - 28,889
     - 8,204
   * - kpf_pcd_array
     - 3
     - 41,250
     - 9,216
   * - kpf_reset_sync
     - 2
     - 8
     - 4

Results
~~~~~~~

The figures are from one run of ``make -j2 PNR_CORES=2 pnr-pcd`` on the RTL
of release 1.0 into an empty build folder, two units at a time on a machine
shared with other jobs. It took 12 minutes 10 seconds with the gate-level
runs of ``make gate-pcd``. Every unit passed, and so did both gate-level
runs. The pcd_csr row is from a later run of that unit alone
(``build/pnr/pcd_csr/equivalence.done``), after its interrupt registers
moved into kpf_csr_irq, and the reset_sync row is the shared unit's run
after the synchronizer took its fourth flop. Slack is in ps and the times are in seconds. Cells
and area leave out fill, decap and tap cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Synthesis, layout, check (s)
   * - pcd_csr
     - 1,379
     - 192.1
     - 429.0
     - 18.6
     - 667.1
     - 10.5
     - 0
     - equivalent
     - 2, 138, 6
   * - pcd_sched
     - 1,034
     - 151.4
     - 672.5
     - 14.1
     - 761.7
     - 10.4
     - 0
     - equivalent
     - 1, 37, 1
   * - pcd_siso
     - 25,184
     - 3,405.0
     - 1,066.9
     - 31.3
     - 1,285.8
     - 4.4
     - 0
     - equivalent
     - 7, 92, 19
   * - pcd_out
     - 7,795
     - 1,103.5
     - 1,100.9
     - 48.6
     - 1,297.0
     - 9.2
     - 0
     - equivalent
     - 1, 51, 4
   * - pcd_in
     - 38,823
     - 5,016.4
     - 830.0
     - 68.1
     - 1,155.7
     - 20.7
     - 0
     - equivalent
     - 5, 141, 10
   * - pcd_array
     - 85,414
     - 9,805.6
     - 245.3
     - 53.4
     - 547.8
     - 13.5
     - 0
     - equivalent
     - 8, 300, 22
   * - reset_sync
     - 12
     - 1.7
     - 1,309.6
     - 15.0
     - 1,412.3
     - 8.8
     - 0
     - equivalent
     - 1, 50, 1

Every net was routed, and no equivalence check needed unknown values taken
as don't care.

Notes on the decoder
~~~~~~~~~~~~~~~~~~~~

- Hold repair sets the size of kpf_pcd_array: 35,125 of its 85,414 cells are
  hold buffers. Its 9,216 registers take ``load_soft_i`` and the SISOs' W
  straight from the ports, and the 40 ps minimum input delay against the
  clock tree latency needs a buffer on nearly every one of them, as in
  kpf_dec_port.
- The least setup margin is kpf_pcd_array's 245.3 ps at WC, on the read
  path from ``rd_cycle_i`` through a select of about 280 loads to
  ``rd_soft_o``. At r = 7 that select drives four times as many lines.
  Synthesis of the full decoder (``make synth-pcd``) keeps +4.8 ps on its
  layout estimate, in a SISO, with every path of the array at +4.8 ps or
  more.
- Not run: a layout of the whole decoder at any size, a layout at r = 7, and
  simulation of the routed unit netlists. The gate-level runs of the
  decoder are described in the gate-level notes.

Demapper
--------

The demapper is laid out unit by unit like the other blocks, from the same
``pnr/config.mk`` and ``syn/kpf_framer.sdc``. ``make pnr-odm`` runs its units
(``PNR_ODM_UNITS`` in ``pnr/units.mk``) and the gate-level runs of
``make gate-odm``, and fails if any unit misses any check of the list above.
A unit named ``odm_*`` is synthesized from ``rtl/kpf_odu_demapper.f``, and
kpf_reset_sync is the shared ``reset_sync``.

The whole demapper is 145,611 cells at full size (``make synth-odm``), far
over 40,000, so it is laid out unit by unit. Every unit fits at full size,
with 8 ports and 64 channels, and runs with its default parameters. The
channel table kpf_odm_gmp is the largest unit at 43,006 cells. That is a
little over 40,000, but it has no RAM macro and routed at full size in about
10 minutes, so we kept all 64 of its entries. The demapper has no RAM
macros, so every unit is sized by utilization. Each unit is one instance in
the top and is laid out whole.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances in the top
     - Cells after synthesis
     - Registers
   * - kpf_odm_frame (with kpf_odm_crc16)
     - 1
     - 18,548
     - 4,936
   * - kpf_odm_map
     - 1
     - 21,396
     - 6,136
   * - kpf_odm_jc
     - 1
     - 30,086
     - 6,237
   * - kpf_odm_gmp (with 64 kpf_odm_gmp_entry)
     - 1
     - 43,006
     - 10,441
   * - kpf_odm_out
     - 1
     - 15,188
     - 5,056
   * - kpf_odm_csr
     - 1
     - 17,109
     - 2,680
   * - kpf_reset_sync
     - 2
     - 8
     - 4

Results
~~~~~~~

The figures are from one run of ``make -j2 PNR_CORES=1 PNR_GATE=0 pnr-odm``
into a build folder with no demapper layout, two units at a time on a
machine shared with other jobs, which took 27 minutes 31 seconds. The
kpf_odm_csr row is from a later run of that unit alone
(``make PNR_ODM_UNITS=odm_csr pnr-odm``) on the RTL of release 1.0, after the
register block began to refuse a commit or enable next to a pending commit
and VERSION took the release value. The odm_jc row is from a later run of
that unit alone (``make PNR_GATE=0 PNR_ODM_UNITS=odm_jc pnr-odm``), after the
slot overhead began to hold its copy of the active map for two edges after
a register reset, and the reset_sync row is the shared unit's run after the
synchronizer took its fourth flop. The other units have since changed only
in simulation checks, which synthesis leaves out. Every
unit passed. Slack is in ps and the times are in seconds. Cells and area leave
out fill, decap and tap cells, so the cell counts include the hold buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Synthesis, layout, check (s)
   * - odm_frame
     - 38,365
     - 4,620.1
     - 752.3
     - 38.9
     - 1,194.9
     - 7.8
     - 0
     - equivalent
     - 23, 551, 41
   * - odm_map
     - 47,325
     - 5,477.6
     - 534.9
     - 45.3
     - 1,019.0
     - 13.5
     - 0
     - equivalent
     - 28, 676, 29
   * - odm_jc
     - 44,840
     - 5,814.1
     - 597.1
     - 37.0
     - 1,088.6
     - 7.0
     - 0
     - equivalent
     - 10, 174, 22
   * - odm_gmp
     - 77,058
     - 10,087.7
     - 224.4
     - 37.1
     - 904.8
     - 5.4
     - 0
     - equivalent
     - 67, 609, 57
   * - odm_out
     - 31,423
     - 3,649.1
     - 832.3
     - 39.6
     - 1,167.8
     - 7.5
     - 0
     - equivalent
     - 15, 199, 16
   * - odm_csr
     - 24,007
     - 3,016.2
     - 38.0
     - 63.1
     - 455.1
     - 18.7
     - 0
     - equivalent
     - 18, 486, 60
   * - reset_sync
     - 12
     - 1.7
     - 1,309.6
     - 15.0
     - 1,412.3
     - 8.8
     - 0
     - equivalent
     - 1, 50, 1

Every net was routed, the filled layouts had no DRC violation either, and
no equivalence check needed unknown values taken as don't care.

Notes on the demapper
~~~~~~~~~~~~~~~~~~~~~

- Hold repair sets the cell counts of five units. kpf_odm_gmp got 24,028
  hold buffers, kpf_odm_map 17,475, kpf_odm_frame 14,169, kpf_odm_out 10,966
  and kpf_odm_jc 8,971, against 928 in kpf_odm_csr. These units take wide
  inputs (blocks, tags and maps) into registers through little logic, and
  the 40 ps minimum input delay against the clock tree latency needs a
  buffer on nearly every such bit, as in kpf_dec_port. In the full demapper these inputs come from
  registers of the neighbouring units.
- The least setup margin is kpf_odm_csr's 38.0 ps at WC, from ``pwdata_i``
  to ``pslverr_o`` without a register, because the refusal of a write
  depends on its data and on the state of every group. The same path keeps
  +36.6 ps on the layout estimate of the full demapper (``make synth-odm``),
  the least margin of the block. The earlier layout of the unit, before
  VERSION changed, kept 79.9 ps on this path, so synthesis and placement
  move it by tens of picoseconds between runs. The next unit is kpf_odm_gmp at 224.4 ps,
  from ``chan_claimed_i`` to the accumulator of an entry.
- kpf_odm_map has two reset inputs, ``rst_dp_ni`` and ``rst_csr_ni``, and no
  ``rst_ni``. The unit synthesis names ``rst_ni`` as the reset, so it warns
  that the port is missing and takes both resets to be asserted at the
  start. The check of the routed netlist passed without don't cares.
- Not run: a layout of the whole demapper, and simulation of the routed unit
  netlists. The gate-level runs of the demapper are described in the
  gate-level notes.
