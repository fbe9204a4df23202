# kpf_rx_framer

`kpf_rx_framer` is the receive group framer of an 800G metro transponder. It
takes 32 PMA lanes of 60 bits per cycle at 450 MHz, locks to the alignment
marker of every lane, deskews and reorders the lanes, passes the symbol stream
through an external FEC decoder, and delivers up to eight 100G-class instances
of 257-bit blocks with their overhead checked. The line format is our own
(doc/format.rst) and claims conformance to no ITU-T recommendation.

```
 lanes 32x60 --> kpf_am_lock (x32) --> kpf_lane_deskew --> kpf_lane_xbar --> kpf_dec_port --> decoder (outside)
                                                                                   |
 blocks 8x257 <-- kpf_inst_align <-- kpf_oh_extract (x8) <-- kpf_deinterleave (x8) <-+
 APB <--> kpf_csr: configuration out, status and events in, irq
```

## Features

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
- Registers, saturating clear-on-read counters, W1C interrupts, a 256-cycle
  drain after a disable, and two reset domains with blocking flags.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and the file list `kpf_rx_framer.f` |
| `dv/model/` | transaction-level reference model (Python) |
| `dv/env/` | pyuvm environment |
| `dv/tests/` | top-level cocotb tests and the model's own tests |
| `dv/unit/` | unit testbenches of marker lock, deinterleave and instance alignment |
| `doc/` | format, interface, design review and test plan |
| `sw/` | register header for software |
| `syn/` | timing constraints and the synthesis report reader |
| `formal/` | small-size proofs |
| `pnr/` | layout settings, unit sizes, flow hooks and the layout summary |
| `tools/` | everything that names the team's tools, see `tools/README.rst` |

## Running

The test command is `make lint test elab`, which `.ci/run` calls after
installing the Python packages. Other targets are `make coverage`,
`make synth`, `make formal`, `make mutants` and `make pnr`. tools/README.rst gives the
tool that runs each step and their versions.

## Place and route

`make pnr` is the release check of the layout. It synthesizes every unit as
its own top, lays it out on ASAP7 with the stock OpenROAD flow scripts and
proves the routed netlist equal to the unit's RTL. `pnr/config.mk` holds the
flow settings of every unit, and `syn/kpf_rx_framer.sdc` the constraints
(2222 ps, minimum and maximum delays on every port). Each unit is timed at
the slow (WC) and fast (BC) corners. `make pnr PNR_UNITS='am_lock csr'` runs
a subset, and tools/README.rst names the tool of each step. The run ends with one line per unit, and it fails if any unit
misses any of these checks:

- every net routed and no DRC violation left by the router,
- no negative setup or hold slack at either corner,
- the routed netlist proved equal to the RTL, with the RAM macros compared at
  their pins.

The full design is about 459,000 cells with 193 RAM macros, so it is laid
out unit by unit. A unit under 40,000 cells at full size is laid out at full
size, and a larger one at a reduced size set by its parameters, with its RTL
otherwise unchanged. The cell counts below come from synthesis of each unit
alone.

| Unit | Cells at full size | Size laid out |
|---|---|---|
| kpf_am_lock | 5,229 | full (one lane) |
| kpf_lane_deskew | 61,859 | LANES=8, FIFO_DEPTH=128, LAG_MAX=128 (8 macros) |
| kpf_lane_xbar | 63,467 | LANES=16 |
| kpf_dec_port | 13,821 | full (1 macro) |
| kpf_deinterleave | 8,056 | full (one slot, SLOT=0) |
| kpf_oh_extract | 3,072 | full (one slot) |
| kpf_inst_align | 39,807 with 160 macros | SLICES=2, FIFO_DEPTH=128, LAG_MAX=128 |
| kpf_csr | 22,391 | full |
| kpf_cfg_sync | 1,189 | full |
| kpf_reset_sync | 6 | full |

kpf_inst_align is under 40,000 cells but holds 160 macros, which would need a
die many times larger than any other unit. It runs with two slots and
128-block FIFOs (10 macros).

Some settings need a note:

- The RAM macros are placed in two columns at the left and right core edges
  with their pins facing inward (`pnr/macros.tcl`). Where the macro placer
  put them inside the die, the router left over a thousand spacing faults at
  their M4 pins.
- Hold is repaired by the flow. A unit with thousands of registered inputs
  (kpf_dec_port) needs more hold buffers than the flow's repair inserts, so
  `pnr/hold.tcl` repeats the repair after clock tree synthesis without that
  limit.
- Pins go on M4 and M6 (horizontal) and M5 and M7 (vertical), one track
  apart, because kpf_deinterleave (2,404 ports) and kpf_dec_port (8,498)
  have more ports than one layer each way holds around their dies.
