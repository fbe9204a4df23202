Gate-level simulation
=====================

The synthesized full-size netlist (``build/synth/kpf_rx_framer.v`` from
``make synth``) is simulated at zero delay in four states. It runs with the
ASAP7 regular Vt cell models of the platform, with their specify blocks off,
and with our own model of the ``fakeregfile_128x64`` macro in
``dv/gate/fakeregfile_128x64.sv``. The netlist keeps the ports of the RTL, so
the top-level tests drive it unchanged.

``make gate`` synthesizes first when the netlist is missing or older than the
RTL, then runs two checks and fails if either fails:

- the top-level test ``test_bringup_100g.BringupM4``, the 100G bring-up at
  m = 4 with 20 frames compared block for block against the model,
- ``test_reset_x.reset_from_x`` in ``dv/gate``, the reset check from unknown
  state described below.

``make gate-rtl`` runs the same two on the RTL with ``KPF_RAM_MACROS``
defined, which is the view that synthesis reads, with the same macro model.
A failure on the netlist that does not show there belongs to the netlist.

RAM macro model
---------------

The pins and their directions are those of the macro's LEF and Liberty
views. The model follows the Liberty timing arcs:

- A write is taken at the rising edge of ``wclk`` when ``wen_in`` is high,
  bit by bit under ``wmask_in``.
- Read data leaves on the rising edge of ``rclk`` when ``ren_in`` is high and
  holds while it is low, which is the one-cycle read of the behavioral RAM of
  ``kpf_ram_1r1w``.
- Words never written read as X.
- An unknown enable, address or mask bit makes unknown what the access could
  have reached. A read of the word written at the same edge returns X and
  reports an error, because the wrapper forbids it and the netlist no longer
  carries the wrapper's assertion.

Reset check from unknown state
------------------------------

The watched outputs are ``blk_valid_o``, ``blk_sof_o``, ``blk_err_o``,
``dec_valid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o``. Every register
starts at X and no random start is used.

Every input is known from time 0. The clock is low for one period and then
toggles at 2222 ps. Lanes, decoder returns and APB are held at zero until
they are used. Inputs are driven at the falling clock edge.

The check runs these steps in one simulation:

#. Both resets are low from time 0 for 8 rising edges and are released
   together. The design then idles for 300 cycles, which is longer than the
   256-cycle drain that follows ``preset_ni``.
#. ID is read and checked, all interrupt enables are set, and group 0 is
   enabled as one 100G PHY at m = 4. Lanes 0 to 3 carry model traffic with
   random bit offsets and lane swaps, and the decoder port is looped back with
   DEC_LATENCY 16. The group must reach RUN within 8,000 cycles and send
   blocks in the next 300 cycles.
#. ``rst_ni`` alone is pulsed low for 8 rising edges in mid-traffic, and the
   traffic runs on for 300 cycles.
#. ``preset_ni`` alone is pulsed low for 8 rising edges, with an APB read of
   ID started one cycle later. The read must complete with the ID after the
   release. The group, now disabled, must drain, GRP_CFG must read zero, and
   no block may leave in the next 300 cycles.

The outputs are sampled at every falling edge from the one after the third
rising edge of step 1, where both internal resets are asserted, to the end of
the test. One bit that is X or Z fails the test. While ``rst_ni`` is in force
(from its third low edge to its release) ``blk_valid_o`` and
``dec_valid_o`` must also be zero, and while ``preset_ni`` is in force
``pready_o`` must be zero.

Each reset is tried alone only after both have been through a reset,
because the specification gives no outputs for a domain that has never been
reset. We tried each reset alone from X once on the RTL with the macros and
once on the netlist, with the outputs watched from the second edge to 300
cycles after the release (306 samples of each output):

.. list-table::
   :header-rows: 1

   * - Reset from X
     - RTL with macros
     - Netlist
   * - ``rst_ni`` alone
     - ``irq_o`` X in every sample
     - ``irq_o`` X in every sample, ``blk_valid_o``, ``blk_sof_o``,
       ``blk_err_o`` and ``dec_valid_o`` X in 283 to 292 samples
   * - ``preset_ni`` alone
     - no unknown sample, but the design's own assertions failed 3,990
       times, the first on ``blk_valid_o`` and ``dec_valid_o`` unknown at
       the first edge
     - ``blk_valid_o``, ``blk_sof_o``, ``blk_err_o`` and ``dec_valid_o`` X
       in the first 11 samples

