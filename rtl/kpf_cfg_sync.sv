// Data path copy of the configuration, frozen while the register reset is pending.
module kpf_cfg_sync
  import kpf_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            block_i,
    input  kpf_glb_cfg_t                    glb_cfg_i,
    input  kpf_grp_cfg_t   [NUM_GROUPS-1:0] grp_cfg_i,
    input  kpf_slice_cfg_t [NUM_SLICES-1:0] slice_cfg_i,
    output kpf_glb_cfg_t                    glb_cfg_o,
    output kpf_grp_cfg_t   [NUM_GROUPS-1:0] grp_cfg_o,
    output kpf_slice_cfg_t [NUM_SLICES-1:0] slice_cfg_o
);

  `include "kpf_assert.svh"

  // Reset values match the register reset, so every group starts disabled.
  localparam kpf_glb_cfg_t GLB_RESET = '{
      dec_latency: 8'd16,
      unlock_misses: 4'd4,
      marker_err_max: 7'd3
  };

  kpf_glb_cfg_t                    glb_cfg_q;
  kpf_grp_cfg_t   [NUM_GROUPS-1:0] grp_cfg_q;
  kpf_slice_cfg_t [NUM_SLICES-1:0] slice_cfg_q;

  // CAPTURE
  // The register side changes in mid-cycle when its reset asserts, so the
  // copy holds its value while block_i is set and takes the cleared
  // configuration only after the register reset has released.
  // A slice takes its other fields only together with a set EN, so they
  // outlive a disable and a register reset. An armed PHY of the lane deskew
  // still credits its alarms to GROUP in the cycle after EN falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_cfg_q   <= GLB_RESET;
      grp_cfg_q   <= '0;
      slice_cfg_q <= '0;
    end else if (!block_i) begin
      glb_cfg_q <= glb_cfg_i;
      grp_cfg_q <= grp_cfg_i;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_cfg_i[slice].en) begin
          slice_cfg_q[slice] <= slice_cfg_i[slice];
        end else begin
          slice_cfg_q[slice].en <= 1'b0;
        end
      end
    end
  end

  assign glb_cfg_o   = glb_cfg_q;
  assign grp_cfg_o   = grp_cfg_q;
  assign slice_cfg_o = slice_cfg_q;

  // CHECKS
  `KPF_ASSERT(a_dec_latency_range,
              (glb_cfg_q.dec_latency != '0) && (glb_cfg_q.dec_latency <= DEC_LAT_W'(DEC_LAT_MAX)))

  // Fields other than EN change only at an edge at which EN rises. The
  // previous values are kept in flops of their own, because Verilator takes
  // $past of a signal in a generate loop from the loop's first copy.
`ifndef SYNTHESIS
  localparam int unsigned FIELDS_W = $bits(kpf_slice_cfg_t) - 1;

  logic [NUM_SLICES-1:0]               enabled_seen_q;
  logic [NUM_SLICES-1:0][FIELDS_W-1:0] fields;  // every field but EN
  logic [NUM_SLICES-1:0][FIELDS_W-1:0] fields_seen_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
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
      enabled_seen_q <= '0;
      fields_seen_q  <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        enabled_seen_q[slice] <= slice_cfg_q[slice].en;
        fields_seen_q[slice]  <= fields[slice];
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    `KPF_ASSERT(a_fields_on_enable,
                (fields[slice] != fields_seen_q[slice])
                |-> (slice_cfg_q[slice].en && !enabled_seen_q[slice]))
  end
`endif

endmodule
