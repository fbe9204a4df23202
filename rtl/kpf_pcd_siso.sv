// Pipelined Chase-Pyndiah soft-in soft-out decoder of one line per cycle.
module kpf_pcd_siso
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 7,
    localparam int unsigned N      = 1 << CODE_R
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  pcd_line_tag_t                        tag_i,
    input  logic          [   N-1:0][SOFT_W-1:0] soft_i,
    input  logic          [   N-1:0][ EXT_W-1:0] ext_i,
    output pcd_line_tag_t                        tag_o,
    output logic          [   N-1:0][ EXT_W-1:0] ext_o,
    output logic          [   N-1:0]             dec_o,
    output logic          [CODE_R:0]             corrected_o
);

  `include "kpf_assert.svh"

  localparam int unsigned COUNT_W = CODE_R + 1;
  localparam int unsigned NUM_CORR = NUM_PATTERNS / 2;  // patterns of odd parity, one corrected position each
  localparam int unsigned SLOTS = NUM_LRP + NUM_CORR;  // positions that can have a competitor

  // STAGES
  // Register stage numbers, from the input register (1). The decoder needs
  // CORE_STAGES, and the soft output waits for the rest of SISO_STAGES ahead
  // of its scatter.
  localparam int unsigned LRP_STAGES = 3;
  localparam int unsigned CHASE_STAGES = 2;
  localparam int unsigned DECIDE_STAGES = 2;
  localparam int unsigned SOFT_STAGES = 2;
  localparam int unsigned ST_INPUT = 1;
  localparam int unsigned ST_RP = ST_INPUT + 1;  // R' of every position
  localparam int unsigned ST_LRP = ST_RP + LRP_STAGES;  // least reliable positions
  localparam int unsigned ST_CHASE = ST_LRP + CHASE_STAGES;  // metrics and flips of the patterns
  localparam int unsigned ST_DECIDE = ST_CHASE + DECIDE_STAGES;  // decision and competitors
  localparam int unsigned CORE_STAGES = ST_DECIDE + SOFT_STAGES;
  localparam int unsigned PAD_STAGES = SISO_STAGES - CORE_STAGES;

  if (SISO_STAGES < CORE_STAGES) begin : g_stages_check
    $error("SISO_STAGES is below the %0d stages of the SISO", CORE_STAGES);
  end
  if (CODE_R != 3 && CODE_R != 5 && CODE_R != 7) begin : g_code_check
    $error("CODE_R must be 3, 5 or 7");
  end

  // R' = clamp(R + E, -31, 31), returned as its sign and magnitude
  localparam int unsigned PRODUCT_W = ALPHA_W + EXT_W + 1;  // A * W + 8, signed
  localparam int unsigned SCALED_W = PRODUCT_W - 3;  // E
  localparam int unsigned SUM_W = SCALED_W + 1;  // R + E

  function automatic logic [RP_W-1:0] input_value(logic [SOFT_W-1:0] soft_value,
                                                  logic [EXT_W-1:0] ext, logic [ALPHA_W-1:0] alpha);
    logic signed [CHAN_W-1:0] channel;
    logic signed [PRODUCT_W-1:0] product;
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SUM_W-1:0] sum;
    logic hard;
    logic [MAG_W-1:0] mag;
    channel = $signed({1'b0, soft_value[REL_W-1:0], 1'b1});
    if (soft_value[SOFT_W-1]) begin
      channel = -channel;
    end
    product = $signed({1'b0, alpha}) * $signed(ext) + PRODUCT_W'(8);
    scaled = SCALED_W'((product >>> 4) <<< 1);
    sum = SUM_W'(channel) + SUM_W'(scaled);
    hard = sum[SUM_W-1];
    if (sum > SUM_W'(RP_MAX) || sum < -SUM_W'(RP_MAX)) begin
      mag = MAG_W'(RP_MAX);
    end else if (hard) begin
      mag = MAG_W'(-sum);
    end else begin
      mag = MAG_W'(sum);
    end
    return {hard, mag};
  endfunction

  function automatic logic [COUNT_W-1:0] count_ones(logic [N-1:0] bits);
    logic [N-1:0][COUNT_W-1:0] sum;
    for (int j = 0; j < N; j++) begin
      sum[j] = COUNT_W'(bits[j]);
    end
    for (int span = 1; span < N; span *= 2) begin
      for (int j = 0; j < N; j += 2 * span) begin
        sum[j] = sum[j] + sum[j+span];
      end
    end
    return sum[0];
  endfunction

  // TAG
  logic [SISO_STAGES:ST_INPUT] valid_q;
  pcd_line_tag_t [SISO_STAGES:ST_INPUT] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SISO_STAGES-1:ST_INPUT], tag_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[ST_INPUT] <= tag_i;
    for (int stage = ST_INPUT + 1; stage <= SISO_STAGES; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // Only valid is reset. The other fields read zero while it is low, so that
  // tag_o is known from the first edge in reset on.
  always_comb begin
    tag_o = '0;
    if (valid_q[SISO_STAGES]) begin
      tag_o = tag_q[SISO_STAGES];
    end
    tag_o.valid = valid_q[SISO_STAGES];
  end

  // STAGE 1: INPUT
  // alpha is taken in one copy for every group of eight positions, because a
  // single copy would drive all N multipliers.
  localparam int unsigned ALPHA_GROUP = 8;
  localparam int unsigned ALPHA_COPIES = N / ALPHA_GROUP;

  logic [N-1:0][SOFT_W-1:0] soft_q;
  logic [N-1:0][EXT_W-1:0] ext_q;
  logic [ALPHA_COPIES-1:0][ALPHA_W-1:0] alpha_q;

  always_ff @(posedge clk_i) begin
    soft_q  <= soft_i;
    ext_q   <= ext_i;
    alpha_q <= {ALPHA_COPIES{tag_i.alpha}};
  end

  // R' OF EVERY POSITION
  // The sign of R' (the hard decision y) travels down to the soft output. Its
  // magnitude a, and whether y differs from h, are kept up to the lookup at
  // the corrected positions.
  logic [N-1:0] hard_d;
  logic [N-1:0][MAG_W-1:0] mag_d;
  logic [N-1:0] changed_d;
  logic [ST_DECIDE:ST_RP][N-1:0] hard_q;
  logic [ST_LRP:ST_RP][N-1:0][MAG_W-1:0] mag_q;
  logic [ST_LRP:ST_RP][N-1:0] changed_q;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      {hard_d[j], mag_d[j]} = input_value(soft_q[j], ext_q[j], alpha_q[j/ALPHA_GROUP]);
      changed_d[j] = hard_d[j] ^ soft_q[j][SOFT_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    hard_q[ST_RP] <= hard_d;
    mag_q[ST_RP] <= mag_d;
    changed_q[ST_RP] <= changed_d;
    for (int stage = ST_RP + 1; stage <= ST_DECIDE; stage++) begin
      hard_q[stage] <= hard_q[stage-1];
    end
    for (int stage = ST_RP + 1; stage <= ST_LRP; stage++) begin
      mag_q[stage] <= mag_q[stage-1];
      changed_q[stage] <= changed_q[stage-1];
    end
  end

  // SYNDROME, PARITY AND CHANGED COUNT
  logic [CODE_R-1:0] syndrome_d;
  logic parity_d;
  logic [COUNT_W-1:0] changed_count_d;
  logic [ST_LRP:ST_RP+1][CODE_R-1:0] syndrome_q;
  logic [ST_LRP:ST_RP+1] parity_q;
  logic [ST_DECIDE:ST_RP+1][COUNT_W-1:0] changed_count_q;

  always_comb begin
    for (int b = 0; b < CODE_R; b++) begin
      syndrome_d[b] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (j[b]) begin
          syndrome_d[b] ^= hard_q[ST_RP][j];
        end
      end
    end
    parity_d = ^hard_q[ST_RP];
    changed_count_d = count_ones(changed_q[ST_RP]);
  end

  always_ff @(posedge clk_i) begin
    syndrome_q[ST_RP+1] <= syndrome_d;
    parity_q[ST_RP+1] <= parity_d;
    changed_count_q[ST_RP+1] <= changed_count_d;
    for (int stage = ST_RP + 2; stage <= ST_LRP; stage++) begin
      syndrome_q[stage] <= syndrome_q[stage-1];
      parity_q[stage]   <= parity_q[stage-1];
    end
    for (int stage = ST_RP + 2; stage <= ST_DECIDE; stage++) begin
      changed_count_q[stage] <= changed_count_q[stage-1];
    end
  end

  // LEAST RELIABLE POSITIONS
  logic [NUM_LRP-1:0][CODE_R-1:0] lrp_pos;
  logic [NUM_LRP-1:0][MAG_W-1:0] lrp_mag;
  logic [NUM_LRP-1:0] lrp_hard;
  logic [NUM_LRP-1:0] lrp_changed;

  kpf_pcd_siso_lrp #(
      .CODE_R(CODE_R)
  ) u_lrp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[ST_RP]),
      .mag_i    (mag_q[ST_RP]),
      .hard_i   (hard_q[ST_RP]),
      .changed_i(changed_q[ST_RP]),
      .pos_o    (lrp_pos),
      .mag_o    (lrp_mag),
      .hard_o   (lrp_hard),
      .changed_o(lrp_changed)
  );

  // TEST PATTERNS
  logic [NUM_PATTERNS-1:0] cand_valid;
  logic [NUM_PATTERNS-1:0][METRIC_W-1:0] cand_metric;
  logic [NUM_PATTERNS-1:0][SLOTS-1:0] cand_flip;
  logic [SLOTS-1:0][CODE_R-1:0] chase_slot_pos;
  logic [SLOTS-1:0][MAG_W-1:0] chase_slot_mag;
  logic [SLOTS-1:0] chase_slot_hard;
  logic [SLOTS-1:0] chase_slot_changed;
  logic [SLOTS-1:0] chase_slot_first;

  kpf_pcd_siso_chase #(
      .CODE_R(CODE_R)
  ) u_chase (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_q[ST_LRP]),
      .syndrome_i    (syndrome_q[ST_LRP]),
      .parity_i      (parity_q[ST_LRP]),
      .lrp_pos_i     (lrp_pos),
      .lrp_mag_i     (lrp_mag),
      .lrp_hard_i    (lrp_hard),
      .lrp_changed_i (lrp_changed),
      .hard_i        (hard_q[ST_LRP]),
      .mag_i         (mag_q[ST_LRP]),
      .changed_i     (changed_q[ST_LRP]),
      .cand_valid_o  (cand_valid),
      .metric_o      (cand_metric),
      .flip_o        (cand_flip),
      .slot_pos_o    (chase_slot_pos),
      .slot_mag_o    (chase_slot_mag),
      .slot_hard_o   (chase_slot_hard),
      .slot_changed_o(chase_slot_changed),
      .slot_first_o  (chase_slot_first)
  );

  // Slot data waits for the decision
  logic [ST_DECIDE:ST_CHASE+1][SLOTS-1:0][CODE_R-1:0] slot_pos_q;
  logic [ST_DECIDE:ST_CHASE+1][SLOTS-1:0][MAG_W-1:0] slot_mag_q;
  logic [ST_DECIDE:ST_CHASE+1][SLOTS-1:0] slot_hard_q;
  logic [ST_DECIDE:ST_CHASE+1][SLOTS-1:0] slot_changed_q;
  logic [ST_DECIDE:ST_CHASE+1][SLOTS-1:0] slot_first_q;

  always_ff @(posedge clk_i) begin
    slot_pos_q[ST_CHASE+1] <= chase_slot_pos;
    slot_mag_q[ST_CHASE+1] <= chase_slot_mag;
    slot_hard_q[ST_CHASE+1] <= chase_slot_hard;
    slot_changed_q[ST_CHASE+1] <= chase_slot_changed;
    slot_first_q[ST_CHASE+1] <= chase_slot_first;
    for (int stage = ST_CHASE + 2; stage <= ST_DECIDE; stage++) begin
      slot_pos_q[stage] <= slot_pos_q[stage-1];
      slot_mag_q[stage] <= slot_mag_q[stage-1];
      slot_hard_q[stage] <= slot_hard_q[stage-1];
      slot_changed_q[stage] <= slot_changed_q[stage-1];
      slot_first_q[stage] <= slot_first_q[stage-1];
    end
  end

  // DECISION AND COMPETITORS
  logic [SLOTS-1:0] decision_flip;
  logic [METRIC_W-1:0] decision_metric;
  logic [SLOTS-1:0][METRIC_W-1:0] comp_metric;

  kpf_pcd_siso_decide #(
      .CODE_R(CODE_R)
  ) u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_q[ST_CHASE]),
      .cand_valid_i     (cand_valid),
      .metric_i         (cand_metric),
      .flip_i           (cand_flip),
      .decision_flip_o  (decision_flip),
      .decision_metric_o(decision_metric),
      .comp_metric_o    (comp_metric)
  );

  // SOFT OUTPUT
  kpf_pcd_siso_soft #(
      .CODE_R(CODE_R),
      .DELAY (PAD_STAGES)
  ) u_soft (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_q[ST_DECIDE]),
      .beta_i           (tag_q[ST_DECIDE].beta),
      .hard_i           (hard_q[ST_DECIDE]),
      .changed_count_i  (changed_count_q[ST_DECIDE]),
      .slot_pos_i       (slot_pos_q[ST_DECIDE]),
      .slot_mag_i       (slot_mag_q[ST_DECIDE]),
      .slot_hard_i      (slot_hard_q[ST_DECIDE]),
      .slot_changed_i   (slot_changed_q[ST_DECIDE]),
      .slot_first_i     (slot_first_q[ST_DECIDE]),
      .decision_flip_i  (decision_flip),
      .decision_metric_i(decision_metric),
      .comp_metric_i    (comp_metric),
      .ext_o            (ext_o),
      .dec_o            (dec_o),
      .corrected_o      (corrected_o)
  );

  // CHECKS
`ifndef SYNTHESIS
  function automatic logic [CODE_R:0] line_check(logic [N-1:0] line);
    logic [CODE_R-1:0] syndrome;
    syndrome = '0;
    for (int j = 0; j < N; j++) begin
      if (line[j]) begin
        syndrome ^= CODE_R'(j);
      end
    end
    return {^line, syndrome};
  endfunction

  function automatic logic ext_in_range(logic [N-1:0][EXT_W-1:0] ext);
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < N; j++) begin
      ok &= ext[j] != {1'b1, {(EXT_W - 1) {1'b0}}};
    end
    return ok;
  endfunction

  // Inputs as they were SISO_STAGES edges ago
  pcd_line_tag_t [SISO_STAGES-1:0] tag_history_q;
  logic [SISO_STAGES-1:0][N-1:0] channel_history_q;

  always_ff @(posedge clk_i) begin
    tag_history_q[0] <= tag_i;
    for (int j = 0; j < N; j++) begin
      channel_history_q[0][j] <= soft_i[j][SOFT_W-1];
    end
    for (int stage = 1; stage < SISO_STAGES; stage++) begin
      tag_history_q[stage] <= tag_history_q[stage-1];
      channel_history_q[stage] <= channel_history_q[stage-1];
    end
  end

  `KPF_ASSERT(a_tag_delay, tag_i.valid |-> ##SISO_STAGES tag_o == tag_history_q[SISO_STAGES-1])
  `KPF_ASSERT(a_tag_idle, !tag_i.valid |-> ##SISO_STAGES tag_o == '0)
  `KPF_ASSERT(a_decision_codeword, tag_o.valid |-> line_check(dec_o) == '0)
  `KPF_ASSERT(a_corrected_count, tag_o.valid |-> corrected_o == count_ones(
                                 dec_o ^ channel_history_q[SISO_STAGES-1]))
  `KPF_ASSERT(a_ext_range, tag_o.valid |-> ext_in_range(ext_o))
  `KPF_ASSERT(a_output_known, tag_o.valid |-> !$isunknown({ext_o, dec_o, corrected_o}))
`endif

endmodule