We take the difference to come from branches on X in the RTL, which take one
arm where the cells pass the X on. These runs are not part of ``make gate``.

We also watched the netlist once from the first falling edge of step 1. There
``irq_o`` and the four data path outputs were X in the first sample and known
from the second on. This shows that the check sees an unknown output, and
that it starts where the internal resets take hold.

Results
-------

Both checks were first run on the netlist of an earlier RTL (458,689 cells,
193 macros), before the timing redesign of the instance alignment and the
third skid entry of its slot FIFOs. Each run was made once, with seed 1, on
two threads of a shared machine. Both checks gave the same cycle counts on
the netlist as on the RTL. For example, the bring-up started its blocks at
cycle 2,699 with MFAS 77 on both, and the reset check reached RUN 2,322
cycles after the enable on both.

.. list-table::
   :header-rows: 1

   * - Check
     - RTL with macros (``make gate-rtl``)
     - Earlier netlist (``make gate``)
   * - ``test_bringup_100g.BringupM4``
     - passed, 3,293 blocks compared, none lost, duplicated or corrupt,
       11 s of simulation
     - passed, 3,293 blocks compared, none lost, duplicated or corrupt,
       52 min of simulation, 53 min with the build
   * - ``test_reset_x.reset_from_x``
     - passed, 3,829 cycles, no unknown sample, 7 s of simulation
     - passed, 3,829 cycles, no unknown sample, 29 min of simulation,
       30 min with the build

The RTL then changed twice more: the slot FIFOs of the instance alignment,
and the row pads of the lane deskew with the pad line of the gearbox. On the
netlist of the RTL of release 1.0 (484,028 cells, 102,425 registers, 193
macros), ``make pnr`` ran ``make gate`` with two simulator threads a check,
beside the unit layouts. The reset check passed, with 3,829 cycles, no unknown output
sample and RUN 2,322 cycles after the enable, in 38 min of simulation. The
bring-up passed with 3,292 blocks compared, none lost, duplicated or corrupt,
every one at the fixed latency of 25 cycles, starting at cycle 2,700 with
MFAS 77, in 66 min of simulation. The summary read both results (2 passed,
0 failed). BringupM4 in ``make test`` on the same RTL also starts at cycle
2,700 and compares 3,292 blocks. The earlier netlists started a cycle sooner
with one block more, because a block then left 23 to 25 cycles after its
time.

After release 1.0, kpf_csr took the APB completer it shares with the
transmitter, and the reset check moved into the bench it shares with the
transmitter's. We then ran ``make gate`` again on the netlist of that RTL
(483,826 cells, 102,425 registers, 193 macros), with two simulator threads a
check on a machine loaded by other runs. Both checks passed with the same
figures as on release 1.0. The bring-up compared 3,292 blocks, none lost,
duplicated or corrupt, every one at 25 cycles, from cycle 2,700 with MFAS 77,
in 80 min of simulation. The reset check ran 3,829 cycles with no unknown
output sample and RUN 2,322 cycles after the enable, in 41 min of
simulation. ``make gate-rtl`` on the same RTL gave the same figures in 19 s
and 10 s of simulation.

The lane FIFOs of kpf_lane_deskew and the interrupt registers of kpf_csr
were then restructured for timing and sharing, with no change at the ports.
On the netlist of that RTL (483,905 cells, 102,425 registers, 193 macros)
``make gate`` passed both checks with the same figures again: 3,292 blocks
compared, none lost, duplicated or corrupt, every one at 25 cycles, from
cycle 2,700 with MFAS 77, in 85 min of simulation, and 3,829 cycles with no
unknown output sample and RUN 2,322 cycles after the enable, in 56 min. The
two checks ran side by side with two simulator threads each, beside other
runs. ``make gate-rtl`` was not run again on that RTL.

The reset synchronizer then took its fourth flop, and the configuration
copy began to keep a slice's fields from its last enable. On the netlist of
that RTL (484,189 cells, 102,427 registers, 193 macros) ``make gate`` passed
both checks, side by side with two simulator threads each beside other runs.
The bring-up compared 3,292 blocks, none lost, duplicated or corrupt, every
one at 25 cycles, from cycle 2,703 with MFAS 77, in 63 min of simulation, as
BringupM4 does on the RTL in ``make test``. The reset check ran 3,830 cycles
with no unknown output sample and RUN 2,322 cycles after the enable, in
39 min. ``make gate-rtl`` gave the same figures on that RTL.

