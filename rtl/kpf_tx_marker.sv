// Lane marker insertion and output skid of one transmit lane.
module kpf_tx_marker
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    parameter int unsigned LANE = 0  // physical lane
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  kpf_slice_cfg_t                slice_cfg_i,  // the lane's slice
    input  logic                          adv_i,        // the slice's advance
    input  logic                          pop_i,        // the slice's pop_o
    input  kpf_tx_lane_pay_t              pay_i,
    output logic             [WORD_W-1:0] data_o,
    output logic             [       1:0] level_o
);

  `include "kpf_assert.svh"

  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned WINDOW_W = MARKER_W + WORD_W;

  logic enable;

  assign enable = slice_cfg_i.en;

  // MARKER BUILD
  // The logical lane number counts from the group's first lane, which is
  // lane 0 of slice BASE.
  logic [LANE_IDX_W-1:0] lane_number;
  logic [   COUNT_W-1:0] lane_field;
  logic [   COUNT_W-1:0] count;
  logic [  MARKER_W-1:0] marker;

  assign lane_number = LANE_IDX_W'(LANE) - {slice_cfg_i.base, 2'b00};
  assign lane_field = COUNT_W'(lane_number);
  assign count = pay_i.word.count;
  assign marker = {MARKER_PAD, ~count, ~lane_field, count, lane_field, MARKER_SYNC};

  // MERGE
  // A leading marker fills the word from symbol 0 and runs to its end at
  // symbol 11, so symbols past the end of the window read as zero. A trailing
  // marker always starts at symbol 0.
  logic [WINDOW_W-1:0] window;
  logic [  WORD_W-1:0] lead_markers;
  logic [  WORD_W-1:0] merged;

  assign window = WINDOW_W'(marker);

  always_comb begin
    lead_markers = '0;
    for (int first = 0; first < MARKER_SYMS; first++) begin
      if (pay_i.word.mk_first == MK_IDX_W'(first)) begin
        lead_markers = window[SYM_W*first+:WORD_W];
      end
    end
  end

  always_comb begin
    merged = pay_i.data;
    for (int payload = 0; payload < SYMS_PER_WORD; payload++) begin
      if (pay_i.word.payload == PAY_W'(payload)) begin
        if (pay_i.word.mk_lead) begin
          merged = lead_markers | (pay_i.data << (SYM_W * (SYMS_PER_WORD - payload)));
        end else begin
          merged = pay_i.data | (marker[WORD_W-1:0] << (SYM_W * payload));
        end
      end
    end
  end

  // SKID
  // Entries above the level are kept at zero, so the oldest entry drives the
  // lane directly and an empty skid sends zeros.
  logic [TX_SKID_DEPTH-1:0][WORD_W-1:0] skid_q, skid_d;
  logic [LEVEL_W-1:0] level_q, level_d;
  logic push;
  logic pop;

  assign push = adv_i && pay_i.word.valid;
  assign pop  = pop_i && (level_q != '0);

  always_comb begin
    skid_d  = skid_q;
    level_d = level_q;

    if (pop) begin
      skid_d[0] = skid_q[1];
      skid_d[1] = '0;
      level_d   = level_q - LEVEL_W'(1);
    end

    if (push) begin
      if (level_d == '0) begin
        skid_d[0] = merged;
      end else begin
        skid_d[1] = merged;
      end
      level_d = level_d + LEVEL_W'(1);
    end

    if (!enable) begin
      skid_d  = '0;
      level_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q  <= '0;
      level_q <= '0;
    end else begin
      skid_q  <= skid_d;
      level_q <= level_d;
    end
  end

  assign data_o  = skid_q[0];
  assign level_o = level_q;

  // CHECKS
  logic unused_cfg;

  assign unused_cfg = ^{slice_cfg_i.m, slice_cfg_i.nphy, slice_cfg_i.kind, slice_cfg_i.group};

  `KPF_ASSERT(a_skid_no_overflow, push |-> (level_q < LEVEL_W'(TX_SKID_DEPTH)))
  `KPF_ASSERT(a_level_range, level_q <= LEVEL_W'(TX_SKID_DEPTH))
  `KPF_ASSERT(a_empty_sends_zero, (level_q == '0) |-> (data_o == '0))
  `KPF_ASSERT(a_upper_entry_clear, (level_q < LEVEL_W'(TX_SKID_DEPTH)) |-> (skid_q[1] == '0))
  `KPF_ASSERT(a_payload_upper_zero,
              pay_i.word.valid |-> ((pay_i.data >> (SYM_W * pay_i.word.payload)) == '0))
  `KPF_ASSERT(a_payload_range, pay_i.word.valid |-> (pay_i.word.payload <= PAY_W'(SYMS_PER_WORD)))
  `KPF_COVER(c_skid_full, level_q == LEVEL_W'(TX_SKID_DEPTH))
  `KPF_COVER(c_trailing_marker,
             push && !pay_i.word.mk_lead && (pay_i.word.payload != PAY_W'(SYMS_PER_WORD)))

`ifndef SYNTHESIS
  // START CHECKS
  // Once the first word of a start is in the skid, the skid never runs empty
  // again, and every advance carries a word of the stream.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (!enable) begin
      started_q <= 1'b0;
    end else if (push) begin
      started_q <= 1'b1;
    end
  end

  `KPF_ASSERT(a_push_valid, (adv_i && started_q) |-> pay_i.word.valid)
  `KPF_ASSERT(a_empty_pop_before_start, (pop_i && (level_q == '0)) |-> !started_q)
`endif

endmodule
