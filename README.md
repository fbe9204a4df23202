# Kapfenberg-FRM client framers and line decoder

This repository holds blocks of an 800G metro transponder: the two group
framers of the client side and the product-code decoder of the line side,
each a block of its own with its own top, file list, register map, interface
specification and tests. The framers speak one line format of our own
(doc/format.rst), and the decoder corrects a product code of our own
(doc/pcd_code.rst). Neither claims conformance to an ITU-T recommendation.

| Block | Top and file list | Interface specification | Register header |
|---|---|---|---|
| Receive group framer | `kpf_rx_framer`, `rtl/kpf_rx_framer.f` | doc/interface.rst | `sw/kpf_rx_framer_regs.h` |
| Transmit group framer | `kpf_tx_framer`, `rtl/kpf_tx_framer.f` | doc/tx_interface.rst | `sw/kpf_tx_framer_regs.h` |
| Product-code decoder | `kpf_pc_decoder`, `rtl/kpf_pc_decoder.f` | doc/pcd_interface.rst, with the code in doc/pcd_code.rst | `sw/kpf_pc_decoder_regs.h` |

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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and the file lists `kpf_rx_framer.f`, `kpf_tx_framer.f` and `kpf_pc_decoder.f` |
| `dv/model/` | transaction-level reference model of the three blocks (Python), with the decoder's floating-point reference |
| `dv/env/` | pyuvm environments, `kpf_env` for the receiver, the lock-step `kpf_tx_env` for the transmitter and `kpf_pcd_env` for the decoder |
| `dv/tests/` | top-level cocotb tests (`test_tx_*` for the transmitter, `test_pcd_*` for the decoder) and the model's own tests |
| `dv/loopback/` | testbench that sends the transmitter's lanes into the receiver |
| `dv/unit/` | unit testbenches of marker lock, deinterleave, instance alignment and the decoder's SISO |
| `dv/perf/` | the decoder's coding performance run on the model |
| `dv/gate/` | RAM macro model and the reset check of the gate-level runs |
| `doc/` | format, interface, design review, test plan, layout and gate-level notes |
| `sw/` | register header for software |
| `syn/` | timing constraints and the synthesis report reader |
| `formal/` | small-size proofs |
| `pnr/` | layout settings, unit sizes, flow hooks and the layout summary |
| `mutants/` | the table of deliberate test bugs, its draw and its runner |
| `tools/` | everything that names the team's tools, see `tools/README.rst` |

## Running

The test command is `make lint test elab`, which `.ci/run` calls after
installing the Python packages. It lints, tests and elaborates the three
blocks. CI also runs `make formal`, `make coverage`, `make coverage-check` and
`make mutants`. `make test-tx` runs the transmitter's modules and the
loopback alone, and `make test-pcd` the decoder's modules and its SISO
testbenches. `make perf` measures the decoder's coding performance on the
model, outside CI, in 5 to 8 minutes.

