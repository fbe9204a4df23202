# Kapfenberg-FRM client framers, line decoder and ODU demapper

This repository holds blocks of an 800G metro transponder: the two group
framers of the client side, the product-code decoder of the line side and
the ODU demapper behind the receiver, each a block of its own with its own
top, file list, register map, interface specification and tests. The
framers speak one line format of our own (doc/format.rst), the decoder
corrects a product code of our own (doc/pcd_code.rst), and the demapper
takes apart a tributary slot mapping of our own (doc/odm_mapping.rst). None
claims conformance to an ITU-T recommendation.

| Block | Top and file list | Interface specification | Register header |
|---|---|---|---|
| Receive group framer | `kpf_rx_framer`, `rtl/kpf_rx_framer.f` | doc/interface.rst | `sw/kpf_rx_framer_regs.h` |
| Transmit group framer | `kpf_tx_framer`, `rtl/kpf_tx_framer.f` | doc/tx_interface.rst | `sw/kpf_tx_framer_regs.h` |
| Product-code decoder | `kpf_pc_decoder`, `rtl/kpf_pc_decoder.f` | doc/pcd_interface.rst, with the code in doc/pcd_code.rst | `sw/kpf_pc_decoder_regs.h` |
| ODU demapper | `kpf_odu_demapper`, `rtl/kpf_odu_demapper.f` | doc/odm_interface.rst, with the mapping in doc/odm_mapping.rst | `sw/kpf_odu_demapper_regs.h` |

## Receive group framer

`kpf_rx_framer` is the receive group framer of an 800G metro transponder. It
takes 32 PMA lanes of 60 bits per cycle at 450 MHz, locks to the alignment
marker of every lane, deskews and reorders the lanes, passes the symbol stream
through an external FEC decoder, and delivers up to eight 100G-class instances
of 257-bit blocks with their overhead checked.

```
 lanes 32x60 --> kpf_am_lock (x32) --> kpf_lane_deskew --> kpf_lane_xbar --> kpf_dec_port --> decoder (outside)
                                                                                   |
 blocks 8x257 <-- kpf_inst_align <-- kpf_oh_extract (x8) <-- kpf_deinterleave (x8) <-+
 APB <--> kpf_csr: configuration out, status and events in, irq
```

### Features

- Marker hunt at all 60 bit offsets, lock after three markers, error-tolerant
  tracking (MARKER_ERR_MAX, UNLOCK_MISSES) and loss of lock on missing valid.
- 100G, 200G, 400G and 800G PHYs, one to eight PHYs bonded per group, up to
  eight groups at once, configured per group at run time over APB.
- Lane reorder from the marker lane numbers across the PHYs of a group, with a
  permutation check and a map error.
- Lane deskew of 128 words per lane, with a counted skew alarm at 129.
- Decoder port with DEC_LATENCY 1 to 128, gaps on marker-only words, decoder
  error counting and uncorrectable flags carried to the blocks.
- Deinterleave, marker removal and a 240-to-257-bit gearbox per instance.
- OH block check (FAW, CRC-16), frame and multiframe alignment, LOF and LOM
  timed by a free-running frame timer.
- Instance deskew of 512 blocks between bonded PHYs, member ordering by member
  ID, and group ID checks in every state.
- A fixed latency of 25 cycles from a block's last bit at the lane input to
  the block port, so the instance lag counted at the slot FIFOs is the lag
  between the PHYs at the lane input.
- Registers, saturating clear-on-read counters, W1C interrupts, a 256-cycle
  drain after a disable, and two reset domains with blocking flags.

## Transmit group framer

`kpf_tx_framer` takes up to eight 100G-class instances of 257-bit blocks with
valid and ready, adds the OH block of every frame, interleaves the instances
of each PHY symbol by symbol, deals the PHY stream over its lanes, inserts the
lane markers and drives 32 PMA lanes of 60 bits, each taken by its own ready,
on the 450 MHz core clock.

```
 blocks 8x257 --> kpf_tx_blk_source (x8) --> kpf_tx_gearbox (x8) --> kpf_tx_lane_mux --> kpf_tx_marker (x32) --> lanes 32x60
                        ^                          ^                        ^                   ^
                        +---------- kpf_tx_timer (x8): period position, frame start, MFAS, marker count, advance
 APB <--> kpf_tx_csr: configuration out, status and events in, irq
```

### Features

- The receiver's group model: 100G, 200G, 400G and 800G PHYs, one to eight
  PHYs bonded per group, up to eight groups, the same GRP_CFG checks and
  drain, member IDs by position or by a per-slot override.
- A block FIFO of four per slot, ready registered from its level and dropped
  in the cycle after a disabling write, and the replacement block with an
  underrun count when the client has no block where one is due.
- OH blocks built ahead with FAW, MFAS, GID, MID, 32 diagnostic bits and the
  CRC-16 as a constant and a small XOR tree.
- A 257-to-240-bit gearbox per slot that is empty at every marker, and a
  registered lane deal for every PHY kind.
- Markers at any of the six symbol positions of a lane word, for M from 4 to
  255, and a two-word skid per lane stepped by the ready of the PHY's lane 0.
- Group start when every PHY's lane 0 is ready, ready mismatch counting, and
  an inter-PHY slip alarm past 256 advances.
- Registers, saturating clear-on-read counters, W1C interrupts and the
  receiver's two reset domains with blocking flags.

## Product-code decoder

`kpf_pc_decoder` is the line-side soft-decision FEC decoder. It takes blocks
of an eH(128,120) x eH(128,120) product code as 4-bit soft values, decodes
each with four iterations of Chase-Pyndiah decoding on its rows and columns,
and delivers the 14,400 information bits of each block with an
uncorrectable flag, on the 450 MHz core clock with APB registers. It is
usable without the framers. doc/pcd_code.rst gives the code and the
decoding arithmetic bit for bit, and doc/pcd_interface.rst the ports,
schedule, registers and resets.

```
 soft 2x128x4 --> kpf_pcd_in --> input buffers (2) --> kpf_pcd_array (x3) <==> kpf_pcd_siso (x16) --> kpf_pcd_out --> bits 2x120
                                                              ^                     ^                       ^
                                                              +------------- kpf_pcd_sched: windows, starts, alpha/beta
 APB <--> kpf_pcd_csr: enable, alpha and beta tables, counters, status, irq
```

### Features

- Blocks of 64 beats of two rows with valid and a start flag, no ready, at
  full input rate: one block per 64 cycles, 101.25 Gb/s of information.
- Two input buffers, three arrays of R and W in flops, and a bank of 16
  SISOs that serves the arrays in windows of 8 cycles, rows in even and
  columns in odd half-iterations.
- A SISO of 16 pipeline stages: R' with alpha, the 4 least reliable
  positions by a pipelined tree, 16 test patterns, the decision, the
  competitors at the at most 12 positions that can have one, and W with
  beta elsewhere.
