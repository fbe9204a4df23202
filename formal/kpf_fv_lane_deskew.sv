// Proof harness for the lane deskew on a free lane map.
module kpf_fv_lane_deskew
  import kpf_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_LANES,
    parameter  int unsigned FIFO_DEPTH = LANE_FIFO_DEPTH,
    parameter  int unsigned LAG_MAX    = LANE_LAG_MAX,
    localparam int unsigned SLICES     = LANES / LANES_PER_SLICE,
    localparam int unsigned FILL_W     = $clog2(FIFO_DEPTH + 3)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input kpf_slice_cfg_t   [    SLICES-1:0] slice_cfg_i,
    input kpf_lock_word_t   [     LANES-1:0] word_i,
    input kpf_lane_status_t [     LANES-1:0] lane_status_i,
    input kpf_lane_phy_t    [     LANES-1:0] lane_phy_i,
    input logic             [NUM_GROUPS-1:0] map_commit_i,
    input logic             [NUM_GROUPS-1:0] map_change_i
);

  kpf_lane_deskew #(
      .LANES     (LANES),
      .FIFO_DEPTH(FIFO_DEPTH),
      .LAG_MAX   (LAG_MAX)
  ) u_deskew (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_cfg_i  (slice_cfg_i),
      .word_i       (word_i),
      .lane_status_i(lane_status_i),
      .lane_phy_i   (lane_phy_i),
      .map_commit_i (map_commit_i),
      .map_change_i (map_change_i),
      .word_o       (),
      .phy_ctl_o    (),
      .armed_o      (),
      .released_o   (),
      .skew_alarm_o (),
      .align_alarm_o()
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

  // POPPED LANES
  // A lane counts as used once it is popped, until its FIFO goes inactive
  // and is cleared.
  logic [LANES-1:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= u_deskew.active & (used_q | u_deskew.pop);
    end
  end

  // PHY LEMMAS
  // Armed PHYs hold disjoint lane sets, and a PHY that has not read yet
  // holds no used lane.
  for (genvar h = 0; h < SLICES; h++) begin : g_phy
    logic disjoint;

    always_comb begin
      disjoint = 1'b1;
      for (int other = h + 1; other < SLICES; other++) begin
        if ((u_deskew.phy_lanes_q[h] & u_deskew.phy_lanes_q[other]) != '0) begin
          disjoint = 1'b0;
        end
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_idle_empty : assert (u_deskew.armed_q[h] || (u_deskew.phy_lanes_q[h] == '0));
        f_teardown_armed : assert (!u_deskew.teardown_q[h] || u_deskew.armed_q[h]);
        f_disjoint : assert (disjoint);
        f_unread_fresh :
        assert (!u_deskew.armed_q[h] || u_deskew.popped_q[h]
            || ((u_deskew.phy_lanes_q[h] & used_q) == '0));
      end
    end
  end

  // FIFO LEMMAS
  // A FIFO that holds a word has started. Until its first pop, its head is
  // the first word written, which carries the marker at position 0, and the
  // RAM holds nothing while the skid is empty.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic       holds;
    logic       head_marker;
    logic       fresh_ok;
    logic       primed_ok;
    logic       hit_ok;
    logic       first_ok;
    logic [2:0] skid_count;
    logic [7:0] holds_count;

    assign skid_count = 3'(u_deskew.g_lane[l].u_fifo.skid_count_q);
    assign holds_count = 8'(u_deskew.g_lane[l].u_fifo.ram_count_q) + 8'(skid_count)
        + 8'(u_deskew.g_lane[l].u_fifo.inflight_q);
    assign holds = (skid_count != '0) || u_deskew.g_lane[l].u_fifo.inflight_q
        || (u_deskew.g_lane[l].u_fifo.ram_count_q != '0);
    assign head_marker = u_deskew.g_lane[l].u_fifo.skid_q[0].mtag.present
        && (u_deskew.g_lane[l].u_fifo.skid_q[0].mtag.pos == '0);
    assign fresh_ok = used_q[l] || ((skid_count == '0) ? !holds
        && !u_deskew.g_lane[l].u_fifo.started_q : head_marker);
    assign primed_ok = !u_deskew.g_lane[l].u_fifo.primed_q
        || (!u_deskew.g_lane[l].u_fifo.started_q && !holds
        && u_deskew.g_lane[l].u_fifo.previous_q.mtag.present
        && (u_deskew.g_lane[l].u_fifo.previous_q.mtag.pos == u_deskew.g_lane[l].u_fifo.shift_q)
        && (u_deskew.g_lane[l].u_fifo.shift_q != '0));
    assign hit_ok = !u_deskew.g_lane[l].u_fifo.in_hit_q
        || u_deskew.g_lane[l].u_fifo.in_q.mtag.present;
    assign first_ok = !u_deskew.g_lane[l].u_fifo.write || u_deskew.g_lane[l].u_fifo.started_q
        || (u_deskew.g_lane[l].u_fifo.write_entry.mtag.present
        && (u_deskew.g_lane[l].u_fifo.write_entry.mtag.pos == '0));

    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_fill_sum : assert (u_deskew.g_lane[l].u_fifo.fill_q == FILL_W'(holds_count));
        f_holds_started : assert (!holds || u_deskew.g_lane[l].u_fifo.started_q);
        f_skid_room : assert (skid_count + 3'(u_deskew.g_lane[l].u_fifo.inflight_q) <= 3'd2);
        f_skid_ahead :
        assert ((u_deskew.g_lane[l].u_fifo.ram_count_q == '0)
            || (skid_count + 3'(u_deskew.g_lane[l].u_fifo.inflight_q) == 3'd2));
        f_fresh_head : assert (fresh_ok);
        f_primed : assert (primed_ok);
        f_hit_tagged : assert (hit_ok);
        f_first_word : assert (first_ok);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_first_read : cover (u_deskew.pop_phy[0] && !u_deskew.popped_q[0]);
      c_two_phys : cover (u_deskew.pop_phy[0] && u_deskew.pop_phy[1]);
    end
  end

endmodule