A netlist run held about 6.4 GB of memory and simulated about 2 cycles a
second. ``GATE_NETLIST`` can name another netlist with the same ports, such
as a routed one.

Transmitter
-----------

The synthesized full-size transmitter (``build/synth-tx/kpf_tx_framer.v``
from ``make synth-tx``, 141,474 cells with 29,531 registers and no RAM
macro) is simulated the same way, at zero delay in four states with the
cell models of the platform. ``make gate-tx`` synthesizes first when the
netlist is missing or older than the RTL, then runs two checks and fails if
either fails:

- the top-level test ``test_tx_latency.Latency100G``, one 100G group at
  M = 4 for four frames, with every lane word, ``blk_ready_o``, ``irq_o``
  and register read compared with the model in every cycle, and the block
  latency held to 32 cycles,
- ``test_tx_reset_x.reset_from_x`` in ``dv/gate``, the reset check from
  unknown state described below.

``make gate-tx-rtl`` runs the same two on the RTL. The top-level test was
taken from the transmitter's latency tests because the full-load tests have
no class with a single 100G group. ``make pnr-tx`` includes both netlist
runs unless ``PNR_GATE=0`` is given.

Reset check from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The watched outputs are ``blk_ready_o``, ``lane_data_o``, ``pready_o``,
``pslverr_o`` and ``irq_o``. Every register starts at X. Every input is
known from time 0 and is driven at the falling clock edge. The clock is low
for one period and then toggles at 2222 ps. Blocks and lane ready are held
at zero until traffic starts. From then on every slot offers a block with
new random data in every cycle and every lane is ready.

The check runs these steps in one simulation:

#. Both resets are low from time 0 for 8 rising edges and are released
   together. The design then idles for 300 cycles, which is longer than the
   256-cycle drain that follows ``preset_ni``.
#. ID is read and checked, all 24 interrupt enables are set, and the check
   waits for DRAINING to clear. Group 0 is then enabled as one 100G PHY on
   slice 0 at M = 4. GRP_STATUS must show it running within 2,000 cycles,
   and it must accept blocks in the next 300 cycles.
#. ``rst_ni`` alone is pulsed low for 8 rising edges. The group must run
   again within 2,000 cycles and accept blocks in the next 300.
#. ``preset_ni`` alone is pulsed low for 8 rising edges, with an APB read of
   ID started one cycle later. The read must complete with the ID after
   the release. The group, now disabled, must drain, GRP_CFG must read zero,
   no block may be accepted in the next 300 cycles, and every lane must then
   send zeros.

The outputs are sampled at every falling edge from the one after the third
rising edge of step 1 to the end of the test, and one bit that is X or Z
fails the test. While ``rst_ni`` is in force (from its third low edge to
its release) ``blk_ready_o`` and ``lane_data_o`` must also be zero, and
while ``preset_ni`` is in force ``blk_ready_o``, ``pready_o`` and ``irq_o``
must be zero.

As for the receiver, each reset is tried alone only after both have been
through a reset. We tried each reset alone from X once on the RTL and once
on the netlist, with the outputs watched from the second edge to 300 cycles
after the release (306 samples of each output). These runs are not part of
``make gate-tx``.

.. list-table::
   :header-rows: 1

   * - Reset from X
     - RTL
     - Netlist
   * - ``rst_ni`` alone
     - ``irq_o`` X in every sample, and the design's own assertions failed
       2,763 times (``a_irq_known`` and ``a_enabled_not_draining``)
     - ``irq_o`` X in every sample, ``blk_ready_o`` X from the 11th sample
       on (296) and ``lane_data_o`` from the 22nd (285)
   * - ``preset_ni`` alone
     - ``lane_data_o`` X in the first sample, and the design's own
       assertions failed 248 times, the first ``a_skid_level_equal``
     - ``lane_data_o`` X in the first sample

We also watched both resets from the first falling edge of step 1 once on
each view. ``lane_data_o`` and ``irq_o`` were X in the first sample on both,
``blk_ready_o`` also on the netlist, and every output was known from the
second sample on. The check therefore sees an unknown output, and it starts
where the internal resets take hold.

