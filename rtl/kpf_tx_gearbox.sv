// Gearbox from 257-bit blocks to the instance chunk of each lane word.
module kpf_tx_gearbox
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      enable_i,   // data path enable of the slot
    input  logic                      adv_i,
    input  kpf_tx_word_t              word_i,     // timer stage T1
    output logic                      take_o,     // payload block taken at this edge (adv_i high)
    output logic                      take_oh_o,  // OH block taken at this edge (adv_i high)
    input  logic          [BLK_W-1:0] pay_blk_i,
    input  logic          [BLK_W-1:0] oh_blk_i,
    output kpf_tx_chunk_t             chunk_o     // after advance w+4
);

  `include "kpf_assert.svh"

  localparam int unsigned ROW_BITS = LANES_PER_SLICE * SYM_W;  // one symbol per lane, 40 bits
  localparam int unsigned HOLD_W = BLK_W - 1;  // bits held after a word
  localparam int unsigned BUF_W = HOLD_W + CHUNK_W;  // held bits and one block, 496
  localparam int unsigned FILL_W = $clog2(BLK_W + 1);
  localparam int unsigned OFFSET_W = $clog2(CHUNK_W);  // a block starts inside the chunk

  typedef struct packed {
    kpf_tx_word_t word;
    logic [PAY_W-1:0] payload;  // zero for a word that is not valid
    logic [OFFSET_W-1:0] offset;  // bits held ahead of the taken block
    logic [FILL_W-1:0] fill;  // bits held after the word
  } gbx_ctl_t;

  logic step;

  assign step = enable_i && adv_i;

  // TAKE DECISION
  // Only the fill count loops here. The data follows one and two advances
  // later, with the insert shift and the output cut in separate stages.
  gbx_ctl_t              ctl_a_q;
  gbx_ctl_t              ctl_a_d;
  logic     [ BLK_W-1:0] blk_a_q;
  logic     [ BLK_W-1:0] blk_a_d;
  logic     [FILL_W-1:0] fill;
  logic     [ PAY_W-1:0] payload;
  logic     [FILL_W-1:0] need;
  logic                  take;

  assign fill = ctl_a_q.fill;
  assign payload = word_i.valid ? word_i.payload : '0;
  assign need = FILL_W'(payload) * FILL_W'(ROW_BITS);
  assign take = fill < need;

  assign take_o = step && take && !word_i.sof;
  assign take_oh_o = step && take && word_i.sof;

  always_comb begin
    ctl_a_d.word = word_i;
    ctl_a_d.payload = payload;
    ctl_a_d.offset = OFFSET_W'(fill);
    ctl_a_d.fill = fill + (take ? FILL_W'(BLK_W) : '0) - need;

    blk_a_d = '0;
    if (take) begin
      blk_a_d = word_i.sof ? oh_blk_i : pay_blk_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_a_q <= '0;
      blk_a_q <= '0;
    end else if (!enable_i) begin
      ctl_a_q <= '0;
      blk_a_q <= '0;
    end else if (adv_i) begin
      ctl_a_q <= ctl_a_d;
      blk_a_q <= blk_a_d;
    end
  end

  // INSERT SHIFT
  gbx_ctl_t             ctl_b_q;
  logic     [BUF_W-1:0] insert_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_b_q    <= '0;
      insert_b_q <= '0;
    end else if (!enable_i) begin
      ctl_b_q    <= '0;
      insert_b_q <= '0;
    end else if (adv_i) begin
      ctl_b_q    <= ctl_a_q;
      insert_b_q <= BUF_W'(blk_a_q) << ctl_a_q.offset;
    end
  end

  // OUTPUT AND HOLD
  logic          [  BUF_W-1:0] merged;
  logic          [  BUF_W-1:0] rest;
  logic          [CHUNK_W-1:0] chunk_mask;
  logic          [ HOLD_W-1:0] hold_q;
  logic          [ FILL_W-1:0] hold_fill_q;
  kpf_tx_chunk_t               chunk_d;
  kpf_tx_chunk_t               chunk_q;

  assign merged = BUF_W'(hold_q) | insert_b_q;

  always_comb begin
    rest = merged;
    chunk_mask = '0;
    for (int count = 1; count <= SYMS_PER_WORD; count++) begin
      if (ctl_b_q.payload == PAY_W'(count)) begin
        rest = merged >> (ROW_BITS * count);
        chunk_mask = ~({CHUNK_W{1'b1}} << (ROW_BITS * count));
      end
    end

    chunk_d.word = ctl_b_q.word;
    chunk_d.data = merged[CHUNK_W-1:0] & chunk_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      hold_fill_q <= '0;
      chunk_q     <= '0;
    end else if (!enable_i) begin
      hold_q      <= '0;
      hold_fill_q <= '0;
      chunk_q     <= '0;
    end else if (adv_i) begin
      hold_q      <= HOLD_W'(rest);
      hold_fill_q <= ctl_b_q.fill;
      chunk_q     <= chunk_d;
    end
  end

  assign chunk_o = chunk_q;

  // CHECKS
  logic unused_ctl;
  logic short_lead;  // marker symbols ahead of the payload

  assign unused_ctl = ^ctl_b_q.offset;

  assign short_lead = word_i.valid && word_i.mk_lead && (word_i.payload < PAY_W'(SYMS_PER_WORD));

  `KPF_ASSERT(a_payload_range, word_i.valid |-> (word_i.payload <= PAY_W'(SYMS_PER_WORD)))
  `KPF_ASSERT(a_take_on_advance, (take_o || take_oh_o) |-> (adv_i && enable_i))
  `KPF_ASSERT(a_one_block_per_advance, !(take_o && take_oh_o))
  `KPF_ASSERT(a_no_take_disabled, !enable_i |-> !(take_o || take_oh_o))
  `KPF_ASSERT(a_fill_below_block, fill < FILL_W'(BLK_W))
  `KPF_ASSERT(a_offset_in_chunk, take |-> (fill < FILL_W'(CHUNK_W)))
  `KPF_ASSERT(a_empty_at_marker, (step && short_lead) |-> (fill == '0))
  `KPF_ASSERT(a_oh_at_frame_start,
              (step && word_i.valid && word_i.sof) |-> (take_oh_o && (fill == '0)))
  `KPF_ASSERT(a_hold_fits, (rest >> HOLD_W) == '0)
  `KPF_ASSERT(a_hold_clean_above_fill, (hold_q >> hold_fill_q) == '0)
  `KPF_ASSERT(a_chunk_clean_above_payload,
              (chunk_q.data >> (ROW_BITS * int'(chunk_q.word.payload))) == '0)
  `KPF_COVER(c_fill_full, step && (fill == FILL_W'(HOLD_W)))
  `KPF_COVER(c_oh_short_word, take_oh_o && (word_i.payload < PAY_W'(SYMS_PER_WORD)))
  // A word ahead of a marker holds at most 200 payload bits, and the frame
  // ends with it, so no block can start there.
  `KPF_ASSERT(
      a_no_take_before_marker,
      !(take_o && word_i.valid && !word_i.mk_lead && (word_i.payload < PAY_W'(SYMS_PER_WORD))))

endmodule
