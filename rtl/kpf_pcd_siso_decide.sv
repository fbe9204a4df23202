// Decision of least metric among the test patterns, and the competitor metric at each slot.
module kpf_pcd_siso_decide
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R   = 7,
    localparam int unsigned NUM_CORR = NUM_PATTERNS / 2,
    localparam int unsigned SLOTS    = NUM_LRP + NUM_CORR
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [NUM_PATTERNS-1:0]               cand_valid_i,
    input  logic [NUM_PATTERNS-1:0][METRIC_W-1:0] metric_i,
    input  logic [NUM_PATTERNS-1:0][   SLOTS-1:0] flip_i,
    output logic [       SLOTS-1:0]               decision_flip_o,    // two edges after the inputs
    output logic [    METRIC_W-1:0]               decision_metric_o,
    output logic [       SLOTS-1:0][METRIC_W-1:0] comp_metric_o
);

  `include "kpf_assert.svh"

  localparam int unsigned RANK_W = METRIC_W + 1;  // invalid candidates rank last

  if ((1 << CODE_R) < NUM_LRP) begin : g_size_check
    $error("a line must hold the %0d least reliable positions", NUM_LRP);
  end

  // STAGE 1: ORDER AND DECISION
  // ahead[t][u] holds for t < u when candidate t sorts before candidate u, by
  // rank and then by pattern. The competitor stage reads its complement for
  // t > u, so that each pair is compared once.
  logic [NUM_PATTERNS-1:0][RANK_W-1:0] rank;
  logic [NUM_PATTERNS-1:0][NUM_PATTERNS-1:0] ahead_d, ahead_q;
  logic [NUM_PATTERNS-1:0] decision_d, decision_q;  // one-hot
  logic [SLOTS-1:0] decision_flip_d, decision_flip_q;
  logic [METRIC_W-1:0] decision_metric_d, decision_metric_q;
  logic [NUM_PATTERNS-1:0] cand_valid_q;
  logic [NUM_PATTERNS-1:0][METRIC_W-1:0] metric_q;
  logic [NUM_PATTERNS-1:0][SLOTS-1:0] flip_q;

  always_comb begin
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      rank[t] = {!cand_valid_i[t], metric_i[t]};
    end
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      for (int u = 0; u < NUM_PATTERNS; u++) begin
        ahead_d[t][u] = (t < u) && (rank[t] <= rank[u]);
      end
    end

    decision_flip_d   = '0;
    decision_metric_d = '0;
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      decision_d[t] = 1'b1;
      for (int u = 0; u < NUM_PATTERNS; u++) begin
        if (u > t) begin
          decision_d[t] &= ahead_d[t][u];
        end else if (u < t) begin
          decision_d[t] &= !ahead_d[u][t];
        end
      end
      decision_flip_d |= flip_i[t] & {SLOTS{decision_d[t]}};
      decision_metric_d |= metric_i[t] & {METRIC_W{decision_d[t]}};
    end
  end

  always_ff @(posedge clk_i) begin
    ahead_q <= ahead_d;
    decision_q <= decision_d;
    decision_flip_q <= decision_flip_d;
    decision_metric_q <= decision_metric_d;
    cand_valid_q <= cand_valid_i;
    metric_q <= metric_i;
    flip_q <= flip_i;
  end

  // STAGE 2: COMPETITORS
  // A candidate competes at a slot when its bit there differs from the
  // decision's, that is when their flips differ. The competitor is the
  // eligible candidate that sorts before every other eligible one. Every slot
  // has one: the four odd patterns that agree on a least reliable position
  // correct four distinct positions, so both bit values occur at every slot
  // among the valid candidates. Beta is therefore never used at a slot.
  logic [SLOTS-1:0][NUM_PATTERNS-1:0] eligible;
  logic [SLOTS-1:0][NUM_PATTERNS-1:0] comp_first;
  logic [SLOTS-1:0][METRIC_W-1:0] comp_metric_d;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      comp_metric_d[k] = '0;
      for (int t = 0; t < NUM_PATTERNS; t++) begin
        eligible[k][t] = cand_valid_q[t] && (flip_q[t][k] != decision_flip_q[k]);
      end
      for (int t = 0; t < NUM_PATTERNS; t++) begin
        comp_first[k][t] = eligible[k][t];
        for (int u = 0; u < NUM_PATTERNS; u++) begin
          if (u > t) begin
            comp_first[k][t] &= !eligible[k][u] || ahead_q[t][u];
          end else if (u < t) begin
            comp_first[k][t] &= !eligible[k][u] || !ahead_q[u][t];
          end
        end
        comp_metric_d[k] |= metric_q[t] & {METRIC_W{comp_first[k][t]}};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    decision_flip_o <= decision_flip_q;
    decision_metric_o <= decision_metric_q;
    comp_metric_o <= comp_metric_d;
  end

  // CHECKS
`ifndef SYNTHESIS
  // Lowest metric among the valid candidates, ties to the lower pattern
  function automatic logic least_metric(
      logic [NUM_PATTERNS-1:0] usable, logic [NUM_PATTERNS-1:0][METRIC_W-1:0] metrics,
      logic [NUM_PATTERNS-1:0] choice, logic [METRIC_W-1:0] choice_metric);
    logic ok;
    logic found;
    ok = 1'b1;
    found = 1'b0;
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      found |= choice[t];
      ok &= !choice[t] || (usable[t] && metrics[t] == choice_metric);
      ok &= !usable[t] || metrics[t] > choice_metric || (found && metrics[t] == choice_metric);
    end
    return ok;
  endfunction

  // Competitors by a plain search over the candidates
  function automatic logic competitors_match(logic [SLOTS-1:0][NUM_PATTERNS-1:0] candidates,
                                             logic [NUM_PATTERNS-1:0][METRIC_W-1:0] metrics,
                                             logic [SLOTS-1:0][METRIC_W-1:0] found);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      int least;
      least = NUM_PATTERNS * (1 << METRIC_W);
      for (int t = 0; t < NUM_PATTERNS; t++) begin
        if (candidates[k][t] && int'(metrics[t]) < least) begin
          least = int'(metrics[t]);
        end
      end
      ok &= int'(found[k]) == least;
    end
    return ok;
  endfunction

  logic [NUM_PATTERNS-1:0] tied;

  always_comb begin
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      tied[t] = cand_valid_q[t] && metric_q[t] == decision_metric_q && !decision_q[t];
    end
  end

  `KPF_ASSERT(a_decision_onehot, $past(valid_i) |-> $onehot(decision_q))
  `KPF_ASSERT(a_decision_least, $past(valid_i) |-> least_metric(cand_valid_q, metric_q, decision_q,
                                                                decision_metric_q))
  `KPF_ASSERT(a_comp_least, $past(valid_i) |-> competitors_match(eligible, metric_q, comp_metric_d))
  `KPF_COVER(c_decision_tie, $past(valid_i) && |tied)
`endif

endmodule