Results
~~~~~~~

Each check was last run with seed 1 by ``make gate-tx`` and
``make gate-tx-rtl``, the netlist on two simulator threads of a shared
machine. The RTL was the one in which the register block uses the APB
completer shared with the receiver and the OH blocks take their MFAS from
the timer, and its netlist has 140,036 cells with 29,531 registers. The reset
check ran through the bench it shares with the receiver. The netlist gave
the same figures as the RTL in both checks, and the same as on release 1.0.

.. list-table::
   :header-rows: 1

   * - Check
     - RTL (``make gate-tx-rtl``)
     - Netlist (``make gate-tx``)
   * - ``test_tx_latency.Latency100G``
     - passed, 1,298 cycles compared with no lane word, ready or interrupt
       error, latency 9 to 13 cycles over 627 blocks accepted after the
       start and 11 to 14 cycles from the start over the 4 accepted before
       it, 2 s of simulation
     - passed, the same figures, 204 s of simulation
   * - ``test_tx_reset_x.reset_from_x``
     - passed, 1,576 cycles, no unknown sample, running 36 cycles after the
       enable and 39 after the ``rst_ni`` pulse, 564 blocks accepted, 2 s of
       simulation
     - passed, the same figures, 296 s of simulation

After kpf_tx_csr took its interrupt registers from the shared kpf_csr_irq,
``make gate-tx`` ran again on the netlist of that RTL, which again has
140,036 cells with 29,531 registers. Both checks passed with the figures in
the table, in 462 s (latency) and 459 s (reset check) of simulation on a
machine loaded by other runs. ``make gate-tx-rtl`` was not run again.

The reset synchronizer then took its fourth flop, and the configuration
copy began to keep a slice's fields from its last enable. ``make gate-tx``
ran on the netlist of that RTL (140,110 cells with 29,533 registers), with
two simulator threads a check beside other runs. The latency test passed with
the figures in the table, in 210 s of simulation. The reset check passed with
1,577 cycles, no unknown sample, running 36 cycles after the enable and 39
after the ``rst_ni`` pulse and 565 blocks accepted, in 244 s.
``make gate-tx-rtl`` gave the same figures on that RTL.

``make gate-tx`` took under 10 minutes once the netlist was built, beside
other runs. Synthesis of the netlist, when it is needed, adds about 5
minutes on a loaded machine. The routed unit netlists and the other
top-level transmitter tests were not run at gate level.

Decoder
-------

The product-code decoder is simulated at gate level at r = 5
(``CODE_R = 5``), not at its shipped size of r = 7. ``make gate-pcd``
synthesizes the whole decoder at that size into ``build/synth-pcd-r5``, with
the constraints of the framers and without RAM macros. The netlist has
234,103 cells with 56,580 registers. It is simulated like the framers'
netlists, at zero delay in four states with the cell models of the platform
and their specify blocks off. Two checks run, and the target fails if
either fails:

- the top-level test ``test_pcd_corners.SingleAndDoubleErrors``, three
  blocks with one or two wrong bits in chosen rows at low and middle
  reliabilities, each drained and followed by a read of every counter, with
  every output beat, ``irq_o`` and register read compared with the model in
  every cycle,
- ``test_pcd_reset_x.reset_from_x`` in ``dv/gate``, the reset check from
  unknown state described below.

``make gate-pcd-rtl`` runs the same two on the RTL, with r = 5 set as a top
parameter of the simulation. The decoder's environment takes r from the
width of ``in_data_i``, which the netlist keeps, so the top-level tests run
unchanged at any of the three sizes. We chose the corner test because its
blocks need correcting and it sends one block at a time, which keeps the
64-edge spacing that complete blocks need below r = 7. The tests that send
blocks back to back break that rule at r = 5.

Size
~~~~

We measured the cost of a cycle at r = 3 and r = 5 and scaled it to the
full-size netlist of the same RTL (3,267,676 cells with 769,268 registers).
The time a cycle takes grows with the cell count, at 1.2 to 1.6 us a cell
and cycle on two simulator threads of the loaded machine. The memory is
scaled from the 2.4 GB of the reset check, because the top-level test also
holds the environment and the model. The cycles at r = 7 come from runs of
the same two checks on the RTL at full size.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Time a cycle
     - Peak memory
   * - r = 3
     - 24,299
     - 32 ms (reset check)
     - not recorded
   * - r = 5
     - 234,103
     - 0.27 to 0.38 s
     - 2.4 to 4.4 GB
   * - r = 7, scaled
     - 3,267,676
     - 3.8 to 5.3 s
     - about 33 GB