- Starts at the next window of any free array, at most 24 cycles after a
  block's last beat, and alpha and beta latched per block at its start.
- Output by rows, 60 beats in consecutive cycles, with the uncorrectable
  flag from row checks ready before the first beat, and blocks in arrival
  order.
- Protocol errors, enable changes, saturating clear-on-read counters, W1C
  interrupts, and the framers' two reset domains with blocking flags.
- The code size r is a parameter (3, 5 or 7) for unit tests, proofs, the
  layout and the gate-level runs. The top-level tests run at r = 7.

## ODU demapper

`kpf_odu_demapper` takes the receiver's block port, finds the tributary
slots in the payload of each bonded group and extracts the lower-order
channels carried in them under generic mapping with justification control.
Each channel leaves as 257-bit words on the lane of its member port, and the
justification control of every multiframe leaves on an event port for the
clock recovery downstream. It runs on the 450 MHz core clock with APB
registers and is usable without the framers. doc/odm_mapping.rst gives the
slots, rounds, the data and stuff rule and the slot overhead in the client
overhead bits of the OH block, and doc/odm_interface.rst the ports, groups,
maps and commits, latencies, resets and registers.

```
 blocks 8x257 --> kpf_odm_frame --> kpf_odm_map --> kpf_odm_gmp --> kpf_odm_out --> words 8x257 (channel, err)
                      |                  |              ^                |
                      +----> OH blocks --+--> kpf_odm_jc +                +--> JC events 8x
 APB <--> kpf_odm_csr: groups, standby map and commit, status, counters, irq
```

### Features

- Groups of 1 to 8 member ports, up to eight at once, each with its own m
  (4 to 255), in the states DISABLED, HUNT, ACQ and RUN, with lockstep,
  frame length and MFAS checks, the CRC-16 of every OH block, and an
  expected MFAS that advances at every OH block, so that an errored OH block
  moves nothing.
- The 16-frame multiframe, 16 tributary slots per port dealt over it, and
  channels of any slot set in one group, 64 in all.
- TSO persistence over three multiframes with MSIM per slot, the JC in each
  channel's highest slot with CRC-8 over Cm, CRC-5 over D and the range
  check, one event per JC taken.
- A channel table of 64 entries in flops that steps its accumulator at every
  round end and takes Cm at every multiframe start, held multiframes with
  errored words, LOJ after three failed JCs, and squelch of waiting, LOJ,
  MSIM and non-RUN channels.
- Standby and active maps with commits at a group's multiframe start, one
  walk at a time, channel claims over active maps and passed commits,
  refused writes while a commit is pending, and a restart of every channel
  whose slot set changes.
- Words 6 cycles and JC events 7 cycles after their block, on every lane.
- Saturating clear-on-read counters, W1C interrupts on the shared interrupt
  block, and the framers' two reset domains with blocking flags.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and the file lists `kpf_rx_framer.f`, `kpf_tx_framer.f`, `kpf_pc_decoder.f` and `kpf_odu_demapper.f` |
| `dv/model/` | transaction-level reference model of the four blocks (Python), with the decoder's floating-point reference and the demapper's GMP mapper |
| `dv/env/` | pyuvm environments, `kpf_env` for the receiver, the lock-step `kpf_tx_env` for the transmitter, `kpf_pcd_env` for the decoder and `kpf_odm_env` for the demapper |
| `dv/tests/` | top-level cocotb tests (`test_tx_*` for the transmitter, `test_pcd_*` for the decoder, `test_odm_*` for the demapper) and the model's own tests |
| `dv/loopback/` | testbench that sends the transmitter's lanes into the receiver |
| `dv/rx_odm/` | testbench of the receiver with the demapper on its block port |
| `dv/unit/` | unit testbenches of marker lock, deinterleave, instance alignment, the decoder's SISO and the demapper's channel table |
| `dv/perf/` | the decoder's coding performance run on the model |
| `dv/gate/` | RAM macro model and the reset check of the gate-level runs |
| `doc/` | format, mapping, interface, design review, test plan, layout and gate-level notes |
| `sw/` | register header for software |
| `syn/` | timing constraints and the synthesis report reader |
| `formal/` | small-size proofs |
| `pnr/` | layout settings, unit sizes, flow hooks and the layout summary |
| `mutants/` | the table of deliberate test bugs, its draw and its runner |
| `tools/` | everything that names the team's tools, see `tools/README.rst` |

## Running

The test command is `make lint test elab`. `.ci/run` installs the Python
packages and gives it to one make call with the rest of CI, as
`make -k -j N FORMAL_JOBS=N MUTANT_JOBS=N coverage lint test elab formal mutants coverage-check`
with N the number of cores. The proofs and the mutants take their jobs from
the same N slots as the simulations, so that they fill the cores beside the
long runs. `make test-tx` runs the transmitter's modules and the loopback
alone, `make test-pcd` the decoder's modules and its SISO testbenches, and
`make test-odm` the demapper's modules and unit testbenches. `make perf`
measures the decoder's coding performance on the model, outside CI, in 5 to
8 minutes.

Every top-level and unit module runs twice in CI, on the simulator in
`make test` and under Verilator in `make coverage`, except the loopback tests
(`dv/loopback`), the receiver-with-demapper tests (`dv/rx_odm`) and the four
runs from random start values, which run on the simulator only. The simulator's run is
four-state, and every block checks there that its outputs are known, with
$isunknown assertions on each top's outputs and the unknown-bit checks of
the lock-step models and the unit testbenches. Verilator is two-state and
cannot make these checks, and the simulator counts no line or branch
coverage. The decoder's modules simulate the full-size top, with 200 blocks
in each test of test_pcd_rate and test_pcd_burst.

The RTL and tests of this version, before its transmitter model took the
shared reset synchronizer model, ran `.ci/run` on a clean clone with an
empty HOME restricted by taskset to two cores of an 8-core machine. It
passed every step in 40 min 36 s of wall time and 80 min of processor time
(77 user, 3 system), against the target of 90 minutes on two cores. This
version, on all 8 cores of the same machine otherwise idle, passed in
12 min 15 s and 93 min of processor time, against the half hour aimed at.
The older figures below, of RTL and tests from before the reset and slice
configuration repairs, took more than twice that processor time on another
machine, and show how far the time can move with the machine.

That earlier version was measured by running `.ci/run` on two clean clones
at once on an 8-core machine, each with an empty HOME and restricted by taskset
to cores of its own: one to two cores, the other to the six others. Both
passed every step. The 2-core run stood still for about 8 of its minutes
near the end, when its last mutant waited for a job slot that the mutant
runner already held, until one more token was put into make's job server.
That fault of tools/jobserver.py was fixed after the run. Without the stall
the run would have taken about 97 minutes.

| Cores | Wall time | Processor time |
|---|---|---|
| 2 | 104 min 53 s | 189 min (184 user, 5 system) |
| 6 | 33 min 55 s | 199 min (194 user, 5 system) |

