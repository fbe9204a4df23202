// Chase test patterns of a line: corrected positions, validity, metrics and flips at the slots.
module kpf_pcd_siso_chase
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R   = 7,
    localparam int unsigned N        = 1 << CODE_R,
    localparam int unsigned NUM_CORR = NUM_PATTERNS / 2,
    localparam int unsigned SLOTS    = NUM_LRP + NUM_CORR
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [      CODE_R-1:0]               syndrome_i,
    input  logic                                  parity_i,
    input  logic [     NUM_LRP-1:0][  CODE_R-1:0] lrp_pos_i,
    input  logic [     NUM_LRP-1:0][   MAG_W-1:0] lrp_mag_i,
    input  logic [     NUM_LRP-1:0]               lrp_hard_i,
    input  logic [     NUM_LRP-1:0]               lrp_changed_i,
    input  logic [           N-1:0]               hard_i,
    input  logic [           N-1:0][   MAG_W-1:0] mag_i,
    input  logic [           N-1:0]               changed_i,
    output logic [NUM_PATTERNS-1:0]               cand_valid_o,    // two edges after the inputs
    output logic [NUM_PATTERNS-1:0][METRIC_W-1:0] metric_o,
    output logic [NUM_PATTERNS-1:0][   SLOTS-1:0] flip_o,          // candidate differs from y
    output logic [       SLOTS-1:0][  CODE_R-1:0] slot_pos_o,
    output logic [       SLOTS-1:0][   MAG_W-1:0] slot_mag_o,
    output logic [       SLOTS-1:0]               slot_hard_o,
    output logic [       SLOTS-1:0]               slot_changed_o,
    output logic [       SLOTS-1:0]               slot_first_o     // no lower slot has its position
);

  `include "kpf_assert.svh"

  localparam int unsigned SUM_W = MAG_W + 2;  // a over up to four flipped positions

  // Corrected position s serves the one pattern of odd parity P(t) with
  // t[2:0] = s. Which patterns these are depends on the parity of y.
  function automatic logic [PATTERN_W-1:0] corr_pattern(logic [PATTERN_W-2:0] slot, logic parity);
    return {~parity ^ (^slot), slot};
  endfunction

  // STAGE 1: CORRECTED POSITIONS AND THEIR LOOKUP
  logic [NUM_CORR-1:0][CODE_R-1:0] corr_pos_d, corr_pos_q;
  logic [NUM_CORR-1:0][MAG_W-1:0] corr_mag_d, corr_mag_q;
  logic [NUM_CORR-1:0] corr_hard_d, corr_hard_q;
  logic [NUM_CORR-1:0] corr_changed_d, corr_changed_q;
  logic [NUM_CORR-1:0][NUM_LRP-1:0] corr_is_lrp_d, corr_is_lrp_q;
  logic [NUM_CORR-1:0][NUM_CORR-1:0] corr_same_d, corr_same_q;  // [s][lower s]
  logic [NUM_PATTERNS-1:0] zero_syndrome_d, zero_syndrome_q;
  logic [NUM_PATTERNS-1:0][SUM_W-1:0] flip_sum_d, flip_sum_q;
  logic parity_q;
  logic [NUM_LRP-1:0][CODE_R-1:0] lrp_pos_q;
  logic [NUM_LRP-1:0][MAG_W-1:0] lrp_mag_q;
  logic [NUM_LRP-1:0] lrp_hard_q;
  logic [NUM_LRP-1:0] lrp_changed_q;

  always_comb begin
    for (int s = 0; s < NUM_CORR; s++) begin
      logic [PATTERN_W-1:0] pattern;
      pattern = corr_pattern((PATTERN_W - 1)'(s), parity_i);
      corr_pos_d[s] = syndrome_i;
      for (int b = 0; b < NUM_LRP; b++) begin
        if (pattern[b]) begin
          corr_pos_d[s] ^= lrp_pos_i[b];
        end
      end
    end

    for (int s = 0; s < NUM_CORR; s++) begin
      corr_mag_d[s] = mag_i[corr_pos_d[s]];
      corr_hard_d[s] = hard_i[corr_pos_d[s]];
      corr_changed_d[s] = changed_i[corr_pos_d[s]];
      for (int b = 0; b < NUM_LRP; b++) begin
        corr_is_lrp_d[s][b] = corr_pos_d[s] == lrp_pos_i[b];
      end
      for (int lower = 0; lower < NUM_CORR; lower++) begin
        corr_same_d[s][lower] = (lower < s) && (corr_pos_d[s] == corr_pos_d[lower]);
      end
    end

    for (int t = 0; t < NUM_PATTERNS; t++) begin
      logic [CODE_R-1:0] pattern_syndrome;
      pattern_syndrome = syndrome_i;
      flip_sum_d[t] = '0;
      for (int b = 0; b < NUM_LRP; b++) begin
        if (t[b]) begin
          pattern_syndrome ^= lrp_pos_i[b];
          flip_sum_d[t] += SUM_W'(lrp_mag_i[b]);
        end
      end
      zero_syndrome_d[t] = pattern_syndrome == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    corr_pos_q <= corr_pos_d;
    corr_mag_q <= corr_mag_d;
    corr_hard_q <= corr_hard_d;
    corr_changed_q <= corr_changed_d;
    corr_is_lrp_q <= corr_is_lrp_d;
    corr_same_q <= corr_same_d;
    zero_syndrome_q <= zero_syndrome_d;
    flip_sum_q <= flip_sum_d;
    parity_q <= parity_i;
    lrp_pos_q <= lrp_pos_i;
    lrp_mag_q <= lrp_mag_i;
    lrp_hard_q <= lrp_hard_i;
    lrp_changed_q <= lrp_changed_i;
  end

  // STAGE 2: VALIDITY, METRICS AND FLIPS
  logic [NUM_CORR-1:0][NUM_CORR-1:0] corr_same;  // full and symmetric
  logic [NUM_CORR-1:0] corr_flipped;  // c(t) is among the flipped positions of its pattern
  logic [NUM_PATTERNS-1:0] odd;  // P(t) = 1
  logic [NUM_PATTERNS-1:0] cand_valid_d;
  logic [NUM_PATTERNS-1:0][METRIC_W-1:0] metric_d;
  logic [NUM_PATTERNS-1:0][SLOTS-1:0] flip_d;
  logic [SLOTS-1:0] slot_first_d;

  always_comb begin
    for (int s = 0; s < NUM_CORR; s++) begin
      for (int other = 0; other < NUM_CORR; other++) begin
        if (other == s) begin
          corr_same[s][other] = 1'b1;
        end else if (other < s) begin
          corr_same[s][other] = corr_same_q[s][other];
        end else begin
          corr_same[s][other] = corr_same_q[other][s];
        end
      end
      corr_flipped[s] = |(corr_pattern((PATTERN_W - 1)'(s), parity_q) & corr_is_lrp_q[s]);
    end

    for (int t = 0; t < NUM_PATTERNS; t++) begin
      logic [PATTERN_W-1:0] pattern;
      logic [PATTERN_W-2:0] slot;
      pattern = PATTERN_W'(t);
      slot = pattern[PATTERN_W-2:0];
      odd[t] = parity_q ^ (^pattern);
      cand_valid_d[t] = odd[t] || zero_syndrome_q[t];
      if (!odd[t]) begin
        metric_d[t] = METRIC_W'(flip_sum_q[t]);
      end else if (corr_flipped[slot]) begin
        metric_d[t] = METRIC_W'(flip_sum_q[t]) - METRIC_W'(corr_mag_q[slot]);
      end else begin
        metric_d[t] = METRIC_W'(flip_sum_q[t]) + METRIC_W'(corr_mag_q[slot]);
      end
      for (int b = 0; b < NUM_LRP; b++) begin
        flip_d[t][b] = pattern[b] ^ (odd[t] && corr_is_lrp_q[slot][b]);
      end
      for (int s = 0; s < NUM_CORR; s++) begin
        flip_d[t][NUM_LRP+s] = (|(pattern & corr_is_lrp_q[s])) ^ (odd[t] && corr_same[slot][s]);
      end
    end

    for (int b = 0; b < NUM_LRP; b++) begin
      slot_first_d[b] = 1'b1;
    end
    for (int s = 0; s < NUM_CORR; s++) begin
      slot_first_d[NUM_LRP+s] = !(|corr_is_lrp_q[s]) && !(|corr_same_q[s]);
    end
  end

  always_ff @(posedge clk_i) begin
    cand_valid_o <= cand_valid_d;
    metric_o <= metric_d;
    flip_o <= flip_d;
    slot_pos_o <= {corr_pos_q, lrp_pos_q};
    slot_mag_o <= {corr_mag_q, lrp_mag_q};
    slot_hard_o <= {corr_hard_q, lrp_hard_q};
    slot_changed_o <= {corr_changed_q, lrp_changed_q};
    slot_first_o <= slot_first_d;
  end

  // CHECKS
`ifndef SYNTHESIS
  // Each candidate is rebuilt over the whole line from the positions it
  // flips, and must be a codeword with the metric and slot flips given.
  logic [N-1:0] hard_check_q;
  logic [N-1:0][MAG_W-1:0] mag_check_q;
  logic [NUM_PATTERNS-1:0] cand_ok;

  always_ff @(posedge clk_i) begin
    hard_check_q <= hard_i;
    mag_check_q  <= mag_i;
  end

  always_comb begin
    logic [SLOTS-1:0][CODE_R-1:0] slot_pos;
    slot_pos = {corr_pos_q, lrp_pos_q};
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      logic [N-1:0] flips;
      logic [N-1:0] line;
      logic [CODE_R-1:0] syndrome;
      int unsigned metric;
      flips = '0;
      for (int b = 0; b < NUM_LRP; b++) begin
        flips[lrp_pos_q[b]] ^= t[b];
      end
      if (odd[t]) begin
        flips[corr_pos_q[t%NUM_CORR]] ^= 1'b1;
      end
      line = hard_check_q ^ flips;
      syndrome = '0;
      metric = 0;
      for (int j = 0; j < N; j++) begin
        if (line[j]) begin
          syndrome ^= CODE_R'(j);
        end
        if (flips[j]) begin
          metric += int'(mag_check_q[j]);
        end
      end
      cand_ok[t] = !cand_valid_d[t] || (syndrome == '0 && !(^line) && metric_d[t] == METRIC_W'(metric));
      for (int k = 0; k < SLOTS; k++) begin
        cand_ok[t] &= !cand_valid_d[t] || flip_d[t][k] == flips[slot_pos[k]];
      end
    end
  end

  `KPF_ASSERT(a_cand_codeword, $past(valid_i) |-> &cand_ok)
  `KPF_COVER(c_corr_flipped, $past(valid_i) && |corr_flipped)
  `KPF_COVER(c_even_valid, $past(valid_i) && |(cand_valid_d & ~odd))
  `KPF_COVER(c_corr_repeated, $past(valid_i) && |corr_same_q)
`endif

endmodule