At full size the top-level test needs 1,067 cycles, or 68 to 94 minutes,
and the reset check 2,111 cycles, or 2.2 to 3.1 hours. By this estimate
the top-level test alone would end within two hours, with little margin, but
the reset check would not, and neither fits in the 23 GB of the machine. We
started the reset check once on the full-size netlist to see its memory.
After 166 s the simulator had not yet reached time 0 and held 10.6 GB, still
growing, and we stopped it there. The decoder is therefore run at r = 5,
where both checks end in under ten minutes.

Reset check from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The watched outputs are ``out_valid_o``, ``out_start_o``, ``out_end_o``,
``out_uncorr_o``, ``pready_o``, ``pslverr_o`` and ``irq_o``, and
``prdata_o`` in every cycle in which ``pready_o`` is high. Every register
starts at X. Every input is known from time 0 and is driven at the falling
clock edge. The clock is low for one period and then toggles at 2222 ps.
Each block is encoded by the model from random information, has three wrong
bits at reliability 2 among values at reliability 7, and is followed by idle
cycles up to 64 edges from its first beat. Each block that leaves is
compared with the model's decoding of the block sent.

The check runs these steps in one simulation:

#. Both resets are low from time 0 for 8 rising edges and are released
   together. After 16 idle cycles ID must read ``0x4B50_4344`` and CODE
   must read r. The PROTO interrupt is enabled and the decoder is enabled.
#. One block is sent, then a beat without ``in_start_i`` and then three more
   blocks. All four must leave as the model decodes them, BLOCKS must read 4,
   PROTO_ERRORS 1, and ``irq_o`` must be high.
#. Three blocks are sent and ``rst_ni`` alone is pulsed low for 8 rising
   edges once the first is complete, with the rest of the input dropped.
   After release ``irq_o`` must still be high. Two new blocks must then
   leave as decoded, and BLOCKS must read 2, so none of the blocks sent
   before the pulse came out.
#. One block is sent, and once it is complete ``preset_ni`` alone is pulsed
   low for 8 rising edges, with an APB read of ID started one cycle later.
   The read must complete with the ID after the release. ``irq_o`` must then
   be low and CTRL, IRQ_STATUS, IRQ_ENABLE and BLOCKS must read zero. The
   block must still leave as decoded, and BLOCKS must then read 1.
#. With the decoder disabled, a block is sent and nothing may leave in the
   next 300 cycles. The decoder is enabled again, and a new block must
   leave as decoded, with BLOCKS reading 1.

The outputs are sampled at every falling edge from the one after the third
rising edge of step 1 to the end of the test, and one bit that is X or Z
fails the test. While ``rst_ni`` is in force ``out_valid_o`` and the three
flags must be zero, and while ``preset_ni`` is in force ``pready_o`` and
``irq_o`` must be zero. The flags must also be zero whenever ``out_valid_o``
is low.

We also watched the outputs once from the first falling edge of step 1, on
the RTL and on the netlist at r = 5. On both, ``out_valid_o``, the three
flags and ``irq_o`` were X in the first sample and known from the second
on, so the check sees an unknown output and starts where the internal
resets have taken hold. This run is not part of ``make gate-pcd``.

Results
~~~~~~~

Each check was last run with seed 1 by ``make gate-pcd`` and
``make gate-pcd-rtl``, the netlist on two simulator threads a check beside
other runs. The netlist gave the same figures as the RTL in both checks.
``make gate-pcd-rtl`` was run again after the delivery, start and array
assertions were added to the RTL, and passed with the same figures. The
netlist was not simulated again, because synthesis leaves those assertions
out.