CI aims at half an hour but takes longer. On a machine of 8 cores with
little else running, `.ci/run` on a clean clone of the decoder's release
took 48 minutes, about 17 of them in `make test` and 13 in `make formal`.
The decoder's modules simulate the full-size top, and test_pcd_rate and
test_pcd_burst, with 200 blocks in each test, take 7 to 11 minutes each on
the simulator and under Verilator. `make synth`, `make synth-tx` and
`make synth-pcd` synthesize and time each block at full size. `make pnr`,
`make pnr-tx` and `make pnr-pcd` are the release checks of layout,
equivalence and gate-level runs (doc/layout.rst and doc/gate_level.rst), and
they run outside CI. The decoder is laid out unit by unit at r = 5. tools/README.rst gives the tool
that runs each step and their versions.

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
| Cells, registers, macros (full size, slow corner) | | 483,826 cells, 102,425 registers, 193 fakeregfile_128x64 | `make synth` |
| Setup slack at 450 MHz (2222 ps), layout estimate | at least 0 | +18.4 ps paddr_i to pslverr_o, +54.4 ps (kpf_lane_deskew, armed_q to a lane FIFO's RAM count) | `make synth` |
| Setup slack at 450 MHz, ideal clock, every unit | at least 0 | not met: -13.9 ps worst (kpf_lane_deskew, armed_q to a lane FIFO's RAM count), kpf_csr +161.5 ps, kpf_inst_align +194.7 ps (see the known issues) | `make synth` |
| Line and branch coverage | 90% each | 99.8% lines (1802/1805), 97.8% branches (3548/3627), 175 of 175 cover-point bins | `make coverage coverage-check` |
| Proofs at small sizes | deskew release, lane map permutation, instance FIFO order | all proven, depths in formal/, the deskew alignment alarm proven unreachable from legal lane inputs, and the gearbox pad line proven to keep every block, its order and its pad | `make formal` |
| Mutants | every one killed or proven equivalent, at most two waived | 29 rows (M06 left with its line, M31 drawn in its place, and M01 left with its line when the read registers moved into kpf_apb_completer): 28 killed, 5 of them by another existing test named in the table, M19 proven equivalent, none waived | `make mutants` |
| Gate-level runs of the synthesized netlist | one top-level test passes, every control output known after reset | both passed on the netlist of this RTL: bring-up at m = 4 with 3,292 blocks compared, none lost, duplicated or corrupt, each at 25 cycles, and the shared reset check with no unknown output (doc/gate_level.rst) | `make gate` (part of `make pnr`) |
| Top-level modules at another SEED | | SEED 2: 120 tests passed, none failed, every compared block at 25 cycles | `make test SEED=2` (top-level modules) |

Layout at 450 MHz, every unit at the WC and BC corners. Slack is in ps, and
cells and area leave out fill, decap and tap cells. doc/layout.rst says why
each unit runs at its size. Every unit has every net routed. The rows come
from one `make pnr` run on the RTL of release 1.0, taken before one comment
of kpf_deinterleave_gearbox was reworded. The kpf_csr row is newer. That unit
was laid out again alone, with its own target, after its APB phases and read
registers moved into kpf_apb_completer. No other receiver unit has changed
since.

| Unit | Size | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Target |
|---|---|---|---|---|---|---|---|---|---|---|
| kpf_am_lock | full | 5,905 | 782.0 | 695.6 | 37.7 | 1126.2 | 5.8 | 0 | equivalent | `make pnr` |
| kpf_lane_deskew | LANES=8, FIFO_DEPTH=128, LAG_MAX=128 | 21,710 | 5180.8 | 789.0 | 40.6 | 1230.4 | 8.0 | 0 | equivalent | `make pnr` |
| kpf_lane_xbar | LANES=16 | 33,423 | 5089.0 | 1098.3 | 33.9 | 1293.7 | 6.2 | 0 | equivalent | `make pnr` |
| kpf_dec_port | full | 50,114 | 5505.5 | 799.0 | 42.0 | 1178.5 | 8.4 | 0 | equivalent | `make pnr` |
| kpf_deinterleave | full | 13,191 | 1904.4 | 741.0 | 47.7 | 1170.9 | 9.8 | 0 | equivalent | `make pnr` |
| kpf_oh_extract | full | 4,746 | 715.5 | 546.8 | 31.6 | 1154.2 | 5.5 | 0 | equivalent | `make pnr` |
| kpf_inst_align | SLICES=2, FIFO_DEPTH=128, LAG_MAX=128 | 22,863 | 5469.9 | 125.9 | 40.5 | 874.9 | 8.9 | 0 | equivalent | `make pnr` |
| kpf_csr | full | 28,442 | 3847.2 | 53.1 | 56.4 | 462.8 | 17.0 | 0 | equivalent | `build/pnr/csr/equivalence.done` |
| kpf_cfg_sync | full | 2,898 | 341.0 | 1253.4 | 20.0 | 1383.0 | 11.0 | 0 | equivalent | `make pnr` |
| kpf_reset_sync | full | 11 | 1.4 | 1309.7 | 16.2 | 1412.9 | 11.3 | 0 | equivalent | `make pnr` |

### Transmitter

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, block acceptance to the lane word with its last bit, ready and valid high | at most 32 cycles, the bound of the interface specification | 9 to 13 cycles for every block accepted after the start and 11 to 14 cycles from the start for the blocks accepted before it, in 1 x 100G, 2 x 200G and 1 x 800G at M = 4 and 1 x 100G at M = 255 | `make test` (test_tx_latency) |
| Lane words with ready high on every lane | a new word on every lane in every cycle, no underrun while valid is high | every lane word equal to the model in every cycle, none missing, no underrun, every PHY kind and NPHY 1 to 8 | `make test` (test_tx_full_load) |
| Lane words, ready, irq against the model | every lane word, every cycle | 58 tests passed (the `test_tx_*` modules, their run from random start values and the loopback), none failed, with every lane word, `blk_ready_o` and `irq_o` compared in every cycle | `make test` (test_tx_* modules) |
| Loopback into the receiver | every lane locks, 20 frames per instance equal, IDs and diagnostic bits captured, no alarm | 3 of 3 passed: 4 x 200G, a mix filling all 32 lanes, staggered PHY readies | `make test` (loopback/test_loopback) |
| Cells, registers (full size, slow corner) | | 140,036 cells, 29,531 registers | `make synth-tx` |
| Setup slack at 450 MHz (2222 ps), full size | at least 0 | +100.0 ps ideal clock and +5.0 ps layout estimate, both from pwdata_i to pslverr_o, every unit +198.7 ps or more on the ideal clock | `make synth-tx` |
| Proofs at small sizes | gearbox order and marker emptiness, timers of a PHY equal, skid bounds, no block taken while disabled | all proven by k-induction at depth 2 (doc/test_plan.rst, Transmitter) | `make formal` |
| Mutants | every one killed or proven equivalent, at most two waived | 30 rows (M32 to M61): 29 killed, 5 of them by another existing test named in the table, M42 waived with its reason | `make mutants` |
| Gate-level runs of the synthesized netlist | one top-level test passes, every control output known after reset | both passed on the netlist of this RTL: test_tx_latency.Latency100G with 1,298 cycles compared and 631 blocks at 9 to 14 cycles, and the shared reset check from unknown state with no unknown output (doc/gate_level.rst) | `make gate-tx` (part of `make pnr-tx`) |
| Line and branch coverage | 90% each | 100% lines (620/620), 99.9% branches (3556/3561), 33 of 33 cover-point bins | `make coverage coverage-check` |

Layout of the transmitter at 450 MHz, every unit at full size at the WC and BC
corners, from one `make pnr-tx` run on the RTL of release 1.0. The kpf_tx_csr
row is newer. That unit was laid out again alone, with its own target, after
it took the APB completer shared with the receiver. kpf_tx_timer and
kpf_tx_blk_source changed after release 1.0 too, when the OH blocks took
their MFAS from the timer, and their rows are from before that change. Slack
is in ps.

| Unit | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Target |
|---|---|---|---|---|---|---|---|---|---|
| kpf_tx_timer | 703 | 98.2 | 577.7 | 12.0 | 789.3 | 10.3 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_blk_source | 6,041 | 767.0 | 759.2 | 34.0 | 803.2 | 14.2 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_gearbox | 9,810 | 1,327.1 | 279.1 | 39.2 | 570.9 | 14.0 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_lane_mux | 21,588 | 2,500.6 | 1,004.3 | 25.6 | 1,269.1 | 11.3 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_marker | 975 | 125.5 | 731.7 | 36.6 | 1,133.2 | 19.1 | 0 | equivalent | `make pnr-tx` |
| kpf_tx_csr | 14,184 | 2,016.6 | 80.9 | 56.0 | 477.9 | 14.7 | 0 | equivalent | `build/pnr/tx_csr/equivalence.done` |
| kpf_tx_cfg_sync | 5,134 | 621.7 | 1,220.4 | 22.8 | 1,373.5 | 10.5 | 0 | equivalent | `make pnr-tx` |
| kpf_reset_sync | 11 | 1.4 | 1,309.7 | 16.2 | 1,412.9 | 11.3 | 0 | equivalent | `make pnr-tx` |

### Decoder

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, last input beat to first output beat | at most 256 cycles, the bound of the interface specification | 201 to 224 edges for every block of the rate and burst tests, and 202 for every block at full rate | `make test` (test_pcd_rate, test_pcd_burst) |
| Sustained rate, input valid in every cycle | one block per 64 cycles | 200 blocks over 12,796 cycles at the output (63.98 cycles per block), and 63.96 to 64.04 over the 200 blocks that follow each burst | `make test` (test_pcd_rate, test_pcd_burst) |
| Blocks lost, repeated or out of order | none | none, with every output field, `irq_o` and every APB completion compared with the model at every edge: 33 top-level tests passed, none failed (32 tests and the run from random start values) | `make test` (test_pcd_* modules) |
| SISO lines against the model's line decoder | every line | 8 of 8 tests passed at r = 7 and 8 of 8 at r = 5 | `make test` (pcd_siso_r7, pcd_siso_r5) |
| Coding performance at an output BER of 1e-4, BPSK over AWGN | the bit-exact model within 0.5 dB of a floating-point Chase-Pyndiah decoder of the same code, p and iterations | model 4.23 dB Eb/N0 (input BER 1.55e-2), floating point 4.03 dB (1.74e-2), 0.19 dB apart | `make perf` |
| Cells, registers (full size, r = 7, slow corner) | registers about 800,000 in the plan, no limit | 3,269,134 cells, 769,268 registers (0.96 of the plan): arrays 442,368, input buffers 131,086, SISOs 163,008, output 32,348, registers and schedule 452, synchronizers 6 | `make synth-pcd` |
| Setup slack at 450 MHz (2222 ps), full size | at least 0 in every unit, ideal clock and layout estimate | +274.0 ps ideal clock (csr) and +4.8 ps layout estimate (a SISO, alpha to the R' magnitude), every unit +274.0 ps or more on the ideal clock and +4.8 ps or more on the estimate | `make synth-pcd` |
| Layout at r = 5, every unit at WC and BC | every net routed, no router DRC, no negative setup or hold slack, each routed netlist equal to its RTL | 7 of 7 units passed (pcd_csr, pcd_sched, pcd_siso, pcd_out, pcd_in, pcd_array, reset_sync), least setup slack 245.3 ps (pcd_array, WC), least hold slack 4.4 ps (pcd_siso, BC) | `make pnr-pcd` |
| Proofs at r = 3 (arrays also at r = 5) | codewords, array transposition, start order and wait, window ownership, output order, each also an assertion in simulation | 12 tasks passed, none bounded: k-induction at depth 2 with its induction step, or abc pdr, and 4 covers reached (doc/test_plan.rst, Decoder proofs) | `make formal` |
| Line and branch coverage | 90% of the decoder's RTL | 100% of lines (923/923) and of branches (1877/1877) after 4 exclusions of 23 points, each with its reason in dv/coverage/pcd_exclusions.txt, over 48 tests under Verilator | `make coverage coverage-check` |
| Cover points of the test plan | every bin hit or excluded with its reason | 32 of 32 bins hit, 7 excluded (more than 10 valid candidates, a line without a competitor) | `make coverage coverage-check` |
| Gate level at r = 5, synthesized netlist | one top-level test and the reset check from unknown state pass | test_pcd_corners.SingleAndDoubleErrors and test_pcd_reset_x passed on the netlist of 234,103 cells and on the RTL; at full size the netlist would need about 33 GB (doc/gate_level.rst) | `make gate-pcd`, `make gate-pcd-rtl` |
| Mutants | every one killed or proven equivalent, at most two waived | 30 rows (M62 to M91): 29 killed, one of them (M86) by another existing test named in the table, M73 proven equivalent by `mutants/prove.py M73`, none waived | `make mutants` |

## Release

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
synthesis misses the ideal clock in kpf_lane_deskew (see the known issues).
`.ci/run` on a clean clone then passed lint, `make test` (457 passed for
the three blocks), elaboration, the proofs of `make formal` and
`make coverage coverage-check` (the coverage row above). The top-level
modules at SEED 2 were not run again.

We did not lay out the full design in one piece, simulate a routed netlist or
a netlist with timing, pair registers one to one in the equivalence checks,
or run more than one seed in CI. The known issues below list what remains.

## Known issues

Decoder:

- The decoder is laid out only at r = 5, unit by unit, because one array at
  r = 7 is about 628,000 cells. At full size it is synthesized and timed
  whole, where the least margin is +4.8 ps on the layout estimate, from a
  SISO's alpha register through the scaling of W to the magnitude of R'.
  The same RTL less the VERSION value and the simulation checks gave +14.1 ps
  on that path, because synthesis trades spare time for area differently
  from run to run. The full-size arrays and SISOs were never placed, so that
  margin is an estimate only.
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
- CI takes about 48 minutes against the half hour it aims at, mostly in the
  full-size decoder modules, the framers' coverage runs and the proofs.
- STATUS.BUSY is compared with the register model in the register and reset
  tests only.
- The AWGN points of test_pcd_awgn are picked at run time from a sweep of the
  model on a fixed seed, so they move if the model changes.
- The three cover hooks (receiver, transmitter, decoder) each wrap the test
  runner in the same way, and the W1C interrupt logic is written out in each
  of the three register blocks, instead of being shared.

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
- The transmitter's setup margins are thin on the APB path: +5.0 ps on the
  layout estimate of `make synth-tx` from pwdata_i to pslverr_o, through the
  group configuration check shared with the receiver, and +80.9 ps at WC in
  the kpf_tx_csr layout. Synthesis trades spare time for area, so these margins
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
- The full-size synthesis of `make synth` misses the ideal clock by 13.9 ps
  from the arm state of kpf_lane_deskew to the RAM counts of the lane FIFOs,
  so the requirement of at least 0 on every unit is not met. The RTL of
  kpf_lane_deskew did not change. Synthesis trades spare time for area over
  the whole block, and the same path keeps +5.2 ps when the RTL from before
  kpf_csr took the shared APB completer is synthesized again. The layout
  estimate keeps +18.4 ps from paddr_i to pslverr_o and +54.4 ps on the
  deskew path. In the unit layouts the worst setup slack is +53.1 ps at WC
  (kpf_csr), and the worst hold slack +5.5 ps at BC (kpf_oh_extract).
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
