// Soft output of a line: new W and decision at every position, and the corrected count.
module kpf_pcd_siso_soft
  import kpf_pcd_pkg::*;
#(
    parameter int unsigned CODE_R = 7,
    parameter int unsigned DELAY = 0,  // stages between the slot results and the scatter
    localparam int unsigned N = 1 << CODE_R,
    localparam int unsigned NUM_CORR = NUM_PATTERNS / 2,
    localparam int unsigned SLOTS = NUM_LRP + NUM_CORR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [BETA_W-1:0] beta_i,
    input logic [N-1:0] hard_i,  // y
    input logic [CODE_R:0] changed_count_i,  // positions where y differs from h
    input logic [SLOTS-1:0][CODE_R-1:0] slot_pos_i,
    input logic [SLOTS-1:0][MAG_W-1:0] slot_mag_i,
    input logic [SLOTS-1:0] slot_hard_i,
    input logic [SLOTS-1:0] slot_changed_i,
    input logic [SLOTS-1:0] slot_first_i,
    input logic [SLOTS-1:0] decision_flip_i,
    input logic [METRIC_W-1:0] decision_metric_i,
    input logic [SLOTS-1:0][METRIC_W-1:0] comp_metric_i,
    output logic [N-1:0][EXT_W-1:0] ext_o,  // DELAY + 2 edges after the inputs
    output logic [N-1:0] dec_o,
    output logic [CODE_R:0] corrected_o
);

  `include "kpf_assert.svh"

  localparam int unsigned COUNT_W = CODE_R + 1;
  localparam int unsigned VALUE_W = METRIC_W + 2;  // F - R'

  // W = clamp(F - R', -15, 15) with F = (1 - 2D) * reliability
  function automatic logic [EXT_W-1:0] new_ext(logic decision, logic [METRIC_W-1:0] reliability,
                                               logic hard, logic [MAG_W-1:0] mag);
    logic signed [VALUE_W-1:0] value;
    logic [EXT_W-1:0] ext;
    value = $signed(VALUE_W'(reliability));
    if (decision) begin
      value = -value;
    end
    if (hard) begin
      value = value + $signed(VALUE_W'(mag));
    end else begin
      value = value - $signed(VALUE_W'(mag));
    end
    if (value > VALUE_W'(EXT_MAX)) begin
      ext = EXT_W'(EXT_MAX);
    end else if (value < -VALUE_W'(EXT_MAX)) begin
      ext = EXT_W'(-EXT_MAX);
    end else begin
      ext = value[EXT_W-1:0];
    end
    return ext;
  endfunction

  function automatic logic [COUNT_W-1:0] count_slots(logic [SLOTS-1:0] bits);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int k = 0; k < SLOTS; k++) begin
      count += COUNT_W'(bits[k]);
    end
    return count;
  endfunction

  // STAGE 1: SLOT RESULTS
  // Every slot has a competitor, so that W there is clamp(F - R', -15, 15).
  logic [SLOTS-1:0][EXT_W-1:0] slot_ext_d;
  logic [SLOTS-1:0] slot_dec_d;
  logic [SLOTS-1:0] count_up, count_down;
  logic [COUNT_W-1:0] corrected_d;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic [METRIC_W-1:0] reliability;
      reliability   = comp_metric_i[k] - decision_metric_i;
      slot_dec_d[k] = slot_hard_i[k] ^ decision_flip_i[k];
      slot_ext_d[k] = new_ext(slot_dec_d[k], reliability, slot_hard_i[k], slot_mag_i[k]);
    end

    // Every distinct position that the decision flips moves the count by one
    count_up = slot_first_i & decision_flip_i & ~slot_changed_i;
    count_down = slot_first_i & decision_flip_i & slot_changed_i;
    corrected_d = changed_count_i + count_slots(count_up) - count_slots(count_down);
  end

  // DELAY
  // The line waits in this compact form, one bit a position, because the
  // scatter is what widens it to six.
  logic [DELAY:0][N-1:0] hard_q;
  logic [DELAY:0][BETA_W-1:0] beta_q;
  logic [DELAY:0][SLOTS-1:0][CODE_R-1:0] slot_pos_q;
  logic [DELAY:0][SLOTS-1:0][EXT_W-1:0] slot_ext_q;
  logic [DELAY:0][SLOTS-1:0] slot_dec_q;
  logic [DELAY:0][COUNT_W-1:0] corrected_q;

  always_ff @(posedge clk_i) begin
    hard_q[0] <= hard_i;
    beta_q[0] <= beta_i;
    slot_pos_q[0] <= slot_pos_i;
    slot_ext_q[0] <= slot_ext_d;
    slot_dec_q[0] <= slot_dec_d;
    corrected_q[0] <= corrected_d;
    for (int stage = 1; stage <= DELAY; stage++) begin
      hard_q[stage] <= hard_q[stage-1];
      beta_q[stage] <= beta_q[stage-1];
      slot_pos_q[stage] <= slot_pos_q[stage-1];
      slot_ext_q[stage] <= slot_ext_q[stage-1];
      slot_dec_q[stage] <= slot_dec_q[stage-1];
      corrected_q[stage] <= corrected_q[stage-1];
    end
  end

  // STAGE 2: SCATTER
  // Slots of the same position hold the same results, so their OR is that
  // result. A position outside the slots keeps D = y and has no competitor,
  // so that W = (1 - 2y) * beta there.
  logic [EXT_W-1:0] beta_ext;
  logic [N-1:0][EXT_W-1:0] ext_d;
  logic [N-1:0] dec_d;

  always_comb begin
    beta_ext = EXT_W'(beta_q[DELAY]);
    for (int j = 0; j < N; j++) begin
      logic [SLOTS-1:0] hit;
      logic [EXT_W-1:0] ext;
      logic dec;
      ext = '0;
      dec = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        hit[k] = slot_pos_q[DELAY][k] == CODE_R'(j);
        ext |= slot_ext_q[DELAY][k] & {EXT_W{hit[k]}};
        dec |= slot_dec_q[DELAY][k] & hit[k];
      end
      if (|hit) begin
        ext_d[j] = ext;
        dec_d[j] = dec;
      end else begin
        ext_d[j] = hard_q[DELAY][j] ? -beta_ext : beta_ext;
        dec_d[j] = hard_q[DELAY][j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ext_o <= ext_d;
    dec_o <= dec_d;
    corrected_o <= corrected_q[DELAY];
  end

  // CHECKS
`ifndef SYNTHESIS
  // Slots that share a position must agree, because the scatter ORs them
  function automatic logic slots_agree(logic [SLOTS-1:0][CODE_R-1:0] pos,
                                       logic [SLOTS-1:0][EXT_W-1:0] ext, logic [SLOTS-1:0] dec);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      for (int other = 0; other < k; other++) begin
        ok &= pos[k] != pos[other] || (ext[k] == ext[other] && dec[k] == dec[other]);
      end
    end
    return ok;
  endfunction

  logic [SLOTS-1:0] saturated;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      saturated[k] = slot_ext_d[k] == EXT_W'(EXT_MAX) || slot_ext_d[k] == EXT_W'(-EXT_MAX);
    end
  end

  `KPF_ASSERT(a_slots_agree, $past(valid_i) |-> slots_agree(slot_pos_q[0], slot_ext_q[0],
                                                            slot_dec_q[0]))
  `KPF_ASSERT(a_count_range, valid_i |-> corrected_d <= COUNT_W'(N))
  `KPF_COVER(c_slot_saturated, valid_i && |saturated)
`endif

endmodule
