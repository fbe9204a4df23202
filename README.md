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
| `tools/` | everything that names the team's tools, see `tools/README.rst` |

## Running

The test command is `make lint test elab`, which `.ci/run` calls after
installing the Python packages. Other targets are `make coverage`,
`make synth`, `make formal` and `make mutants`. tools/README.rst gives the
tool that runs each step and their versions.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Latency, lane input to block output, excluding the decoder port | at most 64 cycles | 23 to 25 cycles | `make test` (test_bringup_100g, test_lane_side) |
| Lock time after the last lane turns valid, m = 4 | four marker periods (693 cycles) | 647 to 656 cycles | `make test` (test_bringup_100g, test_lane_side) |

## Known issues

- None yet recorded.
