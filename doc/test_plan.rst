Test plan
=========

``kpf_rx_framer`` is verified at the top level by pyuvm tests in ``dv/tests``,
which drive all 32 lanes, answer the decoder port and read every register
through APB. The three hardest units, marker lock, the deinterleave gearbox
and instance alignment, also have cocotb testbenches of their own in
``dv/unit``. Every stimulus and every expected value comes from the reference
model ``kpf_model``, which is written from the interface and format
specifications. The model has its own pytest tests in ``dv/tests/unit_model``.

Every module runs on the simulator in ``make test`` and under Verilator in
``make coverage``. Line and branch coverage comes from the Verilator run, and
the cover points below are sampled in that run, from the top-level ports and
from the state register of each group.

Features and tests
------------------

A test is named as ``module.Class`` for the top level and as
``unit/module.function`` for a unit testbench.

Use cases
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Use case
     - Tests
   * - 1. Cold bring-up of a bonded 4 x 200G group with random offsets, lane
       swaps across PHYs and skew, lock within four marker periods, 20 frames
       per instance compared
     - test_lane_side.BondedColdBringup, BondedColdBringupM7
   * - 2. Full load in every PHY kind, no block lost or duplicated, latency
       at most 64 cycles at zero skew
     - test_full_load.Full800G, Full400GTwoGroups, Full400GBonded,
       Full200GFourGroups, Full200GBonded, Full100GEightGroups, FullBondedMix,
       test_bringup_100g.BringupM4Aligned, test_latency (all seventeen tests,
       which require the fixed latency of every block)
   * - 3. Ride-through of line errors: marker hits, four misses, uncorrectable
       spans, PRBS with no false lock
     - test_line_errors.MarkerHits, MarkerMisses, UncorrectableSpans,
       PayloadWordGaps, test_prbs.PrbsNoLock,
       am_lock/test_am_lock.marker_bit_errors, marker_error_limits,
       prbs_never_locks
   * - 4. Group 2 from 2 x 100G to 1 x 200G while the other groups run
     - test_reconfig.Reconfig2x100To200
   * - 5. Skew at the limit passes, one more raises the alarm and silences
       the group
     - test_lane_side.LaneLag126, LaneLag128, LaneLag129,
       test_inst_skew.InstanceLag463, InstanceLag512, InstanceLag513,
       PhySkew1100ns, InstanceLag512Phase0, InstanceLag512Phase1,
       InstanceLag512Phase2, InstanceLag513Phase2, and InstanceLag512 and
       InstanceLag513 at late PHY offsets 0, 10, 25, 40 and 59 on each frame
       phase (InstanceLag512Offset0Phase0 to InstanceLag513Offset59Phase2),
       inst_align/test_inst_align.lag_at_limit, lag_over_limit,
       lag_at_limit_each_phase, lag_over_limit_each_phase

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Corner case
     - Tests
   * - Marker across a cycle boundary at every offset
     - test_corners.MarkerPositionsM5, MarkerPositionsM7,
       am_lock/test_am_lock.lock_at_every_offset,
       deinterleave/test_deinterleave.marker_positions
   * - Gearbox wrap at the frame boundary
     - test_corners.GearboxWrapM4, GearboxWrapM6, SmallestM, LargestM
   * - Uncorrectable span over the OH block
     - test_corners.OhUncorrectable, test_line_errors.UncorrectableSpans
   * - One PHY of a group lost and restored
     - test_corners.PhyLost, inst_align/test_inst_align.member_loss
   * - m at both ends of its range
     - test_corners.SmallestM, LargestM, test_bringup_100g.BringupM4,
       BringupM255

Design review cases
~~~~~~~~~~~~~~~~~~~

The failing cases and their fixes are kept in the design review table.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Case
     - Tests
   * - DR-1
     - Every top-level test leaves gaps on marker-only words,
       test_line_errors.PayloadWordGaps
   * - DR-2
     - test_reconfig.Reconfig2x100To200, test_registers.RegSlaveErrors
   * - DR-3
     - test_lane_side.LaneLag126, LaneLag128, LaneLag129,
       test_inst_skew.InstanceLag463, InstanceLag512, InstanceLag513,
       inst_align/test_inst_align.lag_at_limit, lag_over_limit,
       lag_at_limit_each_phase, lag_over_limit_each_phase
   * - DR-4
     - test_inst_skew.PhySkew1100ns
   * - DR-5
     - test_corners.OhUncorrectable, test_line_errors.UncorrectableSpans,
       inst_align/test_inst_align.bonded_groups
   * - DR-6
     - test_resets.DataResetMidTraffic
   * - DR-7
     - test_resets.DataResetMidTraffic, RegisterResetMidTraffic
   * - DR-8
     - The lane equality assertion in every top-level test,
       test_full_load.Full800G, Full100GEightGroups
   * - DR-9
     - test_full_load.FullDecLatency1, FullDecLatency2, FullDecLatency127,
       FullDecLatency128
   * - S1
     - test_review_cases.S1GidChangeInRun,
       inst_align/test_inst_align.ids_change_in_run
   * - S2
     - test_review_cases.S2LaneDark, S2NoSignal
   * - S3
     - test_review_cases.S3ResetWithLaneEvents

Receive behaviour
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Tests
   * - Lane lock, hunt, confirmation and unlock
     - am_lock/test_am_lock (all nine tests), test_line_errors.MarkerMisses,
       test_cov_lock.ThirdMarkerBad
   * - One PHY of each kind, any slice
     - test_lane_side.SinglePhy100G, SinglePhy200G, SinglePhy400G,
       SinglePhy800G, test_bringup_100g.BringupBase5
   * - Eight groups at once
     - test_groups.EightGroups100G, test_full_load.Full100GEightGroups
   * - Lane map check and recovery
     - test_lane_side.MapErrorDuplicate, MapErrorRecovery, MapErrorOutOfRange
   * - Deinterleave of every kind, gaps, teardown
     - deinterleave/test_deinterleave.mixed_kinds, kind_800g,
       groups_of_several_phys, marker_positions, valid_gaps,
       uncorrectable_words, teardown_and_restart, disabled_slots, random_mix
   * - Row pad function, and delay, order and teardown in the gearbox pad line
     - deinterleave/test_deinterleave.row_pads_function, pads_shift_blocks,
       pads_never_reorder, pads_teardown_order
   * - Frame and multiframe alignment with bad FAW, CRC and MFAS
     - test_cov_oh_faults.OhFieldFaults
   * - Instance alignment, member IDs and teardown
     - inst_align/test_inst_align.single_phy_groups, member_ids_in_wait,
       teardown, test_review_cases.S1GidChangeInRun,
       test_cov_group_states.MidGlitches

Registers and resets
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Tests
   * - Reset values and the drain after release
     - test_registers.RegResetValues
   * - Access types, read-only and counter writes
     - test_registers.RegAccessTypes
   * - Every pslverr case
     - test_registers.RegSlaveErrors
   * - One wait state, back to back
     - test_registers.RegWaitStates
   * - W1C and irq_o timing
     - test_registers.RegIrqW1C, RegDecErrCollisions
   * - Clear on read against events
     - test_registers.RegClearOnRead, RegDecErrCollisions
   * - Saturation of every counter kind
     - test_registers.RegCounterSaturation,
       test_cov_counters.DecoderAndBitErrorSaturation, SkewAlarmSaturation
   * - ``rst_ni`` alone in mid-traffic, access right after release
     - test_resets.DataResetMidTraffic, test_review_cases.S3ResetWithLaneEvents
   * - ``preset_ni`` alone in mid-traffic, access right after release
     - test_resets.RegisterResetMidTraffic
   * - Each reset alone with no group enabled, access right after release
     - test_cov_resets.IdleResets
   * - Blocks counted at the edge that sets the data path flag
     - test_resets.DataResetCountEdge
   * - APB reads set up one edge before and at the edge that sets the
       register flag
     - test_cov_resets.RegisterResetTakesHold
   * - Random initial state
     - test_resets.RandomInitialState

