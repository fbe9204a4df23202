// Data path copy of the transmitter configuration.
module kpf_tx_cfg_sync
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              block_i,
    input  kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_i,
    input  kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg_i,
    input  kpf_tx_slot_cfg_t [NUM_SLICES-1:0] slot_cfg_i,
    output kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_o,
    output kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg_o,
    output kpf_tx_slot_cfg_t [NUM_SLICES-1:0] slot_cfg_o
);

  `include "kpf_assert.svh"

  kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_q;
  kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg_q;
  kpf_tx_slot_cfg_t [NUM_SLICES-1:0] slot_cfg_q;

  // CAPTURE
  // The register side changes in mid-cycle when its reset asserts, so the
  // copy ignores it while block_i is set. The enables fall at once instead
  // of being held, because the slots would otherwise run dry and send
  // replacement blocks that the register side counts once it leaves reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_cfg_q   <= '0;
      slice_cfg_q <= '0;
      slot_cfg_q  <= '0;
    end else if (block_i) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        grp_cfg_q[group].en <= 1'b0;
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        slice_cfg_q[slice].en <= 1'b0;
      end
    end else begin
      grp_cfg_q   <= grp_cfg_i;
      slice_cfg_q <= slice_cfg_i;
      slot_cfg_q  <= slot_cfg_i;
    end
  end

  assign grp_cfg_o   = grp_cfg_q;
  assign slice_cfg_o = slice_cfg_q;
  assign slot_cfg_o  = slot_cfg_q;

  // CHECKS
  // The slots read the GID through the group copy, which must hold while a
  // slice stays enabled. The previous values are kept in flops of their own,
  // because Verilator takes $past of a signal in a generate loop from the
  // loop's first copy.
`ifndef SYNTHESIS
  logic [NUM_SLICES-1:0][GID_W-1:0] gid;
  logic [NUM_SLICES-1:0][GID_W-1:0] gid_seen_q;
  logic [NUM_SLICES-1:0]            enabled_seen_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      gid[slice] = grp_cfg_q[slice_cfg_q[slice].group].gid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gid_seen_q     <= '0;
      enabled_seen_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        gid_seen_q[slice]     <= gid[slice];
        enabled_seen_q[slice] <= slice_cfg_q[slice].en;
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    `KPF_ASSERT(
        a_gid_stable,
        (slice_cfg_q[slice].en && enabled_seen_q[slice]) |-> (gid[slice] == gid_seen_q[slice]))
  end
`endif

endmodule