- At a reduced size, kpf_lane_deskew reads a per-slice array with a slice
  index that can pass its end. The RTL leaves that read open (x), so its
  equivalence check takes x as don't care, and the summary says so.

The last `make pnr` gave these figures (slack in ps, cells and area without
fill, decap and tap cells). Every unit that ran has no DRC violation left by
the router, no unrouted net, and a routed netlist proved equal to its RTL.

| Unit | Cells | Macros | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC |
|---|---|---|---|---|---|---|---|
| kpf_am_lock | 5,905 | 0 | 782.0 | 695.6 | 37.7 | 1126.2 | 5.8 |
| kpf_lane_deskew | 21,647 | 8 | 5101.5 | 760.5 | 42.9 | 1235.9 | 6.9 |
| kpf_lane_xbar | 33,423 | 0 | 5089.0 | 1098.3 | 33.9 | 1293.7 | 6.2 |
| kpf_dec_port | 50,114 | 1 | 5505.5 | 799.0 | 42.0 | 1178.5 | 8.4 |
| kpf_deinterleave | 10,521 | 0 | 1550.1 | 1019.9 | 43.0 | 1277.6 | 7.9 |
| kpf_oh_extract | 4,784 | 0 | 716.0 | 611.0 | 33.6 | 1218.5 | 5.1 |
| kpf_inst_align | not run | | | | | | |
| kpf_csr | 28,672 | 0 | 3863.2 | 35.3 | 56.3 | 457.3 | 17.9 |
| kpf_cfg_sync | 2,898 | 0 | 341.0 | 1253.4 | 20.0 | 1383.0 | 11.0 |
| kpf_reset_sync | 11 | 0 | 1.4 | 1309.7 | 16.2 | 1412.9 | 11.3 |

The cell count of kpf_dec_port includes about 27,000 hold buffers on its
registered decoder inputs. Their minimum input delay of 40 ps is taken from
the clock edge at the port, while the registers see the latency of the clock
tree, so each input path is padded by about that latency. kpf_inst_align stops at synthesis, because its
RTL does not yet have the SLICES, FIFO_DEPTH and LAG_MAX parameters that its
reduced size sets.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, lane input to block output, excluding the decoder port | at most 64 cycles | 23 to 25 cycles | `make test` (test_bringup_100g, test_lane_side) |
| Lock time after the last lane turns valid, m = 4 | four marker periods (693 cycles) | 647 to 656 cycles | `make test` (test_bringup_100g, test_lane_side) |
| Blocks lost or duplicated at full load, every PHY kind | none | none | `make test` (test_full_load) |
| Cells, registers, macros (full size, slow corner) | | 466,173 cells, 97,385 registers, 193 fakeregfile_128x64 | `make synth` |
| Setup slack at 450 MHz (2222 ps), layout estimate | at least 0 | +20.6 ps | `make synth` |
| Setup slack at 450 MHz, ideal clock, worst unit | at least 0 | +95.7 ps in kpf_csr, +165.6 ps in kpf_inst_align | `make synth` |
| Line and branch coverage | 90% each | 99.7% lines, 97.7% branches | `make coverage coverage-check` |
| Proofs at small sizes | deskew release, lane map permutation, instance FIFO order | all proven, depths in formal/, and the deskew alignment alarm proven unreachable from legal lane inputs | `make formal` |
| Mutants | every one killed or proven equivalent, at most two waived | 29 of 30 killed, M19 proven equivalent, none waived | `make mutants` |
| Layout at 450 MHz, WC and BC corners | every net routed, no DRC violation, no negative slack, routed netlist equal to the RTL | 9 of 10 units pass, worst setup +35.3 ps (kpf_csr, WC), worst hold +5.1 ps (kpf_oh_extract, BC), kpf_inst_align not run | `make pnr` |

## Known issues

- Mutant M06 of mutants/table.csv names a line of kpf_inst_align that is
  gone, because the port select now compares the registered one-hot groups
  of two slots. `make mutants` fails on that row until the mutant is drawn
  again, so the mutant figure above is from before that change.
- Mutant M19 survives its test and is proven equivalent (a 3-bit counter
  that counts down from 0 reaches 4 in the same four steps). The proof takes
  about 21 minutes, so `make mutants` uses the recorded verdict and
  `python3 mutants/prove.py M19` reruns it outside CI.
- `make pnr` fails on kpf_inst_align, which stops at synthesis because its
  RTL does not yet have the SLICES, FIFO_DEPTH and LAG_MAX parameters of its
  reduced size. The other nine units pass. A gate-level run from unknown
  state is not built.
