// Proof harness for the SISO on free lines, alpha and beta.
module kpf_fv_pcd_siso
  import kpf_pcd_pkg::*;
#(
    parameter int unsigned CODE_R = 3,
    parameter int unsigned PART = 0,  // lemma layer 0 to 2, 3 for reachability, 4 for the tag
    localparam int unsigned N = 1 << CODE_R,
    localparam int unsigned NUM_CORR = NUM_PATTERNS / 2,
    localparam int unsigned SLOTS = NUM_LRP + NUM_CORR,
    localparam int unsigned STEPS = NUM_LRP + 1,  // flips of a candidate
    localparam int unsigned RANK_W = METRIC_W + 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input pcd_line_tag_t                     tag_i,
    input logic          [N-1:0][SOFT_W-1:0] soft_i,
    input logic          [N-1:0][ EXT_W-1:0] ext_i
);

  `include "kpf_assert.svh"

  pcd_line_tag_t            tag;
  logic          [   N-1:0] dec;
  logic          [CODE_R:0] corrected;

  kpf_pcd_siso #(
      .CODE_R(CODE_R)
  ) u_siso (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tag_i      (tag_i),
      .soft_i     (soft_i),
      .ext_i      (ext_i),
      .tag_o      (tag),
      .ext_o      (),
      .dec_o      (dec),
      .corrected_o(corrected)
  );

  if (CODE_R != 3) begin : g_size_check
    $error("the stage lemmas follow the SISO at CODE_R = 3");
  end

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

  // STAGES
  // Register stages at CODE_R = 3, numbered as in the SISO. The chase
  // registers its first half at stage 6.
  localparam int unsigned ST_RP = 2;
  localparam int unsigned ST_LRP = 5;
  localparam int unsigned ST_CHASE = 7;
  localparam int unsigned ST_DECIDE = 9;
  localparam int unsigned SOFT_DELAY = SISO_STAGES - ST_DECIDE - 2;

  typedef logic [NUM_LRP-1:0][MAG_W+CODE_R+1:0] lrp_list_t;
  typedef logic [SLOTS-1:0][CODE_R-1:0] slot_pos_t;

  // LINE FUNCTIONS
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

  function automatic logic codeword(logic [N-1:0] line);
    return line_check(line) == '0;
  endfunction

  function automatic logic [N-1:0] position(logic [CODE_R-1:0] pos);
    return N'(1) << pos;
  endfunction

  // Every entry holds its own position's values, in strictly rising keys
  function automatic logic own_entries(lrp_list_t list, logic [N-1:0][MAG_W-1:0] mag,
                                       logic [N-1:0] hard, logic [N-1:0] changed);
    logic ok;
    logic [CODE_R-1:0] pos;
    ok = 1'b1;
    for (int b = 0; b < NUM_LRP; b++) begin
      pos = list[b][2+:CODE_R];
      ok &= list[b] == {mag[pos], pos, hard[pos], changed[pos]};
      if (b > 0) begin
        ok &= list[b][MAG_W+CODE_R+1:2] > list[b-1][MAG_W+CODE_R+1:2];
      end
    end
    return ok;
  endfunction

  // A line is given by slots when it holds the slot value at every slot
  // position and the hard decision elsewhere.
  function automatic logic slots_match(logic [N-1:0] hard, slot_pos_t pos, logic [SLOTS-1:0] value,
                                       logic [N-1:0] line);
    logic ok;
    logic covered;
    ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      ok &= line[pos[k]] == value[k];
    end
    for (int j = 0; j < N; j++) begin
      covered = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        covered |= pos[k] == CODE_R'(j);
      end
      ok &= covered || (line[j] == hard[j]);
    end
    return ok;
  endfunction

  function automatic logic slot_hard_ok(logic [N-1:0] hard, slot_pos_t pos,
                                        logic [SLOTS-1:0] slot_hard);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      ok &= slot_hard[k] == hard[pos[k]];
    end
    return ok;
  endfunction

  // The slots carry exactly the flips of a line: each slot its position's
  // flip, and no flip lies outside the slots.
  function automatic logic flips_match(slot_pos_t pos, logic [SLOTS-1:0] slot_flip,
                                       logic [N-1:0] flips);
    logic ok;
    logic [N-1:0] covered;
    ok = 1'b1;
    covered = '0;
    for (int k = 0; k < SLOTS; k++) begin
      ok &= flips[pos[k]] == slot_flip[k];
      covered |= position(pos[k]);
    end
    return ok && ((flips & ~covered) == '0);
  endfunction

  // LINE COPIES
  // The chase sees its line one edge after its inputs. The candidate lines,
  // and then the chosen one, travel beside the pipeline.
  logic [N-1:0] hard_q;
  logic [NUM_PATTERNS-1:0][N-1:0] cand_line;
  logic [NUM_PATTERNS-1:0][N-1:0] flips;
  logic [NUM_PATTERNS-1:0][N-1:0] cand_line_q;
  logic [NUM_PATTERNS-1:0][N-1:0] flips_q;
  logic [N-1:0] chosen_line;
  logic [N-1:0] chosen_flips;
  logic [SISO_STAGES:ST_CHASE+1][N-1:0] decided_q;
  logic [ST_DECIDE:ST_CHASE+1][N-1:0] decided_flips_q;

  always_comb begin
    chosen_line  = '0;
    chosen_flips = '0;
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      if (u_siso.u_decide.decision_d[t]) begin
        chosen_line |= cand_line_q[t];
        chosen_flips |= flips_q[t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hard_q                      <= u_siso.u_chase.hard_i;
    cand_line_q                 <= cand_line;
    flips_q                     <= flips;
    decided_q[ST_CHASE+1]       <= chosen_line;
    decided_flips_q[ST_CHASE+1] <= chosen_flips;
    decided_flips_q[ST_DECIDE]  <= decided_flips_q[ST_CHASE+1];
    for (int stage = ST_CHASE + 2; stage <= SISO_STAGES; stage++) begin
      decided_q[stage] <= decided_q[stage-1];
    end
  end

  // CANDIDATES
  // Each candidate is the line with the positions of its pattern flipped,
  // then its corrected position, as the SISO's own check builds it. The
  // check of a line is linear in its flips, so each flip is given its own
  // step lemma. Solvers prove these steps one at a time in seconds, and the
  // codeword property in one piece not within minutes.
  logic [SLOTS-1:0][CODE_R-1:0] chase_slot_pos;
  logic [NUM_PATTERNS-1:0] check_steps_ok;
  logic [NUM_PATTERNS-1:0] codeword_ok;
  logic [NUM_PATTERNS-1:0] chain_ok;
  logic [NUM_PATTERNS-1:0] acc_zero_ok;
  logic [NUM_PATTERNS-1:0] flips_ok;

  assign chase_slot_pos = {u_siso.u_chase.corr_pos_q, u_siso.u_chase.lrp_pos_q};

  for (genvar t = 0; t < NUM_PATTERNS; t++) begin : g_cand
    localparam logic [PATTERN_W-1:0] PATTERN = PATTERN_W'(t);

    logic [STEPS-1:0] step_on;
    logic [STEPS-1:0][CODE_R-1:0] step_pos;
    logic valid;

    always_comb begin
      for (int b = 0; b < NUM_LRP; b++) begin
        step_on[b]  = PATTERN[b];
        step_pos[b] = u_siso.u_chase.lrp_pos_q[b];
      end
      step_on[NUM_LRP] = u_siso.u_chase.odd[t];
      step_pos[NUM_LRP] = u_siso.u_chase.corr_pos_q[t%NUM_CORR];
      valid = u_siso.u_chase.cand_valid_d[t];
    end

    always_comb begin
      logic [N-1:0] flip;
      logic [CODE_R:0] acc;
      logic [CODE_R:0] last_check;

      flip = '0;
      acc = line_check(hard_q);
      check_steps_ok[t] = 1'b1;
      for (int i = 0; i < STEPS; i++) begin
        if (step_on[i]) begin
          last_check = line_check(hard_q ^ flip);
          flip ^= position(step_pos[i]);
          acc ^= {1'b1, step_pos[i]};
          check_steps_ok[t] &= line_check(hard_q ^ flip) == (last_check ^ {1'b1, step_pos[i]});
        end
      end
      flips[t] = flip;
      cand_line[t] = hard_q ^ flip;

      codeword_ok[t] = !valid || codeword(cand_line[t]);
      chain_ok[t] = line_check(cand_line[t]) == acc;
      acc_zero_ok[t] = !valid || (acc == '0);
      flips_ok[t] = !valid || flips_match(chase_slot_pos, u_siso.u_chase.flip_d[t], flip);
    end
  end

  // FRONT STAGES
  logic [ST_LRP:ST_RP+1] sum_ok;
  logic [ST_LRP:ST_RP+1] lrp_ok;
  logic chase_ok;
  logic chase_core_ok;

  always_comb begin
    for (int stage = ST_RP + 1; stage <= ST_LRP; stage++) begin
      sum_ok[stage] = {u_siso.parity_q[stage], u_siso.syndrome_q[stage]} ==
          line_check(u_siso.hard_q[stage]);
    end
    lrp_ok[ST_RP+1] = own_entries(
      u_siso.u_lrp.level_q[1][0],
      u_siso.mag_q[ST_RP+1],
      u_siso.hard_q[ST_RP+1],
      u_siso.changed_q[ST_RP+1]
    );
    lrp_ok[ST_RP+2] = own_entries(
      u_siso.u_lrp.g_pad.result_q[0],
      u_siso.mag_q[ST_RP+2],
      u_siso.hard_q[ST_RP+2],
      u_siso.changed_q[ST_RP+2]
    );
    lrp_ok[ST_RP+3] = own_entries(
      u_siso.u_lrp.g_pad.result_q[1],
      u_siso.mag_q[ST_RP+3],
      u_siso.hard_q[ST_RP+3],
      u_siso.changed_q[ST_RP+3]
    );
  end

  // Chase stage 1 against the line it holds
  always_comb begin
    logic [CODE_R-1:0] line_syndrome;
    logic line_parity;
    {line_parity, line_syndrome} = line_check(hard_q);
    chase_core_ok = u_siso.u_chase.parity_q == line_parity;
    chase_ok = u_siso.hard_q[ST_LRP+1] == hard_q;
    for (int b = 0; b < NUM_LRP; b++) begin
      chase_ok &= u_siso.u_chase.lrp_hard_q[b] == hard_q[u_siso.u_chase.lrp_pos_q[b]];
      for (int other = 0; other < b; other++) begin
        chase_ok &= u_siso.u_chase.lrp_pos_q[b] != u_siso.u_chase.lrp_pos_q[other];
      end
    end
    for (int s = 0; s < NUM_CORR; s++) begin
      logic [PATTERN_W-2:0] slot;
      logic [PATTERN_W-1:0] pattern;
      logic [CODE_R-1:0] pos;
      slot = (PATTERN_W - 1)'(s);
      pattern = {~line_parity ^ (^slot), slot};
      pos = line_syndrome;
      for (int b = 0; b < NUM_LRP; b++) begin
        if (pattern[b]) begin
          pos ^= u_siso.u_chase.lrp_pos_q[b];
        end
      end
      chase_core_ok &= u_siso.u_chase.corr_pos_q[s] == pos;
      chase_ok &= u_siso.u_chase.corr_hard_q[s] == hard_q[pos];
      for (int b = 0; b < NUM_LRP; b++) begin
        chase_ok &= u_siso.u_chase.corr_is_lrp_q[s][b] == (pos == u_siso.u_chase.lrp_pos_q[b]);
      end
      for (int lower = 0; lower < NUM_CORR; lower++) begin
        chase_ok &= u_siso.u_chase.corr_same_q[s][lower]
            == ((lower < s) && (pos == u_siso.u_chase.corr_pos_q[lower]));
      end
    end
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      logic [PATTERN_W-1:0] pattern;
      logic [CODE_R-1:0] pattern_syndrome;
      pattern = PATTERN_W'(t);
      pattern_syndrome = line_syndrome;
      for (int b = 0; b < NUM_LRP; b++) begin
        if (pattern[b]) begin
          pattern_syndrome ^= u_siso.u_chase.lrp_pos_q[b];
        end
      end
      chase_core_ok &= u_siso.u_chase.zero_syndrome_q[t] == (pattern_syndrome == '0);
    end
  end

  // DECISION ORDER
  // The least rank, found by a running minimum, and the lowest pattern that
  // holds it. Comparing every pair, as the decision does, leaves solvers to
  // find the minimum themselves, which they do not within minutes.
  logic [NUM_PATTERNS-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0] least;
  logic [NUM_PATTERNS-1:0] at_least;
  logic [NUM_PATTERNS-1:0] first;
  logic least_ok;

  assign rank = u_siso.u_decide.rank;

  always_comb begin
    least = rank[0];
    for (int t = 1; t < NUM_PATTERNS; t++) begin
      if (rank[t] < least) begin
        least = rank[t];
      end
    end
    least_ok = 1'b1;
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      at_least[t] = rank[t] == least;
      least_ok &= least <= rank[t];
    end
    least_ok &= |at_least;
    for (int t = 0; t < NUM_PATTERNS; t++) begin
      first[t] = at_least[t] && ((at_least & ((NUM_PATTERNS'(1) << t) - NUM_PATTERNS'(1))) == '0);
    end
  end

  // BACK STAGES
  // The decision picks one candidate, whose line and flips then travel with
  // its slots, and the soft output turns the flips into slot decisions.
  logic chosen_ok;
  logic decide_ok;
  logic decide_out_ok;
  logic [SOFT_DELAY:0] soft_ok;

  always_comb begin
    chosen_ok = ($countones(u_siso.u_decide.decision_d) == 1) &&
        (|(u_siso.u_decide.decision_d & u_siso.u_chase.cand_valid_o));
    chosen_ok &= slot_hard_ok(
        u_siso.hard_q[ST_CHASE], u_siso.u_chase.slot_pos_o, u_siso.u_chase.slot_hard_o
    );
    chosen_ok &= codeword(chosen_line);
    chosen_ok &= chosen_line == (u_siso.hard_q[ST_CHASE] ^ chosen_flips);
    chosen_ok &= flips_match(
        u_siso.u_chase.slot_pos_o, u_siso.u_decide.decision_flip_d, chosen_flips
    );

    decide_ok = slot_hard_ok(u_siso.hard_q[ST_CHASE+1], u_siso.slot_pos_q[ST_CHASE+1],
                             u_siso.slot_hard_q[ST_CHASE+1]);
    decide_ok &= codeword(decided_q[ST_CHASE+1]);
    decide_ok &= decided_q[ST_CHASE+1] == (u_siso.hard_q[ST_CHASE+1] ^ decided_flips_q[ST_CHASE+1]);
    decide_ok &= flips_match(
        u_siso.slot_pos_q[ST_CHASE+1], u_siso.u_decide.decision_flip_q, decided_flips_q[ST_CHASE+1]
    );

    decide_out_ok = slot_hard_ok(u_siso.hard_q[ST_DECIDE], u_siso.slot_pos_q[ST_DECIDE],
                                 u_siso.slot_hard_q[ST_DECIDE]);
    decide_out_ok &= codeword(decided_q[ST_DECIDE]);
    decide_out_ok &= decided_q[ST_DECIDE] == (u_siso.hard_q[ST_DECIDE] ^ decided_flips_q[ST_DECIDE]);
    decide_out_ok &= flips_match(
        u_siso.slot_pos_q[ST_DECIDE], u_siso.u_decide.decision_flip_o, decided_flips_q[ST_DECIDE]
    );

    for (int stage = 0; stage <= SOFT_DELAY; stage++) begin
      soft_ok[stage] = codeword(decided_q[ST_DECIDE+1+stage]);
      soft_ok[stage] &= slots_match(
          u_siso.u_soft.hard_q[stage],
          u_siso.u_soft.slot_pos_q[stage],
          u_siso.u_soft.slot_dec_q[stage],
          decided_q[ST_DECIDE+1+stage]
      );
    end
  end

  // LEMMAS
  // Three layers, one task each. A layer's lemmas may rest on each other at
  // earlier edges, and on the layers below at the same edge, which their
  // own tasks prove.
  logic [SISO_STAGES:1] valid;
  logic front_ok;
  logic soft_all_ok;

  assign valid = u_siso.valid_q;

  always_comb begin
    front_ok = 1'b1;
    for (int stage = ST_RP + 1; stage <= ST_LRP; stage++) begin
      front_ok &= !valid[stage] || (sum_ok[stage] && lrp_ok[stage]);
    end
    soft_all_ok = 1'b1;
    for (int stage = 0; stage <= SOFT_DELAY; stage++) begin
      soft_all_ok &= !valid[ST_DECIDE+1+stage] || soft_ok[stage];
    end
  end

  typedef struct packed {
    logic front;
    logic chase_core;
    logic chase;
    logic some_valid;
    logic check_steps;
    logic least;
  } layer_0_t;

  typedef struct packed {
    logic chain;
    logic acc_zero;
    logic cand_flips;
    logic decision_first;
  } layer_1_t;

  typedef struct packed {
    logic cand_codeword;
    logic chosen;
    logic decide;
    logic decide_out;
    logic soft_out;
    logic decided;
    logic decision_codeword;
  } layer_2_t;

  layer_0_t layer_0;
  layer_1_t layer_1;
  layer_2_t layer_2;

  always_comb begin
    layer_0.front = front_ok;
    layer_0.chase_core = !valid[ST_LRP+1] || chase_core_ok;
    layer_0.chase = !valid[ST_LRP+1] || chase_ok;
    layer_0.some_valid = !valid[ST_LRP+1] || (|u_siso.u_chase.cand_valid_d);
    layer_0.check_steps = &check_steps_ok;
    layer_0.least = least_ok;

    layer_1.chain = &chain_ok;
    layer_1.acc_zero = !valid[ST_LRP+1] || (&acc_zero_ok);
    layer_1.cand_flips = !valid[ST_LRP+1] || (&flips_ok);
    layer_1.decision_first = u_siso.u_decide.decision_d == first;

    layer_2.cand_codeword = !valid[ST_LRP+1] || (&codeword_ok);
    layer_2.chosen = !valid[ST_CHASE] || chosen_ok;
    layer_2.decide = !valid[ST_CHASE+1] || decide_ok;
    layer_2.decide_out = !valid[ST_DECIDE] || decide_out_ok;
    layer_2.soft_out = soft_all_ok;
    layer_2.decided = !tag.valid || (dec == decided_q[SISO_STAGES]);
    layer_2.decision_codeword = !tag.valid || codeword(dec);
  end

  // A task proves one layer and assumes the layers below it
  if (PART == 0) begin : g_layer_0
    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_front : assert (layer_0.front);
        f_chase_core : assert (layer_0.chase_core);
        f_chase : assert (layer_0.chase);
        f_some_valid : assert (layer_0.some_valid);
        f_check_steps : assert (layer_0.check_steps);
        f_least : assert (layer_0.least);
      end
    end
  end

  if (PART == 1 || PART == 2) begin : g_layer_0_proved
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (&layer_0);
      end
    end
  end

  if (PART == 1) begin : g_layer_1
    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_chain : assert (layer_1.chain);
        f_acc_zero : assert (layer_1.acc_zero);
        f_cand_flips : assert (layer_1.cand_flips);
        f_decision_first : assert (layer_1.decision_first);
      end
    end
  end

  if (PART == 2) begin : g_layer_1_proved
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (&layer_1);
      end
    end
  end

  if (PART == 2) begin : g_layer_2
    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_cand_codeword : assert (layer_2.cand_codeword);
        f_chosen : assert (layer_2.chosen);
        f_decide : assert (layer_2.decide);
        f_decide_out : assert (layer_2.decide_out);
        f_soft_out : assert (layer_2.soft_out);
        f_decided : assert (layer_2.decided);
        f_decision_codeword : assert (layer_2.decision_codeword);
      end
    end
  end

  `KPF_ASSERT(a_cand_codeword, valid[ST_LRP+1] |-> &codeword_ok)
  `KPF_ASSERT(a_cand_flips, valid[ST_LRP+1] |-> &flips_ok)
  `KPF_ASSERT(a_decision_codeword, tag.valid |-> codeword(dec))

  // TAG DELAY
  // The tag leaves SISO_STAGES edges after it enters, and reads zero when
  // not valid. Its own task proves this, so that the stage history stays
  // out of the lemma layers.
  if (PART == 4) begin : g_tag
    pcd_line_tag_t [SISO_STAGES-1:0] history_q;
    logic [SISO_STAGES-1:0] history_valid_q;
    logic tag_ok;

    always_ff @(posedge clk_i) begin
      history_q <= {history_q[SISO_STAGES-2:0], tag_i};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_valid_q <= '0;
      end else begin
        history_valid_q <= {history_valid_q[SISO_STAGES-2:0], tag_i.valid};
      end
    end

    assign tag_ok = history_valid_q[SISO_STAGES-1] ? (tag == history_q[SISO_STAGES-1]) : (tag == '0);

    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_tag_delay : assert (tag_ok);
      end
    end
  end

  // REACHABILITY
  // Only the cover task holds the covers, so that they do not pull the
  // whole SISO into the lemma tasks.
  if (PART == 3) begin : g_cover
    logic [NUM_PATTERNS-1:0] cand_valid;
    logic [NUM_PATTERNS-1:0] odd;

    assign cand_valid = u_siso.u_chase.cand_valid_d;
    assign odd = u_siso.u_chase.odd;

    always @(posedge clk_i) begin
      if (rst_ni) begin
        c_even_candidate : cover (valid[ST_LRP+1] && (|(cand_valid & ~odd)));
        c_corrected : cover (tag.valid && (corrected > (CODE_R + 1)'(1)));
      end
    end
  end

endmodule
