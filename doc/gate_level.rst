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
   ID started in the same cycle. The read must complete with the ID after the
   release. The group, now disabled, must drain, GRP_CFG must read zero, and
   no block may leave in the next 300 cycles.

The outputs are sampled at every falling edge from the one after the second
rising edge of step 1, where both internal resets are asserted, to the end of
the test. One bit that is X or Z fails the test. While ``rst_ni`` is in force
(from its second low edge to its release) ``blk_valid_o`` and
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
   ID started in the same cycle. The read must complete with the ID after
   the release. The group, now disabled, must drain, GRP_CFG must read zero,
   no block may be accepted in the next 300 cycles, and every lane must then
   send zeros.

The outputs are sampled at every falling edge from the one after the second
rising edge of step 1 to the end of the test, and one bit that is X or Z
fails the test. While ``rst_ni`` is in force (from its second low edge to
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

``make gate-tx`` took under 10 minutes once the netlist was built, beside
other runs. Synthesis of the netlist, when it is needed, adds about 5
minutes on a loaded machine. The routed unit netlists and the other
top-level transmitter tests were not run at gate level.
