// Four least reliable positions of a line, by a pipelined tree of four-smallest merges.
module kpf_pcd_siso_lrp
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 7,
    localparam int unsigned N      = 1 << CODE_R
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic [      N-1:0][ MAG_W-1:0] mag_i,
    input  logic [      N-1:0]             hard_i,
    input  logic [      N-1:0]             changed_i,
    output logic [NUM_LRP-1:0][CODE_R-1:0] pos_o,      // three edges after the inputs
    output logic [NUM_LRP-1:0][ MAG_W-1:0] mag_o,
    output logic [NUM_LRP-1:0]             hard_o,
    output logic [NUM_LRP-1:0]             changed_o
);

  `include "kpf_assert.svh"

  localparam int unsigned KEY_W = MAG_W + CODE_R;  // {a, position}
  localparam int unsigned KEY_LSB = 2;  // below the key: hard decision, changed
  localparam int unsigned ENTRY_W = KEY_W + KEY_LSB;
  localparam int unsigned GROUPS = N / NUM_LRP;
  localparam int unsigned MERGES = CODE_R - 2;
  localparam int unsigned STAGES = 3;

  // Levels are sorting (0) and the merges (1 to MERGES). A register follows
  // every odd level and the last, and the result is delayed to STAGES at the
  // smaller sizes.
  localparam int unsigned LEVEL_REGS = (MERGES + 1) / 2;
  localparam int unsigned PAD = STAGES - LEVEL_REGS;

  typedef logic [NUM_LRP-1:0][ENTRY_W-1:0] list_t;

  function automatic logic registered(int unsigned level);
    return (level % 2 == 1) || (level == MERGES);
  endfunction

  function automatic logic precedes(logic [KEY_W-1:0] first, logic [KEY_W-1:0] second);
    return first < second;
  endfunction

  // Each entry goes to the place given by the number of keys below its own.
  // All comparisons are made at once, so a level is one comparator deep.
  function automatic list_t sort(list_t list);
    logic [NUM_LRP-1:0][NUM_LRP-1:0] below;  // [i][m]: entry m sorts before entry i
    list_t sorted;
    for (int i = 0; i < NUM_LRP; i++) begin
      for (int m = 0; m < NUM_LRP; m++) begin
        if (m < i) begin
          below[i][m] = precedes(list[m][ENTRY_W-1:KEY_LSB], list[i][ENTRY_W-1:KEY_LSB]);
        end else if (m > i) begin
          below[i][m] = !precedes(list[i][ENTRY_W-1:KEY_LSB], list[m][ENTRY_W-1:KEY_LSB]);
        end else begin
          below[i][m] = 1'b0;
        end
      end
    end
    for (int place = 0; place < NUM_LRP; place++) begin
      sorted[place] = '0;
      for (int i = 0; i < NUM_LRP; i++) begin
        if ($countones(below[i]) == place) begin
          sorted[place] |= list[i];
        end
      end
    end
    return sorted;
  endfunction

  // The four smallest of two sorted lists. An entry at index own of either
  // list lands at place k when exactly k - own entries of the other list sort
  // before it, which needs only the comparisons of indexes that add up to
  // three or less.
  function automatic list_t merge(list_t low, list_t high);
    logic [NUM_LRP-1:0][NUM_LRP-1:0] below;  // [i][j]: high[j] sorts before low[i]
    list_t list;
    for (int i = 0; i < NUM_LRP; i++) begin
      for (int j = 0; j < NUM_LRP; j++) begin
        if (i + j < NUM_LRP) begin
          below[i][j] = precedes(high[j][ENTRY_W-1:KEY_LSB], low[i][ENTRY_W-1:KEY_LSB]);
        end else begin
          below[i][j] = 1'b1;
        end
      end
    end
    for (int place = 0; place < NUM_LRP; place++) begin
      list[place] = '0;
      for (int own = 0; own <= place; own++) begin
        int other;
        other = place - own;
        if ((other == 0 || below[own][other-1]) && !below[own][other]) begin
          list[place] |= low[own];
        end
        if ((other == 0 || !below[other-1][own]) && below[other][own]) begin
          list[place] |= high[own];
        end
      end
    end
    return list;
  endfunction

  // TREE
  logic [MERGES:0][GROUPS-1:0][NUM_LRP-1:0][ENTRY_W-1:0] level_d, level_q, level_out;

  always_comb begin
    for (int level = 0; level <= MERGES; level++) begin
      for (int g = 0; g < GROUPS; g++) begin
        level_d[level][g]   = '0;
        level_out[level][g] = '0;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      list_t group;
      for (int i = 0; i < NUM_LRP; i++) begin
        group[i] = {
          mag_i[NUM_LRP*g+i], CODE_R'(NUM_LRP * g + i), hard_i[NUM_LRP*g+i], changed_i[NUM_LRP*g+i]
        };
      end
      level_d[0][g] = sort(group);
    end
    level_out[0] = level_d[0];  // sorting shares a stage with the first merge
    for (int level = 1; level <= MERGES; level++) begin
      for (int g = 0; g < (GROUPS >> level); g++) begin
        level_d[level][g] = merge(level_out[level-1][2*g], level_out[level-1][2*g+1]);
      end
      level_out[level] = registered(level) ? level_q[level] : level_d[level];
    end
  end

  // Levels without a register leave these flops unloaded
  always_ff @(posedge clk_i) begin
    level_q <= level_d;
  end

  // OUTPUT
  list_t result;

  if (PAD > 0) begin : g_pad
    list_t [PAD-1:0] result_q;

    always_ff @(posedge clk_i) begin
      result_q[0] <= level_out[MERGES][0];
      for (int stage = 1; stage < PAD; stage++) begin
        result_q[stage] <= result_q[stage-1];
      end
    end

    assign result = result_q[PAD-1];
  end else begin : g_no_pad
    assign result = level_out[MERGES][0];
  end

  always_comb begin
    for (int b = 0; b < NUM_LRP; b++) begin
      {mag_o[b], pos_o[b], hard_o[b], changed_o[b]} = result[b];
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  function automatic logic ascending(list_t list);
    logic ok;
    ok = 1'b1;
    for (int b = 1; b < NUM_LRP; b++) begin
      ok &= list[b][ENTRY_W-1:KEY_LSB] > list[b-1][ENTRY_W-1:KEY_LSB];
    end
    return ok;
  endfunction

  // Every output is the entry of its own position, and exactly three keys
  // lie below the last one.
  function automatic logic least_four(logic [N-1:0][MAG_W-1:0] mag, logic [N-1:0] hard,
                                      logic [N-1:0] changed, list_t list);
    int unsigned below;
    logic [CODE_R-1:0] pos;
    logic ok;
    ok = 1'b1;
    for (int b = 0; b < NUM_LRP; b++) begin
      pos = list[b][KEY_LSB+:CODE_R];
      ok &= list[b] == {mag[pos], pos, hard[pos], changed[pos]};
    end
    below = 0;
    for (int j = 0; j < N; j++) begin
      below += int'({mag[j], CODE_R'(j)} < list[NUM_LRP-1][ENTRY_W-1:KEY_LSB]);
    end
    return ok && below == NUM_LRP - 1;
  endfunction

  `KPF_ASSERT(a_lrp_distinct, $past(valid_i, STAGES) |-> ascending(result))
  `KPF_ASSERT(a_lrp_least, $past(valid_i, STAGES) |-> least_four($past(mag_i, STAGES),
                                                                 $past(hard_i, STAGES),
                                                                 $past(changed_i, STAGES), result))
`endif

endmodule