Cover points
------------

Under Verilator the covergroups of SystemVerilog report nothing, so the cover
points are sampled in Python with cocotb-coverage. ``kpf_env.cover_points``
samples the top-level ports once per cycle at the falling edge and keeps a
shadow of the enables, drains and DEC_LATENCY from the APB transfers it sees.
The state of group g is taken from the design's own state register,
``u_inst_align.g_grp[g].u_grp.state_q`` under ``kpf_rx_framer``, at every
change of its value and when the group's enable is accepted, and only while
the shadow has the group enabled. A run in which any of the eight registers
cannot be found fails. The sampler only reads, so it can be attached to any
top-level test without a change to the test:

- as a component, ``CoverPointMonitor("cover", env)`` in an environment,
- or by naming ``kpf_env.cover_hook`` ahead of the test module in
  ``COCOTB_TEST_MODULES``, which samples every pyuvm test of that module.

Each run writes ``cover_points.yml`` beside its ``results.xml``.
``dv/coverage/cover_report.py`` adds them up over a regression and fails when
any bin was never hit. A bin that cannot be hit is excluded in
``dv/coverage/cover_exclusions.txt`` with its reason. The lags are set by the
stimulus and cannot be seen at the ports, so their bins are taken from the
results, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Bins
     - Sampled from
   * - kpf.decoder.marker_position
     - marker tag at symbol 0 to 5
     - ``dec_mtag_o`` of a valid word
   * - kpf.blocks.port, kpf.blocks.oh_port
     - ports 0 to 7
     - ``blk_valid_o``, ``blk_sof_o``
   * - kpf.blocks.errored
     - errored payload block, errored OH block
     - ``blk_err_o``
   * - kpf.blocks.groups_at_once
     - 1 to 8 groups presenting blocks in one cycle
     - ``blk_valid_o``
   * - kpf.running.kind
     - 100G, 200G, 400G, 800G
     - first block of each enabled group
   * - kpf.running.nphy
     - NPHY 1, 2, 4, 8
     - first block of each enabled group
   * - kpf.running.m
     - 4, 255, other multiple of 6, other
     - first block of each enabled group
   * - kpf.running.dec_latency
     - DEC_LATENCY 1, 2, 3 to 126, 127, 128
     - first block of each enabled group
   * - kpf.registers.read, kpf.registers.write
     - every register of the map
     - completed transfers
   * - kpf.registers.pslverr
     - 16 refusal rules: unmapped read and write, strobes, the limits of
       MARKER_ERR_MAX, UNLOCK_MISSES and DEC_LATENCY, DEC_LATENCY while
       enabled or draining, GRP_CFG of an enabled or draining group, NPHY,
       BASE, past slice 7, M, overlap with an enabled or draining group
     - transfers with ``pslverr_o``, counted when exactly one rule applies
   * - kpf.registers.limit_accepted
     - MARKER_ERR_MAX 0 and 120, UNLOCK_MISSES 1 and 15, DEC_LATENCY 1 and
       128
     - accepted writes
   * - kpf.groups.state
     - WAIT, ARM, FILL, RUN
     - the state register of each enabled group
   * - kpf.groups.flag
     - all lanes locked, map committed, map error, member error
     - GRP_STATUS reads
   * - kpf.slots.status
     - IF, IM, LOF, LOM
     - SLOT_STATUS reads
   * - kpf.lanes.phase
     - symbol phase 0 to 9 of a locked lane
     - LANE_STATUS reads
   * - kpf.irq.cause
     - the nine interrupt causes
     - IRQ_STATUS0 to IRQ_STATUS2 reads
   * - kpf.irq.output
     - asserted, released
     - ``irq_o``
   * - kpf.counters.nonzero, kpf.counters.saturated
     - every counter register read non-zero, a read of ``32'hFFFF_FFFF``
     - counter reads
   * - kpf.resets.pulse
     - both resets, each reset alone under traffic, each alone while idle
     - ``rst_ni``, ``preset_ni``, traffic meaning a block in the 1000
       cycles before the reset
   * - kpf.resets.early_access
     - setup phase at most 4 edges after the release of each reset
     - ``psel_i``, ``penable_i``
   * - kpf.results.lane_lag
     - 126 (test_lane_side.LaneLag126 or test_bringup_100g.BringupM4LaneLag126),
       128 (LaneLag128), 129 (LaneLag129)
     - passed tests
   * - kpf.results.instance_lag
     - 463, 512, 513 (test_inst_skew.InstanceLag463, 512, 513), 495 cycles
       between PHYs with 126 inside each (PhySkew1100ns)
     - passed tests

Line and branch coverage
------------------------

The target is 90 % of the RTL's lines and 90 % of its branches, over all
modules of ``dv/tests`` and ``dv/unit`` together. ``dv/coverage/check.py``
reads the coverage data of ``make coverage``, takes out the exclusions of
``dv/coverage/exclusions.txt`` and fails below the target, on missing or
unreadable data, on an exclusion without a reason, and on an exclusion that no
longer finds a point that was missed. An exclusion names a file, a line or a
range, and the reason.

Verilator keeps separate branch points for each parameter specialization of
a module, and again for the same module under its unit testbench. A branch
counts as hit only where it was taken. We keep this count, which is stricter
than one count per source branch, while a line counts as hit when any of its
points was.

We exclude only code that cannot run in a correct design or that the tool
cannot count:

- the constant function of the CRC matrix, which runs at elaboration,
- the comparisons that only feed the lane equality assertions,
- the default arm of the read data case, which a mapped read never reaches,
- the arms of ``tick_count`` that end in ``return``, which Verilator never
  counts.
- the alignment alarm of the lane deskew, which ``make formal`` proves
  unreachable from legal lane inputs (``kpf_lane_deskew_align_prove``,
  property ``f_no_misalign``). The assertion ``a_aligned_read`` checks the
  same in every simulation.

Results
-------

We ran ``make coverage`` with seed 1, which runs every module of
``dv/tests`` and ``dv/unit`` under Verilator, and the top-level modules once
more with ``kpf_env.cover_hook`` for the cover points. Every test passed on
both runs. The five ``test_cov_*`` modules were written to close the holes
that the first run left, and they also pass on the simulator. The figures
below are after the exclusions.