In the 6-core run the simulator's runs of `make test` took about 73 minutes
of the processor time, the Verilator runs of `make coverage` 40, the
Verilator model builds about 20, the proofs about 25 and the mutant runs 20.
On two cores the longest proof (kpf_lane_deskew_align_prove) took 400 s against
the limit of 1,800 s that `FORMAL_TIMEOUT` gives every proof, and the
longest module (test_pcd_burst) 460 s against the 3,600 s of
`SIM_TIMEOUT`. That version was not timed on all 8 cores. The last 8-core
run, of the version before the changes below, took 35 min 34 s and 276
minutes of processor time.

These changes brought the processor time from 276 to 199 minutes, with
every module, proof, coverage run and mutant row kept:

- The Verilator models let VPI read every signal but write only the top's
  and the counts of the register counters (tools/README.rst). The
  receiver's modules take about 57 % and the decoder's about a third of the
  processor time they took with every signal writable.
- Every Python run of a make call shares one bytecode folder.
- Each mutant's baseline comes from the run of its module in `make test`.
- The demapper's bounded map proof runs on a faster solver.
- The testbenches of the receiver and the demapper read and write ports
  without building cocotb's LogicArray objects, and run the clock in
  cocotb's C clock.

`make synth`, `make synth-tx`, `make synth-pcd` and `make synth-odm`
synthesize and time each block at full size. `make pnr`, `make pnr-tx`,
`make pnr-pcd` and `make pnr-odm` are the release checks of layout,
equivalence and gate-level runs (doc/layout.rst and doc/gate_level.rst),
and they run outside CI. The decoder is laid out unit by unit at r = 5.
tools/README.rst gives the tool that runs each step and their versions.

CI runs the default SEED of 1, under which every top-level test draws its
groups, offsets, skews, errors and decoder behaviour from the seed its class
names. `make test SEED=N` draws each of them from a seed mixed from its own
and N instead, and every test logs the seed it draws from. One module is
rerun with its results target, for example
`make SEED=3 build/test/top/test_inst_skew/results.xml`, and
`COCOTB_TEST_FILTER` picks one test of it. The unit testbenches keep their
own seeds.

## Measured results

### Receiver

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, lane input to block output, excluding the decoder port | at most 64 cycles | 25 cycles for every compared block in every test, the fixed value of the interface specification | `make test` (test_latency, test_bringup_100g, test_lane_side, test_full_load) |
| Lock time after the last lane turns valid, m = 4 | four marker periods (693 cycles) | 647 to 656 cycles | `make test` (test_bringup_100g, test_lane_side) |
| Blocks lost or duplicated at full load, every PHY kind | none | none | `make test` (test_full_load) |
| Cells, registers, macros (full size, slow corner) | | 484,189 cells, 102,427 registers, 193 fakeregfile_128x64 | `make synth` |
| Setup slack at 450 MHz (2222 ps), layout estimate | at least 0 | +21.2 ps paddr_i to pslverr_o (see the known issues), every other path +123.7 ps or more (the data path reset synchronizer through its block flag to a bit error counter) | `make synth` |
| Setup slack at 450 MHz, ideal clock, every unit | at least 0 | +31.2 ps worst (kpf_csr, the data path reset synchronizer through its block flag to a bit error counter), outputs +188.4 ps, kpf_oh_extract +218.3 ps, kpf_lane_deskew +266.6 ps, every other unit +276 ps or more | `make synth` |
| Line and branch coverage | 90% each | 99.8% lines (1841/1844), 97.8% branches (3554/3633), 175 of 175 cover-point bins | `make coverage coverage-check` |
| Proofs at small sizes | deskew release, lane map permutation, instance FIFO order | all proven, depths in formal/, the deskew alignment alarm proven unreachable from legal lane inputs, and the gearbox pad line proven to keep every block, its order and its pad | `make formal` |
| Mutants | every one killed or proven equivalent, at most two waived | 29 rows (M06 left with its line, M31 drawn in its place, and M01 left with its line when the read registers moved into kpf_apb_completer): 28 killed, 5 of them by another existing test named in the table, M19 proven equivalent, none waived | `make mutants` |
| Gate-level runs of the synthesized netlist | one top-level test passes, every control output known after reset | both passed on the netlist of this RTL (484,189 cells): bring-up at m = 4 with 3,292 blocks compared, none lost, duplicated or corrupt, each at 25 cycles, and the shared reset check with no unknown output (doc/gate_level.rst) | `make gate` (part of `make pnr`) |
| Top-level modules at another SEED | | SEED 2: 120 tests passed, none failed, every compared block at 25 cycles | `make test SEED=2` (top-level modules) |

Layout at 450 MHz, every unit at the WC and BC corners. Slack is in ps, and
cells and area leave out fill, decap and tap cells. doc/layout.rst says why
each unit runs at its size. Every unit has every net routed. The rows come
from one `make pnr` run on the RTL of release 1.0, taken before one comment
of kpf_deinterleave_gearbox was reworded. The kpf_lane_deskew and kpf_csr
rows are newer. Those two units were laid out again alone, each with its own
target, after the read path of the lane FIFOs was reworked for timing and
kpf_csr took the shared interrupt block kpf_csr_irq. The kpf_cfg_sync and
kpf_reset_sync rows are newer still, from runs of those units alone after the
configuration copy began to keep a slice's fields from its last enable and
the reset synchronizer took its fourth flop. No other receiver unit has
changed since, except in simulation checks, which synthesis leaves out.

| Unit | Size | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Target |
|---|---|---|---|---|---|---|---|---|---|---|
| kpf_am_lock | full | 5,905 | 782.0 | 695.6 | 37.7 | 1126.2 | 5.8 | 0 | equivalent | `make pnr` |
| kpf_lane_deskew | LANES=8, FIFO_DEPTH=128, LAG_MAX=128 | 23,156 | 5276.4 | 956.1 | 41.1 | 1272.7 | 4.9 | 0 | equivalent | `build/pnr/lane_deskew/equivalence.done` |
| kpf_lane_xbar | LANES=16 | 33,423 | 5089.0 | 1098.3 | 33.9 | 1293.7 | 6.2 | 0 | equivalent | `make pnr` |
| kpf_dec_port | full | 50,114 | 5505.5 | 799.0 | 42.0 | 1178.5 | 8.4 | 0 | equivalent | `make pnr` |
| kpf_deinterleave | full | 13,191 | 1904.4 | 741.0 | 47.7 | 1170.9 | 9.8 | 0 | equivalent | `make pnr` |
| kpf_oh_extract | full | 4,746 | 715.5 | 546.8 | 31.6 | 1154.2 | 5.5 | 0 | equivalent | `make pnr` |
| kpf_inst_align | SLICES=2, FIFO_DEPTH=128, LAG_MAX=128 | 22,863 | 5469.9 | 125.9 | 40.5 | 874.9 | 8.9 | 0 | equivalent | `make pnr` |
| kpf_csr | full | 28,270 | 3834.7 | 58.8 | 51.5 | 460.6 | 18.0 | 0 | equivalent | `build/pnr/csr/equivalence.done` |
| kpf_cfg_sync | full | 2,909 | 340.1 | 1225.2 | 10.2 | 1367.2 | 10.5 | 0 | equivalent | `build/pnr/cfg_sync/equivalence.done` |
| kpf_reset_sync | full | 12 | 1.7 | 1309.6 | 15.0 | 1412.3 | 8.8 | 0 | equivalent | `build/pnr/reset_sync/equivalence.done` |

