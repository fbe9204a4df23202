// Marker lock of one lane, with symbol alignment of its words.
module kpf_am_lock
  import kpf_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic             [     M_W-1:0] m_i,
    input  logic             [BITERR_W-1:0] marker_err_max_i,
    input  logic             [         3:0] unlock_misses_i,
    input  logic             [  WORD_W-1:0] data_i,
    input  logic                            valid_i,
    output kpf_lock_word_t                  word_o,
    output kpf_lane_status_t                status_o,
    output kpf_lane_event_t                 event_o
);

  `include "kpf_assert.svh"

  localparam int unsigned WIN_WORDS = 3;
  localparam int unsigned WIN_W = WIN_WORDS * WORD_W;
  localparam int unsigned NUM_OFFSETS = WORD_W;
  localparam int unsigned FIELD_W = MARKER_PAD_LSB - MARKER_LANE_LSB;  // LANE to COUNT_CHK
  localparam int unsigned HUNT_W = NUM_OFFSETS - 1 + FIELD_W;
  localparam int unsigned ROT_W = (SYMS_PER_WORD - 1) * SYM_W + MARKER_W;
  localparam int unsigned PERIOD_W = $clog2(257 * (2 ** M_W - 1) + MARKER_SYMS + 1);
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned MISS_W = 4;
  localparam int unsigned GAP_W = $clog2(VALID_LOSS_CYCLES) + 1;
  localparam int unsigned POP_GROUPS = 4;
  localparam int unsigned POP_GROUP_W = 32;
  localparam int unsigned POP_W = $clog2(POP_GROUP_W) + 1;
  localparam int unsigned ERR_W = $clog2(MARKER_W) + 1;
  localparam int unsigned AHEAD_W = 2;

  typedef enum logic [3:0] {
    ST_HUNT  = 4'b0001,
    ST_CONF1 = 4'b0010,
    ST_CONF2 = 4'b0100,
    ST_LOCK  = 4'b1000
  } lock_state_e;

  // Ones in a 32-bit vector, as a balanced adder tree.
  function automatic logic [POP_W-1:0] popcount32(logic [POP_GROUP_W-1:0] bits);
    logic [1:0] sum2 [16];
    logic [2:0] sum4 [ 8];
    logic [3:0] sum8 [ 4];
    logic [4:0] sum16[ 2];
    for (int i = 0; i < 16; i++) begin
      sum2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < 8; i++) begin
      sum4[i] = {1'b0, sum2[2*i]} + {1'b0, sum2[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      sum8[i] = {1'b0, sum4[2*i]} + {1'b0, sum4[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      sum16[i] = {1'b0, sum8[2*i]} + {1'b0, sum8[2*i+1]};
    end
    return {1'b0, sum16[0]} + {1'b0, sum16[1]};
  endfunction

  // FSM AND LANE STATE
  lock_state_e state_q, state_d;
  logic [LANE_IDX_W-1:0] lane_q, lane_d;
  logic [PHASE_W-1:0] phase_q, phase_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic [MISS_W-1:0] miss_q, miss_d;
  logic [PERIOD_W-1:0] remain_q, remain_d;  // symbols from slot 1 to the next marker
  logic [GAP_W-1:0] gap_q, gap_d;

  // PERIOD CONSTANTS
  // P - 6 to P - 24 with P = 257m + 12. 257m is m in both bytes.
  logic [PERIOD_W-1:0] period_m6_q;
  logic [PERIOD_W-1:0] period_m12_q;
  logic [PERIOD_W-1:0] period_m18_q;
  logic [PERIOD_W-1:0] period_m24_q;
  logic [PERIOD_W-1:0] m257;

  assign m257 = PERIOD_W'({m_i, m_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_m6_q  <= '0;
      period_m12_q <= '0;
      period_m18_q <= '0;
      period_m24_q <= '0;
    end else begin
      period_m6_q  <= m257 + PERIOD_W'(6);
      period_m12_q <= m257;
      period_m18_q <= m257 - PERIOD_W'(6);
      period_m24_q <= m257 - PERIOD_W'(12);
    end
  end

  // INPUT WINDOW
  // Slot 2 holds the newest word. A word leaves for the output as soon as the word after it
  // is in slot 2, and is searched in slot 0, where the two words after it complete any marker
  // that starts in it.
  logic [WIN_W-1:0] win_q;
  logic [WIN_WORDS-1:0] win_fill_q, win_fill_d;
  logic lead_new_q, lead_new_d;  // slot 1 holds a word not yet sent out
  logic cur_new_q, cur_new_d;  // slot 0 holds a word not yet searched
  logic cur_mark_q, cur_mark_d;  // predicted marker in slot 0
  logic [SYM_POS_W-1:0] cur_pos_q, cur_pos_d;
  logic                 lead_mark;
  logic [SYM_POS_W-1:0] lead_pos;
  logic                 shift;

  assign shift = enable_i & valid_i;
  assign lead_new_d = shift & win_fill_q[2];
  assign cur_new_d = shift & win_fill_q[1];

  always_comb begin
    win_fill_d = win_fill_q;
    cur_mark_d = cur_mark_q;
    cur_pos_d  = cur_pos_q;
    if (!enable_i) begin
      win_fill_d = '0;
      cur_mark_d = 1'b0;
      cur_pos_d  = '0;
    end else if (valid_i) begin
      win_fill_d = {1'b1, win_fill_q[WIN_WORDS-1:1]};
      cur_mark_d = lead_mark;
      cur_pos_d  = lead_pos;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      win_q <= {data_i, win_q[WIN_W-1:WORD_W]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_fill_q <= '0;
      lead_new_q <= 1'b0;
      cur_new_q  <= 1'b0;
      cur_mark_q <= 1'b0;
      cur_pos_q  <= '0;
    end else begin
      win_fill_q <= win_fill_d;
      lead_new_q <= lead_new_d;
      cur_new_q  <= cur_new_d;
      cur_mark_q <= cur_mark_d;
      cur_pos_q  <= cur_pos_d;
    end
  end

  // MARKER PREDICTION
  // The prediction is off in hunt, so the words in flight at a candidate load carry no stale
  // marker flag into the confirmation.
  assign lead_mark = (state_q != ST_HUNT) && (remain_q < PERIOD_W'(SYMS_PER_WORD));
  assign lead_pos  = remain_q[SYM_POS_W-1:0];

  // OUTPUT ALIGNMENT
  // Three stages line the output word up with the check of the same word at full rate.
  localparam int unsigned OUT_STAGES = 3;

  logic [OUT_STAGES-1:0]                out_valid_q;
  logic [OUT_STAGES-1:0]                out_mark_q;
  logic [OUT_STAGES-1:0][SYM_POS_W-1:0] out_pos_q;
  logic [OUT_STAGES-1:0][   WORD_W-1:0] out_data_q;
  logic [  2*WORD_W-1:0]                lead_pair;

  assign lead_pair = win_q[WIN_W-1:WORD_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_mark_q  <= '0;
    end else if (!enable_i) begin
      out_valid_q <= '0;
      out_mark_q  <= '0;
    end else begin
      out_valid_q <= {out_valid_q[OUT_STAGES-2:0], lead_new_q};
      out_mark_q  <= {out_mark_q[OUT_STAGES-2:0], lead_new_q & lead_mark};
    end
  end

  always_ff @(posedge clk_i) begin
    out_pos_q  <= {out_pos_q[OUT_STAGES-2:0], lead_pos};
    out_data_q <= {out_data_q[OUT_STAGES-2:0], WORD_W'(lead_pair >> phase_q)};
  end

  // SYNC SEARCH
  logic [NUM_OFFSETS-1:0] sync_hit;

  always_comb begin
    for (int offset = 0; offset < NUM_OFFSETS; offset++) begin
      sync_hit[offset] = win_q[offset+:MARKER_SYNC_W] == MARKER_SYNC;
    end
  end

  // MARKER CHECK
  logic                 s0_mark;
  logic [SYM_POS_W-1:0] s0_pos;
  logic [    ROT_W-1:0] s0_rot;
  logic [ MARKER_W-1:0] s0_rx_marker;
  logic [ MARKER_W-1:0] s0_exp_marker;
  logic [  COUNT_W-1:0] next_count;
  logic [  COUNT_W-1:0] lane_field;

  assign s0_mark = cur_mark_q;
  assign s0_pos  = cur_pos_q;
  assign s0_rot  = ROT_W'(win_q >> phase_q);

  always_comb begin
    s0_rx_marker = '0;
    for (int pos = 0; pos < SYMS_PER_WORD; pos++) begin
      if (s0_pos == SYM_POS_W'(pos)) begin
        s0_rx_marker = s0_rot[SYM_W*pos+:MARKER_W];
      end
    end
  end

  assign next_count = count_q + COUNT_W'(1);
  assign lane_field = COUNT_W'(lane_q);
  assign s0_exp_marker = {
    MARKER_PAD, ~next_count, ~lane_field, next_count, lane_field, MARKER_SYNC
  };

  // STAGE 1
  logic                   s1_valid_q;
  logic                   s1_mark_q;
  logic [   MARKER_W-1:0] s1_diff_q;
  logic [NUM_OFFSETS-1:0] s1_sync_hit_q;
  logic [     HUNT_W-1:0] s1_fields_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_mark_q  <= 1'b0;
    end else begin
      s1_valid_q <= enable_i & cur_new_q;
      s1_mark_q  <= enable_i & cur_new_q & s0_mark;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_diff_q     <= s0_rx_marker ^ s0_exp_marker;
    s1_sync_hit_q <= sync_hit;
    s1_fields_q   <= win_q[MARKER_LANE_LSB+:HUNT_W];
  end

  // CANDIDATE
  // The lowest offset with a SYNC match is taken, first by symbol and then by bit inside it.
  // The lane and count checks run at every offset beside the search, and the first match
  // only selects among the results, to keep the checks off the end of the priority chain.
  logic [SYMS_PER_WORD-1:0] group_hit;
  logic [SYMS_PER_WORD-1:0] group_first;
  logic [  NUM_OFFSETS-1:0] cand_first;
  logic [  NUM_OFFSETS-1:0] cand_select;  // offset 0 without a match
  logic [  NUM_OFFSETS-1:0] offset_ok;
  logic [    SYM_POS_W-1:0] cand_pos;
  logic [      PHASE_W-1:0] cand_phase;
  logic [      COUNT_W-1:0] cand_lane;
  logic [      COUNT_W-1:0] cand_count;
  logic                     cand_ok;

  always_comb begin
    for (int pos = 0; pos < SYMS_PER_WORD; pos++) begin
      group_hit[pos] = |s1_sync_hit_q[SYM_W*pos+:SYM_W];
    end

    group_first = group_hit & ~(group_hit - SYMS_PER_WORD'(1));
    for (int pos = 0; pos < SYMS_PER_WORD; pos++) begin
      logic [SYM_W-1:0] group;
      group = s1_sync_hit_q[SYM_W*pos+:SYM_W];
      cand_first[SYM_W*pos+:SYM_W] = group_first[pos] ? (group & ~(group - SYM_W'(1))) : '0;
    end

    for (int offset = 0; offset < NUM_OFFSETS; offset++) begin
      logic [FIELD_W-1:0] fields;
      fields = s1_fields_q[offset+:FIELD_W];
      offset_ok[offset] = (fields[2*COUNT_W+:COUNT_W] == ~fields[0+:COUNT_W])
          && (fields[3*COUNT_W+:COUNT_W] == ~fields[COUNT_W+:COUNT_W])
          && (fields[LANE_IDX_W+:COUNT_W-LANE_IDX_W] == '0);
    end

    cand_select = cand_first | NUM_OFFSETS'(~|group_hit);
    cand_pos = '0;
    cand_phase = '0;
    cand_lane = '0;
    cand_count = '0;
    for (int pos = 0; pos < SYMS_PER_WORD; pos++) begin
      for (int bit_idx = 0; bit_idx < SYM_W; bit_idx++) begin
        if (cand_select[SYM_W*pos+bit_idx]) begin
          cand_pos   = cand_pos | SYM_POS_W'(pos);
          cand_phase = cand_phase | PHASE_W'(bit_idx);
          cand_lane  = cand_lane | s1_fields_q[SYM_W*pos+bit_idx+:COUNT_W];
          cand_count = cand_count | s1_fields_q[SYM_W*pos+bit_idx+COUNT_W+:COUNT_W];
        end
      end
    end
  end

  assign cand_ok = |(cand_first & offset_ok);

  // ERROR COUNT, FIRST HALF
  logic [POP_GROUPS*POP_GROUP_W-1:0] diff_padded;
  logic [POP_GROUPS-1:0][POP_W-1:0] pop_part;

  assign diff_padded = (POP_GROUPS * POP_GROUP_W)'(s1_diff_q);

  always_comb begin
    for (int group = 0; group < POP_GROUPS; group++) begin
      pop_part[group] = popcount32(diff_padded[POP_GROUP_W*group+:POP_GROUP_W]);
    end
  end

  // STAGE 2
  logic                             s2_valid_q;
  logic                             s2_mark_q;
  logic                             s2_cand_ok_q;
  logic                             s2_exact_q;  // SYNC to COUNT_CHK as expected
  logic [POP_GROUPS-1:0][POP_W-1:0] s2_pop_q;
  logic [ SYM_POS_W-1:0]            s2_cand_pos_q;
  logic [   PHASE_W-1:0]            s2_cand_phase_q;
  logic [LANE_IDX_W-1:0]            s2_cand_lane_q;
  logic [   COUNT_W-1:0]            s2_cand_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_mark_q    <= 1'b0;
      s2_cand_ok_q <= 1'b0;
    end else begin
      s2_valid_q   <= enable_i & s1_valid_q;
      s2_mark_q    <= enable_i & s1_mark_q;
      s2_cand_ok_q <= enable_i & s1_valid_q & cand_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_exact_q      <= ~|s1_diff_q[MARKER_PAD_LSB-1:0];
    s2_pop_q        <= pop_part;
    s2_cand_pos_q   <= cand_pos;
    s2_cand_phase_q <= cand_phase;
    s2_cand_lane_q  <= cand_lane[LANE_IDX_W-1:0];
    s2_cand_count_q <= cand_count;
  end

  // ERROR COUNT, SECOND HALF
  logic [ERR_W-1:0] err_count;
  logic             hit;
  logic             at_marker;

  assign err_count = (ERR_W'(s2_pop_q[0]) + ERR_W'(s2_pop_q[1]))
      + (ERR_W'(s2_pop_q[2]) + ERR_W'(s2_pop_q[3]));
  assign hit = err_count <= ERR_W'(marker_err_max_i);
  assign at_marker = s2_valid_q & s2_mark_q;

  // VALID LOSS
  logic valid_loss;

  assign valid_loss = !valid_i && (gap_q == GAP_W'(VALID_LOSS_CYCLES - 1));

  always_comb begin
    gap_d = gap_q;
    if (!enable_i || valid_i) begin
      gap_d = '0;
    end else if (gap_q != GAP_W'(VALID_LOSS_CYCLES)) begin
      gap_d = gap_q + GAP_W'(1);
    end
  end

  // LOCK STATE MACHINE
  logic                load;
  logic                lost;
  logic [ AHEAD_W-1:0] ahead;
  logic [PERIOD_W-1:0] load_held;
  logic [PERIOD_W-1:0] load_shifted;

  // The counter follows slot 1, one word past slot 0, and stage 1 and slot 0 can already hold
  // words after the candidate. Both load values are formed ahead and the word entering the
  // window picks one at the end, to keep valid_i off the adder.
  assign ahead = AHEAD_W'(s1_valid_q) + AHEAD_W'(cur_new_q);

  always_comb begin
    case (ahead)
      2'd0: begin
        load_held    = period_m6_q + PERIOD_W'(s2_cand_pos_q);
        load_shifted = period_m12_q + PERIOD_W'(s2_cand_pos_q);
      end
      2'd1: begin
        load_held    = period_m12_q + PERIOD_W'(s2_cand_pos_q);
        load_shifted = period_m18_q + PERIOD_W'(s2_cand_pos_q);
      end
      default: begin
        load_held    = period_m18_q + PERIOD_W'(s2_cand_pos_q);
        load_shifted = period_m24_q + PERIOD_W'(s2_cand_pos_q);
      end
    endcase
  end

  always_comb begin
    state_d = state_q;
    lane_d  = lane_q;
    phase_d = phase_q;
    count_d = count_q;
    miss_d  = miss_q;
    load    = 1'b0;
    lost    = 1'b0;

    case (state_q)
      ST_HUNT: begin
        if (s2_valid_q && s2_cand_ok_q) begin
          load    = 1'b1;
          state_d = ST_CONF1;
          lane_d  = s2_cand_lane_q;
          phase_d = s2_cand_phase_q;
          count_d = s2_cand_count_q;
        end
      end
      ST_CONF1: begin
        if (at_marker) begin
          state_d = s2_exact_q ? ST_CONF2 : ST_HUNT;
          count_d = next_count;
        end
      end
      ST_CONF2: begin
        if (at_marker) begin
          state_d = s2_exact_q ? ST_LOCK : ST_HUNT;
          count_d = next_count;
        end
      end
      ST_LOCK: begin
        if (at_marker) begin
          count_d = next_count;
          if (hit) begin
            miss_d = '0;
          end else if (miss_q + MISS_W'(1) >= unlock_misses_i) begin
            lost = 1'b1;
          end else begin
            miss_d = miss_q + MISS_W'(1);
          end
        end
        if (valid_loss) begin
          lost = 1'b1;
        end
        if (lost) begin
          state_d = ST_HUNT;
        end
      end
      default: state_d = ST_HUNT;
    endcase

    if (state_d != ST_LOCK) begin
      miss_d = '0;
    end

    if (!enable_i) begin
      state_d = ST_HUNT;
      lane_d  = '0;
      phase_d = '0;
      count_d = '0;
      miss_d  = '0;
      lost    = 1'b0;
    end
  end

  // PERIOD COUNTER
  always_comb begin
    remain_d = remain_q;
    if (!enable_i || state_d == ST_HUNT) begin
      remain_d = '0;
    end else if (load) begin
      remain_d = shift ? load_shifted : load_held;
    end else if (shift) begin
      if (remain_q < PERIOD_W'(SYMS_PER_WORD)) begin
        remain_d = remain_q + period_m6_q;
      end else begin
        remain_d = remain_q - PERIOD_W'(SYMS_PER_WORD);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_HUNT;
      lane_q   <= '0;
      phase_q  <= '0;
      count_q  <= '0;
      miss_q   <= '0;
      remain_q <= '0;
      gap_q    <= '0;
    end else begin
      state_q  <= state_d;
      lane_q   <= lane_d;
      phase_q  <= phase_d;
      count_q  <= count_d;
      miss_q   <= miss_d;
      remain_q <= remain_d;
      gap_q    <= gap_d;
    end
  end

  // OUTPUTS
  // With a valid gap the check of a marker can finish after its word has left, so a tagged
  // word takes the count one above the last checked marker.
  localparam int unsigned OUT_LAST = OUT_STAGES - 1;

  kpf_lock_word_t  word_d;
  kpf_lane_event_t event_d;
  logic [COUNT_W-1:0] out_count_q, out_count_d;  // count of the latest marker

  always_comb begin
    out_count_d = out_count_q;
    if (!enable_i) begin
      out_count_d = '0;
    end else if (out_valid_q[OUT_LAST] && out_mark_q[OUT_LAST]) begin
      out_count_d = next_count;
    end else if (state_q != ST_LOCK && state_d == ST_LOCK) begin
      out_count_d = count_d;
    end
  end

  always_comb begin
    word_d               = '0;
    word_d.valid         = enable_i && out_valid_q[OUT_LAST] && (state_d == ST_LOCK);
    word_d.mtag.present  = word_d.valid && out_mark_q[OUT_LAST];
    word_d.mtag.pos      = word_d.mtag.present ? out_pos_q[OUT_LAST] : '0;
    word_d.count         = word_d.valid ? out_count_d : '0;
    word_d.data          = word_d.valid ? out_data_q[OUT_LAST] : '0;

    event_d              = '0;
    event_d.lock_loss    = lost;
    event_d.biterr_valid = enable_i && (state_q == ST_LOCK) && at_marker && hit;
    event_d.biterr       = event_d.biterr_valid ? BITERR_W'(err_count) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_o  <= '0;
      event_o <= '0;
    end else begin
      word_o  <= word_d;
      event_o <= event_d;
    end
  end

  always_comb begin
    status_o        = '0;
    status_o.locked = state_q == ST_LOCK;
    if (status_o.locked) begin
      status_o.lane  = lane_q;
      status_o.phase = phase_q;
      status_o.count = count_q;
    end
  end

  // CHECKS
  `KPF_ASSERT(a_state_onehot, $onehot(state_q))
  `KPF_ASSERT(a_period_range, (state_q != ST_HUNT) |-> (remain_q < period_m6_q + PERIOD_W'(6)))
  `KPF_ASSERT(a_hunt_no_period, (state_q == ST_HUNT) |-> (remain_q == '0))
  `KPF_ASSERT(a_window_full, cur_new_q |-> (&win_fill_q))
  `KPF_ASSERT(a_tag_needs_valid, word_o.mtag.present |-> word_o.valid)
  `KPF_ASSERT(a_valid_needs_lock, word_o.valid |-> status_o.locked)
  `KPF_ASSERT(a_tag_pos, word_o.mtag.present |-> (word_o.mtag.pos < SYM_POS_W'(SYMS_PER_WORD)))
  `KPF_ASSERT(a_phase_range, phase_q < PHASE_W'(SYM_W))
  `KPF_ASSERT(a_miss_range, (state_q != ST_LOCK) |-> (miss_q == '0))
  `KPF_ASSERT(a_loss_from_lock, event_o.lock_loss |-> !status_o.locked)
  `KPF_ASSERT(a_events_apart, !(event_o.lock_loss && event_o.biterr_valid))
  `KPF_ASSERT(a_disabled_quiet,
              !enable_i |=> (!word_o.valid && !status_o.locked && (event_o == '0)))
  `KPF_COVER(c_locked, state_q == ST_LOCK)
  `KPF_COVER(c_lock_loss, event_o.lock_loss)

endmodule
