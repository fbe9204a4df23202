// Lane map check and commit, and the physical to logical lane crossbar.
module kpf_lane_xbar
  import kpf_pkg::*;
#(
    parameter  int unsigned LANES  = NUM_LANES,
    localparam int unsigned SLICES = LANES / LANES_PER_SLICE,
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kpf_slice_cfg_t   [    SLICES-1:0] slice_cfg_i,
    input  kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_i,
    input  kpf_lane_status_t [     LANES-1:0] lane_status_i,
    input  kpf_lane_word_t   [     LANES-1:0] word_i,
    input  kpf_phy_ctl_t     [    SLICES-1:0] phy_ctl_i,
    output kpf_lane_phy_t    [     LANES-1:0] lane_phy_o,
    output logic             [NUM_GROUPS-1:0] map_commit_o,
    output logic             [NUM_GROUPS-1:0] map_change_o,
    output kpf_map_status_t  [NUM_GROUPS-1:0] map_status_o,
    output kpf_lane_word_t   [     LANES-1:0] word_o,
    output kpf_phy_ctl_t     [    SLICES-1:0] phy_ctl_o
);

  `include "kpf_assert.svh"

  // The data path keeps the previous table this many cycles after a commit.
  // Words that the deskew read before its teardown of the changed PHYs are
  // still in flight for three cycles and must leave on their old lanes.
  localparam int unsigned MAP_DELAY = 4;

  // The first mux stage picks a lane inside each block, the second the block.
  localparam int unsigned BLOCK_W = 2;
  localparam int unsigned BLOCKS = 1 << BLOCK_W;
  localparam int unsigned INNER_W = LANE_W - BLOCK_W;
  localparam int unsigned INNER = 1 << INNER_W;
  localparam int unsigned SPAN_W = 9;
  localparam int unsigned TARGET_W = SLICE_IDX_W + 3;

  typedef logic [LANE_W-1:0] lane_idx_t;
  typedef logic [SLICES-1:0] slice_set_t;

  function automatic logic [LANES-1:0][LANE_W-1:0] identity_table();
    for (int x = 0; x < LANES; x++) begin
      identity_table[x] = LANE_W'(x);
    end
  endfunction

  function automatic logic is_permutation(logic [LANES-1:0][LANE_W-1:0] table_in);
    logic [LANES-1:0] used;
    used = '0;
    for (int x = 0; x < LANES; x++) begin
      used[table_in[x]] = 1'b1;
    end
    return &used;
  endfunction

  // CONFIGURATION VIEW
  slice_set_t                                   live_s1;
  logic       [    SLICES-1:0][GROUP_IDX_W-1:0] group_s1;
  logic       [    SLICES-1:0][SLICE_IDX_W-1:0] base_s1;
  logic       [    SLICES-1:0][            2:0] mask_s1;
  logic       [    SLICES-1:0][     SPAN_W-1:0] span_s1;
  logic       [     LANES-1:0]                  locked_s1;
  logic       [     LANES-1:0][ LANE_IDX_W-1:0] number_s1;
  slice_set_t [NUM_GROUPS-1:0]                  set_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_s1   <= '0;
      group_s1  <= '0;
      base_s1   <= '0;
      mask_s1   <= '0;
      span_s1   <= '0;
      locked_s1 <= '0;
      number_s1 <= '0;
    end else begin
      for (int s = 0; s < SLICES; s++) begin
        live_s1[s]  <= slice_cfg_i[s].en && grp_cfg_i[slice_cfg_i[s].group].en;
        group_s1[s] <= slice_cfg_i[s].group;
        base_s1[s]  <= slice_cfg_i[s].base;
        mask_s1[s]  <= kind_mask(slice_cfg_i[s].kind);
        span_s1[s]  <= SPAN_W'(slice_cfg_i[s].nphy) << (3'(slice_cfg_i[s].kind) + 3'd2);
      end
      for (int l = 0; l < LANES; l++) begin
        locked_s1[l] <= lane_status_i[l].locked;
        number_s1[l] <= lane_status_i[l].lane;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < SLICES; s++) begin
        set_s1[g][s] = live_s1[s] && (group_s1[s] == GROUP_IDX_W'(g));
      end
    end
  end

  // TARGET PER PHYSICAL LANE
  logic [LANES-1:0][   TARGET_W-1:0] target;
  logic [LANES-1:0]                  in_range;
  logic [LANES-1:0][SLICE_IDX_W-1:0] home;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      target[l] = TARGET_W'({base_s1[l/LANES_PER_SLICE], 2'b00}) + TARGET_W'(number_s1[l]);
      in_range[l] = SPAN_W'(number_s1[l]) < span_s1[l/LANES_PER_SLICE];
      // home = BASE + (number / L) * k, with L = 4k
      home[l] = base_s1[l/LANES_PER_SLICE]
          + (SLICE_IDX_W'(number_s1[l] >> 2) & ~mask_s1[l/LANES_PER_SLICE]);
    end
  end

  // COMPARATOR MATRIX
  logic       [     LANES-1:0][      LANES-1:0] match_s2;
  logic       [     LANES-1:0][SLICE_IDX_W-1:0] home_s2;
  logic       [NUM_GROUPS-1:0]                  locked_s2;
  slice_set_t [NUM_GROUPS-1:0]                  set_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_s2  <= '0;
      home_s2   <= '0;
      locked_s2 <= '0;
      set_s2    <= '0;
    end else begin
      for (int x = 0; x < LANES; x++) begin
        for (int l = 0; l < LANES; l++) begin
          match_s2[x][l] <= live_s1[x/LANES_PER_SLICE] && live_s1[l/LANES_PER_SLICE]
              && (group_s1[x/LANES_PER_SLICE] == group_s1[l/LANES_PER_SLICE])
              && in_range[l] && (target[l] == TARGET_W'(x));
        end
      end
      home_s2 <= home;
      set_s2  <= set_s1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        locked_s2[g] <= 1'b1;
        for (int l = 0; l < LANES; l++) begin
          if (set_s1[g][l/LANES_PER_SLICE] && !locked_s1[l]) begin
            locked_s2[g] <= 1'b0;
          end
        end
      end
    end
  end

  // SOURCE PER LOGICAL LANE
  logic       [     LANES-1:0]                  single_s3;
  lane_idx_t  [     LANES-1:0]                  source_s3;
  logic       [     LANES-1:0][SLICE_IDX_W-1:0] home_s3;
  logic       [NUM_GROUPS-1:0]                  locked_s3;
  slice_set_t [NUM_GROUPS-1:0]                  set_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_s3 <= '0;
      source_s3 <= '0;
      home_s3   <= '0;
      locked_s3 <= '0;
      set_s3    <= '0;
    end else begin
      for (int x = 0; x < LANES; x++) begin
        logic seen;
        logic twice;
        lane_idx_t source;
        seen   = 1'b0;
        twice  = 1'b0;
        source = '0;
        for (int l = 0; l < LANES; l++) begin
          twice = twice | (seen & match_s2[x][l]);
          seen  = seen | match_s2[x][l];
          if (match_s2[x][l]) begin
            source = source | LANE_W'(l);
          end
        end
        single_s3[x] <= seen && !twice;
        source_s3[x] <= source;
      end
      home_s3   <= home_s2;
      locked_s3 <= locked_s2;
      set_s3    <= set_s2;
    end
  end

  // COMMIT
  lane_idx_t     [     LANES-1:0] sel_q;
  slice_set_t                     owned_q;
  slice_set_t    [NUM_GROUPS-1:0] slices_q;
  logic          [NUM_GROUPS-1:0] committed_q;
  logic          [NUM_GROUPS-1:0] map_err_q;
  logic          [NUM_GROUPS-1:0] change_q;
  kpf_lane_phy_t [     LANES-1:0] lane_phy_q;

  logic          [NUM_GROUPS-1:0] good;
  logic          [NUM_GROUPS-1:0] differ;
  logic          [NUM_GROUPS-1:0] check;
  logic          [NUM_GROUPS-1:0] moved;
  logic          [NUM_GROUPS-1:0] commit;
  logic          [NUM_GROUPS-1:0] revoke;
  slice_set_t                     load_slice;
  slice_set_t                     drop_slice;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      good[g]   = 1'b1;
      differ[g] = 1'b0;
      for (int x = 0; x < LANES; x++) begin
        if (set_s3[g][x/LANES_PER_SLICE]) begin
          good[g]   = good[g] & single_s3[x];
          differ[g] = differ[g] | (source_s3[x] != sel_q[x]);
        end
      end
      // A check runs only on a configuration that is the same at both ends
      // of the pipeline, so a commit never mixes two slice sets.
      check[g]  = (set_s1[g] != '0) && (set_s1[g] == set_s3[g]) && locked_s3[g];
      moved[g]  = committed_q[g] && (set_s1[g] != slices_q[g]);
      revoke[g] = committed_q[g] && (moved[g] || (check[g] && !good[g]));
      commit[g] = check[g] && good[g] && !moved[g] && (!committed_q[g] || differ[g]);
    end

    load_slice = '0;
    drop_slice = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (commit[g]) begin
        load_slice = load_slice | set_s3[g];
      end
      if (revoke[g]) begin
        drop_slice = drop_slice | slices_q[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q       <= identity_table();
      owned_q     <= '0;
      slices_q    <= '0;
      committed_q <= '0;
      map_err_q   <= '0;
      change_q    <= '0;
      for (int l = 0; l < LANES; l++) begin
        lane_phy_q[l] <= '{mapped: 1'b0, home: SLICE_IDX_W'(l / LANES_PER_SLICE)};
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (commit[g]) begin
          committed_q[g] <= 1'b1;
          slices_q[g]    <= set_s3[g];
        end else if (revoke[g]) begin
          committed_q[g] <= 1'b0;
          slices_q[g]    <= '0;
        end
        if (set_s1[g] == '0) begin
          map_err_q[g] <= 1'b0;
        end else if (check[g]) begin
          map_err_q[g] <= !good[g];
        end
        // A disable clears the map quietly, the deskew sees the enable fall.
        change_q[g] <= committed_q[g] && (commit[g] || (revoke[g] && (set_s1[g] != '0)));
      end

      for (int s = 0; s < SLICES; s++) begin
        if (load_slice[s]) begin
          owned_q[s] <= 1'b1;
        end else if (drop_slice[s] || !live_s1[s]) begin
          owned_q[s] <= 1'b0;
        end
      end

      for (int l = 0; l < LANES; l++) begin
        if (load_slice[l/LANES_PER_SLICE]) begin
          sel_q[l]      <= source_s3[l];
          lane_phy_q[l] <= '{mapped: 1'b1, home: home_s3[l]};
        end else if (drop_slice[l/LANES_PER_SLICE] || !live_s1[l/LANES_PER_SLICE]) begin
          sel_q[l]      <= LANE_W'(l);
          lane_phy_q[l] <= '{mapped: 1'b0, home: SLICE_IDX_W'(l / LANES_PER_SLICE)};
        end
      end
    end
  end

  assign lane_phy_o   = lane_phy_q;
  assign map_commit_o = committed_q;
  assign map_change_o = change_q;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      map_status_o[g] = '{
          all_locked: locked_s3[g] && (set_s3[g] != '0),
          committed: committed_q[g],
          map_err: map_err_q[g]
      };
    end
  end

  // DATA PATH TABLE
  lane_idx_t [MAP_DELAY-1:0][LANES-1:0] table_q;
  slice_set_t [MAP_DELAY-1:0] table_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < MAP_DELAY; d++) begin
        table_q[d] <= identity_table();
      end
      table_on_q <= '0;
    end else begin
      table_q[0]    <= sel_q;
      table_on_q[0] <= owned_q;
      for (int d = 1; d < MAP_DELAY; d++) begin
        table_q[d]    <= table_q[d-1];
        table_on_q[d] <= table_on_q[d-1];
      end
    end
  end

  // MUX STAGE 1
  kpf_lane_word_t [LANES-1:0][BLOCKS-1:0] part_q;
  logic [LANES-1:0][BLOCK_W-1:0] outer_q;
  slice_set_t on_q;
  kpf_phy_ctl_t [SLICES-1:0] phy_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < LANES; x++) begin
        for (int b = 0; b < BLOCKS; b++) begin
          part_q[x][b] <= '0;
        end
      end
      outer_q   <= '0;
      on_q      <= '0;
      phy_ctl_q <= '0;
    end else begin
      for (int x = 0; x < LANES; x++) begin
        for (int b = 0; b < BLOCKS; b++) begin
          part_q[x][b] <= word_i[b*INNER+int'(table_q[MAP_DELAY-1][x][INNER_W-1:0])];
        end
        outer_q[x] <= table_q[MAP_DELAY-1][x][LANE_W-1:INNER_W];
      end
      on_q      <= table_on_q[MAP_DELAY-1] & live_s1;
      phy_ctl_q <= phy_ctl_i;
    end
  end

  // MUX STAGE 2
  kpf_lane_word_t [ LANES-1:0] word_q;
  kpf_phy_ctl_t   [SLICES-1:0] phy_ctl_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q        <= '0;
      phy_ctl_out_q <= '0;
    end else begin
      for (int x = 0; x < LANES; x++) begin
        if (part_q[x][outer_q[x]].valid && on_q[x/LANES_PER_SLICE] && live_s1[x/LANES_PER_SLICE])
        begin
          word_q[x] <= part_q[x][outer_q[x]];
        end else begin
          word_q[x] <= '0;
        end
      end
      phy_ctl_out_q <= phy_ctl_q;
    end
  end

  assign word_o    = word_q;
  assign phy_ctl_o = phy_ctl_out_q;

  // CHECKS
  logic sel_permutation;
  logic table_permutation;

  assign sel_permutation   = is_permutation(sel_q);
  assign table_permutation = is_permutation(table_q[MAP_DELAY-1]);

  `KPF_ASSERT(a_sel_permutation, sel_permutation)
  `KPF_ASSERT(a_sel_permutation_kept, $changed(sel_q) |-> sel_permutation && $past(sel_permutation))
  `KPF_ASSERT(a_table_permutation, table_permutation)
  `KPF_ASSERT(a_commit_or_revoke, (commit & revoke) == '0)

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_check
    `KPF_ASSERT(a_change_needs_commit, map_change_o[g] |-> $past(committed_q[g]))
    `KPF_ASSERT(a_commit_no_error, map_commit_o[g] && !$past(map_commit_o[g]) |-> !map_err_q[g])
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    // A mapped lane and its source share the group of the slice they sit in.
    `KPF_ASSERT(a_sel_in_slices, owned_q[l/LANES_PER_SLICE] |-> owned_q[sel_q[l][LANE_W-1:2]])
    `KPF_ASSERT(a_unowned_self, !owned_q[l/LANES_PER_SLICE] |-> sel_q[l] == LANE_W'(l))
  end

`ifdef FORMAL
  // Single-expression form of the permutation invariant for the proof flow.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_sel_permutation : assert (sel_permutation);
      f_table_permutation : assert (table_permutation);
    end
  end
`endif

endmodule
