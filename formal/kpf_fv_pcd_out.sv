// Proof harness for the decoder's output stage, fed last windows as the schedule spaces them.
module kpf_fv_pcd_out
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 3,
    localparam int unsigned N      = 1 << CODE_R,
    localparam int unsigned K      = N - CODE_R - 1,
    localparam int unsigned LINES  = N / WINDOW_CYCLES,
    localparam int unsigned INFO_W = $clog2(K)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input pcd_line_tag_t                        tag_i,
    input logic          [ LINES-1:0][   N-1:0] dec_i,
    input logic          [ LINES-1:0][CODE_R:0] corrected_i,
    input logic          [INFO_W-1:0]           info_row_i,   // constant
    input logic          [INFO_W-1:0]           info_col_i,   // constant
    input logic                                 watch_i       // watch the arriving block
);

  `include "kpf_assert.svh"

  localparam int unsigned BEATS = K / 2;
  localparam int unsigned BEAT_W = $clog2(BEATS + 1);
  localparam int unsigned SPACING = 56;  // edges between the last windows of two blocks
  localparam int unsigned SPACING_W = $clog2(SPACING + 1);
  // The first beat follows the last group of its block by this many edges
  localparam int unsigned LAST_GROUP_EDGE =
      (NUM_HALF - 1) * NUM_ARRAYS * WINDOW_CYCLES + WINDOW_CYCLES + SISO_STAGES;
  localparam int unsigned BEAT_DELAY = OUT_DELAY - LAST_GROUP_EDGE;
  localparam int unsigned AGE_W = $clog2(BEAT_DELAY + 2);
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(WINDOW_CYCLES - 1);

  logic out_valid;
  logic out_start;
  logic out_end;
  logic out_uncorr;
  logic [2*K-1:0] out_data;

  kpf_pcd_out #(
      .CODE_R(CODE_R)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tag_i       (tag_i),
      .dec_i       (dec_i),
      .corrected_i (corrected_i),
      .out_valid_o (out_valid),
      .out_start_o (out_start),
      .out_end_o   (out_end),
      .out_uncorr_o(out_uncorr),
      .out_data_o  (out_data),
      .event_o     (),
      .busy_o      ()
  );

  // Position of information bit k along a line
  function automatic logic [CODE_R-1:0] info_position(logic [INFO_W-1:0] k);
    logic [CODE_R-1:0] found;
    int unsigned index;
    found = '0;
    index = 0;
    for (int unsigned pos = 0; pos < N; pos++) begin
      if (pcd_is_info(pos)) begin
        if (index == int'(k)) begin
          found = CODE_R'(pos);
        end
        index++;
      end
    end
    return found;
  endfunction

  // START IN RESET
  logic init_q = 1'b0;
  logic [INFO_W-1:0] info_row_q;
  logic [INFO_W-1:0] info_col_q;

  always_ff @(posedge clk_i) begin
    init_q     <= 1'b1;
    info_row_q <= info_row_i;
    info_col_q <= info_col_i;
  end

  // LAST WINDOWS
  // The SISOs deliver the groups of a block's last window in window cycles
  // 0 to 7 at consecutive edges, and the last windows of two blocks start
  // SPACING edges or more apart, as the schedule proof shows for the loads.
  logic group;
  logic window_q;  // within a last window
  logic [CYCLE_W-1:0] cycle_q;  // window cycle of the next group
  logic [SPACING_W-1:0] spacing_q;  // edges since the last window began, up to SPACING
  logic arrive;  // the coming edge takes the last group of a block

  assign group  = tag_i.valid && tag_i.last;
  assign arrive = group && (tag_i.cycle == LAST_CYCLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= 1'b0;
      cycle_q   <= '0;
      spacing_q <= SPACING_W'(SPACING);
    end else begin
      if (group) begin
        window_q <= !arrive;
        cycle_q  <= tag_i.cycle + CYCLE_W'(1);
      end
      if (group && !window_q) begin
        spacing_q <= SPACING_W'(1);
      end else if (spacing_q < SPACING_W'(SPACING)) begin
        spacing_q <= spacing_q + SPACING_W'(1);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end else begin
      assume (info_row_i == info_row_q);
      assume (info_col_i == info_col_q);
    end
    assume (32'(info_row_i) < K);
    assume (32'(info_col_i) < K);
    if (window_q) begin
      assume (group && (tag_i.cycle == cycle_q));
    end else if (group) begin
      assume ((tag_i.cycle == '0) && (spacing_q == SPACING_W'(SPACING)));
    end
    if (group) begin
      assume (tag_i.col);
    end
  end

  // ROW CHECKS
  // Syndrome and parity of every row of the arriving block, over its groups
  // up to the one at the coming edge. Column c is lane c mod LINES of window
  // cycle c / LINES.
  logic [N-1:0][CODE_R:0] group_check;
  logic [N-1:0][CODE_R:0] rows_check;
  logic [N-1:0][CODE_R:0] rows_check_q;
  logic block_uncorr;  // some row of the arriving block fails

  always_comb begin
    for (int row = 0; row < N; row++) begin
      group_check[row] = '0;
      for (int lane = 0; lane < LINES; lane++) begin
        if (dec_i[lane][row]) begin
          group_check[row] ^= {1'b1, CODE_R'(32'(tag_i.cycle) * LINES + lane)};
        end
      end
      rows_check[row] = ((tag_i.cycle == '0) ? '0 : rows_check_q[row]) ^ group_check[row];
    end
  end

  assign block_uncorr = rows_check != '0;

  always_ff @(posedge clk_i) begin
    if (group) begin
      rows_check_q <= rows_check;
    end
  end

  // BLOCKS
  // Blocks wait in the order their last groups arrive, each with its age in
  // edges at the coming edge. The first beat of a block is the beat at the
  // coming edge while out_start_o is high.
  logic [1:0] pending_q;
  logic [AGE_W-1:0] age_q;  // of the oldest pending block
  logic [1:0] pending_left;

  assign pending_left = pending_q - 2'(out_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      age_q     <= '0;
    end else begin
      pending_q <= pending_left + 2'(arrive);
      if (pending_left == '0) begin
        age_q <= AGE_W'(1);
      end else if (age_q < AGE_W'(BEAT_DELAY + 1)) begin
        age_q <= age_q + AGE_W'(1);
      end
    end
  end

  // BEATS
  logic in_block_q;  // beats of a block remain after the current one
  logic [BEAT_W-1:0] beat_q;  // index of the beat at the coming edge, within a block
  logic [BEAT_W-1:0] beat;

  assign beat = in_block_q ? beat_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block_q <= 1'b0;
      beat_q     <= '0;
    end else if (out_valid) begin
      in_block_q <= beat != BEAT_W'(BEATS - 1);
      beat_q     <= beat + BEAT_W'(1);
    end
  end

  // WATCHED BIT
  // One information bit of one block is followed from its column group to
  // its output beat. Beat b carries information rows 2b and 2b + 1.
  logic [CODE_R-1:0] row_pos;
  logic [CODE_R-1:0] col_pos;
  logic watched_group;
  logic received_q;  // the bit in the last window arriving
  logic watching_q;
  logic [1:0] ahead_q;  // pending blocks before the watched one
  logic watched_q;
  logic watched_uncorr_q;
  logic sending_q;  // the watched block is leaving

  assign row_pos = info_position(info_row_i);
  assign col_pos = info_position(info_col_i);
  assign watched_group = group && (tag_i.cycle == CYCLE_W'(col_pos / CODE_R'(LINES)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= 1'b0;
      watching_q <= 1'b0;
      ahead_q    <= '0;
      watched_q  <= 1'b0;
      watched_uncorr_q <= 1'b0;
      sending_q  <= 1'b0;
    end else begin
      if (watched_group) begin
        received_q <= dec_i[col_pos%CODE_R'(LINES)][row_pos];
      end
      if (out_start && watching_q) begin
        if (ahead_q == '0) begin
          watching_q <= 1'b0;
          sending_q  <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 2'd1;
        end
      end
      if (out_valid && (beat == BEAT_W'(BEATS - 1))) begin
        sending_q <= 1'b0;
      end
      if (arrive && watch_i && !watching_q && !sending_q) begin
        watching_q <= 1'b1;
        ahead_q    <= pending_left;
        watched_q  <= watched_group ? dec_i[col_pos%CODE_R'(LINES)][row_pos] : received_q;
        watched_uncorr_q <= block_uncorr;
      end
    end
  end

  // PROPERTIES
  typedef struct packed {
    logic start_due;
    logic none_late;
    logic beats;
    logic block_end;
    logic watched_bit;
    logic watched_uncorr;
  } out_t;

  out_t prop;
  logic sending;  // the watched block is at its beat at the coming edge

  assign sending = (out_start && watching_q && (ahead_q == '0)) || (sending_q && in_block_q);

  always_comb begin
    prop.start_due = !out_start || ((pending_q != '0) && (age_q == AGE_W'(BEAT_DELAY)));
    prop.none_late = (pending_q == '0) || (age_q <= AGE_W'(BEAT_DELAY));
    prop.beats = in_block_q ? (out_valid && !out_start) : (out_valid == out_start);
    prop.block_end = out_end == (out_valid && (beat == BEAT_W'(BEATS - 1)));
    prop.watched_bit = !(sending && (beat == BEAT_W'(info_row_i >> 1)))
        || (out_data[K*info_row_i[0]+info_col_i] == watched_q);
    prop.watched_uncorr = !sending || (out_uncorr == watched_uncorr_q);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_start_due : assert (prop.start_due);
      f_none_late : assert (prop.none_late);
      f_beats : assert (prop.beats);
      f_block_end : assert (prop.block_end);
      f_watched_bit : assert (prop.watched_bit);
      f_watched_uncorr : assert (prop.watched_uncorr);
    end
  end

  `KPF_ASSERT(a_start_due, prop.start_due)
  `KPF_ASSERT(a_none_late, prop.none_late)
  `KPF_ASSERT(a_beats, prop.beats)
  `KPF_ASSERT(a_block_end, prop.block_end)
  `KPF_ASSERT(a_watched_bit, prop.watched_bit)
  `KPF_ASSERT(a_watched_uncorr, prop.watched_uncorr)

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_watched_beat : cover (sending && (beat == BEAT_W'(BEATS - 1)));
      c_uncorr_beat : cover (sending && (beat == BEAT_W'(BEATS - 1)) && out_uncorr);
      c_corrected_beat : cover (sending && (beat == BEAT_W'(BEATS - 1)) && !out_uncorr);
    end
  end

endmodule