.. list-table::
   :header-rows: 1

   * - File
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``kpf_am_lock.sv``
     - 260/261
     - 99.6
     - 624/630
     - 99.0
   * - ``kpf_cfg_sync.sv``
     - 9/9
     - 100.0
     - 2/2
     - 100.0
   * - ``kpf_csr.sv``
     - 176/176
     - 100.0
     - 69/69
     - 100.0
   * - ``kpf_csr_cfg.sv``
     - 55/55
     - 100.0
     - 30/30
     - 100.0
   * - ``kpf_csr_counter.sv``
     - 12/12
     - 100.0
     - 56/56
     - 100.0
   * - ``kpf_dec_port.sv``
     - 119/119
     - 100.0
     - 57/57
     - 100.0
   * - ``kpf_deinterleave.sv``
     - 90/90
     - 100.0
     - 1511/1584
     - 95.4
   * - ``kpf_deinterleave_gearbox.sv``
     - 125/125
     - 100.0
     - 308/308
     - 100.0
   * - ``kpf_inst_align.sv``
     - 94/94
     - 100.0
     - 246/246
     - 100.0
   * - ``kpf_inst_align_fifo.sv``
     - 61/61
     - 100.0
     - 156/156
     - 100.0
   * - ``kpf_inst_align_grp.sv``
     - 69/69
     - 100.0
     - 154/154
     - 100.0
   * - ``kpf_lane_deskew.sv``
     - 205/205
     - 100.0
     - 107/107
     - 100.0
   * - ``kpf_lane_deskew_fifo.sv``
     - 99/99
     - 100.0
     - 28/28
     - 100.0
   * - ``kpf_lane_xbar.sv``
     - 179/179
     - 100.0
     - 90/90
     - 100.0
   * - ``kpf_oh_extract.sv``
     - 199/199
     - 100.0
     - 46/46
     - 100.0
   * - ``kpf_oh_extract_crc.sv``
     - 23/23
     - 100.0
     - 14/14
     - 100.0
   * - ``kpf_onehot_select.sv``
     - 4/4
     - 100.0
     - 20/20
     - 100.0
   * - ``kpf_pkg.sv``
     - 17/19
     - 89.5
     - 2/2
     - 100.0
   * - ``kpf_ram_1r1w.sv``
     - 6/6
     - 100.0
     - 24/24
     - 100.0
   * - ``kpf_reset_sync.sv``
     - 2/2
     - 100.0
     - 0/0
     - -
   * - Total
     - 1804/1807
     - 99.8
     - 3544/3623
     - 97.8

All 175 bins of the cover points were hit. One more bin, the alignment alarm
of ``kpf.irq.cause``, is excluded in ``dv/coverage/cover_exclusions.txt``
because the proof above shows it cannot be hit.

The lines that stay unhit are ``kpf_am_lock.sv`` line 518, lock taken
with no output marker in the same cycle, which no test aims at, and
``kpf_pkg.sv`` lines 83 and 84, the function ``kind_q``, which never runs in
simulation. Branches that stay unhit are listed in the annotated sources
that ``make coverage`` writes to ``build/coverage/annotated``.


Transmitter
-----------

``kpf_tx_framer`` is verified at its top level by the pyuvm tests
``dv/tests/test_tx_*.py``, which run on its own file list. A lock-step
harness (``dv/env/kpf_tx_env``) drives every slot and every lane ready and
compares, in every cycle, every lane word, ``blk_ready_o`` and ``irq_o`` with
the transmitter part of the reference model (``kpf_model.tx_framer``). The
model is written from the interface and format specifications and has its
own pytest tests in ``dv/tests/unit_model/test_tx_framer.py``, among them the
worked examples of the format and a round trip through the receiving helpers
of the model. The loopback testbench ``dv/loopback`` holds both blocks and
checks the receiver's output against the blocks given to the transmitter.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Tests
   * - Every PHY kind, bonded groups of one to eight PHYs, eight groups live,
       ready high: a new word on every lane in every cycle, no underrun
     - test_tx_full_load (all thirteen tests)
   * - Random ready per PHY with single drops and long low runs, and lanes of
       one PHY with different ready (counted, interrupted, words move on
       lane 0), also in cycles Edq and Edq + 1 of a disable
     - test_tx_ready (all thirteen tests)
   * - M = 4, 5, 6, 7, 254 and 255, the marker at all six positions of a word
     - test_tx_markers.MarkersM4To7, MarkersM5Bonded, MarkersM254, MarkersM255
   * - Underrun at a payload block, right after the OH block and over a whole
       frame, framing unmoved
     - test_tx_underrun (all five tests)
   * - Reconfiguration of group 2 from 2 x 100G to 1 x 200G under traffic,
       SLOT_MID and SLOT_DIAG changed under traffic
     - test_tx_reconfig.TxReconfigGroup2, TxSlotOverheadUnderTraffic,
       test_tx_full_load.FullOhRegisterWrites, FullOhBuildEdge
   * - One PHY's ready low for 600 cycles at the start and in mid-traffic
     - test_tx_slip (all five tests)
   * - Each reset alone in mid-traffic, access after each reset, random
       start state
     - test_tx_resets (all six tests, TxResetEdges and
       TxPresetPulseUnderUnderruns at the edges of one-edge pulses;
       RandomInitialState runs again from random two-state values in
       ``build/test/tx_random_start``)
   * - Registers, PSLVERR cases, drain, W1C, clear on read, header values
     - test_tx_registers (all six tests)
   * - Loopback into the receiver: 4 x 200G, a mix filling all 32 lanes, and a
       start with staggered PHY readies
     - loopback/test_loopback.bonded_4x200g, mixed_groups,
       staggered_phy_ready
   * - Latency of every block at most 32 cycles with ready and valid high
     - test_tx_latency (all four tests)

The transmitter's review cases:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Case
     - Tests
   * - TR-1
     - test_tx_slip.SlipLateStart, SlipLateStartFirstPhy, SlipInTraffic,
       SlipInTrafficWholePhy, SlipInTrafficFirstPhy,
       loopback/test_loopback.staggered_phy_ready
   * - TR-2
     - test_tx_markers.MarkersM4To7, MarkersM5Bonded, MarkersM254,
       MarkersM255, and the TR-2 case of the model's own tests
   * - TR-3
     - test_tx_reconfig.TxReconfigGroup2

``make formal`` proves at small sizes, with k-induction at depth 2, that the
transmit gearbox takes its blocks by the rule and is empty at every marker,
that a watched bit of a taken block lands in its place in the output chunk,
that the four timers of one PHY stay equal and flag a ready mismatch of
their PHY in every running cycle, the one after EN falls included, while the
slice fields hold from the last enable, that a lane skid never overflows
and runs empty only before the first word of a start, and that a disabled
slot neither shows ready nor writes its FIFO.

