// Instance deinterleave of one slot, from four lanes to 257-bit blocks.
module kpf_deinterleave
  import kpf_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  kpf_slice_cfg_t                  slice_cfg_i,
    input  kpf_dec_word_t  [ NUM_LANES-1:0] word_i,
    input  kpf_phy_ctl_t   [NUM_SLICES-1:0] phy_ctl_i,
    input  kpf_row_pad_t   [NUM_SLICES-1:0] row_pad_i,
    output kpf_blk_t                        blk_o,
    output logic                            teardown_o
);

  `include "kpf_assert.svh"

  localparam int unsigned NUM_KINDS = 4;
  localparam int unsigned IN_SYMS = LANES_PER_SLICE * SYMS_PER_WORD;
  localparam int unsigned IN_W = IN_SYMS * SYM_W;
  localparam int unsigned SYM_COUNT_W = $clog2(IN_SYMS + 1);
  localparam int unsigned ROW_W = LANES_PER_SLICE * SYM_W;  // one symbol of each lane

  typedef enum logic [1:0] {
    PHASE_PAYLOAD,
    PHASE_MARKER_BODY,  // next word is marker only
    PHASE_MARKER_TAIL   // next word starts with the marker end
  } phase_e;

  logic enable;

  assign enable = slice_cfg_i.en;

  // LANE SELECT
  kpf_dec_word_t [NUM_KINDS-1:0][LANES_PER_SLICE-1:0] candidate;
  logic          [NUM_KINDS-1:0]                      candidate_teardown;
  kpf_row_pad_t  [NUM_KINDS-1:0]                      candidate_pad;

  for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_kind
    localparam int unsigned Q = int'(kind_q(kpf_kind_e'(kind), SLICE_IDX_W'(SLOT)));
    localparam int unsigned HOME = int'(kind_home(kpf_kind_e'(kind), SLICE_IDX_W'(SLOT)));
    localparam int unsigned STRIDE = 1 << kind;

    for (genvar lane = 0; lane < LANES_PER_SLICE; lane++) begin : g_lane
      assign candidate[kind][lane] = word_i[LANES_PER_SLICE*HOME+Q+STRIDE*lane];
    end

    assign candidate_teardown[kind] = phy_ctl_i[HOME].teardown;
    assign candidate_pad[kind] = row_pad_i[HOME];
  end

  kpf_dec_word_t [LANES_PER_SLICE-1:0] lane_q;
  logic                                teardown_q;
  kpf_row_pad_t                        pad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q     <= '0;
      teardown_q <= 1'b0;
      pad_q      <= '0;
    end else if (!enable) begin
      lane_q     <= '0;
      teardown_q <= 1'b0;
      pad_q      <= '0;
    end else begin
      lane_q     <= candidate[slice_cfg_i.kind];
      teardown_q <= candidate_teardown[slice_cfg_i.kind];
      pad_q      <= candidate_pad[slice_cfg_i.kind];
    end
  end

  // MARKER REMOVAL
  // The lanes run in lockstep, so the first lane speaks for all four.
  phase_e                 phase_q;
  phase_e                 phase_d;
  logic   [SYM_POS_W-1:0] offset_q;
  logic   [SYM_POS_W-1:0] offset_d;
  logic                   in_frame_q;
  logic                   in_frame_d;
  logic                   teardown_seen_q;
  logic   [SYM_POS_W-1:0] first_row;
  logic   [SYM_POS_W-1:0] num_rows;
  logic                   marker;

  always_comb begin
    phase_d = phase_q;
    offset_d = offset_q;
    in_frame_d = in_frame_q;
    first_row = '0;
    num_rows = '0;
    marker = 1'b0;

    if (teardown_q) begin
      phase_d = PHASE_PAYLOAD;
      in_frame_d = 1'b0;
    end else if (lane_q[0].valid) begin
      unique case (phase_q)
        PHASE_MARKER_BODY: begin
          phase_d = PHASE_MARKER_TAIL;
        end
        PHASE_MARKER_TAIL: begin
          first_row = offset_q;
          num_rows  = SYM_POS_W'(SYMS_PER_WORD) - offset_q;
          phase_d   = PHASE_PAYLOAD;
        end
        default: begin
          if (lane_q[0].mtag.present) begin
            num_rows = lane_q[0].mtag.pos;
            marker = 1'b1;
            offset_d = lane_q[0].mtag.pos;
            phase_d = PHASE_MARKER_BODY;
            in_frame_d = 1'b1;
          end else begin
            num_rows = SYM_POS_W'(SYMS_PER_WORD);
          end
        end
      endcase

      // Symbols ahead of the first marker belong to no frame.
      if (!in_frame_q) begin
        num_rows = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= PHASE_PAYLOAD;
      offset_q        <= '0;
      in_frame_q      <= 1'b0;
      teardown_seen_q <= 1'b0;
    end else if (!enable) begin
      phase_q         <= PHASE_PAYLOAD;
      offset_q        <= '0;
      in_frame_q      <= 1'b0;
      teardown_seen_q <= 1'b0;
    end else begin
      phase_q         <= phase_d;
      offset_q        <= offset_d;
      in_frame_q      <= in_frame_d;
      teardown_seen_q <= teardown_q;
    end
  end

  // SYMBOL ORDER
  // Row j holds symbol j of lanes 0 to 3, which are instance symbols
  // 4j to 4j + 3, so dropping marker rows only shifts whole rows.
  logic [IN_W-1:0] interleaved;
  logic [IN_W-1:0] compact;
  logic [IN_W-1:0] row_mask;
  logic [IN_SYMS-1:0] sym_err;

  for (genvar row = 0; row < SYMS_PER_WORD; row++) begin : g_row
    for (genvar lane = 0; lane < LANES_PER_SLICE; lane++) begin : g_lane
      assign interleaved[row*ROW_W+lane*SYM_W+:SYM_W] = lane_q[lane].data[row*SYM_W+:SYM_W];
      assign sym_err[row*LANES_PER_SLICE+lane] =
          lane_q[lane].uncorr && (SYM_POS_W'(row) < num_rows);
    end
    assign row_mask[row*ROW_W+:ROW_W] = {ROW_W{SYM_POS_W'(row) < num_rows}};
  end

  always_comb begin
    compact = interleaved;
    for (int row = 1; row < SYMS_PER_WORD; row++) begin
      if (first_row == SYM_POS_W'(row)) begin
        compact = interleaved >> (row * ROW_W);
      end
    end
    compact &= row_mask;
  end

  // GEARBOX INPUT
  logic [       IN_W-1:0] chunk_q;
  logic [SYM_COUNT_W-1:0] count_q;
  logic [    IN_SYMS-1:0] err_q;
  logic                   marker_q;
  logic                   flush_q;
  logic                   teardown_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q          <= '0;
      count_q          <= '0;
      err_q            <= '0;
      marker_q         <= 1'b0;
      flush_q          <= 1'b0;
      teardown_pulse_q <= 1'b0;
    end else if (!enable) begin
      chunk_q          <= '0;
      count_q          <= '0;
      err_q            <= '0;
      marker_q         <= 1'b0;
      flush_q          <= 1'b0;
      teardown_pulse_q <= 1'b0;
    end else begin
      chunk_q          <= compact;
      count_q          <= SYM_COUNT_W'({num_rows, 2'b00});
      err_q            <= sym_err;
      marker_q         <= marker;
      flush_q          <= teardown_q;
      teardown_pulse_q <= teardown_q && !teardown_seen_q;
    end
  end

  kpf_deinterleave_gearbox u_gearbox (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (enable),
      .flush_i   (flush_q),
      .teardown_i(teardown_pulse_q),
      .data_i    (chunk_q),
      .count_i   (count_q),
      .err_i     (err_q),
      .marker_i  (marker_q),
      .row_pad_i (pad_q),
      .blk_o     (blk_o),
      .teardown_o(teardown_o)
  );

  // CHECKS
  logic unused_cfg;
  logic lanes_equal;

  assign unused_cfg = ^{slice_cfg_i.m, slice_cfg_i.base, slice_cfg_i.nphy, slice_cfg_i.group};

  always_comb begin
    lanes_equal = 1'b1;
    for (int lane = 1; lane < LANES_PER_SLICE; lane++) begin
      if (lane_q[lane].valid != lane_q[0].valid) begin
        lanes_equal = 1'b0;
      end
      if (lane_q[0].valid && (lane_q[lane].mtag != lane_q[0].mtag)) begin
        lanes_equal = 1'b0;
      end
    end
  end

  `KPF_ASSERT(a_lanes_lockstep, lanes_equal)
  `KPF_ASSERT(
      a_marker_pos_range,
      (lane_q[0].valid && lane_q[0].mtag.present) |-> (lane_q[0].mtag.pos < SYM_POS_W'(SYMS_PER_WORD)))
  `KPF_ASSERT(
      a_no_marker_inside_marker,
      (lane_q[0].valid && !teardown_q && (phase_q != PHASE_PAYLOAD)) |-> !lane_q[0].mtag.present)
  // The deskew changes a PHY's pads only at its next start, long after the
  // teardown has taken the slot out of frame.
  `KPF_ASSERT(a_pads_held_in_frame, in_frame_q && enable |=> $stable(pad_q))
  `KPF_ASSERT(a_quiet_while_disabled, !enable |=> (!blk_o.valid && !teardown_o))
  `KPF_COVER(c_marker_in_frame, marker && in_frame_q)

endmodule
