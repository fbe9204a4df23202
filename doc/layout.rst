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
``syn/kpf_rx_framer.sdc`` the constraints, with separate minimum and maximum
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
otherwise unchanged. The counts are from synthesis of each unit alone.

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
     - 22,391
     - full
   * - kpf_cfg_sync
     - 1,189
     - full
   * - kpf_reset_sync
     - 6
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