.. list-table::
   :header-rows: 1

   * - Check
     - RTL at r = 5 (``make gate-pcd-rtl``)
     - Netlist at r = 5 (``make gate-pcd``)
   * - ``test_pcd_corners.SingleAndDoubleErrors``
     - passed, 779 cycles compared, 3 blocks delivered with 49 corrected
       bits and none uncorrectable, latency 202 to 204 edges, 39 output
       beats and 18 register reads matched, 2.7 s of simulation
     - passed, the same figures, 299 s of simulation
   * - ``test_pcd_reset_x.reset_from_x``
     - passed, 1,713 cycles, no unknown sample, 8 blocks compared,
       6.0 s of simulation
     - passed, the same figures, 476 s of simulation

After kpf_pcd_csr took its interrupt registers from the shared
kpf_csr_irq, ``make gate-pcd`` ran again on the netlist of that RTL at
r = 5 (234,013 cells with 56,580 registers). Both checks passed with the
figures in the table, in 202 s and 353 s of simulation. ``make gate-pcd-rtl``
was not run again.

After the reset synchronizer took its fourth flop, ``make gate-pcd`` ran on
the netlist of that RTL at r = 5 (234,410 cells with 56,582 registers). The
corner test passed with 780 cycles compared and the block figures of the
table, in 165 s of simulation, and the reset check with 1,715 cycles, no
unknown sample and 8 blocks compared, in 312 s. ``make gate-pcd-rtl`` gave
the same figures on that RTL.

Synthesis at r = 5 took 51 s. ``make gate-pcd`` then took 8 min 46 s with
both checks side by side. Both checks also passed on the RTL at r = 7, in
18 s and 43 s of simulation, with the same block outcomes. The other
top-level decoder tests and the routed netlists were not run at gate level.

Demapper
--------

The synthesized full-size demapper (``build/synth-odm/kpf_odu_demapper.v``
from ``make synth-odm``, 145,611 cells with 35,422 registers and no RAM
macro) is simulated like the framers' netlists, at zero delay in four states
with the cell models of the platform and their specify blocks off.
``make gate-odm`` synthesizes first when the netlist is missing or older than
the RTL, then runs two checks and fails if either fails:

- the top-level test ``test_odm_full_load.FullLoadEveryCycle``, every slot of
  the 8 ports assigned to 64 channels in five groups, with every port valid
  in every cycle, and every word, JC event, APB completion and ``irq_o``
  compared with the model at every edge,
- ``test_odm_reset_x.reset_from_x`` in ``dv/gate``, the reset check from
  unknown state described below.

``make gate-odm-rtl`` runs the same two on the RTL. We chose the full-load
test because it is the shortest top-level test with traffic, and that
traffic is on every port. It runs 8,645 cycles. The bring-up test from every
start frame runs 34,002 cycles, about 3 hours on the netlist at the rate
below, which is the limit of ``GATE_TIMEOUT``.

Reset check from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The watched outputs are ``word_valid_o``, ``evt_valid_o``, ``pready_o``,
``pslverr_o`` and ``irq_o``. The fields of a word or event lane must also
be known in every cycle in which its valid bit is high, and ``prdata_o`` in
every cycle in which ``pready_o`` is high. Every register starts at X. Every
input is known from time 0 and is driven at the falling clock edge. The
clock is low for one period and then toggles at 2222 ps.

The traffic comes from the mapper of the model on ports 0 and 1, as group 0
at m = 4. It carries channel 5 at full rate on slot 3 of member 0 and slot 7
of member 1, and channel 40 at Cm = 80 on slot 9 of member 0. Every start of
the server group is at MFAS 0, so HUNT ends at its first OH block. Each word
must be the client block of its channel taken on the same port 6 edges
earlier, with ``word_err_o`` low.

The check runs these steps in one simulation:

#. Both resets are low from time 0 for 8 rising edges and are released
   together. After 16 idle cycles ID must read ``0x4B4F_444D`` and SIZE
   ``0x0000_4008``. All interrupt enables are set. Group 0 is given its two
   ports, its standby map is written and committed, and ACTIVE must show
   both channels with the JC flag on the highest slot of each. Group 1 is
   then placed on port 2 with channel 5 in its standby map. Its commit must
   be rejected, because group 0 claims that channel, and ``irq_o`` must go
   high. Group 0 is enabled and the traffic starts. GRP_STATUS must show RUN
   within 5,120 cycles, and both channels must send words in the next 300
   cycles.
#. ``rst_ni`` alone is pulsed low for 8 rising edges in mid-traffic. The
   traffic stops at the release and starts again 16 cycles later with a
   whole frame at MFAS 0. ``irq_o`` must still be high, and GRP_CFG,
   IRQ_STATUS and the active map must keep their values. The group must
   reach RUN again within 5,120 cycles, and both channels must send words in
   the next 300 cycles.