Transmitter cover points
~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` runs every ``test_tx_*`` module under Verilator on a model
of ``kpf_tx_framer`` alone, with ``kpf_tx_env.cover_hook`` named ahead of
the module. ``kpf_tx_env.cover_points`` samples at every falling edge and
keeps the enabled groups from the GRP_CFG writes that complete without
``pslverr_o``. The position of a replacement block in its frame cannot be
seen at the ports, so the underrun bins are taken from the event register of
each slot, ``g_slice[s].u_blk_source.event_q``. A run in which any of the
eight registers cannot be found fails. ``cover_report.py --block tx`` adds
up the transmitter's runs alone and fails on a bin never hit or on a cover
point of the receiver among them. ``dv/coverage/tx_cover_exclusions.txt``
holds no exclusion.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Bins
     - Sampled from
   * - kpf_tx.lanes.marker_position
     - marker starting at symbol 0 to 5 of a word
     - ``lane_data_o``, the SYNC field found across two successive words
       of a lane
   * - kpf_tx.running.kind
     - 100G, 200G, 400G, 800G
     - first non-zero word on lane 0 of each enabled group
   * - kpf_tx.running.nphy
     - NPHY 1 to 8
     - first non-zero word on lane 0 of each enabled group
   * - kpf_tx.running.start
     - on time (first word 41 cycles after the enabling write), late
     - ``lane_data_o``
   * - kpf_tx.slots.underrun
     - payload block right after the OH block, other payload block, every
       payload block of a frame
     - ``event_q`` of each slot
   * - kpf_tx.lanes.ready_low
     - low runs of 1 cycle, 2 to 99 cycles, 100 cycles or more
     - ``lane_ready_i`` of lane 0 of each PHY of an enabled group
   * - kpf_tx.lanes.ready_mismatch
     - a lane with ready other than its lane 0
     - ``lane_ready_i`` of each PHY of a sending group
   * - kpf_tx.groups.slip_alarm
     - alarm read
     - GRP_STATUS and IRQ_STATUS reads
   * - kpf_tx.irq.cause
     - underrun, ready mismatch, slip alarm
     - IRQ_STATUS reads
   * - kpf_tx.resets.pulse
     - ``rst_ni`` alone and ``preset_ni`` alone under traffic
     - ``rst_ni``, ``preset_ni``, traffic meaning a block accepted in the
       1000 cycles before the reset

Transmitter line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target and the way points are counted are those of the receiver. The
transmitter is measured from its own runs only, so the shared files
``kpf_pkg.sv``, ``kpf_reset_sync.sv``, ``kpf_csr_cfg.sv`` and
``kpf_csr_counter.sv`` count in each block with what that block simulates.
For the transmitter ``check.py`` also reads the file list and fails when a
source with procedural code or a conditional has no data.
``kpf_tx_framer.sv`` holds only wiring, so it has no points. The exclusions
are in ``dv/coverage/tx_exclusions.txt``:

- the constant functions of the OH CRC in ``kpf_tx_oh_build.sv``, which run
  at elaboration,
- ``kind_q`` and ``row_pads`` of the shared package, which only the receiver
  calls,
- the default arm of the read data case of ``kpf_tx_csr.sv``, which a mapped
  read never reaches, as in the receiver.

Three modules were written to close holes that the first run left:

- ``test_tx_cov_registers`` reads and writes the upper half of the global
  page (``0x040`` to ``0x07C``), which no other test touched,
- ``test_tx_cov_slip`` raises the slip alarm in the timer of slice 4, the
  home of the second PHY of 2 x 400G, where no other test raised it,
- ``test_tx_cov_counters`` places GRP_MISMATCH_CNT near the top in the
  design and in the model, and checks that it holds at ``32'hFFFF_FFFF``
  and counts again after the read.

Transmitter results
~~~~~~~~~~~~~~~~~~~

We ran ``make coverage coverage-check`` with seed 1 in the ``.ci/run`` of
release 1.0 of the transmitter. It runs every module of ``dv/tests`` and
``dv/unit`` under Verilator, the receiver's top-level modules and the twelve
``test_tx_*`` modules with their cover hooks, and checks each block on its
own. The receiver's figures and cover points are unchanged. For the
transmitter all 33 bins were hit, and the figures below are after the
exclusions. The loopback testbench is not run under Verilator.

.. list-table::
   :header-rows: 1

   * - File
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``kpf_csr_cfg.sv``
     - 55/55
     - 100.0
     - 30/30
     - 100.0
   * - ``kpf_csr_counter.sv``
     - 12/12
     - 100.0
     - 4/4
     - 100.0
   * - ``kpf_pkg.sv``
     - 8/8
     - 100.0
     - 0/0
     - -
   * - ``kpf_reset_sync.sv``
     - 2/2
     - 100.0
     - 0/0
     - -
   * - ``kpf_tx_blk_source.sv``
     - 22/22
     - 100.0
     - 216/216
     - 100.0
   * - ``kpf_tx_cfg_sync.sv``
     - 25/25
     - 100.0
     - 12/12
     - 100.0
   * - ``kpf_tx_csr.sv``
     - 140/140
     - 100.0
     - 51/51
     - 100.0
   * - ``kpf_tx_fifo.sv``
     - 44/44
     - 100.0
     - 29/29
     - 100.0
   * - ``kpf_tx_framer.sv``
     - 9/9
     - 100.0
     - 6/6
     - 100.0
   * - ``kpf_tx_gearbox.sv``
     - 53/53
     - 100.0
     - 17/17
     - 100.0
   * - ``kpf_tx_lane_mux.sv``
     - 13/13
     - 100.0
     - 4/4
     - 100.0
   * - ``kpf_tx_marker.sv``
     - 45/45
     - 100.0
     - 1792/1792
     - 100.0
   * - ``kpf_tx_oh_build.sv``
     - 26/26
     - 100.0
     - 6/6
     - 100.0
   * - ``kpf_tx_pkg.sv``
     - 10/10
     - 100.0
     - 4/4
     - 100.0
   * - ``kpf_tx_timer.sv``
     - 152/152
     - 100.0
     - 1403/1408
     - 99.6
   * - Total
     - 616/616
     - 100.0
     - 3574/3579
     - 99.9

A first run left one line unhit, a cover statement of ``kpf_tx_gearbox.sv``
for a block taken in the word ahead of a marker. That word holds at most 200
payload bits and ends the frame, so no block can start there, and the cover
is now the assertion ``a_no_take_before_marker``. The five branch points that
stay unhit belong to the timer of slice 0 (lines 294 to 297 and
the cover ``c_slip_alarm``). Slice 0 can only be the home of a group's first
PHY, so its slip never moves. They are not excluded, because an exclusion
names a line and would also take out the points of the other seven slices.

The checks ``a_gid_stable`` and ``a_fields_on_enable`` of
``kpf_tx_cfg_sync.sv`` (the latter also in ``kpf_cfg_sync.sv``) keep the
previous GID, fields and enable of each slice in flops of their own, which
synthesis leaves out.
Verilator 5.052 takes ``$past`` of a signal declared in a generate loop from
the first iteration of the loop, which a small example outside the design
shows, so a check written with ``$past`` there fails under Verilator alone.

Product-code decoder
--------------------

``kpf_pc_decoder`` is verified at its top level, at r = 7, by the pyuvm tests
``dv/tests/test_pcd_*.py``, which run on its own file list and share one
compiled top. A lock-step harness (``dv/env/kpf_pcd_env``) drives the input
beats and the APB port and compares, at every edge, every output field and
``irq_o`` with the model, and every APB completion with the register model.
The model (``kpf_model.pcd_code``, ``pcd_predict`` and ``pcd_regs``) is
written from the code and interface specifications. It predicts the exact
load edge of every block, its exact first output beat, every decoded bit,
flag, counter and interrupt. The model has its own pytest tests, among them
the worked example of the code specification and a separate per-pattern
reading of the line decoding. The SISO has a testbench of its own at r = 7
and r = 5 (``dv/unit/pcd_siso_r7`` and ``pcd_siso_r5``) that compares every
output line with the model's line decoder.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Tests
   * - Error-free blocks at full reliability, 100 at full input rate, no
       correction and no flag
     - test_pcd_clean.CleanFullReliability
   * - AWGN where nearly every block is corrected, near the threshold and
       past it
     - test_pcd_awgn.AwgnCorrected, AwgnThreshold, AwgnPast
   * - Full input rate for 200 blocks, random valid gaps, and block 1 ending
       1, 8 and 16 cycles late followed by 200 blocks at full rate, with the
       latency of every block held to 256 edges and the output rate measured
     - test_pcd_rate.FullRate, RandomGaps, BurstLate16,
       test_pcd_burst.BurstLate1, BurstLate8
   * - Soft value corners: every reliability zero, ties in the least
       reliable search and in the metrics, wrong bits at full reliability,
       saturation of R' and W, single and double errors in a line, a
       four-error square, a whole wrong row
     - test_pcd_corners (all eight tests)
   * - Each row of the error table, each followed by recovery at the next
       start of block
     - test_pcd_protocol (all five tests)
   * - ALPHA and BETA written before, at and after load edges and during a
       block's decoding
     - test_pcd_tables.TablesAroundLoads, TablesRandomTiming
   * - Each reset alone in mid-traffic, the first beat and the first APB
       transfer after each reset, and a start from random register state
     - test_pcd_resets (all five tests, RandomInitialState also from random
       two-state values of every unit)
   * - The edges of a one-edge pulse of each reset at the ports: beats,
       the first block taken, counted events and APB reads around them
     - test_pcd_resets.DataResetEdges, RegisterResetEdges
   * - Register access types, reset values, PSLVERR, the wait state, clear
       on read and W1C with an event at the same edge, irq with enables
     - test_pcd_registers.RegisterAccess, CounterEvents, RandomAccesses
   * - SISO lines at full rate and with gaps: random lines, corner lines,
       single and double errors, and 8, 9 and 10 valid candidates (more
       cannot occur, because at most 2 of the 8 patterns of even parity can
       meet the syndrome)
     - pcd_siso_r7 and pcd_siso_r5 (eight tests each)
   * - Every phase of the load window, waits of 1 and 24 edges, and an
       output block held behind the one before
     - test_pcd_cover.ScheduleCorners
   * - Each counter carried past its top, then cleared by its read
     - test_pcd_cov_counters.CovCounterSaturation

Counting to saturation at the ports would take about 1.7 million blocks, so
``test_pcd_cov_counters`` places each counter just below the top instead
(see Decoder line and branch coverage), and the register model's pytest
tests check saturation of every counter.

Decoder proofs
~~~~~~~~~~~~~~

``make formal`` proves the decoder's units at r = 3, and the array also at
r = 5. The schedule proof assumes the input rule of the interface
specification that complete blocks end 64 edges or more apart. The tables
of alpha and beta are free inputs there. Every proof below passed, and
k-induction at depth 2 passed its induction step, so none is bounded. Each
property is also a concurrent assertion in the RTL, checked in every
simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Property
     - Proof (task, engine)
     - Assertion in simulation
   * - Every candidate and every decision is a codeword of the line code
     - kpf_pcd_siso_layer2 on the lemmas of layer0 and layer1, k-induction
     - a_cand_codeword (kpf_pcd_siso_chase), a_decision_codeword
       (kpf_pcd_siso)
   * - A value written by rows is read back by columns unchanged, and the
       reverse, for W and R
     - kpf_pcd_array_prove (r = 3) and kpf_pcd_array_prove_r5, k-induction
     - a_read_shadow (kpf_pcd_array), against a plain copy of every
       position
   * - No complete block is overwritten before its start, and blocks start
       in arrival order with their own data, none lost or repeated
     - kpf_pcd_sched_prove, k-induction
     - a_no_overwrite, a_take_in_order (kpf_pcd_in)
   * - A start waits at most 24 cycles after its block's last beat, at the
       first load edge whose array is free
     - kpf_pcd_sched_prove, k-induction
     - a_start_wait_block (kpf_pcd_in), a_start_wait, a_take_rule
       (kpf_pcd_sched)
   * - The three arrays never share a window, and one block loads at a time
     - kpf_pcd_sched_prove, k-induction
     - a_tag_array, a_tag_cycle, a_one_load (kpf_pcd_sched)
   * - Blocks leave in arrival order, none lost or repeated
     - a chain of three: kpf_pcd_sched_prove (last windows in start order,
       loads 56 edges or more apart), kpf_pcd_siso_tag (the tag leaves 16
       edges later unchanged, abc pdr) and kpf_pcd_out_prove (blocks leave
       in the order of their last windows, abc pdr)
     - a_deliver_started, a_deliver_due, a_in_flight (kpf_pc_decoder), which
       time every first beat against the oldest started block
   * - Alpha and beta are those of the block's start, and the uncorrectable
       flag is on every beat of its block
     - kpf_pcd_sched_prove (f_tag_tables), kpf_pcd_out_prove
       (f_watched_uncorr)
     - a_tag_tables (kpf_pcd_sched), and the lock step's comparison of
       every output beat

Not proved: the path from arrival to output in one proof (the top's wiring
of arrays, write enables and SISO lanes, and the timing of write-back, are
checked in simulation only), any unit at r = 7, the held output case of
max(L + 200, F + K/2) (at r = 3 a block has two beats and never waits), the
input spacing itself (assumed), the register path of the tables and the
count of corrected bits.

Decoder cover points
~~~~~~~~~~~~~~~~~~~~

Most of what the decoder's cover points ask for cannot be seen at its ports,
so we sample them from the models that the lock step runs beside the design.
The lock step calls ``kpf_pcd_env.cover_points`` once the models have taken
each edge. The schedule points are sampled when a block takes its load edge
in ``pcd_predict``. The line points are sampled when a block's first output
beat is compared, from the eight half-iterations of the ``pcd_code``
decoding that predicted it. The lock step compares every output bit and edge
with these models, so a bin hit in a model is a case the design was checked
on. The outcome of a block is read from ``out_uncorr_o`` at ``out_start_o``,
a protocol error is the model's event together with ``in_start_i`` of the
beat, and a reset counts when the model of its synchronizer asserts the
internal reset while the other block flag is clear and a block is in flight.

Naming ``kpf_pcd_env.cover_hook`` ahead of the test module in
``COCOTB_TEST_MODULES`` samples every test of the module with no change to
the tests, on the simulator and under Verilator alike. A decoder run whose
lock step never took an edge fails. Each run writes ``cover_points.yml``
beside its ``results.xml``. ``cover_report.py --block pcd`` with
``dv/coverage/pcd_cover_exclusions.txt`` adds them up and fails on a bin
never hit. A line bin counts blocks: a delivered block adds one hit to every
bin that any of its lines reached in any half-iteration.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Bins
     - Hit by
   * - kpf_pcd.schedule.array
     - array 0, 1 and 2 taking a block
     - every module that decodes blocks
   * - kpf_pcd.schedule.window
     - phase 0 to 7 of a block's last beat after the load edge before it,
       where 0 is a last beat on a load edge
     - test_pcd_cover.ScheduleCorners, and every phase also in each of
       test_pcd_awgn, test_pcd_protocol, test_pcd_rate, test_pcd_resets and
       test_pcd_tables
   * - kpf_pcd.schedule.wait
     - last beat to load edge of 1 edge (the load edge right after the last
       beat), 2 to 23 edges, and 24 edges (the PR-1 bound)
     - test_pcd_cover.ScheduleCorners, and for 24 edges test_pcd_burst,
       test_pcd_rate and test_pcd_registers.RandomAccesses
   * - kpf_pcd.schedule.output_start
     - first output beat 200 edges after the load edge, or later because
       the block is held behind the one before
     - test_pcd_cover.ScheduleCorners, test_pcd_awgn, test_pcd_burst,
       test_pcd_rate, test_pcd_resets, test_pcd_tables
   * - kpf_pcd.lines.valid_candidates
     - 8 to 16 valid Chase candidates in a line
     - 8, 9 and 10 in every module that decodes noisy blocks. 11 to 16 are
       excluded.
   * - kpf_pcd.lines.competitor_positions
     - 0, 4, 8 and 12 positions of a line with a competitor, so that the
       other N less that many take beta
     - 4, 8 and 12 in every module that decodes noisy blocks. 0 is excluded.
   * - kpf_pcd.lines.r_prime_clamp
     - R + E above 31 and below -31
     - test_pcd_corners.Saturation, test_pcd_registers, test_pcd_tables
   * - kpf_pcd.lines.w_clamp
     - F - R' above 15 and below -15 at a position with a competitor
     - every module that decodes blocks
   * - kpf_pcd.output.block
     - correctable and uncorrectable blocks
     - uncorrectable blocks in test_pcd_awgn, test_pcd_corners,
       test_pcd_cover, test_pcd_protocol, test_pcd_registers,
       test_pcd_resets and test_pcd_tables, correctable ones in every
       module but test_pcd_tables
   * - kpf_pcd.input.protocol_error
     - a start while receiving, a beat without a start while idle
     - test_pcd_protocol.StartInBlock and BeatWhileIdle, test_pcd_resets,
       and test_pcd_registers for the second
   * - kpf_pcd.resets.pulse
     - ``rst_ni`` alone and ``preset_ni`` alone with a block in flight
     - test_pcd_resets.DataResetInTraffic and RegisterResetInTraffic

The exclusions rest on the code specification, and we checked them with the
model:

- A line never has more than 10 valid candidates. The 8 patterns with
  P(t) = 1 are valid, and a pattern with P(t) = 0 only when its flips XOR to
  S. Two patterns of the same parity differ at two or all four of the
  distinct positions L0 to L3, and two distinct positions never XOR to 0, so
  only t and t XOR 15 can both meet S.
- Every line has a position with a competitor. Patterns t and t XOR 15 with
  P(t) = 1 are both valid, and their candidates differ at L0 to L3 less at
  most their two corrected positions. The line therefore has two distinct
  valid codewords, and D differs from one of them.

Validity and the competitor of a position depend only on S, P and the set
L0 to L3, because D is one of the valid candidates and a position has a
competitor exactly when two valid candidates differ there. We ran the
model's line decoder over every set of four positions, every syndrome and
both parities at r = 3 and r = 5, and found 8, 9 and 10 valid candidates and
4, 8 and 12 positions with a competitor, never another count. At r = 7 that
sweep is too large, so we checked the pattern tables of the model over every
set of four positions, where at most two patterns of one parity share a
syndrome, and ran 2,000,000 lines through the line decoder, with the same
counts. Every position among L0 to L3 and every corrected position had a
competitor in these sweeps, so the positions that take beta were exactly
those outside them.

``test_pcd_cover.ScheduleCorners`` was written for the schedule points, so
that every phase of the load window, both waits at the ends of the range and
a held block are reached in 11 blocks and about 1,000 cycles. Other modules
hit these bins as well, but none of them aims at them. The test checks its
plan against the model's schedule and fails when the plan misses one of
these corners.

We ran every ``test_pcd_*`` module once on the simulator with seed 1 and
the hook named ahead of it, and all 31 tests passed. Over these runs all 32
bins were hit and the 7 excluded bins were not. ``make coverage`` samples
them under Verilator too (see Decoder results).

Decoder line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target and the way points are counted are those of the receiver.
``make coverage`` measures the decoder from its own runs, which
``make test-verilator-pcd`` starts: every ``test_pcd_*`` module on a
Verilator model of ``kpf_pc_decoder`` at the shipped size (r = 7), with
``kpf_pcd_env.cover_hook`` named ahead of it, and the SISO testbenches
``pcd_siso_r7`` and ``pcd_siso_r5`` on models of their own. The data are
reported in ``build/coverage-pcd`` and kept out of the receiver's report.
``check.py`` reads them with the decoder's file list and
``dv/coverage/pcd_exclusions.txt``. The shared files
``kpf_apb_completer.sv``, ``kpf_csr_counter.sv`` and ``kpf_reset_sync.sv``
count with what the decoder simulates.

The SISO files carry branch points for the top level and for each
testbench, the one at r = 5 being a specialization of its own, so their
branch totals are several times those of the top level alone. A branch
counts as hit only where it was taken, as for the receiver.

The exclusions are:

- ``info_positions`` of ``kpf_pcd_out.sv``, a constant function that only
  sets ``INFO_POS``, so it runs at elaboration,
- ``pcd_is_info`` of ``kpf_pcd_pkg.sv``, which only ``info_positions``
  calls,
- the bank comparison of ``kpf_apb_completer.sv``, which never fails in the
  decoder because its register file has one bank and ties ``bank_i`` to 0,
- the shift loop of ``g_pad`` in ``kpf_pcd_siso_lrp.sv``, which has a body
  only at r = 3 (PAD is 0 at r = 7 and 1 at r = 5), a size no testbench
  builds.

The first run left the saturation arms of ``kpf_csr_counter.sv`` unhit, in
both of its widths. ``test_pcd_cov_counters`` closes them. It places all four
counters just below the top, in the design and in the register model, while
no event is on its way. Three uncorrectable blocks and two beats without a
start then carry every counter past the top. Each counter must read
``32'hFFFF_FFFF``, then 0, and BLOCKS must count the block sent after that.
The lock step compares every read with the model.

Decoder results
~~~~~~~~~~~~~~~

We ran ``make -j3 coverage`` with seed 1 and read the decoder's part of
``make coverage-check``. Then, on the RTL of release 1.0, with the
simulation checks of delivery order and array reads added, we ran the
decoder's runs again alone (``make -j3 LINE_COVERAGE=1 test-verilator-pcd``)
and read their report with the same ``check.py`` and ``cover_report.py``
calls. All 48 tests of the decoder's runs passed under Verilator in both,
and all 32 bins of its cover points were hit. The figures below are from the
second run, after the exclusions, which take out 23 points.
``kpf_pcd_pkg.sv`` has no point left.

.. list-table::
   :header-rows: 1

   * - File
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``kpf_apb_completer.sv``
     - 24/24
     - 100.0
     - 10/10
     - 100.0
   * - ``kpf_csr_counter.sv``
     - 12/12
     - 100.0
     - 28/28
     - 100.0
   * - ``kpf_pc_decoder.sv``
     - 27/27
     - 100.0
     - 16/16
     - 100.0
   * - ``kpf_pcd_array.sv``
     - 80/80
     - 100.0
     - 45/45
     - 100.0
   * - ``kpf_pcd_csr.sv``
     - 51/51
     - 100.0
     - 14/14
     - 100.0
   * - ``kpf_pcd_in.sv``
     - 66/66
     - 100.0
     - 26/26
     - 100.0
   * - ``kpf_pcd_out.sv``
     - 136/136
     - 100.0
     - 69/69
     - 100.0
   * - ``kpf_pcd_sched.sv``
     - 78/78
     - 100.0
     - 28/28
     - 100.0
   * - ``kpf_pcd_siso.sv``
     - 109/109
     - 100.0
     - 393/393
     - 100.0
   * - ``kpf_pcd_siso_chase.sv``
     - 111/111
     - 100.0
     - 408/408
     - 100.0
   * - ``kpf_pcd_siso_decide.sv``
     - 67/67
     - 100.0
     - 249/249
     - 100.0
   * - ``kpf_pcd_siso_lrp.sv``
     - 81/81
     - 100.0
     - 312/312
     - 100.0
   * - ``kpf_pcd_siso_soft.sv``
     - 79/79
     - 100.0
     - 279/279
     - 100.0
   * - ``kpf_reset_sync.sv``
     - 2/2
     - 100.0
     - 0/0
     - -
   * - Total
     - 923/923
     - 100.0
     - 1877/1877
     - 100.0

The decoder's runs take about 37 minutes of one core under Verilator, and
each of its three models builds in about 2 minutes. ``test_pcd_rate`` and
``test_pcd_burst`` take about 11 and 10 minutes, so
``make test-verilator-pcd`` names them first and ``make coverage`` starts
the decoder's runs ahead of the framers'.

ODU demapper
------------

``kpf_odu_demapper`` is verified at its top level, at the shipped size of 8
ports and 64 channels, by the pyuvm tests ``dv/tests/test_odm_*.py``, which
run on its own file list and share one compiled top. The lock-step harness
``dv/env/kpf_odm_env`` drives the eight block ports as one packed value a
cycle and the APB port, and compares at every edge every word lane, every
event lane and ``irq_o`` with the model, and every APB completion with the
register model. The model (``kpf_model.odm_predict`` and ``odm_regs``) is
written from the interface specification and predicts from the blocks it is
given. The stimulus comes from a separate mapper (``kpf_model.odm_mapping``),
which builds the member blocks of each server group with their OH blocks,
slot overhead and GMP-mapped client blocks, so every test also checks end to
end that each channel's words are the client blocks the mapper placed, in
order. The models have their own pytest tests, among them the worked example
and CRC values of the mapping note.

The channel table has a testbench of its own, ``dv/unit/odm_gmp``, at 2
ports and 8 channels, whose expected values come from a Python reading of
the entry rules in the bench. ``dv/rx_odm`` holds the receiver and the
demapper connected by name at the block port: lanes built by the receiver's
model carry GMP-mapped channels with their client overhead, and every
demapper output is compared with the model fed from the receiver's block
port as sampled, and every word with the mapper's client blocks.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Tests
   * - Bring-up of a 4-member group with channels of 1, 3, 8, 16 and 36
       slots (one over all members), from every start frame number t, with
       the first RUN multiframe measured against 32 frames
     - test_odm_bringup.BringUpEveryStartFrame
   * - Every port valid in every cycle, 64 channels over all 128 slots in
       five groups, Cm = 0 and Cm = Pm among them, latency of every word;
       valid gaps; a single-port group at m = 255
     - test_odm_full_load.FullLoadEveryCycle, FullLoadValidGaps, LongFrames
   * - CRC-8 and CRC-5 failures, JC.CM above Pm, errored and CRC-bad OH
       blocks at t = 0 and t = 15, held multiframes, LOJ raised and cleared,
       a channel on slot (0, 0) whose Cm changes every multiframe
     - test_odm_jc.JustificationFaults
   * - Commits that add, remove and resize channels under traffic, a
       rejected second commit of one channel, refused writes during a
       pending commit, a channel moved between groups of different m;
       commits that meet a multiframe start or wait through ACQ
     - test_odm_reconfig.CommitsUnderTraffic, CommitCollisions
   * - TSO mismatch raising MSIM and squelching only its channel, and
       clearing
     - test_odm_msim.TributaryMismatch
   * - Lockstep, frame length and MFAS faults in ACQ and RUN, ports stopped
       and started again with whole frames
     - test_odm_sync.SyncFaults
   * - Each reset alone in mid-traffic, an access in the first cycle after
       each, and a start from random register state
     - test_odm_resets (DataResetInTraffic, RegisterResetInTraffic and
       RandomInitialState, the last also from random two-state values of
       every unit)
   * - The edges of one-edge pulses of each reset at the ports
     - test_odm_resets.ResetEdges
   * - No MSIM from a register reset of one, two, three or five cycles after
       the blocks stop in mid-frame with every slot's TSO accepted
     - test_odm_resets.NoMsimAfterOneCyclePreset, NoMsimAfterTwoCyclePreset,
       NoMsimAfterThreeCyclePreset, NoMsimAfterFiveCyclePreset
   * - Every address, access type and reset value, strobes, the refusal
       rules, a rejected commit and its interrupt
     - test_odm_registers.RegisterMap, ConfigRules
   * - W1C writes of a group's SYNC_LOSS and of COMMIT_REJECT completing one
       edge before, at and one edge after the event that sets the bit;
       refused writes completing at each edge from W to X + 4 of an applied
       commit and from W to W + 2 of a rejected one
     - test_odm_edges.W1cSyncLoss, W1cCommitReject, CommitEndRefusals
   * - Group sizes 5 to 8, disables from HUNT and ACQ, a fourth failed JC in
       a row, counters carried past their top
     - test_odm_cover.GroupCorners
   * - Data rounds at Cm = 0, 1, Pm - 1 and Pm, a JC at the multiframe start,
       held multiframes, LOJ timing, restarts on a commit and on a leave,
       MSIM squelch and random traffic at the channel table's ports
     - odm_gmp (all twelve tests)
   * - The receiver's block port driving the demapper, with client overhead
       from the model and with zero client overhead (LOJ and MSIM, no word),
       and both demapper resets under live receiver traffic
     - rx_odm/test_rx_odm (all three tests)

The W1C write of an interrupt status bit at the edge of its event is
specified but has no directed test for the demapper. The shared interrupt
module carries an assertion of that rule, which every simulation checks.

Demapper proofs
~~~~~~~~~~~~~~~

``make formal`` proves the demapper's channel table, output lanes and maps at
small sizes, with k-induction at the depth given. The frame and the JC checks
are left out, so their tags, group events, JC results and MSIM flags are free
inputs under the rules of the interface specification: round ends 16 edges or
more apart and Pm of them a multiframe, no JC result at a multiframe start of
its channel's group, a good JC at most Pm, a constant Pm per group, and a
claim that moves to another group only through unclaimed. Each property is
also a concurrent assertion in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Property
     - Proof (task, engine)
     - Assertion in simulation
   * - During round j, count * Pm + acc = j * Cm with count the data rounds
       so far, a round is data exactly when acc < Cm, and a multiframe
       carries exactly Cm data rounds
     - kpf_odm_acc_prove (Pm 1 to 15), kpf_odm_acc_wide (Pm up to 10199,
       without the count of a whole multiframe), k = 3
     - a_round_balance, a_data_rounds_are_cm (kpf_odm_gmp_entry)
   * - No word leaves outside RUN, for an unassigned slot, or for a waiting
       channel or one in LOJ or MSIM
     - kpf_odm_squelch_prove, P = 4, C = 8, k = 2
     - a_word_not_squelched (kpf_odm_gmp)
   * - A block at the channel table leaves at edge e + 6 exactly when the
       word rule holds, unchanged, none lost or repeated
     - kpf_odm_words_prove, P = 4, C = 8, k = 2
     - a_word_in_order, a_word_unchanged (kpf_odm_out)
   * - Lookups within one multiframe of a group read one map version, and
       an enabled or claiming group claims every channel of its active
       entries and of its passed commit
     - kpf_odm_map_prove, P = 3, C = 4, through the register file, k = 3,
       under APART
     - a_copy_own_ports, a_maps_claimed (kpf_odm_map)
   * - The same with every APB sequence the register block takes, and
       the ports of busy groups kept apart by its own refusals
     - kpf_odm_map_spec, P = 2, C = 4, smtbmc with bitwuzla, bounded at depth 30
     - f_apart and f_flight in the harness

The first run of kpf_odm_map_spec failed at step 27. A disabled group's
commit was copied at once, and no rule refused an enable on its ports during
the walk. In the counterexample group 0 (disabled, BASE 0) committed channel
1 on port 0, group 1 was enabled on port 0 during the walk, and the copy put
channel 1, claimed by group 0, into the active map of group 1. The register
block now refuses an enable or a commit on the ports of another group that
is enabled, claims a channel or has a commit pending, and
test_odm_registers.PendingPorts checks the case in simulation. The bounded
check then passed at depth 30 in about 7 minutes, and a walk with its copy
fits in it. kpf_odm_map_prove still assumes APART, which is that rule's
outcome (two groups that are enabled, claim a channel or have a commit
pending never share a port, and a commit ready to copy spares the ports in
flight for another group). Without it the induction at depth 3 fails on the
second part, which holds only because a walk lasts 17 edges or more.

Not proved: the frame and the JC checks, the count of a whole multiframe for
Pm above 15, the path from block ports to word lanes in one proof, the event
lanes, a register reset in mid-run, and the shipped size.

Demapper cover points
~~~~~~~~~~~~~~~~~~~~~

We sample the demapper's cover points from the model that the lock step
runs beside the design, and from its ports. The lock step calls
``kpf_odm_env.cover_points`` once the model has taken each edge, and the
sampler compares the model's state with its state after the edge before.
The lock step compares every word, event, APB completion and ``irq_o`` with
the model at every edge, so a bin hit in the model is a case the design was
checked on.

- A group state and its transition are sampled when ``odm_predict`` changes
  the state. A move to DISABLED counts only when EN is clear, so a reset is
  never counted as a disable. A group enabled just ahead of a multiframe
  start enters and leaves HUNT at one edge, and both moves are sampled.
- Size and m of a group are sampled when it enters RUN.
- LOJ, MSIM and held are sampled when the model's channel entry changes
  them.
- The JC points are read from the event lanes, with Pm and the frame number
  of the lane's group taken from the model.
- A commit is rejected at the end of its walk. It is applied at a
  multiframe start when the model copies it and the group is in ACQ or RUN
  after that edge, and at once otherwise.
- A refused write is an APB completion of the register model with
  ``pslverr_o`` and full strobes, to MAP, or to GRP_CFG or GRP_COMMIT (with
  COMMIT set) of a group whose commit is pending. A MAP write with full
  strobes has no other reason to be refused.
- An OH block at t = 0 that is not good is read from the block ports as
  driven, for a group that takes it in ACQ or RUN.
- A reset counts when the model of its synchronizer asserts the internal
  reset while the other block flag is clear and a group is in ACQ or RUN.

Naming ``kpf_odm_env.cover_hook`` ahead of the test module samples every
test of the module, on the simulator and under Verilator alike. A demapper
run whose lock step never took an edge fails. ``cover_report.py --block
odm`` with ``dv/coverage/odm_cover_exclusions.txt`` adds up the runs and
fails on a bin never hit. No bin is excluded.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Bins
     - Hit by
   * - kpf_odm.group.state
     - DISABLED, HUNT, ACQ and RUN entered
     - every module with traffic, DISABLED in test_odm_bringup,
       test_odm_cover and test_odm_registers
   * - kpf_odm.group.transition
     - DISABLED to HUNT, HUNT to ACQ, ACQ to RUN, ACQ to HUNT, RUN to HUNT,
       and a disable from HUNT, ACQ and RUN
     - ACQ to DISABLED in test_odm_cover, ACQ to HUNT and RUN to HUNT in
       test_odm_cover and test_odm_sync, HUNT to DISABLED in test_odm_cover
       and test_odm_registers, RUN to DISABLED in test_odm_bringup and
       test_odm_cover, the others in every module with traffic
   * - kpf_odm.group.members_running
     - 1 to 8 members
     - 5 to 8 in test_odm_cover, 1 to 3 in test_odm_full_load, 4 in
       test_odm_bringup
   * - kpf_odm.group.running_m
     - m = 4, 5 to 254 and 255
     - 255 in test_odm_full_load.LongFrames, 5 to 254 in test_odm_full_load
       and test_odm_reconfig
   * - kpf_odm.jc.status
     - good, CRC-8 failed, CRC-5 failed, JC.CM above Pm
     - test_odm_jc, and CRC-8 failed also in test_odm_cover
   * - kpf_odm.jc.cm
     - JC.CM of 0, between 0 and Pm, and Pm, with CM_OK
     - 0 in test_odm_full_load
   * - kpf_odm.jc.slot_frame
     - t = 0 to 15 of the OH block of a JC event
     - every t in test_odm_full_load, t = 0 also in test_odm_cover,
       test_odm_jc and test_odm_sync
   * - kpf_odm.overhead.bad_start
     - an errored and a CRC-16 bad OH block at t = 0 in ACQ or RUN
     - test_odm_jc
   * - kpf_odm.channel.flag
     - LOJ raised, LOJ cleared, MSIM entered, MSIM left, a held multiframe
     - test_odm_jc and test_odm_cover for LOJ and held, test_odm_msim for
       MSIM
   * - kpf_odm.commit.outcome
     - applied at a multiframe start, applied at once, rejected
     - test_odm_reconfig for the first, test_odm_reconfig and
       test_odm_registers for rejected, every module for at once
   * - kpf_odm.commit.refused_write
     - MAP, GRP_CFG and GRP_COMMIT refused while the commit is pending
     - test_odm_reconfig.CommitsUnderTraffic, test_odm_registers.ConfigRules
   * - kpf_odm.output.word_lanes
     - 1 to 8 lanes with a word in one cycle
     - 5 to 8 in test_odm_full_load and test_odm_sync
   * - kpf_odm.output.word_err
     - words with ``word_err_o`` 0 and 1
     - 1 in test_odm_jc and test_odm_cover
   * - kpf_odm.resets.pulse
     - ``rst_ni`` alone and ``preset_ni`` alone with a group in ACQ or RUN
     - test_odm_resets.DataResetInTraffic and RegisterResetInTraffic

``test_odm_cover.GroupCorners`` was written for the sizes 5 to 8, the
disables from HUNT and ACQ and the holes of the first coverage run (see
Demapper line and branch coverage). Group 0 runs with 5, 6 and 7 members
beside a group on port 7, and then with all 8 ports, every group at m = 4
from MFAS 0, in about 11,000 cycles. Before each disable and after the
fourth failed JC the test checks that the model is in the state it planned
for.

Demapper line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target and the way points are counted are those of the receiver.
``make coverage`` measures the demapper from its own runs, which
``make test-verilator-odm`` starts: every ``test_odm_*`` module on a
Verilator model of ``kpf_odu_demapper`` at the shipped size (P = 8,
C = 64), with ``kpf_odm_env.cover_hook`` named ahead of it, and the GMP
testbench ``odm_gmp`` on a model of its own. The data are reported in
``build/coverage-odm`` and kept out of the receiver's report. ``check.py``
reads them with the demapper's file list and
``dv/coverage/odm_exclusions.txt``. The shared files
``kpf_apb_completer.sv``, ``kpf_csr_counter.sv``, ``kpf_csr_irq.sv`` and
``kpf_reset_sync.sv`` count with what the demapper simulates.

The exclusions are:

- ``crc_matrix`` of ``kpf_odm_crc16.sv``, a constant function that only
  sets ``CRC_MATRIX``, so it runs at elaboration.
- The check of ``kpf_odm_csr.sv`` for two enabled groups on one port. A
  GRP_CFG write that sets EN on the ports of another enabled group is
  refused, an enabled group cannot change BASE or NPORT, and a register
  reset clears every EN.
- The check of ``kpf_odm_map.sv`` for an active entry of an enabled group's
  port that holds a channel claimed by another group. A walk rejects a
  channel that another group claims, a claim is taken at W before the copy
  and released at X + 2 after it, and no group can be enabled or commit on
  the ports of a group that claims a channel. Every valid active entry on
  the ports of an enabled group therefore holds a channel of that group.

The first run left three more holes. ``test_odm_cover`` closes them:

- The saturation arm of ``kpf_csr_counter.sv``, in both of its widths.
  WORDS, ERR_WORDS, JC_FAILS of channel 40 and SYNC_LOSS of group 7 are
  placed just below the top, in the design and in the register model,
  while every group is in ACQ and no event is on its way. The words of two
  multiframes, the words of a held multiframe, three failed JCs and two
  sync losses then carry them past the top. Each must read
  ``32'hFFFF_FFFF`` and then count again from 0.
- The arm of ``kpf_odm_gmp_entry.sv`` where a failed JC finds the streak
  already at 3. Channel 40 fails its JC at t = 0 in each of the first four
  multiframes.

Demapper results
~~~~~~~~~~~~~~~~

In the last ``.ci/run`` every demapper module passed on the simulator and
under Verilator. Its coverage data, read by ``check.py`` with the demapper's
file list and exclusions, give 1098 of 1103 lines (99.5 %) and 884 of 887
branches (99.7 %) after the exclusions, which take out 36 points. The
misses are in ``kpf_odm_map.sv`` and ``kpf_odm_csr.sv``. All 71 bins of the
cover points were hit. ``test_odm_full_load.LongFrames`` is the longest run,
about 6 minutes under Verilator for its 167,000 cycles at m = 255.
