// Group configuration registers with validity check and drain.
module kpf_csr_cfg
  import kpf_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic           [GROUP_IDX_W-1:0]                 wr_group_i,
    input  logic           [           31:0]                 wr_data_i,
    input  logic                                             wr_commit_i,
    output logic                                             wr_refused_o,
    output kpf_grp_cfg_t   [ NUM_GROUPS-1:0]                 grp_cfg_o,
    output kpf_slice_cfg_t [ NUM_SLICES-1:0]                 slice_cfg_o,
    output logic           [ NUM_GROUPS-1:0]                 draining_o,
    output logic                                             busy_o,
    output logic           [ NUM_GROUPS-1:0][NUM_SLICES-1:0] owned_o
);

  `include "kpf_assert.svh"

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // GRP_CFG field positions
  localparam int unsigned CFG_EN_BIT = 0;
  localparam int unsigned CFG_KIND_LSB = 1;
  localparam int unsigned CFG_NPHY_LSB = 4;
  localparam int unsigned CFG_BASE_LSB = 8;
  localparam int unsigned CFG_M_LSB = 16;
  localparam int unsigned CFG_GID_LSB = 24;

  kpf_grp_cfg_t   [NUM_GROUPS-1:0]                 cfg_q;
  logic           [NUM_GROUPS-1:0][   DRAIN_W-1:0] drain_q;
  logic           [NUM_GROUPS-1:0]                 draining;
  logic           [NUM_GROUPS-1:0][NUM_SLICES-1:0] owned;
  kpf_slice_cfg_t [NUM_SLICES-1:0]                 slice_cfg_q;

  // Slices owned by a configuration, empty when it does not fit.
  function automatic logic [NUM_SLICES-1:0] slice_mask(kpf_kind_e kind, logic [NPHY_W-1:0] nphy,
                                                       logic [SLICE_IDX_W-1:0] base);
    logic [6:0] instances;
    logic [7:0] end_slice;
    instances  = 7'(nphy) << kind;
    end_slice  = 8'(base) + 8'(instances);
    slice_mask = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if ((8'(slice) >= 8'(base)) && (8'(slice) < end_slice)) begin
        slice_mask[slice] = 1'b1;
      end
    end
  endfunction

  // DECODE WRITE
  kpf_grp_cfg_t wr_cfg;
  logic [6:0] wr_instances;
  logic [NUM_SLICES-1:0] wr_mask;
  logic [NUM_SLICES-1:0] busy_slices;
  logic wr_fits;
  logic wr_valid;
  logic cur_enabled;
  logic cur_draining;

  assign wr_cfg.en = wr_data_i[CFG_EN_BIT];
  assign wr_cfg.kind = kpf_kind_e'(wr_data_i[CFG_KIND_LSB+:2]);
  assign wr_cfg.nphy = wr_data_i[CFG_NPHY_LSB+:NPHY_W];
  assign wr_cfg.base = wr_data_i[CFG_BASE_LSB+:SLICE_IDX_W];
  assign wr_cfg.m = wr_data_i[CFG_M_LSB+:M_W];
  assign wr_cfg.gid = wr_data_i[CFG_GID_LSB+:GID_W];

  assign wr_instances = 7'(wr_cfg.nphy) << wr_cfg.kind;
  assign wr_mask = slice_mask(wr_cfg.kind, wr_cfg.nphy, wr_cfg.base);
  assign wr_fits = (wr_cfg.nphy != '0) && (wr_cfg.nphy <= NPHY_W'(8)) && ((wr_cfg.base & kind_mask(
      wr_cfg.kind
  )) == '0) && ((8'(wr_cfg.base) + 8'(wr_instances)) <= 8'(NUM_SLICES)) && (wr_cfg.m >= M_W'(4));

  always_comb begin
    busy_slices = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if ((GROUP_IDX_W'(group) != wr_group_i) && (cfg_q[group].en || draining[group])) begin
        busy_slices |= owned[group];
      end
    end
  end

  assign wr_valid = wr_fits && ((wr_mask & busy_slices) == '0);
  assign cur_enabled = cfg_q[wr_group_i].en;
  assign cur_draining = draining[wr_group_i];

  // An enabled group takes only a disable. A draining group takes nothing.
  always_comb begin
    if (cur_enabled) begin
      wr_refused_o = wr_cfg.en;
    end else if (cur_draining) begin
      wr_refused_o = 1'b1;
    end else begin
      wr_refused_o = wr_cfg.en && !wr_valid;
    end
  end

  // GROUP REGISTERS
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    logic selected;
    logic disable_write;

    assign selected = wr_commit_i && !wr_refused_o && (wr_group_i == GROUP_IDX_W'(group));
    assign disable_write = selected && cfg_q[group].en;
    assign draining[group] = (drain_q[group] != '0);
    assign owned[group] = slice_mask(cfg_q[group].kind, cfg_q[group].nphy, cfg_q[group].base);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[group] <= '0;
      end else if (disable_write) begin
        cfg_q[group].en <= 1'b0;
      end else if (selected) begin
        cfg_q[group] <= wr_cfg;
      end
    end

    // Every group drains after reset, because words of a configuration
    // from before the reset may still be in flight.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_q[group] <= DRAIN_W'(DRAIN_CYCLES);
      end else if (disable_write) begin
        drain_q[group] <= DRAIN_W'(DRAIN_CYCLES);
      end else if (draining[group]) begin
        drain_q[group] <= drain_q[group] - 1'b1;
      end
    end
  end

  // SLICE VIEW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_cfg_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        slice_cfg_q[slice] <= '0;
        for (int group = 0; group < NUM_GROUPS; group++) begin
          if (cfg_q[group].en && owned[group][slice]) begin
            slice_cfg_q[slice].en <= 1'b1;
            slice_cfg_q[slice].group <= GROUP_IDX_W'(group);
            slice_cfg_q[slice].kind <= cfg_q[group].kind;
            slice_cfg_q[slice].nphy <= cfg_q[group].nphy;
            slice_cfg_q[slice].base <= cfg_q[group].base;
            slice_cfg_q[slice].m <= cfg_q[group].m;
          end
        end
      end
    end
  end

  assign grp_cfg_o = cfg_q;
  assign slice_cfg_o = slice_cfg_q;
  assign draining_o = draining;
  assign owned_o = owned;

  always_comb begin
    busy_o = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      busy_o |= cfg_q[group].en || draining[group];
    end
  end

  // CHECKS
  for (genvar first = 0; first < NUM_GROUPS; first++) begin : g_check
    for (genvar second = first + 1; second < NUM_GROUPS; second++) begin : g_pair
      `KPF_ASSERT(a_no_overlap,
                  !(cfg_q[first].en && cfg_q[second].en && |(owned[first] & owned[second])))
    end
    `KPF_ASSERT(a_enabled_not_draining, !(cfg_q[first].en && draining[first]))
  end

endmodule