#. ``preset_ni`` alone is pulsed low for 8 rising edges in mid-traffic, with
   an APB read of ID started one cycle later. The read must complete with
   the ID after the release. ``irq_o`` must then be low, IRQ_STATUS,
   IRQ_ENABLE, GRP_COMMIT of group 1, its standby entry and the active map
   must read zero, both GRP_CFG must read ``0x0004_0100`` and GRP_STATUS of
   group 0 must read DISABLED. No word may leave in the next 300 cycles.

The outputs are sampled at every falling edge from the one after the third
rising edge of step 1 to the end of the test, and one bit that is X or Z
fails the test. While ``rst_ni`` is in force ``word_valid_o`` and
``evt_valid_o`` must be zero, and while ``preset_ni`` is in force
``pready_o`` and ``irq_o`` must be zero.

As for the other blocks, each reset is tried alone only after both have been
through a reset. We tried each reset alone from X once on the RTL and once
on the netlist, with the outputs watched from the second edge to 300 cycles
after the release (306 samples of each output). These runs are not part of
``make gate-odm``.

.. list-table::
   :header-rows: 1

   * - Reset from X
     - RTL
     - Netlist
   * - ``rst_ni`` alone
     - ``irq_o`` X in every sample, and the design's own assertions failed
       1,237 times, the first ``a_outputs_known`` of kpf_odm_csr
     - ``irq_o`` X in every sample
   * - ``preset_ni`` alone
     - ``word_valid_o`` X in the first 2 samples and ``evt_valid_o`` in the
       first 3, and the design's own assertions failed 993 times,
       the first ``a_mf_start_or_round_end`` of kpf_odm_frame
     - ``word_valid_o`` X in the first 4 samples and ``evt_valid_o`` in the
       first 5

We also watched both resets from the first falling edge of step 1 once on
each view. ``word_valid_o``, ``evt_valid_o`` and ``irq_o`` were X in the
first sample on both and known from the second on, so the check sees an
unknown output, and it starts where the internal resets take hold.

Results
~~~~~~~

Each check was run with seed 1 through the rules of ``make gate-odm`` and
``make gate-odm-rtl``, the netlist on two simulator threads a check on a
shared machine. The netlist gave the same figures as the RTL in both checks.
Both checks ran on the netlist of the release 1.0 RTL (143,262 cells), and
both had passed before, with the same figures, on the netlist of the RTL
before VERSION took its release value (143,003 cells, 34 and 25 min of
simulation). The full-load test had also passed on the netlist of the RTL
before kpf_odm_csr began to refuse a commit or enable next to a pending
commit (142,428 cells, 44 min of simulation).

.. list-table::
   :header-rows: 1

   * - Check
     - RTL (``make gate-odm-rtl``)
     - Netlist (``make gate-odm``)
   * - ``test_odm_full_load.FullLoadEveryCycle``
     - passed, 8,645 cycles compared, 15,569 words and 162 JC events
       matched, 42 register reads compared, every word 6 edges after its
       block, 16 s of simulation
     - passed, the same figures, 53 min of simulation
   * - ``test_odm_reset_x.reset_from_x``
     - passed, 6,260 cycles, no unknown sample, RUN 2,571 cycles after
       the enable and again after the ``rst_ni`` pulse, 95 words compared,
       8 s of simulation
     - passed, the same figures, 37 min of simulation

After the reset synchronizer took its fourth flop and the slot overhead
began to hold its copy of the active map after a register reset,
``make gate-odm`` ran on the full-size netlist of that RTL (145,611 cells),
with two simulator threads a check beside other runs. The full-load test
passed with the figures in the table, in 32 min of simulation, and the reset
check with 6,261 cycles, no unknown sample, RUN 2,571 cycles after the enable
and again after the ``rst_ni`` pulse and 95 words compared, in 21 min.
``make gate-odm-rtl`` gave the same figures on that RTL.

A netlist run held about 1.8 GB of memory and simulated 3 to 5 cycles a
second. Synthesis of the netlist, when it is needed, adds 2 to 3 minutes.
The routed unit netlists and the other top-level demapper tests were not
run at gate level.
