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
  // A slice takes its other fields only together with a set EN. The timers
  // still run in the cycle after EN falls and read KIND and BASE there,
  // while the register side has already cleared them.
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
      grp_cfg_q  <= grp_cfg_i;
      slot_cfg_q <= slot_cfg_i;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_cfg_i[slice].en) begin
          slice_cfg_q[slice] <= slice_cfg_i[slice];
        end else begin
          slice_cfg_q[slice].en <= 1'b0;
        end
      end
    end
  end

  assign grp_cfg_o   = grp_cfg_q;
  assign slice_cfg_o = slice_cfg_q;
  assign slot_cfg_o  = slot_cfg_q;

  // CHECKS
  // The slots read the GID through the group copy, which must hold while a
  // slice stays enabled, and the other fields of a slice change only at an
  // edge at which its EN rises. The previous values are kept in flops of
  // their own, because Verilator takes $past of a signal in a generate loop
  // from the loop's first copy.
`ifndef SYNTHESIS
  localparam int unsigned FIELDS_W = $bits(kpf_slice_cfg_t) - 1;

  logic [NUM_SLICES-1:0][   GID_W-1:0] gid;
  logic [NUM_SLICES-1:0][   GID_W-1:0] gid_seen_q;
  logic [NUM_SLICES-1:0]               enabled_seen_q;
  logic [NUM_SLICES-1:0][FIELDS_W-1:0] fields;  // every field but EN
  logic [NUM_SLICES-1:0][FIELDS_W-1:0] fields_seen_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      gid[slice] = grp_cfg_q[slice_cfg_q[slice].group].gid;
      fields[slice] = {
        slice_cfg_q[slice].m,
        slice_cfg_q[slice].base,
        slice_cfg_q[slice].nphy,
        slice_cfg_q[slice].kind,
        slice_cfg_q[slice].group
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gid_seen_q     <= '0;
      enabled_seen_q <= '0;
      fields_seen_q  <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        gid_seen_q[slice]     <= gid[slice];
        enabled_seen_q[slice] <= slice_cfg_q[slice].en;
        fields_seen_q[slice]  <= fields[slice];
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    `KPF_ASSERT(
        a_gid_stable,
        (slice_cfg_q[slice].en && enabled_seen_q[slice]) |-> (gid[slice] == gid_seen_q[slice]))
    `KPF_ASSERT(a_fields_on_enable,
                (fields[slice] != fields_seen_q[slice])
                |-> (slice_cfg_q[slice].en && !enabled_seen_q[slice]))
  end
`endif

endmodule
