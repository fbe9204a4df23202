// Proof harness for the transmit gearbox on a legal lane word stream.
module kpf_fv_tx_gearbox
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    parameter int unsigned M_MAX = 2,
    parameter int unsigned PART = 2,  // 0 stream, 1 pipeline, 2 watched bit
    localparam int unsigned PERIOD = BLK_W * M_MAX + MARKER_SYMS,
    localparam int unsigned POS_W = $clog2(PERIOD + SYMS_PER_WORD),
    localparam int unsigned INDEX_W = $clog2(BLK_W)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       enable_i,
    input logic                       adv_i,
    input kpf_tx_word_t               word_i,
    input logic         [  BLK_W-1:0] pay_blk_i,
    input logic         [  BLK_W-1:0] oh_blk_i,
    input logic         [    M_W-1:0] m_i,         // constant
    input logic                       watch_i,     // the block taken now is watched
    input logic         [INDEX_W-1:0] watch_bit_i  // constant
);

  `include "kpf_assert.svh"

  localparam int unsigned ROW_BITS = LANES_PER_SLICE * SYM_W;
  localparam int unsigned FILL_W = $clog2(BLK_W + 1);
  localparam int unsigned REL_W = $clog2(CHUNK_W + 2 * BLK_W);
  localparam int unsigned FRAME_W = $clog2(ROW_BITS * BLK_W * M_MAX + 1);

  logic          take;
  logic          take_oh;
  kpf_tx_chunk_t chunk;

  kpf_tx_gearbox u_gbx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .adv_i    (adv_i),
      .word_i   (word_i),
      .take_o   (take),
      .take_oh_o(take_oh),
      .pay_blk_i(pay_blk_i),
      .oh_blk_i (oh_blk_i),
      .chunk_o  (chunk)
  );

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // LANE STREAM
  // Word positions step by six symbols through a period of 257M + 12, and
  // the layout of each word follows from its position alone.
  logic         [POS_W-1:0] period;
  logic         [POS_W-1:0] pos_q;
  logic         [POS_W-1:0] pos_next;
  logic         [POS_W-1:0] pay_low;
  logic         [POS_W-1:0] pay_high;
  logic                     live_q;  // the stream has begun
  kpf_tx_word_t             layout;

  assign period = POS_W'(BLK_W) * POS_W'(m_i) + POS_W'(MARKER_SYMS);

  always_comb begin
    pay_low  = (pos_q > POS_W'(MARKER_SYMS)) ? pos_q : POS_W'(MARKER_SYMS);
    pay_high = (pos_q + POS_W'(SYMS_PER_WORD) < period) ? pos_q + POS_W'(SYMS_PER_WORD) : period;
    pos_next = pos_q + POS_W'(SYMS_PER_WORD);
    if (pos_next >= period) begin
      pos_next = pos_next - period;
    end

    layout = word_i;
    layout.valid = 1'b1;
    layout.mk_lead = pos_q < POS_W'(MARKER_SYMS);
    layout.mk_first = layout.mk_lead ? MK_IDX_W'(pos_q) : '0;
    layout.sof      = (pos_q <= POS_W'(MARKER_SYMS))
        && (pos_q + POS_W'(SYMS_PER_WORD) > POS_W'(MARKER_SYMS));
    layout.payload = (pay_high > pay_low) ? PAY_W'(pay_high - pay_low) : '0;
  end

  // INPUT RULES
  logic [    M_W-1:0] m_q;
  logic [INDEX_W-1:0] watch_bit_q;
  logic               step;

  assign step = enable_i && adv_i;

  always_ff @(posedge clk_i) begin
    m_q         <= m_i;
    watch_bit_q <= watch_bit_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end else begin
      assume (m_i == m_q);
      assume (watch_bit_i == watch_bit_q);
    end
    assume ((m_i != '0) && (m_i <= M_W'(M_MAX)));
    assume (watch_bit_i < INDEX_W'(BLK_W));
    if (live_q) begin
      assume (word_i.valid);
    end
    if (word_i.valid) begin
      assume (word_i == layout);
    end
  end

  // TAKE RULE
  // Bits taken ahead of the words at the take decision, then the pipeline
  // of each word. A word takes a block exactly when the held bits fall short
  // of its payload.
  logic         [FILL_W-1:0] backlog_q;
  logic         [FILL_W-1:0] backlog_next;
  logic         [ PAY_W-1:0] payload;
  logic         [FILL_W-1:0] need;
  logic                      take_rule;
  kpf_tx_word_t              word_a_q;
  kpf_tx_word_t              word_b_q;
  kpf_tx_word_t              word_c_q;
  logic         [ PAY_W-1:0] pay_a_q;
  logic         [ PAY_W-1:0] pay_b_q;
  logic         [ PAY_W-1:0] pay_c_q;
  logic         [FILL_W-1:0] before_a_q;  // backlog ahead of the word
  logic         [FILL_W-1:0] before_b_q;
  logic                      took_a_q;
  logic                      took_b_q;

  assign payload = word_i.valid ? word_i.payload : '0;
  assign need = FILL_W'(payload) * FILL_W'(ROW_BITS);
  assign take_rule = backlog_q < need;
  assign backlog_next = backlog_q + (take_rule ? FILL_W'(BLK_W) : '0) - need;

  // WATCHED BIT
  // One bit of one taken block is followed by its distance from the first
  // bit of the next chunk out, which every chunk lowers by its payload bits.
  logic             watched_q;  // a block has been chosen since the enable
  logic             track_q;
  logic [REL_W-1:0] rel_q;
  logic [      1:0] age_q;  // steps since the take, up to 3
  logic             value_q;
  logic             land_q;  // the bit is in the chunk out
  logic [REL_W-1:0] land_index_q;
  logic             capture;
  logic             value;
  logic [REL_W-1:0] out_b;

  assign capture = step && take_rule && watch_i && !watched_q;
  assign value   = word_i.sof ? oh_blk_i[watch_bit_i] : pay_blk_i[watch_bit_i];
  assign out_b   = REL_W'(pay_b_q) * REL_W'(ROW_BITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q        <= '0;
      live_q       <= 1'b0;
      backlog_q    <= '0;
      word_a_q     <= '0;
      word_b_q     <= '0;
      word_c_q     <= '0;
      pay_a_q      <= '0;
      pay_b_q      <= '0;
      pay_c_q      <= '0;
      before_a_q   <= '0;
      before_b_q   <= '0;
      took_a_q     <= 1'b0;
      took_b_q     <= 1'b0;
      watched_q    <= 1'b0;
      track_q      <= 1'b0;
      rel_q        <= '0;
      age_q        <= '0;
      value_q      <= 1'b0;
      land_q       <= 1'b0;
      land_index_q <= '0;
    end else if (!enable_i) begin
      pos_q        <= '0;
      live_q       <= 1'b0;
      backlog_q    <= '0;
      word_a_q     <= '0;
      word_b_q     <= '0;
      word_c_q     <= '0;
      pay_a_q      <= '0;
      pay_b_q      <= '0;
      pay_c_q      <= '0;
      before_a_q   <= '0;
      before_b_q   <= '0;
      took_a_q     <= 1'b0;
      took_b_q     <= 1'b0;
      watched_q    <= 1'b0;
      track_q      <= 1'b0;
      rel_q        <= '0;
      age_q        <= '0;
      value_q      <= 1'b0;
      land_q       <= 1'b0;
      land_index_q <= '0;
    end else if (adv_i) begin
      if (word_i.valid) begin
        pos_q  <= pos_next;
        live_q <= 1'b1;
      end
      backlog_q  <= backlog_next;
      word_a_q   <= word_i;
      word_b_q   <= word_a_q;
      word_c_q   <= word_b_q;
      pay_a_q    <= payload;
      pay_b_q    <= pay_a_q;
      pay_c_q    <= pay_b_q;
      before_a_q <= backlog_q;
      before_b_q <= before_a_q;
      took_a_q   <= take_rule;
      took_b_q   <= took_a_q;

      land_q     <= 1'b0;
      if (track_q) begin
        if (rel_q < out_b) begin
          track_q      <= 1'b0;
          land_q       <= 1'b1;
          land_index_q <= rel_q;
        end else begin
          rel_q <= rel_q - out_b;
          age_q <= (age_q == 2'd3) ? age_q : age_q + 2'd1;
        end
      end
      if (capture) begin
        watched_q <= 1'b1;
        track_q   <= 1'b1;
        rel_q     <= REL_W'(pay_a_q) * REL_W'(ROW_BITS) + REL_W'(backlog_q) + REL_W'(watch_bit_i);
        age_q     <= 2'd1;
        value_q   <= value;
      end
    end
  end

  // FRAME LEMMA
  // The held bits after the payload of a frame up to a position are what is
  // left of the blocks that payload needed. A whole frame is exactly 40M
  // blocks, so nothing is held at a marker.
  logic [FRAME_W-1:0] frame_bits;
  logic [ FILL_W-1:0] frame_fill;

  always_comb begin
    frame_bits = '0;
    if (pos_q > POS_W'(MARKER_SYMS)) begin
      frame_bits = FRAME_W'(pos_q - POS_W'(MARKER_SYMS)) * FRAME_W'(ROW_BITS);
    end
    frame_fill = FILL_W'(FRAME_W'(BLK_W) - (frame_bits % FRAME_W'(BLK_W)));
    if (frame_fill == FILL_W'(BLK_W)) begin
      frame_fill = '0;
    end
  end

  // PROPERTIES
  logic short_lead;
  logic marker_tail;
  logic watched_bit;

  assign short_lead  = word_i.valid && word_i.mk_lead;
  assign marker_tail = word_i.valid && !word_i.mk_lead && (word_i.payload < PAY_W'(SYMS_PER_WORD));
  assign watched_bit = chunk.data[land_index_q];

  // PIPELINE LEMMAS
  // Each stage holds the fill, payload and block its word had at the take
  // decision, and no stage has stray bits above or below its data.
  typedef struct packed {
    logic backlog_range;
    logic before_range;
    logic payload_range;
    logic fill_a;
    logic fill_b;
    logic hold_fill;
    logic offset_a;
    logic offset_b;
    logic payload_a;
    logic payload_b;
    logic word_a;
    logic word_b;
    logic took_a;
    logic took_b;
    logic chain_a;
    logic chain_b;
    logic block_a_empty;
    logic insert_empty;
    logic insert_low;
    logic insert_high;
    logic hold_clean;
  } pipeline_lemma_t;

  pipeline_lemma_t lemma;
  logic [FILL_W-1:0] need_a;
  logic [FILL_W-1:0] need_b;

  assign need_a = FILL_W'(pay_a_q) * FILL_W'(ROW_BITS);
  assign need_b = FILL_W'(pay_b_q) * FILL_W'(ROW_BITS);

  always_comb begin
    lemma.backlog_range = backlog_q < FILL_W'(BLK_W);
    lemma.before_range  = (before_a_q < FILL_W'(BLK_W)) && (before_b_q < FILL_W'(BLK_W));
    lemma.payload_range = (pay_a_q <= 3'd6) && (pay_b_q <= 3'd6) && (pay_c_q <= 3'd6);
    lemma.fill_a        = u_gbx.ctl_a_q.fill == backlog_q;
    lemma.fill_b        = u_gbx.ctl_b_q.fill == before_a_q;
    lemma.hold_fill     = u_gbx.hold_fill_q == before_b_q;
    lemma.offset_a      = u_gbx.ctl_a_q.offset == 8'(before_a_q);
    lemma.offset_b      = u_gbx.ctl_b_q.offset == 8'(before_b_q);
    lemma.payload_a     = u_gbx.ctl_a_q.payload == pay_a_q;
    lemma.payload_b     = u_gbx.ctl_b_q.payload == pay_b_q;
    lemma.word_a        = u_gbx.ctl_a_q.word == word_a_q;
    lemma.word_b        = u_gbx.ctl_b_q.word == word_b_q;
    lemma.took_a        = took_a_q == (before_a_q < need_a);
    lemma.took_b        = took_b_q == (before_b_q < need_b);
    lemma.chain_a       = backlog_q == before_a_q + (took_a_q ? FILL_W'(BLK_W) : '0) - need_a;
    lemma.chain_b       = before_a_q == before_b_q + (took_b_q ? FILL_W'(BLK_W) : '0) - need_b;
    lemma.block_a_empty = took_a_q || (u_gbx.blk_a_q == '0);
    lemma.insert_empty  = took_b_q || (u_gbx.insert_b_q == '0);
    lemma.insert_low    = ((u_gbx.insert_b_q >> before_b_q) << before_b_q) == u_gbx.insert_b_q;
    lemma.insert_high   = (u_gbx.insert_b_q >> (32'(before_b_q) + BLK_W)) == '0;
    lemma.hold_clean    = (u_gbx.hold_q >> u_gbx.hold_fill_q) == '0;
  end

  // PROPERTIES
  // The three parts run as separate proofs to keep each one short. The
  // watched bit part assumes the pipeline lemmas, which the pipeline part
  // proves on its own.
  if (PART == 0) begin : g_stream
    always @(posedge clk_i) begin
      if (rst_ni) begin
        // take rule and empty at every marker
        f_take : assert ((take || take_oh) == (step && take_rule));
        f_take_oh : assert (take_oh == (step && take_rule && word_i.sof));
        f_empty_at_lead : assert (!(step && short_lead) || (u_gbx.fill == '0));
        f_empty_after_tail : assert (!(step && marker_tail) || (u_gbx.ctl_a_d.fill == '0));
        f_oh_at_frame_start :
        assert (!(step && word_i.valid && word_i.sof) || (take_oh && (u_gbx.fill == '0)));

        // stream lemmas
        f_pos_range : assert (pos_q < period);
        f_pos_idle : assert (live_q || (pos_q == '0));
        f_frame_fill : assert (backlog_q == frame_fill);
        f_fill_a : assert (lemma.fill_a);
      end
    end
  end else if (PART == 1) begin : g_pipeline
    always @(posedge clk_i) begin
      if (rst_ni) begin
        f_chunk_word : assert (chunk.word == word_c_q);
        f_chunk_clean : assert ((chunk.data >> (32'(pay_c_q) * ROW_BITS)) == '0);

        f_backlog_range : assert (lemma.backlog_range);
        f_before_range : assert (lemma.before_range);
        f_payload_range : assert (lemma.payload_range);
        f_fill_a : assert (lemma.fill_a);
        f_fill_b : assert (lemma.fill_b);
        f_hold_fill : assert (lemma.hold_fill);
        f_offset_a : assert (lemma.offset_a);
        f_offset_b : assert (lemma.offset_b);
        f_payload_a : assert (lemma.payload_a);
        f_payload_b : assert (lemma.payload_b);
        f_word_a : assert (lemma.word_a);
        f_word_b : assert (lemma.word_b);
        f_took_a : assert (lemma.took_a);
        f_took_b : assert (lemma.took_b);
        f_chain_a : assert (lemma.chain_a);
        f_chain_b : assert (lemma.chain_b);
        f_block_a_empty : assert (lemma.block_a_empty);
        f_insert_empty : assert (lemma.insert_empty);
        f_insert_low : assert (lemma.insert_low);
        f_insert_high : assert (lemma.insert_high);
        f_hold_clean : assert (lemma.hold_clean);
      end
    end
  end else begin : g_watch
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (&lemma);

        // every bit of every block, in order
        f_watched_bit : assert (!land_q || (watched_bit == value_q));

        // watched bit on its way
        f_watch_one : assert (!(track_q && land_q));
        f_watch_chosen : assert (!(track_q || land_q) || watched_q);
        f_watch_age : assert (!track_q || (age_q != '0));
        f_watch_block :
        assert (!(track_q && (age_q == 2'd1)) || (took_a_q
            && (u_gbx.blk_a_q[watch_bit_i] == value_q)
            && (rel_q == out_b + REL_W'(before_a_q) + REL_W'(watch_bit_i))));
        f_watch_insert :
        assert (!(track_q && (age_q == 2'd2)) || (took_b_q && (u_gbx.insert_b_q[rel_q] == value_q)
            && (rel_q == REL_W'(before_b_q) + REL_W'(watch_bit_i))));
        f_watch_hold :
        assert (!(track_q && (age_q == 2'd3)) || ((rel_q < REL_W'(before_b_q))
            && (u_gbx.hold_q[rel_q] == value_q)));
        f_land_range : assert (!land_q || (land_index_q < REL_W'(pay_c_q) * REL_W'(ROW_BITS)));
      end
    end
  end

  `KPF_ASSERT(a_watched_bit, land_q |-> (watched_bit == value_q))
  `KPF_ASSERT(a_chunk_word, chunk.word == word_c_q)
  `KPF_ASSERT(a_take, (take || take_oh) == (step && take_rule))
  `KPF_ASSERT(a_empty_at_lead, (step && short_lead) |-> (u_gbx.fill == '0))
  `KPF_ASSERT(a_empty_after_tail, (step && marker_tail) |-> (u_gbx.ctl_a_d.fill == '0))

  // REACHABILITY
  // The watched bit task covers a landing under its own assumptions. The
  // deeper covers run on the stream part, without the block data.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_land_late : cover (land_q && (land_index_q == REL_W'(CHUNK_W - 1)));
    end
  end

  if (PART == 0) begin : g_stream_cover
    always @(posedge clk_i) begin
      if (rst_ni) begin
        c_watch_held : cover (track_q && (age_q == 2'd3) && (rel_q > REL_W'(CHUNK_W)));
        c_tail : cover (step && marker_tail);
        c_short_oh : cover (take_oh && (word_i.payload < PAY_W'(SYMS_PER_WORD)));
      end
    end
  end

endmodule