### Transmitter

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, block acceptance to the lane word with its last bit, ready and valid high | at most 32 cycles, the bound of the interface specification | 9 to 13 cycles for every block accepted after the start and 11 to 14 cycles from the start for the blocks accepted before it, in 1 x 100G, 2 x 200G and 1 x 800G at M = 4 and 1 x 100G at M = 255 | `make test` (test_tx_latency) |
| Lane words with ready high on every lane | a new word on every lane in every cycle, no underrun while valid is high | every lane word equal to the model in every cycle, none missing, no underrun, every PHY kind and NPHY 1 to 8 | `make test` (test_tx_full_load) |
| Lane words, ready, irq against the model | every lane word, every cycle | 65 tests passed (the `test_tx_*` modules, their run from random start values and the loopback), none failed, with every lane word, `blk_ready_o` and `irq_o` compared in every cycle | `make test` (test_tx_* modules) |
| Loopback into the receiver | every lane locks, 20 frames per instance equal, IDs and diagnostic bits captured, no alarm | 3 of 3 passed: 4 x 200G, a mix filling all 32 lanes, staggered PHY readies | `make test` (loopback/test_loopback) |
| Cells, registers (full size, slow corner) | | 140,110 cells, 29,533 registers | `make synth-tx` |
| Setup slack at 450 MHz (2222 ps), full size | at least 0 | +123.7 ps ideal clock (paddr_i to pslverr_o) and +48.6 ps layout estimate (pwdata_i to pslverr_o), every unit +123.7 ps or more on the ideal clock | `make synth-tx` |
| Proofs at small sizes | gearbox order and marker emptiness, timers of a PHY equal, skid bounds, no block taken while disabled | all proven by k-induction at depth 2 (doc/test_plan.rst, Transmitter) | `make formal` |
| Mutants | every one killed or proven equivalent, at most two waived | 30 rows (M32 to M61): 29 killed, 5 of them by another existing test named in the table, M42 waived with its reason | `make mutants` |
| Gate-level runs of the synthesized netlist | one top-level test passes, every control output known after reset | both passed on the netlist of this RTL (140,110 cells): test_tx_latency.Latency100G with 1,298 cycles compared and 631 blocks at 9 to 14 cycles, and the shared reset check from unknown state with no unknown output (doc/gate_level.rst) | `make gate-tx` (part of `make pnr-tx`) |
| Line and branch coverage | 90% each | 100% lines (637/637), 99.8% branches (3560/3567), 33 of 33 cover-point bins | `make coverage coverage-check` |

Layout of the transmitter at 450 MHz, every unit at full size at the WC and BC
corners, from one `make pnr-tx` run on the RTL of release 1.0. The kpf_tx_csr
row is newer. That unit was laid out again alone, with its own target, after
it took the APB completer and then the interrupt block kpf_csr_irq, both
shared with the receiver. The kpf_tx_timer, kpf_tx_cfg_sync and
kpf_reset_sync rows are from later runs of those units alone, on the RTL in
which the configuration copy keeps a slice's fields from its last enable and
the reset synchronizer has four flops. kpf_tx_blk_source changed after
release 1.0 too, when the OH blocks took their MFAS from the timer, and its
row is from before that change. Slack is in ps.

| Unit | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Target |
|---|---|---|---|---|---|---|---|---|---|
| kpf_tx_timer | 658 | 92.6 | 545.3 | 15.8 | 787.5 | 12.9 | 0 | equivalent | `build/pnr/tx_timer/equivalence.done` |
| kpf_tx_blk_source | 6,041 | 767.0 | 759.2 | 34.0 | 803.2 | 14.2 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_gearbox | 9,810 | 1,327.1 | 279.1 | 39.2 | 570.9 | 14.0 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_lane_mux | 21,588 | 2,500.6 | 1,004.3 | 25.6 | 1,269.1 | 11.3 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_marker | 975 | 125.5 | 731.7 | 36.6 | 1,133.2 | 19.1 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_csr | 14,177 | 2,015.8 | 146.3 | 56.8 | 505.7 | 15.6 | 0 | equivalent | `build/pnr/tx_csr/equivalence.done` |
| kpf_tx_cfg_sync | 5,120 | 624.8 | 1,238.0 | 21.3 | 1,374.7 | 7.6 | 0 | equivalent | `build/pnr/tx_cfg_sync/equivalence.done` |
| kpf_reset_sync | 12 | 1.7 | 1,309.6 | 15.0 | 1,412.3 | 8.8 | 0 | equivalent | `build/pnr/reset_sync/equivalence.done` |

