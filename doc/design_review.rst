Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second reading of the plan and
the requirements added three more cases (S1 to S3). The timing redesign of
the instance alignment, which decodes the group shape into registers and
flushes the slot FIFOs one cycle after an abort, got the same review and
added R1. The transmitter's plan was read the same way by a reviewer who got
the requirements, the format specification and that plan, which added TR-1
to TR-3. The product-code decoder's plan was read the same way by a reviewer
who got the requirements and that plan, which added PR-1 to PR-4, and its
first simulations added PR-5. The ODU demapper's plan was read by a reviewer
who got the requirements, that plan, the line format and the receiver's
block port, which added OR-1 to OR-5. The table keeps each
finding, its fix and the test or run that covers it. Every covering test
named here runs in ``make test``, and the register count of PR-4 comes from
``make synth-pcd``.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - A decoder that leaves out marker-only words made a clean 1 x 100G
       line look errored, and the group never left WAIT.
     - high
     - A gap on a marker-only word is normal. A gap on a word with payload
       symbols is a counted decoder error and the word is uncorrectable.
       The data path steps on its own delayed valid.
     - Every top-level test leaves gaps on marker-only words.
       test_line_errors.PayloadWordGaps drops payload words and checks the
       errored blocks and GRP_DEC_ERR_CNT.
   * - DR-2
     - Disable, reconfigure and enable within a few cycles mixed words of
       the old configuration into the new one. A DEC_LATENCY write right
       after a disable replayed delivered words.
     - high
     - Enables are levels and units drop the words of disabled lanes and
       slots. A drain of 256 cycles after EN falls refuses configuration
       writes to the group, EN on overlapping groups and DEC_LATENCY writes.
     - test_reconfig.Reconfig2x100To200, with back-to-back refused writes
       and a refused DEC_LATENCY write.
   * - DR-3
     - Skew exactly at the FIFO depth overflowed a 128-entry RAM at a lag
       of 127, because of the write-to-read turnaround.
     - high
     - Skew is the counted lag. A flop skid sits beside each RAM, two
       entries deep in the lane FIFOs and three in the instance FIFOs. The
       third entry is needed because at m = 4 the block cadence repeats only
       every third frame, and a lag of 512 can then need 514 entries in RUN.
       Lags of 128 lane words and 512 blocks pass, one more alarms. The RAM
       wrapper asserts no same-address read and write.
     - test_lane_side.LaneLag126, LaneLag128 and LaneLag129,
       test_inst_skew.InstanceLag463, InstanceLag512 and InstanceLag513, and
       the instance alignment unit tests lag_at_limit, lag_over_limit,
       lag_at_limit_each_phase and lag_over_limit_each_phase. The RAM
       assertion runs in every test.
   * - DR-4
     - Lane skew inside a PHY added to the skew between PHYs pushed a
       bonded group to 580 blocks against 512.
     - medium
     - The skew between PHYs is measured between their deskewed streams, so
       1.1 us is at most 463 blocks.
     - test_inst_skew.PhySkew1100ns.
   * - DR-5
     - An uncorrectable OH block at the target MFAS kept a member from
       starting, and the group overflowed and flushed.
     - medium
     - In IM, every OH block carries the flywheel MFAS and the last CRC-good
       MID and GID. Errored OH blocks are skipped by both state machines.
     - test_corners.OhUncorrectable, test_line_errors.UncorrectableSpans,
       and the instance alignment unit test bonded_groups.
   * - DR-6
     - After a reset or a DEC_LATENCY change, the decoder delay line replayed
       stale tags and restarted the deinterleave in mid-frame.
     - high
     - A fill counter forces the delayed valid and tags to zero for
       DEC_LATENCY + 2 cycles after either reset and every DEC_LATENCY write.
     - test_resets.DataResetMidTraffic, with DEC_LATENCY = 100.
   * - DR-7
     - An asynchronously asserted register reset changed configuration flops
       in mid-cycle, so lanes of one group saw enables fall in different
       cycles.
     - high
     - Each reset passes kpf_reset_sync, which asserts and releases on a
       clock edge.
     - test_resets.DataResetMidTraffic and RegisterResetMidTraffic, each
       reset alone at a random phase in mid-traffic.
   * - DR-8
     - 32 lanes of valid and tag plus PHY state did not fit one 128 x 64
       macro of decoder delay line.
     - medium
     - One entry per PHY slot, with an assertion that all lanes of a PHY
       carry equal valid and tag.
     - The assertion runs in every top-level test. test_full_load.Full800G
       and Full100GEightGroups.
   * - DR-9
     - A 128-entry circular RAM gives delays of 2 to 128, so DEC_LATENCY 1
       and 128 misaligned the tags.
     - medium
     - Short settings run through flops and long ones through the RAM.
     - test_full_load.FullDecLatency1, 2, 127 and 128.
   * - S1
     - A group in RUN whose far end changed to another group ID kept
       delivering the new group's blocks with no alarm.
     - high
     - Every OH block carries the last CRC-good GID. In ARM, FILL and RUN a
       GID other than the group's flushes the group and raises the member
       error.
     - test_review_cases.S1GidChangeInRun and the instance alignment unit
       test ids_change_in_run.
   * - S2
     - A PHY lost for good delivers no OH blocks, so LOF and LOM, stepped by
       OH blocks, were never declared.
     - high
     - A free-running frame timer per slot ticks once per nominal frame and
       times LOF and LOM.
     - test_review_cases.S2LaneDark and S2NoSignal.
   * - S3
     - A reset asserting in one domain, after its reset tree, could change
       event flops in mid-cycle while the other domain's counters sampled
       them.
     - high
     - Each synchronizer sets a block flag one edge before its internal reset
       asserts and holds it until one edge after release, and takes both
       from the flops after the one that samples the input, so the flag is
       never undecided. The register side ignores data path events and
       status while the data path flag is set, and the data path holds its
       copy of the configuration while the register flag is set.
     - test_review_cases.S3ResetWithLaneEvents, and at the edges of one-edge
       reset pulses test_resets.DataResetCountEdge and
       test_cov_resets.RegisterResetTakesHold.
   * - R1
     - A bonded 2 x 100G group at m = 4 with the second PHY 555 cycles late
       has an instance lag of 512 at a target frame that is 2 mod 3. Three
       cycles into RUN the leading slot FIFO held 513 blocks, its full
       capacity, and a push with nothing to pop was taken as an overflow, so
       the group was silenced at a lag that must pass. The fault predates the
       redesign.
     - medium
     - A third skid entry gives each slot FIFO 514 entries, and the counted
       lag still alarms at 513. The count then still reached 513 at this
       phase, because marker lock and the lane deskew cut their words across
       two input words, so a block left 23 to 25 cycles after its time by
       where its last bit lay in the lane word, and the two PHYs, deskewed at
       markers of different frame phases, reached the slot FIFOs a cycle
       apart. Each block now waits in a short line of the gearbox for the pad
       of the row and symbol bit of its last bit, given per PHY by the deskew,
       so every block leaves exactly 25 cycles after its time when the lanes
       of a PHY share one bit offset.
     - instance alignment unit tests lag_at_limit_each_phase and
       lag_over_limit_each_phase, test_inst_skew.InstanceLag512Phase0,
       Phase1, Phase2 and InstanceLag513Phase2, and test_latency.
   * - TR-1
     - Transmitter, 2 x 200G at M = 4, the lane 0 ready of the second PHY
       rising 600 cycles after the start. Frame n of that PHY left 600
       cycles after the first PHY's for good, past the receiver's 1.1 us
       between PHYs, while both PHYs were reported as running.
     - high
     - A group starts in the first cycle after its start delay in which the
       lane 0 ready of every PHY is high. Each slice counts its PHY's
       advances against the group's first PHY, and past 256 the group raises
       a held slip alarm, counts it and interrupts.
     - test_tx_slip.SlipLateStart, SlipLateStartFirstPhy, SlipInTraffic,
       SlipInTrafficWholePhy, SlipInTrafficFirstPhy, and
       loopback/test_loopback.staggered_phy_ready.
   * - TR-2
     - Transmitter at M = 5 (P = 1297). Word 217 holds marker symbols 5 to
       10, but a timer that only says "six marker symbols, leading or
       trailing" gave it symbols 0 to 5 or 6 to 11.
     - medium
     - The timer gives the index of the first marker symbol of each word,
       and the marker unit takes its symbols from that index.
     - test_tx_markers.MarkersM4To7, MarkersM5Bonded, MarkersM254 and
       MarkersM255, which compare every lane word with the model.
   * - TR-3
     - Transmitter, group 2 disabled under traffic with valid held high. A
       block was accepted in the cycle after EN fell, then either lost in
       the flush or sent as the first block of the next configuration.
     - medium
     - Ready is ANDed with the slot's enable in the registers, so it falls
       in the cycle after the disabling write. A flush wins over a write,
       and a write to a disabled slot's FIFO is asserted never to happen
       (and proved in make formal).
     - test_tx_reconfig.TxReconfigGroup2.
   * - PR-1
     - Decoder, block 1 ending one cycle late. With a rule that also kept
       starts 64 cycles apart, each start waited 16 cycles longer than the
       one before, the latency passed 256 cycles at block 4, and block 7
       found both input buffers full and was lost.
     - high
     - The oldest complete block starts at the next window of any free
       array, with no minimum spacing. The wait is at most 24 cycles, and
       the output stage holds a decoded block up to 8 cycles behind the one
       before it.
     - test_pcd_burst.BurstLate1, BurstLate8 and test_pcd_rate.BurstLate16
       (block 1 ending 1, 8 and 16 cycles late, then 200 blocks at full
       rate) and test_pcd_rate.FullRate, which compare every block and hold
       each latency to 256 edges. The assertion a_start_wait of kpf_pcd_sched
       checks the wait of 24 edges in every simulation.
   * - PR-2
     - Decoder at r = 3 or r = 5 with input valid in every cycle. A block is
       only N/2 beats but still takes 192 cycles in an array, so the third
       block found both input buffers full.
     - medium
     - Below r = 7 the interface specification requires complete blocks to
       end at least 64 edges apart. At r = 7 this holds by construction.
     - The assertion a_no_overwrite of kpf_pcd_in in every simulation. The
       reduced-size SISO tests decode lines, not blocks, so no block-level
       test runs below r = 7 yet.
   * - PR-3
     - Decoder at full rate. Loading an array at the first edge of its
       window let the SISO read registers take lines of the old block, and
       loading one edge earlier copied the input buffer before the last beat
       was written.
     - medium
     - The array loads at the edge before its first window, and the load
       wins over the last write-back of the block before. A block takes a
       load edge only if its last beat was taken at an earlier edge.
     - test_pcd_rate.RandomGaps and test_pcd_burst.BurstLate1, in which blocks
       are loaded at the edge right after their last beat (a wait of 1 edge),
       and Burst tests whose block 1 ends at a load edge and waits for the
       next, all compared bit for bit with the model.
   * - PR-4
     - The plan counted about 600,000 registers and left out the SISO
       pipelines that carry R' of their lines to the W subtraction.
     - low
     - The plan counts about 800,000 registers.
     - ``make synth-pcd`` counts 769,268 registers at full size: arrays
       442,368, input buffers 131,086, SISOs 163,008 (10,188 each), output
       32,348 and the rest 458, which is 0.96 of the plan's figure.
   * - PR-5
     - Decoder, error-free block at full reliability. With W taken as the
       soft output less R' at positions without a competitor, W grew
       against the decision at positions that had a competitor in the
       half-iteration before, and at half-iteration 7 the bit flipped. Every
       clean block came out uncorrectable, and no alpha and beta table
       reached an output BER of 1e-4.
     - high
     - A position without a competitor takes beta with the decision's sign
       as its extrinsic value, as in the published algorithm, and the soft
       output less R' applies only where a competitor exists.
     - test_pcd_clean.CleanFullReliability and test_pcd_awgn, and the
       coding performance run of make perf.
   * - OR-1
     - Demapper, group in RUN at m = 4. A good OH block with MFAS 0x40, an
       errored one, then a good one with 0x42. A flywheel that compared each
       good MFAS with the last good one sent the group to HUNT for about 30
       frames, and an errored OH block at t = 0 left the multiframe without
       a start, so Cm was not reloaded.
     - high
     - An expected MFAS advances at every OH block, good or not, and alone
       gives t, the multiframe start and the slot of each OH block. Only a
       good OH block that differs from it sends the group to HUNT.
     - test_odm_jc.JustificationFaults: both OH blocks of a multiframe start
       are not good (member 0 errored, member 1 with a bad CRC-16) and those
       at t = 15 have bad CRC-16, with no sync loss and every word equal to
       the model.
   * - OR-2
     - Demapper, a channel whose JC slot is (2, 0). Its JC for multiframe
       i + 1 arrives in the t = 0 OH block that starts multiframe i. If the
       JC landed first, multiframe i ran on Cm(i + 1). If the flag clear won,
       every JC looked missing and LOJ followed. A HUNT that owned the t = 0
       block lost that JC and ran past 32 frames.
     - medium
     - The multiframe start takes Cm_next and clears the good-JC flag first,
       and the JC then writes Cm_next and sets the flag one stage later. The
       t = 0 block that ends HUNT belongs to ACQ.
     - test_odm_jc.JustificationFaults (channel 10 on slot (0, 0) with Cm
       changing every multiframe), test_odm_bringup.BringUpEveryStartFrame
       (every start frame number, first RUN multiframe at most 32 frames
       after the first block), and the gmp unit test of a JC at the
       multiframe start.
   * - OR-3
     - Demapper at m = 255, channel 9 active in group 1. Group 0's commit
       passed its walk and waited for its multiframe start, software then
       rewrote the entry to channel 9, and the unchecked entry was copied,
       so channel 9 took JCs from two slots. Two pending commits that both
       added channel 5 passed their walks the same way.
     - medium
     - One walk at a time, a claim per channel over the active map and
       passed commits of every group, and PSLVERR for standby, GRP_CFG and
       commit writes of a group whose commit is pending.
     - test_odm_reconfig.CommitsUnderTraffic (a second commit of channel 20
       rejected, refused writes during the pending commit, other groups
       bit-exact) and test_odm_registers.ConfigRules.
   * - OR-4
     - The project's transmitter sends OH bits 56 to 240 as zero, so a
       provisioned channel would raise MSIM and carry nothing.
     - medium
     - The line format names bits 56 to 111 client overhead. The receiver
       passes them on and the demapper reads them. The transmitter sends
       its diagnostic bits and zero there, so the demapper reports the
       alarms for every provisioned channel until a mapper exists.
     - dv/rx_odm/test_rx_odm: the receiver and the demapper together, with
       client overhead from the model and with zero client overhead.
   * - OR-5
     - Demapper, channel 12 removed from group 3 (Pm = 10199, Cm = 9000) and
       committed into group 5 at m = 4 (Pm = 159). The held Cm of 9000 and a
       running entry sent junk words from an accumulator out of range.
     - low
     - A channel whose slot set changes at a commit restarts at that
       multiframe start, waiting with Cm and acc at zero and its streak and
       flags cleared.
     - test_odm_reconfig.CommitsUnderTraffic (channel 11 moved from group 1
       at m = 4 to group 2 at m = 5, no word before its first good JC under
       the new map) and the gmp unit test of a restart on a commit.
