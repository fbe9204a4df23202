// Output stage of the product-code decoder: row buffers, row checks and output beats.
module kpf_pcd_out
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 7,
    localparam int unsigned N      = 1 << CODE_R,
    localparam int unsigned K      = N - CODE_R - 1,
    localparam int unsigned LINES  = N / 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Decisions of the SISOs
    input  pcd_line_tag_t                          tag_i,
    input  logic             [LINES-1:0][   N-1:0] dec_i,
    input  logic             [LINES-1:0][CODE_R:0] corrected_i,
    // Output beats
    output logic                                   out_valid_o,
    output logic                                   out_start_o,
    output logic                                   out_end_o,
    output logic                                   out_uncorr_o,
    output logic             [  2*K-1:0]           out_data_o,
    // Registers
    output pcd_block_event_t                       event_o,
    output logic                                   busy_o
);

  `include "kpf_assert.svh"

  localparam int unsigned LANE_W = CODE_R - 3;  // a column index is {window cycle, lane}
  localparam int unsigned BUFFERS = 2;  // ping-pong, named by one bit
  localparam int unsigned BEATS = K / 2;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned GROUP_CORR_W = 2 * CODE_R - 2;  // up to LINES * N

  // A block's last column group is taken this many edges after its load
  // edge, and its first beat is due BEAT_DELAY edges after that. The block
  // is ready two edges after its last group, and the send flag must rise
  // three edges before the first beat, so the ready block waits DUE_WAIT
  // edges.
  localparam int unsigned LAST_GROUP_EDGE =
      (NUM_HALF - 1) * NUM_ARRAYS * WINDOW_CYCLES + WINDOW_CYCLES + SISO_STAGES;
  localparam int unsigned BEAT_DELAY = OUT_DELAY - LAST_GROUP_EDGE;
  localparam int unsigned DUE_WAIT = BEAT_DELAY - 5;
  localparam int unsigned TIMER_W = $clog2(DUE_WAIT + 1);
  localparam int unsigned HOLD_MAX = 8;

  typedef logic [K-1:0][CODE_R-1:0] position_table_t;

  // Positions of the information bits along a line
  function automatic position_table_t info_positions();
    int unsigned index;
    position_table_t positions;
    index = 0;
    positions = '0;
    for (int unsigned pos = 0; pos < N; pos++) begin
      if (pcd_is_info(pos)) begin
        positions[index] = CODE_R'(pos);
        index++;
      end
    end
    return positions;
  endfunction

  localparam position_table_t INFO_POS = info_positions();

  // INPUT STAGE
  logic                               final_group;
  logic [WINDOW_CYCLES-1:0]           group_q;  // one-hot window cycle of the group in dec_q
  logic [        LINES-1:0][   N-1:0] dec_q;
  logic [        LINES-1:0][CODE_R:0] corrected_q;

  assign final_group = tag_i.valid && tag_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      for (int cycle = 0; cycle < WINDOW_CYCLES; cycle++) begin
        group_q[cycle] <= final_group && (tag_i.cycle == CYCLE_W'(cycle));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_group) begin
      dec_q       <= dec_i;
      corrected_q <= corrected_i;
    end
  end

  logic group_valid;
  logic group_first;
  logic group_last;
  logic [CYCLE_W-1:0] group_number;

  assign group_valid = |group_q;
  assign group_first = group_q[0];
  assign group_last  = group_q[WINDOW_CYCLES-1];

  always_comb begin
    group_number = '0;
    for (int cycle = 0; cycle < WINDOW_CYCLES; cycle++) begin
      if (group_q[cycle]) begin
        group_number |= CYCLE_W'(cycle);
      end
    end
  end

  // BUFFER STATE
  logic write_buffer_q;  // buffer of the block arriving
  logic read_buffer_q;  // buffer of the block leaving or next
  logic [BUFFERS-1:0] full_q;  // from its first group to its last beat
  logic [BUFFERS-1:0] ready_q;  // every column written and checked
  logic [BUFFERS-1:0][TIMER_W-1:0] timer_q;  // edges until the first beat is due
  logic [BUFFERS-1:0] uncorr_q;
  logic [BUFFERS-1:0][CORR_BLOCK_W-1:0] corr_q;

  // BUFFER WRITE
  // A column at an information position writes its information rows into
  // the buffer column of its information index. Column b sits in lane
  // p(b) mod LINES of window cycle p(b) / LINES.
  logic [BUFFERS-1:0][K-1:0][K-1:0] rows_q;  // [buffer][information row][information column]

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int column = 0; column < K; column++) begin
        if (group_q[int'(INFO_POS[column])>>LANE_W] && (write_buffer_q == 1'(buffer))) begin
          for (int row = 0; row < K; row++) begin
            rows_q[buffer][row][column] <= dec_q[int'(INFO_POS[column])&(LINES-1)][INFO_POS[row]];
          end
        end
      end
    end
  end

  // ROW CHECKS
  // The column index of lane l in window cycle c is {c, l}, so the
  // syndrome of a group is the parity times c in the high bits and the XOR
  // of the lanes holding a one in the low bits.
  logic [N-1:0][CODE_R-1:0] group_syndrome;
  logic [N-1:0]             group_parity;
  logic [N-1:0][CODE_R-1:0] row_syndrome_q;
  logic [N-1:0]             row_parity_q;

  always_comb begin
    for (int row = 0; row < N; row++) begin
      group_parity[row]   = 1'b0;
      group_syndrome[row] = '0;
      for (int lane = 0; lane < LINES; lane++) begin
        if (dec_q[lane][row]) begin
          group_parity[row]   = !group_parity[row];
          group_syndrome[row] = group_syndrome[row] ^ CODE_R'(lane);
        end
      end
      if (group_parity[row]) begin
        group_syndrome[row] = group_syndrome[row] | (CODE_R'(group_number) << LANE_W);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid) begin
      row_syndrome_q <= (group_first ? '0 : row_syndrome_q) ^ group_syndrome;
      row_parity_q   <= (group_first ? '0 : row_parity_q) ^ group_parity;
    end
  end

  // CORRECTED BITS
  logic [GROUP_CORR_W-1:0] group_corrected;
  logic [GROUP_CORR_W-1:0] group_corrected_q;
  logic                    sum_valid_q;
  logic                    sum_first_q;
  logic                    sum_last_q;
  logic [CORR_BLOCK_W-1:0] corr_sum_q;
  logic [CORR_BLOCK_W-1:0] corr_sum;

  always_comb begin
    group_corrected = '0;
    for (int lane = 0; lane < LINES; lane++) begin
      group_corrected += GROUP_CORR_W'(corrected_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_first_q <= 1'b0;
      sum_last_q  <= 1'b0;
    end else begin
      sum_valid_q <= group_valid;
      sum_first_q <= group_first;
      sum_last_q  <= group_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid) begin
      group_corrected_q <= group_corrected;
    end
    if (sum_valid_q) begin
      corr_sum_q <= corr_sum;
    end
  end

  assign corr_sum = (sum_first_q ? '0 : corr_sum_q) + CORR_BLOCK_W'(group_corrected_q);

  // BLOCK READY
  // The row checks are complete in the cycle after the last group is
  // written, the same cycle in which its corrected bits are added.
  logic block_ready;
  logic row_failed;

  assign block_ready = sum_last_q;
  assign row_failed  = |{row_syndrome_q, row_parity_q};

  // SENDING
  logic               send_q;
  logic               send_d;
  logic [ BEAT_W-1:0] beat_q;
  logic [ BEAT_W-1:0] beat_d;
  logic               read_buffer_d;
  logic               last_beat;
  logic [BUFFERS-1:0] due;

  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      due[buffer] = ready_q[buffer] && (timer_q[buffer] == '0);
    end
  end

  assign last_beat = send_q && (beat_q == BEAT_W'(BEATS - 1));

  // The next block starts in the edge after the last beat of the one before
  // when it is due by then.
  always_comb begin
    send_d        = send_q;
    beat_d        = beat_q;
    read_buffer_d = read_buffer_q;
    if (last_beat) begin
      read_buffer_d = !read_buffer_q;
      send_d        = due[!read_buffer_q];
      beat_d        = '0;
    end else if (send_q) begin
      beat_d = beat_q + BEAT_W'(1);
    end else begin
      send_d = due[read_buffer_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q        <= 1'b0;
      beat_q        <= '0;
      read_buffer_q <= 1'b0;
    end else begin
      send_q        <= send_d;
      beat_q        <= beat_d;
      read_buffer_q <= read_buffer_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_buffer_q <= 1'b0;
      full_q         <= '0;
      ready_q        <= '0;
      timer_q        <= '0;
      uncorr_q       <= '0;
      corr_q         <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (timer_q[buffer] != '0) begin
          timer_q[buffer] <= timer_q[buffer] - TIMER_W'(1);
        end
      end

      if (last_beat) begin
        full_q[read_buffer_q]  <= 1'b0;
        ready_q[read_buffer_q] <= 1'b0;
      end

      if (group_first) begin
        full_q[write_buffer_q] <= 1'b1;
      end

      if (block_ready) begin
        ready_q[write_buffer_q]  <= 1'b1;
        timer_q[write_buffer_q]  <= TIMER_W'(DUE_WAIT);
        uncorr_q[write_buffer_q] <= row_failed;
        corr_q[write_buffer_q]   <= corr_sum;
        write_buffer_q           <= !write_buffer_q;
      end
    end
  end

  // BEAT READ
  logic [2*K-1:0] beat_data;

  always_comb begin
    beat_data = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (send_q && (read_buffer_q == 1'(buffer)) && (beat_q == BEAT_W'(beat))) begin
          beat_data = beat_data | {rows_q[buffer][2*beat+1], rows_q[buffer][2*beat]};
        end
      end
    end
  end

  // OUTPUT REGISTERS
  logic                       out_valid_q;
  logic                       out_start_q;
  logic                       out_end_q;
  logic                       out_uncorr_q;
  logic             [2*K-1:0] out_data_q;
  pcd_block_event_t           event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_start_q  <= 1'b0;
      out_end_q    <= 1'b0;
      out_uncorr_q <= 1'b0;
      out_data_q   <= '0;
    end else begin
      out_valid_q  <= send_q;
      out_start_q  <= send_q && (beat_q == '0);
      out_end_q    <= last_beat;
      out_uncorr_q <= send_q && uncorr_q[read_buffer_q];
      out_data_q   <= beat_data;
    end
  end

  // The event is taken at the edge of the first beat. The sender is then at
  // beat 1 of the same block, so read_buffer_q still names it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.delivered <= out_start_q;
      event_q.uncorr    <= out_start_q && out_uncorr_q;
      event_q.corrected <= out_start_q ? corr_q[read_buffer_q] : '0;
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_start_o  = out_start_q;
  assign out_end_o    = out_end_q;
  assign out_uncorr_o = out_uncorr_q;
  assign out_data_o   = out_data_q;
  assign event_o      = event_q;
  assign busy_o       = group_valid || (|full_q) || out_valid_q;

  // UNUSED
  logic unused_tag;
  assign unused_tag = ^{tag_i.array, tag_i.col, tag_i.alpha, tag_i.beta};

  // CHECKS
  if (BEAT_DELAY < 5 || BEATS < 2 || 2 * CODE_R + 1 > CORR_BLOCK_W) begin : g_bad_timing
    $error("kpf_pcd_out: the package constants leave too few edges before the first beat");
  end

  // A block due while the one before is still leaving waits behind it
  logic held;
  assign held = send_q && !last_beat && due[!read_buffer_q];

`ifndef SYNTHESIS
  logic [3:0] held_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
    end else if (held) begin
      held_count_q <= held_count_q + 4'd1;
    end else begin
      held_count_q <= '0;
    end
  end

  `KPF_ASSERT(a_held_bounded, held_count_q <= 4'(HOLD_MAX))
`endif

  `KPF_ASSERT(a_last_on_columns, final_group |-> tag_i.col)
  `KPF_ASSERT(a_group_onehot, $onehot0(group_q))
  `KPF_ASSERT(a_groups_in_order, group_valid && !group_last |=> group_q == ($past(group_q) << 1))
  `KPF_ASSERT(a_group_follows, group_valid && !group_first |-> $past(group_valid))
  `KPF_ASSERT(a_no_overwrite, group_first |-> !full_q[write_buffer_q])
  `KPF_ASSERT(a_two_blocks, group_first |-> !(&full_q))
  `KPF_ASSERT(a_older_leaving, (&full_q) && (&ready_q) |-> send_q)
  `KPF_ASSERT(a_send_full, send_q |-> full_q[read_buffer_q] && ready_q[read_buffer_q])
  `KPF_ASSERT(a_beats_consecutive, out_valid_o && !out_end_o |=> out_valid_o && !out_start_o)
  `KPF_ASSERT(a_block_begins, out_valid_o && !out_start_o |-> $past(out_valid_o))
  `KPF_ASSERT(a_fields_idle,
              !out_valid_o |-> !out_start_o && !out_end_o && !out_uncorr_o && (out_data_o == '0))
  `KPF_ASSERT(a_event_first_beat, event_o.delivered |-> $past(out_start_o))

  `KPF_COVER(c_held, held)
  `KPF_COVER(c_uncorr_block, out_start_o && out_uncorr_o)
  `KPF_COVER(c_back_to_back, out_end_o ##1 out_start_o)

endmodule