### Decoder

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, last input beat to first output beat | at most 256 cycles, the bound of the interface specification | 201 to 224 edges for every block of the rate and burst tests, and 202 for every block at full rate | `make test` (test_pcd_rate, test_pcd_burst) |
| Sustained rate, input valid in every cycle | one block per 64 cycles | 200 blocks over 12,796 cycles at the output (63.98 cycles per block), and 63.96 to 64.04 over the 200 blocks that follow each burst | `make test` (test_pcd_rate, test_pcd_burst) |
| Blocks lost, repeated or out of order | none | none, with every output field, `irq_o` and every APB completion compared with the model at every edge: 35 top-level tests passed, none failed (34 tests and the run from random start values) | `make test` (test_pcd_* modules) |
| SISO lines against the model's line decoder | every line | 8 of 8 tests passed at r = 7 and 8 of 8 at r = 5 | `make test` (pcd_siso_r7, pcd_siso_r5) |
| Coding performance at an output BER of 1e-4, BPSK over AWGN | the bit-exact model within 0.5 dB of a floating-point Chase-Pyndiah decoder of the same code, p and iterations | model 4.23 dB Eb/N0 (input BER 1.55e-2), floating point 4.03 dB (1.74e-2), 0.19 dB apart | `make perf` |
| Cells, registers (full size, r = 7, slow corner) | registers about 800,000 in the plan, no limit | 3,266,003 cells, 769,270 registers (0.96 of the plan): arrays 442,368, input buffers 131,086, SISOs 163,008, output 32,348, registers and schedule 452, synchronizers 8 | `make synth-pcd` |
| Setup slack at 450 MHz (2222 ps), full size | at least 0 in every unit, ideal clock and layout estimate | +295.0 ps ideal clock (csr, the data path reset synchronizer through its block flag to a counter) and +8.7 ps layout estimate (the schedule's tag register), every unit +295.0 ps or more on the ideal clock and +8.7 ps or more on the estimate, the SISOs +25.0 ps or more | `make synth-pcd` |
| Layout at r = 5, every unit at WC and BC | every net routed, no router DRC, no negative setup or hold slack, each routed netlist equal to its RTL | 7 of 7 units passed (pcd_csr, pcd_sched, pcd_siso, pcd_out, pcd_in, pcd_array, reset_sync), least setup slack 245.3 ps (pcd_array, WC), least hold slack 4.4 ps (pcd_siso, BC) | `make pnr-pcd` |
| Proofs at r = 3 (arrays also at r = 5) | codewords, array transposition, start order and wait, window ownership, output order, each also an assertion in simulation | 12 tasks passed, none bounded: k-induction at depth 2 with its induction step, or abc pdr, and 4 covers reached (doc/test_plan.rst, Decoder proofs) | `make formal` |
| Line and branch coverage | 90% of the decoder's RTL | 100% of lines (928/928) and of branches (1879/1879) after 4 exclusions of 23 points, each with its reason in dv/coverage/pcd_exclusions.txt, over 50 tests under Verilator | `make coverage coverage-check` |
| Cover points of the test plan | every bin hit or excluded with its reason | 32 of 32 bins hit, 7 excluded (more than 10 valid candidates, a line without a competitor) | `make coverage coverage-check` |
| Gate level at r = 5, synthesized netlist | one top-level test and the reset check from unknown state pass | test_pcd_corners.SingleAndDoubleErrors and test_pcd_reset_x passed on the netlist of this RTL (234,410 cells) and on the RTL; at full size the netlist would need about 33 GB (doc/gate_level.rst) | `make gate-pcd`, `make gate-pcd-rtl` |
| Mutants | every one killed or proven equivalent, at most two waived | 30 rows (M62 to M91): 29 killed, one of them (M86) by another existing test named in the table, M73 proven equivalent by `mutants/prove.py M73`, none waived | `make mutants` |

### Demapper

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Throughput | a block on every port in every cycle, sustained, no word lost or duplicated | every port valid in every cycle with 64 channels over all 128 slots in five groups, Cm = 0 and Cm = Pm among them: every word equal to the model at every edge and to the client blocks the mapper placed, none lost or repeated; also with valid gaps | `make test` (test_odm_full_load) |
| Latency, block to word and OH block to JC event | fixed, at most 8 cycles | 6 edges on every one of 35,452 full-load words, and every JC event 7 edges after its OH block, compared at every edge | `make test` (test_odm_full_load, every test_odm_* module) |
| Bring-up | every channel with good JCs delivers from the second multiframe start after its group's first block, at most 32 frames | the first RUN multiframe starts 16 frames after the first block for a start at t = 0 and 32 - t frames for t = 1 to 15 (at most 31), with channels of 1, 3, 8, 16 and 36 slots | `make test` (test_odm_bringup) |
| Reconfiguration | a commit leaves every channel of the other groups and every unchanged channel of the same group bit-exact | channels added, removed, resized and moved between groups of different m, every other channel compared word for word throughout | `make test` (test_odm_reconfig) |
| Top-level tests against the model | every word, event, APB completion and `irq_o` at every edge | 24 tests in 10 modules and the run from random start values, the 12 tests of the channel table testbench, and 3 tests of the receiver driving the demapper, all passed in the `make test` of `.ci/run` (40 passed, none failed) (doc/test_plan.rst, ODU demapper) | `make test` (test_odm_*, odm_gmp, rx_odm) |
| Cells, registers (full size, slow corner) | registers about 20,000 in the plan, no limit | 145,611 cells, 35,422 registers (1.77 times the plan): channel table 10,441, slot overhead 6,237, maps 6,088, output lanes 5,056, frame 4,912, registers 2,680 | `make synth-odm` |
| Setup slack at 450 MHz (2222 ps), full size | at least 0 in every unit, ideal clock and layout estimate | +69.1 ps ideal clock and +35.0 ps layout estimate, both from pwdata_i to pslverr_o, every unit +280.4 ps or more on the ideal clock | `make synth-odm` |
| Layout, every unit at full size, WC and BC | every net routed, no router DRC, no negative setup or hold slack, each routed netlist equal to its RTL | 7 of 7 units passed (doc/layout.rst), least setup slack 38.0 ps (kpf_odm_csr, WC), least hold slack 5.4 ps (kpf_odm_gmp, BC) | `make pnr-odm` |
| Gate level, full-size synthesized netlist | one top-level test and the reset check from unknown state | test_odm_full_load.FullLoadEveryCycle (8,645 cycles, 15,569 words and 162 JC events, every word at 6 edges) and test_odm_reset_x passed on the full-size netlist of this RTL (145,611 cells) and on the RTL (doc/gate_level.rst) | `make gate-odm`, `make gate-odm-rtl` |
| Proofs at small sizes | accumulator balance, no word outside RUN or for a squelched channel, one map per multiframe and one group per channel, words in order at the fixed latency | accumulator, squelch and word order proven by k-induction, maps proven under an assumption that stands for the register block's refusal rule and checked without it by a bounded proof of depth 30 (doc/test_plan.rst, Demapper proofs) | `make formal` |
| Line and branch coverage | 90% of the demapper's RTL | 99.6% of lines (1115/1120) and 99.7% of branches (893/896) after 3 exclusions of 36 points, each with its reason in dv/coverage/odm_exclusions.txt, from the Verilator runs of `.ci/run` on this RTL | `make coverage coverage-check` |
| Cover points of the test plan | every bin hit or excluded with its reason | 71 of 71 bins hit, none excluded | `make coverage coverage-check` |
| Mutants | every one killed or proven equivalent, at most two waived in the table | 30 rows (M93 to M122): 28 killed, two of them by another test named in the table, M107 and M115 proven equivalent by `mutants/prove.py`, none waived | `make mutants` |

## Release

After the four releases, three faults were mended in RTL that had been laid
out. The VERSION registers did not change.

- The reset synchronizer decoded its block flag from the flop that samples
  the asynchronous reset input, so the flag could be undecided for a cycle.
  It now has four flops, takes the flag from the second to the fourth and
  the internal reset from the third, and every reset edge of the four
  blocks is one edge later than before (the Resets sections of the four
  interface specifications). No timing exception was added for the flag.
- After a short register reset the demapper compared the accepted TSO of
  every slot with the emptied active map before the disable had cleared the
  TSO persistence, and raised MSIM. The slot overhead now holds its copy of
  the active map for two edges after the register reset.
- Both framers' data path copies of the slice configuration cleared KIND,
  NPHY, BASE, M and GROUP together with EN. In the last running cycle of a
  stopping group the transmitter then compared each slice with its own lane
  0 and missed a ready mismatch between the slices of a PHY. Both copies now
  keep a slice's fields from its last enable.

Two simulation checks were mended with them. The interrupt block's
a_event_sets expected an event at the edge that removes the register reset
to set its bit, and the demapper's idle-lane checks began one edge before
its data path reset asserts. The interface specifications also close some
gaps: the receiver's register lag bound, drain edges and unused write bits,
the first APB transfer after a register reset, and several rules of the
demapper's and the decoder's registers.

We ran these on that RTL:

- `.ci/run` on clean clones with an empty HOME on 8 cores, twice: lint with
  the format check, `make test` (600 passed, none failed, none listed as known:
  156 of the receiver, 65 of the transmitter with the loopback, 51 of the
  decoder, 40 of the demapper and 288 model tests), elaboration of the four
  tops, `make formal` (all 45 proofs passed), `make coverage coverage-check`
  (every block passed, figures in the tables above) and `make mutants`
  (120 rows, 115 killed, M42 waived, and M19, M73, M107 and M115 surviving
  with the equivalence verdicts of the table, whose proofs were not run
  again because their units did not change).
- `make synth`, `make synth-tx`, `make synth-pcd` and `make synth-odm`: the
  figures of the tables above, every unit with positive slack on the ideal
  clock and the layout estimate.
- The layouts of the changed units alone, each routed without DRC or
  negative slack at WC and BC and proved equal to its RTL: kpf_reset_sync,
  kpf_cfg_sync, kpf_tx_cfg_sync, kpf_tx_timer and kpf_odm_jc
  (doc/layout.rst). No ECO was used.
- `make gate`, `make gate-tx`, `make gate-pcd` and `make gate-odm`: both
  checks passed on each netlist of this RTL, and `make gate-rtl`,
  `make gate-tx-rtl`, `make gate-pcd-rtl` and `make gate-odm-rtl` gave the
  same figures on the RTL (doc/gate_level.rst).

We did not run the whole `make pnr`, `make pnr-tx`, `make pnr-pcd` or
`make pnr-odm` again, or the top-level modules at another SEED. `.ci/run`
on two cores passed on this RTL in 40 min 36 s (see Running). The per-file
coverage tables of doc/test_plan.rst are from
earlier runs.

This is release 1.0 of kpf_odu_demapper. Every feature of its plan is in the
RTL and wired, no test is listed as a known failure, and the VERSION register
reads 0x0001_0000, as KPF_ODM_VERSION_VALUE in sw/kpf_odu_demapper_regs.h
does. We ran these on the RTL of this release:

- `.ci/run` on clean clones with an empty HOME, on two and on six cores (see
  Running): lint with the format check, `make test` (572 passed for the four
  blocks, 35 of them the demapper's, none failed, none listed as known),
  elaboration of the four tops, `make formal` (all 45 proofs passed, 10 of
  them the demapper's), `make coverage coverage-check` (every block passed,
  the demapper with 99.5 % of lines, 99.7 % of branches and 71 of 71 cover
  bins) and `make mutants` (120 rows, 115 killed, M19, M73, M107 and M115
  proven equivalent, M42 waived).
- `make synth-odm`: 143,262 cells, +154.0 ps on the ideal clock and +36.6 ps
  on the layout estimate.
- `make PNR_ODM_UNITS=odm_csr pnr-odm`: kpf_odm_csr laid out again at full
  size, routed, without DRC or negative slack and proved equal to its RTL.
  The other six units were laid out on RTL that has since changed only in
  simulation checks (doc/layout.rst).
- `make gate-odm` and `make gate-odm-rtl`: both checks passed on the
  full-size netlist of this RTL and on the RTL.

We did not lay out the demapper whole, simulate a routed netlist or a
netlist with timing, or run the demapper's tests at another SEED in CI.

This is release 1.0 of kpf_pc_decoder. Every feature of its plan is in the
RTL and wired, no test is listed as a known failure, and the VERSION
register reads 0x0001_0000, as KPF_PCD_VERSION_VALUE in
sw/kpf_pc_decoder_regs.h does. We ran these on the RTL of this release:

- `make test-pcd` and `make test-model`: 49 passed for the decoder (33
  top-level tests with the run from random start values, and 16 SISO unit
  tests), 198 model tests passed, none failed, none listed as known.
- `make synth-pcd`: the whole decoder at full size, with every unit at
  +274.0 ps or more on the ideal clock and +4.8 ps or more on the layout
  estimate.
- `make pnr-pcd`: every unit laid out at r = 5 at WC and BC with every net
  routed, no router DRC and no negative setup or hold slack, every routed
  netlist proved equal to its RTL, and both gate-level checks passed on the
  synthesized netlist at r = 5.
- The decoder's part of `make coverage coverage-check` (all 48 tests under
  Verilator passed, every line and branch hit after the exclusions, all
  cover bins hit).
- `.ci/run` on a clean clone with an empty HOME: lint with the format check,
  `make test` (459 passed for the three blocks, none failed, none listed as
  known), elaboration of the three tops, `make formal` (all 35 proofs
  passed, 12 of them the decoder's), `make coverage coverage-check` (every
  block passed) and `make mutants` (90 rows, 87 killed, M19 and M73 proven
  equivalent, M42 waived).

After that `.ci/run` the documentation changed, and one model function
took over the reading of r from the input width for the environment and the
decoder's reset check, after which `make test-model`, test_pcd_clean,
test_pcd_registers, `make gate-pcd` and `make gate-pcd-rtl` passed again.
The reset checks from unknown state of all three blocks then took the idle
APB inputs from their shared bench, and the decoder's cover points their
line figures from one collector. The reset checks passed again on the RTL
of each block and on the netlists of the transmitter and the decoder, and
test_pcd_cover and test_pcd_corners under Verilator sampled the same bins.
The receiver's netlist reset check (41 minutes) was not run again.
kpf_pcd_csr then took its interrupt registers from the shared kpf_csr_irq.
On that RTL test_pcd_registers, test_pcd_resets, its run from random start
values and test_pcd_cov_counters passed, `make synth-pcd` gave the figures
of the table, pcd_csr was laid out again alone (doc/layout.rst), and both
checks of `make gate-pcd` passed on the new netlist at r = 5.
`make perf` last ran
before the model took the hook that samples its line decoding for the cover
points, which changes no result. We did not lay out the decoder at r = 7 or
in one piece, simulate a netlist at full size, a routed netlist or a netlist
with timing, or run the decoder's tests at another SEED in CI.

This is release 1.0 of kpf_tx_framer. Every feature of its plan is in the
RTL and wired, no test is listed as a known failure, and the VERSION register
reads 0x0001_0000, as KPF_TX_VERSION_VALUE in sw/kpf_tx_framer_regs.h does.
We ran these on the RTL of this release:

- `.ci/run` on a clean clone with an empty HOME: lint with the format check,
  `make test` (328 passed, none failed, none listed as known, 58 of them the
  transmitter's), elaboration of both tops, `make formal`,
  `make coverage coverage-check` and `make mutants`.
- `make pnr-tx`: every transmitter unit laid out at 450 MHz at WC and BC with
  every net routed, no router DRC and no negative setup or hold slack, every
  routed netlist proved equal to its RTL, and both gate-level checks passed
  on the synthesized full-size netlist. Simulation checks were added to the
  top and the gearbox after it, which synthesis leaves out.

After release 1.0, the reset check from unknown state moved into a bench
shared with the receiver's, kpf_tx_csr took the APB phases and read
registers it shares with the receiver from kpf_apb_completer, and the OH
blocks took their MFAS from the timer instead of counting their own. The
VERSION register did not change. On that RTL we ran `make lint elab`, `make test` (328 passed,
none failed, none listed as known, 58 of them the transmitter's), the 11
transmitter proofs of `make formal`, `make mutants`, `make synth-tx`, the
layout of kpf_tx_csr alone, and `make gate-tx` and `make gate-tx-rtl` (both
checks passed on the netlist and on the RTL). `.ci/run` on a clean clone
then passed lint, `make test` (457 passed for the three blocks), elaboration,
`make formal` and `make coverage coverage-check` (the coverage row above).
The layouts of kpf_tx_timer and kpf_tx_blk_source were not run again.
kpf_tx_csr then took its interrupt registers from the shared kpf_csr_irq.
On that RTL the register, reset and cover modules of the transmitter and its
run from random start values passed, `make synth-tx` gave the figures of the
table again, kpf_tx_csr was laid out again alone, and both checks of
`make gate-tx` passed.

We did not lay out the whole transmitter in one piece, simulate a routed
netlist or a netlist with timing, run the transmitter's tests at another
SEED in CI, or run the loopback under Verilator.

This is release 1.0 of kpf_rx_framer. Every feature of the requirements is in
the RTL, no test is listed as a known failure, and the VERSION register reads
0x0001_0000, as KPF_VERSION_VALUE in sw/kpf_rx_framer_regs.h does.

We ran these on the RTL of this release:

- `.ci/run` on a clean clone with an empty HOME: lint with the format check,
  `make test` (230 passed, none failed, none listed as known), elaboration,
  the 12 proofs of `make formal`, `make coverage coverage-check` and
  `make mutants`.
- `make pnr`: every unit laid out at 450 MHz at WC and BC with every net
  routed, no router DRC and no negative setup or hold slack, every routed
  netlist proved equal to its RTL, and both gate-level checks passed on the
  synthesized full-size netlist.
- The top-level modules at SEED 2 (120 passed).

After release 1.0, kpf_csr took its APB phases and read registers from
kpf_apb_completer, which the transmitter shares, and the reset check from
unknown state moved into the bench it shares with the transmitter's. The
VERSION register did not change. On that RTL we ran `make lint elab`,
`make test` (328 passed for both blocks, none failed, none listed as known),
`make mutants`, `make synth`, the layout of kpf_csr alone, and `make gate`
and `make gate-rtl` (both checks passed on the netlist and on the RTL). The
synthesis missed the ideal clock by 13.9 ps in kpf_lane_deskew.
`.ci/run` on a clean clone then passed lint, `make test` (457 passed for
the three blocks), elaboration, the proofs of `make formal` and
`make coverage coverage-check` (the coverage row above). The top-level
modules at SEED 2 were not run again.

Then kpf_lane_deskew took the read decision of a PHY from its armed lane set
alone, and each lane FIFO works out its next counts and skid loads for both
values of the read strobe, which arrives late. The interrupt status, enable
and request of all three register blocks moved into the shared
kpf_csr_irq, and the three cover hooks took their wrapping of the test
runner from dv/env/kpf_cover_hook.py. Neither change shows at the ports. On
that RTL we ran `make lint elab`, the register, reset and interrupt modules
of the three blocks with their runs from random start values, the deskew
modules test_bringup_100g, test_lane_side, test_latency and test_inst_skew,
the five lane deskew proofs of `make formal`, `make synth` (the rows
above), the layouts of kpf_lane_deskew and kpf_csr alone, and `make gate`
(both checks passed on the new netlist, doc/gate_level.rst). `make test`
then passed 562 tests with none failed (154 of the receiver,
58 of the transmitter with the loopback, 49 of the decoder, 27 of the ODU
demapper and 274 model tests).
`make gate-rtl`, `make mutants`, `make coverage coverage-check`, the other
proofs and the top-level modules at SEED 2 were not run again. The mutant
rows on the changed files took their new line numbers only.

We did not lay out the full design in one piece, simulate a routed netlist or
a netlist with timing, pair registers one to one in the equivalence checks,
or run more than one seed in CI. The known issues below list what remains.

## Known issues

Demapper:

- An OH block taken at the edge `L` of a register reset that makes a new TSO
  accepted is compared, for MSIM, with the active map from before the reset,
  because the slot overhead holds its copy of the map for two edges. The
  model compares it with the emptied map. The two differ only when the new
  TSO equals the old entry or is unassigned over an assigned one. No test
  reaches this case, and the specification does not say whether that MSIM
  change is one of the events that blocks taken from `L` on do not leave.
- It has 35,422 registers against the plan's 20,000, mostly the delay
  registers that give every status change its exact edge (the channel table
  keeps three stages of 16 bits per channel) and the pipeline of 8 lanes of
  257 bits. The plan's figure is no limit.
- The map proof at small size holds by k-induction only under the assumption
  that groups which are enabled, claim a channel or have a commit pending
  never share a port, which is the register block's own rule. Without it,
  the rule is checked by a bounded proof of depth 30. The frame and JC units
  are in no proof, and the count of data rounds of a whole multiframe is
  proven only for Pm up to 15.
- The channel table's testbench takes its expected values from a Python
  reading of the entry rules kept in the bench itself, written from the
  specification, not from the block's model.
- The receiver-with-demapper file list `dv/rx_odm/kpf_rx_odm_tb.f` repeats
  the two blocks' lists and must follow any change of either.
- From the project's own transmitter every provisioned channel raises LOJ and
  MSIM and carries nothing, because the transmitter has no client overhead
  input. This is the specified behaviour until a mapper exists.

Decoder:

- The decoder is laid out only at r = 5, unit by unit, because one array at
  r = 7 is about 628,000 cells. At full size it is synthesized and timed
  whole, where the least margin is +8.7 ps on the layout estimate, in the
  schedule's tag register, and +25.0 ps from a SISO's alpha register
  through the scaling of W to the magnitude of R'. Earlier runs of nearly
  the same RTL gave +4.8 and +14.1 ps on the SISO path, because synthesis
  trades spare time for area differently from run to run. The full-size
  arrays and SISOs were never placed, so these margins are estimates only.
- The gate-level runs use the synthesized netlist at r = 5 and zero delay.
  At full size the netlist would need about 33 GB and its reset check 2 to 3
  hours (doc/gate_level.rst).
- The proofs run at r = 3 (the arrays also at r = 5). Delivery in arrival
  order is proved as a chain of three unit proofs, not end to end, and the
  held output case, the input spacing rule, the register path of the tables
  and the count of corrected bits are not proved. Assertions check them in
  simulation.
- A position without a competitor takes beta with the decision's sign as its
  extrinsic value, not the soft output less R' that the plan gives. With the
  plan's rule every clean block came out uncorrectable (review case PR-5).
- At full size the simulator runs about 20 to 30 ms a cycle while blocks are
  decoding, and Verilator about as fast, so test_pcd_rate and test_pcd_burst
  take 7 to 11 minutes each in `make test` and `make coverage`.
- No block-level test runs below r = 7 in `make test`. The rule that blocks
  end at least 64 edges apart there is checked by the assertion
  a_no_overwrite, and assumed by the schedule proof.
- A line has 8, 9 or 10 valid candidates and always has a competitor, so six
  bins of the candidate count and one of the competitor count are excluded
  with the argument of doc/test_plan.rst, which was checked with the model
  exhaustively at r = 3 and r = 5 only.
- The SystemVerilog cover points in the RTL are not counted by the
  simulator. The decoder's cover points are sampled from the models that run
  in lock step beside the design instead.
- STATUS.BUSY is compared with the register model in the register and reset
  tests only.
- The AWGN points of test_pcd_awgn are picked at run time from a sweep of the
  model on a fixed seed, so they move if the model changes.

Transmitter:

- Mutant M42 is waived: the reset value of the timer's wrap flag is rewritten
  at the first edge after reset while the timer is idle, so it never reaches
  an output, but the induction of `mutants/prove.py` cannot show it.
- The gearbox proof runs against a word stream that the harness steps through
  the period, not against the timer, and follows a watched bit only to its
  landing right after its take. The order of a bit held past a whole chunk is
  not proven, and rests on the lock-step comparison of every lane word.
- The proof that a disabled slot takes no block assumes that the slot's
  enable in the registers falls no later than its data path copy, as the
  register block and the configuration copy make it. A copy that fell first
  would let the registered ready stay high for one cycle.
- Five branch points of the slice-0 timer cannot run, because slice 0 is
  always the first PHY of its group. They are not excluded, because the
  exclusions work by line and would also remove the other seven slices'
  points.
- The loopback tests drive one ready for all lanes of a PHY. What a PMA
  receives when the readies of a PHY differ is not defined, so that case is
  tested against the model only.
- The transmitter's setup margins are thin on the APB path: +48.6 ps on the
  layout estimate of `make synth-tx` from pwdata_i to pslverr_o, through the
  group configuration check shared with the receiver (+5.0 ps in an earlier
  run of nearly the same RTL), and +146.3 ps at WC in the kpf_tx_csr
  layout. Synthesis trades spare time for area, so these margins
  move from run to run. About a third of the cells of the kpf_tx_lane_mux
  layout (7,846 of 21,588) are hold buffers on its registered inputs, for the
  same reason as in kpf_dec_port.
- The gate-level run of the transmitter covers one test, on the synthesized
  netlist at zero delay. The whole transmitter was not laid out in one piece.

Receiver:

- The row pads reach the deinterleave beside the data, not with it. A PHY's
  pads change only when its lanes start again after a teardown, at least one
  marker period later, while the teardown reaches the deinterleave within
  DEC_LATENCY plus a few cycles, so the pads are steady while the slot is in
  frame. This is argued and checked by an assertion in simulation
  (a_pads_held_in_frame), not proven.
- The fixed latency of 25 cycles holds by the interface specification when the
  lanes of a PHY share one bit offset. With different bit offsets the pads come
  from the last lane to start, and the specification allows one cycle either
  way. Every test measured 25 cycles for every block, also with drawn offsets,
  but no proof covers it.
- The proof that the lane deskew alignment alarm never fires runs at 8 lanes
  with 4-deep FIFOs. It assumes that a locked lane tags its markers at the
  positions its period counter predicts and that every lane of a home slice
  has the same m. Both are argued from kpf_am_lock, kpf_lane_xbar and the
  registers, not proven. The proof takes about 5 minutes of `make formal`.
- Mutant M19 survives its test and is proven equivalent (a 3-bit counter
  that counts down from 0 reaches 4 in the same four steps). The proof takes
  about 21 minutes, so `make mutants` uses the recorded verdict and
  `python3 mutants/prove.py M19` reruns it outside CI.
- About 27,000 of the 50,114 cells of the kpf_dec_port layout are hold
  buffers on its registered inputs, because the minimum input delay of the
  SDC is taken from the clock edge at the port. A chip-level budget for the
  decoder interface is needed.
- The layout estimate of `make synth` keeps only +21.2 ps from paddr_i to
  pslverr_o. The refusal of a write is decoded from its address and data in
  the access cycle, between 660 ps of input and of output delay, and
  synthesis gave this path between +3.1 and +21.2 ps in runs that differed
  only elsewhere in the RTL. Registering the refusal would move it to the
  first access cycle, where a configuration that is still draining can give
  a different answer. In the unit layouts the worst setup slack is +58.8 ps
  at WC (kpf_csr), and the worst hold slack +4.9 ps at BC (kpf_lane_deskew).
- The equivalence check of `make pnr` leaves registers free rather than
  paired one to one.
- The gate-level runs use the synthesized netlist at zero delay, not a routed
  netlist, and take about two hours (the bring-up took 80 minutes of
  simulation and the reset check 41, on a machine shared with other runs).
  Each reset alone from unknown state leaves
  some outputs unknown, because the specification gives no outputs for a
  domain that was never reset, so `make gate` tries each reset alone only
  after both have been through a reset (doc/gate_level.rst).
- SEED does not change the stimulus of the unit testbenches.
- The model predicts when a group aligns from windows that the interface
  specification gives for lane lock, arming and the end of WAIT. The tests
  that use the prediction choose their stimulus clear of the window edges, so
  each expects exactly one target frame, and no test probes a window's edge.
- The instance skew tests and some corner tests measure no latency.
- test_inst_skew runs 38 tests and takes 7 to 12 minutes, the longest module
  of `make test`.
- GRP_STATUS bit 5 (map committed) stays set while a lane of the group is
  unlocked and through a commit that changes the map, so a map change has no
  edge of its own in the registers. It shows only through the armed bits and
  the lane status.
- The specification gives the map error no edge of its own. The RTL raises
  it at the edge at which a commit would take place, and its interrupt bit
  one edge later.
- Since the configuration copy keeps a slice's fields from its last enable,
  a lane skew or alignment alarm in the cycle after a disable or a register
  reset counts for the stopping group, where it counted for group 0 before.
  This was found by reading the RTL, and no test reaches that cycle.
- No receiver test checks at the ports that lane and decoder words are taken
  from the fourth edge at which `rst_ni` is sampled high, and none of the four
  specifications gives the edge at which an APB transfer that waited through
  a register reset completes, so the tests only check that it completes
  after the release.
