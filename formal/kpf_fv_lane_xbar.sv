// Proof harness for the lane crossbar.
module kpf_fv_lane_xbar
  import kpf_pkg::*;
#(
    parameter  int unsigned LANES  = NUM_LANES,
    localparam int unsigned SLICES = LANES / LANES_PER_SLICE,
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input kpf_slice_cfg_t   [    SLICES-1:0] slice_cfg_i,
    input kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_i,
    input kpf_lane_status_t [     LANES-1:0] lane_status_i,
    input kpf_lane_word_t   [     LANES-1:0] word_i,
    input kpf_phy_ctl_t     [    SLICES-1:0] phy_ctl_i
);

  kpf_lane_xbar #(
      .LANES(LANES)
  ) u_xbar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_cfg_i  (slice_cfg_i),
      .grp_cfg_i    (grp_cfg_i),
      .lane_status_i(lane_status_i),
      .word_i       (word_i),
      .phy_ctl_i    (phy_ctl_i),
      .lane_phy_o   (),
      .map_commit_o (),
      .map_change_o (),
      .map_status_o (),
      .word_o       (),
      .phy_ctl_o    ()
  );

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
  end

  // INDUCTION LEMMAS
  // The permutation alone is not inductive. These lemmas carry it through
  // the check pipeline: a match pairs two lanes of one group, a source feeds
  // at most one logical lane, and every committed group maps its own slices
  // onto themselves.
  function automatic logic permutation(logic [LANES-1:0][LANE_W-1:0] table_in);
    logic [LANES-1:0] used;
    used = '0;
    for (int x = 0; x < LANES; x++) begin
      used[table_in[x]] = 1'b1;
    end
    return &used;
  endfunction

  logic stage2_ok;
  logic stage3_ok;
  logic commit_ok;
  logic map_ok;
  logic tables_ok;

  always_comb begin
    stage2_ok = 1'b1;
    stage3_ok = 1'b1;
    commit_ok = 1'b1;
    map_ok    = 1'b1;
    tables_ok = 1'b1;

    // slice sets of two groups never overlap
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int h = g + 1; h < NUM_GROUPS; h++) begin
        if ((u_xbar.set_s2[g] & u_xbar.set_s2[h]) != '0) stage2_ok = 1'b0;
        if ((u_xbar.set_s3[g] & u_xbar.set_s3[h]) != '0) stage3_ok = 1'b0;
        if ((u_xbar.slices_q[g] & u_xbar.slices_q[h]) != '0) commit_ok = 1'b0;
      end
    end

    // stage 2 matches
    for (int x = 0; x < LANES; x++) begin
      for (int l = 0; l < LANES; l++) begin
        if (u_xbar.match_s2[x][l]) begin
          logic paired;
          paired = 1'b0;
          for (int g = 0; g < NUM_GROUPS; g++) begin
            paired = paired
                | (u_xbar.set_s2[g][x/LANES_PER_SLICE] & u_xbar.set_s2[g][l/LANES_PER_SLICE]);
          end
          if (!paired) stage2_ok = 1'b0;
          for (int y = x + 1; y < LANES; y++) begin
            if (u_xbar.match_s2[y][l]) stage2_ok = 1'b0;
          end
        end
      end
    end

    // stage 3 sources
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int x = 0; x < LANES; x++) begin
        if (u_xbar.set_s3[g][x/LANES_PER_SLICE] && u_xbar.single_s3[x]) begin
          if (!u_xbar.set_s3[g][u_xbar.source_s3[x]/LANES_PER_SLICE]) stage3_ok = 1'b0;
          for (int y = x + 1; y < LANES; y++) begin
            if (u_xbar.set_s3[g][y/LANES_PER_SLICE] && u_xbar.single_s3[y]
                && (u_xbar.source_s3[x] == u_xbar.source_s3[y])) begin
              stage3_ok = 1'b0;
            end
          end
        end
      end
    end

    // committed groups and owned slices
    for (int s = 0; s < SLICES; s++) begin
      logic held;
      held = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        held = held | u_xbar.slices_q[g][s];
      end
      if (held != u_xbar.owned_q[s]) commit_ok = 1'b0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!u_xbar.committed_q[g] && (u_xbar.slices_q[g] != '0)) commit_ok = 1'b0;
    end

    // select table per group
    for (int x = 0; x < LANES; x++) begin
      if (!u_xbar.owned_q[x/LANES_PER_SLICE] && (u_xbar.sel_q[x] != LANE_W'(x))) map_ok = 1'b0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int x = 0; x < LANES; x++) begin
        if (u_xbar.slices_q[g][x/LANES_PER_SLICE]) begin
          if (!u_xbar.slices_q[g][u_xbar.sel_q[x]/LANES_PER_SLICE]) map_ok = 1'b0;
          for (int y = x + 1; y < LANES; y++) begin
            if (u_xbar.slices_q[g][y/LANES_PER_SLICE] && (u_xbar.sel_q[x] == u_xbar.sel_q[y])) begin
              map_ok = 1'b0;
            end
          end
        end
      end
    end

    // delayed tables
    for (int d = 0; d < u_xbar.MAP_DELAY; d++) begin
      tables_ok = tables_ok & permutation(u_xbar.table_q[d]);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_stage2 : assert (stage2_ok);
      f_stage3 : assert (stage3_ok);
      f_commit : assert (commit_ok);
      f_map : assert (map_ok);
      f_tables : assert (tables_ok);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_swap : cover (u_xbar.owned_q[0] && (u_xbar.sel_q[0] == LANE_W'(1)));
      c_cross :
      cover (u_xbar.table_on_q[u_xbar.MAP_DELAY-1][0]
          && (u_xbar.table_q[u_xbar.MAP_DELAY-1][0] == LANE_W'(LANES_PER_SLICE)));
    end
  end

endmodule
