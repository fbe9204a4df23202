// Proof harness for the read-side alignment check of the lane deskew under legal lane inputs.
module kpf_fv_lane_deskew_align
  import kpf_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_LANES,
    parameter  int unsigned FIFO_DEPTH = LANE_FIFO_DEPTH,
    parameter  int unsigned LAG_MAX    = LANE_LAG_MAX,
    localparam int unsigned SLICES     = LANES / LANES_PER_SLICE,
    localparam int unsigned FILL_W     = $clog2(FIFO_DEPTH + 3),
    localparam int unsigned ADDR_W     = $clog2(FIFO_DEPTH),
    localparam int unsigned FILL_MAX   = LAG_MAX + 1,
    localparam int unsigned ENTRY_W    = MTAG_W + WORD_W,
    localparam int unsigned PERIOD_W   = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input kpf_slice_cfg_t [SLICES-1:0] slice_cfg_i,
    input kpf_lock_word_t [LANES-1:0] word_i,
    input kpf_lane_status_t [LANES-1:0] lane_status_i,
    input kpf_lane_phy_t [LANES-1:0] lane_phy_i,
    input logic [NUM_GROUPS-1:0] map_commit_i,
    input logic [NUM_GROUPS-1:0] map_change_i,
    input logic [SLICES-1:0][PERIOD_W-1:0] period_i,  // held after the first cycle
    input logic [LANES-1:0][PERIOD_W-1:0] relock_remain_i  // phase taken at a new lock
);

  // The marker period P = 257m + 12 is replaced by a free period of 12 to 63
  // symbols per slice, held for the whole run. This does not change the logic
  // under proof, because the deskew never reads m and compares tags only
  // between lanes of one PHY, which share their group's m. Short periods put
  // several markers in a FIFO at once, and periods of 30 symbols or more
  // leave at most one in it, as the full period does. Holding the period
  // loses no case either: a new m needs a disable, which unlocks every lane of
  // the group and tears its PHYs down, and no deskew state carries tags of the
  // old lock into a new arming.
  localparam int unsigned PERIOD_MIN = MARKER_SYMS;

  typedef logic [PERIOD_W-1:0] remain_t;

  // Symbols to the next marker from the start of the word after one that
  // starts REMAIN symbols before a marker.
  function automatic remain_t step(remain_t remain, remain_t period);
    return (remain < remain_t'(SYMS_PER_WORD)) ? remain + period - remain_t'(SYMS_PER_WORD)
        : remain - remain_t'(SYMS_PER_WORD);
  endfunction

  function automatic remain_t steps(remain_t remain, remain_t period, int unsigned count);
    remain_t result;
    result = remain;
    for (int i = 0; i < FILL_MAX + 1; i++) begin
      if (i < count) begin
        result = step(result, period);
      end
    end
    return result;
  endfunction

  // The same from a point SHIFT symbols into the word.
  function automatic remain_t skip(remain_t remain, remain_t period, logic [2:0] shift);
    return (remain >= remain_t'(shift)) ? remain - remain_t'(shift)
        : remain + period - remain_t'(shift);
  endfunction

  // The tag that marker lock gives a word starting REMAIN symbols before a marker.
  function automatic logic tag_ok(kpf_mtag_t mtag, remain_t remain);
    return (mtag.present == (remain < remain_t'(SYMS_PER_WORD)))
        && (!mtag.present || (remain_t'(mtag.pos) == remain));
  endfunction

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

  // PERIODS
  logic [SLICES-1:0][PERIOD_W-1:0] period_q;
  logic [ LANES-1:0][PERIOD_W-1:0] lane_period;

  always_ff @(posedge clk_i) begin
    period_q <= period_i;
  end

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      assume (period_i[s] >= remain_t'(PERIOD_MIN));
      if (init_q) begin
        assume (period_i[s] == period_q[s]);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      lane_period[l] = period_i[l/LANES_PER_SLICE];
    end
  end

  // MARKER MODEL
  // Symbols from the start of the lane's next valid word to its next marker,
  // as the period counter of marker lock keeps it. It runs on while the lane
  // is locked and takes a free phase while it is not.
  remain_t [LANES-1:0] remain_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      if (!lane_status_i[l].locked) begin
        remain_q[l] <= relock_remain_i[l];
      end else if (word_i[l].valid) begin
        remain_q[l] <= step(remain_q[l], lane_period[l]);
      end
    end
  end

  // LEGAL INPUTS
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      // The period counter of marker lock stays below P.
      assume (relock_remain_i[l] < lane_period[l]);

      // Marker lock is held in hunt by the shared reset.
      if (!rst_ni) begin
        assume (!lane_status_i[l].locked);
      end

      // Marker lock sends words only while locked.
      if (word_i[l].valid) begin
        assume (lane_status_i[l].locked);
      end

      // A locked lane tags its words at its predicted markers and nowhere else.
      if (word_i[l].valid) begin
        assume (tag_ok(word_i[l].mtag, remain_q[l]));
      end

      // The crossbar maps a lane only to a home slice of its own group, and
      // every slice of a group carries the group's m.
      for (int h = 0; h < SLICES; h++) begin
        if (lane_phy_i[l].mapped && (lane_phy_i[l].home == SLICE_IDX_W'(h))
            && lane_status_i[l].locked) begin
          assume (lane_period[l] == period_i[h]);
        end
      end
    end
  end

  // PHASE GHOSTS
  // Remain of the word in the FIFO input stage and of the word before it,
  // and of the next word each PHY reads.
  remain_t [ LANES-1:0] in_remain_q;
  remain_t [ LANES-1:0] previous_remain_q;
  remain_t [SLICES-1:0] head_remain_q;
  remain_t [SLICES-1:0] read_remain_q;

  for (genvar l = 0; l < LANES; l++) begin : g_ghost
    always_ff @(posedge clk_i) begin
      in_remain_q[l] <= remain_q[l];
      if (u_deskew.g_lane[l].u_fifo.in_valid_q) begin
        previous_remain_q[l] <= in_remain_q[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < SLICES; h++) begin
      read_remain_q[h] <= head_remain_q[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_remain_q <= '0;
    end else begin
      for (int h = 0; h < SLICES; h++) begin
        if (!u_deskew.armed_q[h] || u_deskew.teardown_q[h]) begin
          head_remain_q[h] <= '0;
        end else if (u_deskew.pop_phy[h]) begin
          head_remain_q[h] <= step(head_remain_q[h], period_i[h]);
        end
      end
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
  for (genvar h = 0; h < SLICES; h++) begin : g_phy
    logic disjoint;
    logic periods_same;
    logic members_same;

    always_comb begin
      disjoint = 1'b1;
      for (int other = h + 1; other < SLICES; other++) begin
        if ((u_deskew.phy_lanes_q[h] & u_deskew.phy_lanes_q[other]) != '0) begin
          disjoint = 1'b0;
        end
        if ((u_deskew.member_q[h] & u_deskew.member_q[other]) != '0) begin
          disjoint = 1'b0;
        end
      end
      periods_same = 1'b1;
      members_same = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (u_deskew.armed_q[h] && u_deskew.phy_lanes_q[h][l]
            && (lane_period[l] != period_i[h])) begin
          periods_same = 1'b0;
        end
        if (u_deskew.member_q[h][l] && u_deskew.locked_q[l] && (lane_period[l] != period_i[h])) begin
          members_same = 1'b0;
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
        f_periods_same : assert (periods_same);
        f_members_same : assert (members_same);
        f_head_unread : assert (u_deskew.popped_q[h] || (head_remain_q[h] == '0));
        f_head_range : assert (head_remain_q[h] < period_i[h]);
      end
    end
  end

  // LANE LEMMAS
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic                     holds;
    logic                     head_marker;
    logic                     fresh_ok;
    logic                     primed_ok;
    logic                     hit_ok;
    logic                     first_ok;
    logic      [         2:0] skid_count;
    logic      [         7:0] holds_count;
    logic                     active;
    logic                     in_phy;
    logic                     popped;
    logic                     started;
    logic                     primed;
    remain_t                  head_remain;
    remain_t                  next_remain;
    kpf_mtag_t                rdata_mtag;
    kpf_mtag_t [FILL_MAX-1:0] order;
    logic                     order_ok;
    logic                     next_ok;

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

    // PHY of the lane
    always_comb begin
      active      = u_deskew.active[l];
      in_phy      = 1'b0;
      popped      = 1'b0;
      head_remain = '0;
      for (int h = 0; h < SLICES; h++) begin
        if (u_deskew.armed_q[h] && u_deskew.phy_lanes_q[h][l]) begin
          in_phy      = 1'b1;
          popped      = u_deskew.popped_q[h];
          head_remain = head_remain_q[h];
        end
      end
    end

    assign started = u_deskew.g_lane[l].u_fifo.started_q;
    assign primed = u_deskew.g_lane[l].u_fifo.primed_q;

    // FIFO words from the head: the skid, the read in flight, then the RAM.
    assign rdata_mtag = kpf_mtag_t'(u_deskew.g_lane[l].u_fifo.u_ram.rdata_q[ENTRY_W-1-:MTAG_W]);

    always_comb begin
      for (int k = 0; k < FILL_MAX; k++) begin
        logic [ADDR_W-1:0] offset;
        offset = ADDR_W'(k) - ADDR_W'(skid_count) - ADDR_W'(u_deskew.g_lane[l].u_fifo.inflight_q);
        if (k < 32'(skid_count)) begin
          order[k] = u_deskew.g_lane[l].u_fifo.skid_q[k%2].mtag;
        end else if (u_deskew.g_lane[l].u_fifo.inflight_q && (k == 32'(skid_count))) begin
          order[k] = rdata_mtag;
        end else begin
          order[k] = kpf_mtag_t'(u_deskew.g_lane[l].u_fifo.u_ram.mem[
              u_deskew.g_lane[l].u_fifo.read_addr_q + offset][ENTRY_W-1-:MTAG_W]);
        end
      end
    end

    // Every held word carries the tag of its place after the PHY's head.
    always_comb begin
      order_ok = 1'b1;
      for (int k = 0; k < FILL_MAX; k++) begin
        if ((k < 32'(holds_count)) && !tag_ok(
                order[k], steps(head_remain, lane_period[l], k)
            )) begin
          order_ok = 1'b0;
        end
      end
    end

    // The next word to be written continues the FIFO. Without a re-phase and
    // with no word in the input stage it is the next lane word, whose phase
    // is known only while the lane stayed locked.
    always_comb begin
      if (u_deskew.g_lane[l].u_fifo.shift_q != '0) begin
        next_remain = skip(previous_remain_q[l], lane_period[l], u_deskew.g_lane[l].u_fifo.shift_q);
      end else if (u_deskew.g_lane[l].u_fifo.in_valid_q) begin
        next_remain = in_remain_q[l];
      end else begin
        next_remain = remain_q[l];
      end
      next_ok = (next_remain == steps(head_remain, lane_period[l], holds_count)) ||
          ((u_deskew.g_lane[l].u_fifo.shift_q == '0) && !u_deskew.g_lane[l].u_fifo.in_valid_q &&
           !u_deskew.locked_q[l]) || u_deskew.g_lane[l].u_fifo.overrun_q;
    end

    // The first lemmas are those of the release proof. The rest carry the
    // marker phase from the lane word through the input stage, the re-phase
    // and the FIFO to the read head of the lane's PHY.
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
        f_shift_range : assert (u_deskew.g_lane[l].u_fifo.shift_q < 3'(SYMS_PER_WORD));
        f_fill_max : assert (holds_count <= 8'(FILL_MAX));
        f_ram_span :
        assert (ADDR_W'(u_deskew.g_lane[l].u_fifo.write_addr_q
            - u_deskew.g_lane[l].u_fifo.read_addr_q) == ADDR_W'(u_deskew.g_lane[l].u_fifo.ram_count_q));
        f_idle_clear : assert (in_phy || (!started && !primed && !holds));
        f_popped_started : assert (!active || !popped || started);
        f_in_tag :
        assert (!u_deskew.g_lane[l].u_fifo.in_valid_q || tag_ok(
            u_deskew.g_lane[l].u_fifo.in_q.mtag, in_remain_q[l]
        ));
        f_in_next :
        assert (!u_deskew.g_lane[l].u_fifo.in_valid_q || (remain_q[l] == step(
            in_remain_q[l], lane_period[l]
        )));
        f_in_locked : assert (!u_deskew.g_lane[l].u_fifo.in_valid_q || u_deskew.locked_q[l]);
        f_previous_tag :
        assert (!active || !(started || primed) || tag_ok(
            u_deskew.g_lane[l].u_fifo.previous_q.mtag, previous_remain_q[l]
        ));
        f_previous_next :
        assert (!active || !(started || primed) || u_deskew.g_lane[l].u_fifo.in_valid_q
            || !u_deskew.locked_q[l] || (remain_q[l] == step(
            previous_remain_q[l], lane_period[l]
        )));
        f_in_after_previous :
        assert (!active || !(started || primed) || !u_deskew.g_lane[l].u_fifo.in_valid_q
            || (in_remain_q[l] == step(
            previous_remain_q[l], lane_period[l]
        )));
        f_remain_range :
        assert ((remain_q[l] < lane_period[l])
            && (!u_deskew.g_lane[l].u_fifo.in_valid_q || (in_remain_q[l] < lane_period[l]))
            && (!active || !(started || primed) || (previous_remain_q[l] < lane_period[l])));
        f_order : assert (!active || order_ok);
        f_next : assert (!active || !(started || primed) || next_ok);
      end
    end
  end

  // READ STAGE
  logic read_ok;

  always_comb begin
    read_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < SLICES; h++) begin
        if (u_deskew.read_q[l].valid && u_deskew.read_active_q[l]
            && (u_deskew.read_home_q[l] == SLICE_IDX_W'(h))
            && !tag_ok(
                u_deskew.read_q[l].mtag, read_remain_q[h]
            )) begin
          read_ok = 1'b0;
        end
      end
    end
  end

  // ALIGNMENT
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_read_tags : assert (read_ok);
      f_no_misalign : assert (u_deskew.misalign == '0);
      f_no_align_alarm : assert (u_deskew.align_alarm_q == '0);
    end
  end

  // REACHABILITY
  // A marker after the first one read in lockstep on a PHY of two lanes.
  logic [SLICES-1:0] several_lanes;
  logic [SLICES-1:0] head_tagged;

  always_comb begin
    for (int h = 0; h < SLICES; h++) begin
      several_lanes[h] = (u_deskew.phy_lanes_q[h] & (u_deskew.phy_lanes_q[h] - 1'b1)) != '0;
      head_tagged[h]   = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        head_tagged[h] = head_tagged[h] | (u_deskew.phy_lanes_q[h][l] && u_deskew.head_mtag[l].present);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_second_marker :
      cover (u_deskew.pop_phy[0] && u_deskew.popped_q[0] && several_lanes[0] && head_tagged[0]);
    end
  end

endmodule
