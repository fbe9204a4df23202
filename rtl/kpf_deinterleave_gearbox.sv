// Gearbox from up to 24 instance symbols per cycle to 257-bit blocks.
module kpf_deinterleave_gearbox
  import kpf_pkg::*;
#(
    parameter  int unsigned IN_SYMS     = LANES_PER_SLICE * SYMS_PER_WORD,
    localparam int unsigned IN_W        = IN_SYMS * SYM_W,
    localparam int unsigned SYM_COUNT_W = $clog2(IN_SYMS + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic                           flush_i,     // clears the gearbox, level
    input  logic                           teardown_i,  // passed on in stream order
    input  logic         [       IN_W-1:0] data_i,
    input  logic         [SYM_COUNT_W-1:0] count_i,
    input  logic         [    IN_SYMS-1:0] err_i,
    input  logic                           marker_i,    // frame ends after this chunk
    input  kpf_row_pad_t                   row_pad_i,
    output kpf_blk_t                       blk_o,
    output logic                           teardown_o
);

  `include "kpf_assert.svh"

  localparam int unsigned HOLD_W = BLK_W - 1;  // partial block kept between cycles
  localparam int unsigned BUF_W = HOLD_W + IN_W;  // partial block and one chunk, 496 bits
  localparam int unsigned FILL_W = $clog2(BUF_W + 1);
  localparam int unsigned FINE_W = 4;
  localparam int unsigned ROW_BITS = LANES_PER_SLICE * SYM_W;

  // FILL CONTROL
  // The fill loop only does arithmetic on counts. The data follows one and
  // two stages later, so the shifter is split without touching the loop.
  logic [ FILL_W-1:0] fill_q;
  logic [ FILL_W-1:0] fill_d;
  logic               sof_q;
  logic               sof_d;
  logic               err_q;
  logic               err_d;

  logic [ FILL_W-1:0] chunk_bits;
  logic [ FILL_W-1:0] total;
  logic               block_done;
  logic [ FILL_W-1:0] after;
  logic [IN_SYMS-1:0] cur_mask;
  logic [IN_SYMS-1:0] next_mask;
  logic               err_hit_cur;
  logic               err_hit_next;
  logic               marker_fault;
  logic               clear;

  assign chunk_bits = FILL_W'({count_i, 3'b000}) + FILL_W'({count_i, 1'b0});
  assign total = fill_q + chunk_bits;
  assign block_done = total >= FILL_W'(BLK_W);
  assign after = block_done ? total - FILL_W'(BLK_W) : total;

  // Symbol n of the chunk lands at bits fill + 10n up to fill + 10n + 9.
  for (genvar sym = 0; sym < IN_SYMS; sym++) begin : g_sym_mask
    assign cur_mask[sym]  = fill_q < FILL_W'(BLK_W - SYM_W * sym);
    assign next_mask[sym] = fill_q > FILL_W'(BLK_W - SYM_W * sym - SYM_W);
  end

  // LAST BIT
  // The block ends at chunk bit BLK_W - 1 - fill. Its row in the chunk is also
  // its row in the lane word, because only the chunk after a marker starts at
  // a later row, and it never ends a block: the gearbox is empty at the marker
  // and the chunk is shorter than a block.
  logic [   FILL_W-1:0] last_bit;
  logic [SYM_POS_W-1:0] last_row;
  logic [   FILL_W-1:0] row_bit;
  logic [  FINE_W-1:0] sym_bit;

  always_comb begin
    last_bit = FILL_W'(BLK_W - 1) - fill_q;
    last_row = '0;
    row_bit  = last_bit;
    for (int row = 1; row < SYMS_PER_WORD; row++) begin
      if (last_bit >= FILL_W'(ROW_BITS * row)) begin
        last_row = SYM_POS_W'(row);
        row_bit  = last_bit - FILL_W'(ROW_BITS * row);
      end
    end
    sym_bit = FINE_W'(row_bit);
    for (int lane = 1; lane < LANES_PER_SLICE; lane++) begin
      if (row_bit >= FILL_W'(SYM_W * lane)) begin
        sym_bit = FINE_W'(row_bit - FILL_W'(SYM_W * lane));
      end
    end
  end

  assign err_hit_cur = |(err_i & cur_mask);
  assign err_hit_next = |(err_i & next_mask);

  // A frame is a whole number of blocks, so its last chunk must complete
  // the last block and leave the gearbox empty.
  assign marker_fault = marker_i && (after != '0);
  assign clear = !enable_i || flush_i || marker_fault;

  always_comb begin
    fill_d = after;
    sof_d  = sof_q && !block_done;
    err_d  = block_done ? err_hit_next : (err_q || err_hit_cur);

    // A fault drops the gearbox and starts the new frame right away.
    if (clear) begin
      fill_d = '0;
      sof_d  = 1'b0;
      err_d  = 1'b0;
    end
    if (enable_i && !flush_i && marker_i) begin
      sof_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      sof_q  <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      fill_q <= fill_d;
      sof_q  <= sof_d;
      err_q  <= err_d;
    end
  end

  // STAGE 1 REGISTERS
  typedef struct packed {
    logic                 out;
    logic                 sof;
    logic                 err;
    logic                 clear;
    logic                 teardown;
    logic [SYM_POS_W-1:0] row;
    logic [FINE_W-1:0]    bit_in_sym;
    logic [ROW_PAD_W-1:0] pad;
    logic [FILL_W-1:0]    base;
    logic [FILL_W-1:0]    after;
  } gbx_ctl_t;

  gbx_ctl_t            ctl1_d;
  gbx_ctl_t            ctl1_q;
  logic     [IN_W-1:0] data1_q;

  always_comb begin
    ctl1_d.out = block_done && !clear;
    ctl1_d.sof = sof_q;
    ctl1_d.err = err_q || err_hit_cur;
    ctl1_d.clear = clear;
    ctl1_d.teardown = enable_i && teardown_i;
    ctl1_d.row = last_row;
    ctl1_d.bit_in_sym = sym_bit;
    ctl1_d.pad = '0;
    ctl1_d.base = fill_q;
    ctl1_d.after = fill_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl1_q  <= '0;
      data1_q <= '0;
    end else begin
      ctl1_q  <= ctl1_d;
      data1_q <= clear ? '0 : data_i;
    end
  end

  // COARSE SHIFT
  gbx_ctl_t             ctl2_d;
  gbx_ctl_t             ctl2_q;
  logic     [BUF_W-1:0] coarse_d;
  logic     [BUF_W-1:0] coarse_q;

  // PAD
  always_comb begin
    ctl2_d = ctl1_q;
    for (int row = 0; row < SYMS_PER_WORD; row++) begin
      if (ctl1_q.row == SYM_POS_W'(row)) begin
        ctl2_d.pad = row_pad_i.pad[row];
      end
    end
    if ((ctl1_q.row == row_pad_i.split_row) && (ctl1_q.bit_in_sym >= row_pad_i.split_bit)) begin
      ctl2_d.pad = ctl2_d.pad + ROW_PAD_W'(1);
    end
  end

  assign coarse_d = BUF_W'(data1_q) << {ctl1_q.base[FILL_W-1:FINE_W], FINE_W'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl2_q   <= '0;
      coarse_q <= '0;
    end else if (!enable_i) begin
      ctl2_q   <= '0;
      coarse_q <= '0;
    end else begin
      ctl2_q   <= ctl2_d;
      coarse_q <= coarse_d;
    end
  end

  // FINE SHIFT AND BUFFER
  logic     [HOLD_W-1:0] hold_q;
  logic     [HOLD_W-1:0] hold_d;
  logic     [ BUF_W-1:0] merged;
  logic     [FILL_W-1:0] hold_fill_q;
  kpf_blk_t              blk_d;

  always_comb begin
    merged = BUF_W'(hold_q) | (coarse_q << ctl2_q.base[FINE_W-1:0]);

    if (ctl2_q.clear) begin
      hold_d = '0;
    end else if (ctl2_q.out) begin
      hold_d = HOLD_W'(merged >> BLK_W);
    end else begin
      hold_d = merged[HOLD_W-1:0];
    end

    blk_d.valid = ctl2_q.out;
    blk_d.sof   = ctl2_q.out && ctl2_q.sof;
    blk_d.err   = ctl2_q.out && ctl2_q.err;
    blk_d.data  = ctl2_q.out ? merged[BLK_W-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      hold_fill_q <= '0;
    end else if (!enable_i) begin
      hold_q      <= '0;
      hold_fill_q <= '0;
    end else begin
      hold_q      <= hold_d;
      hold_fill_q <= ctl2_q.after;
    end
  end

  // PAD LINE
  // A block waits its pad in a short line, so every block leaves the same
  // number of cycles after the lane word with its last bit. Two blocks whose
  // last bits came in one lane word, on different lanes, would then leave
  // together, so a block whose slot is not above the last held block takes
  // the slot above it. That also keeps the order for any pads.
  localparam int unsigned LINE_SLOTS = ROW_PAD_MAX + 1;

  kpf_blk_t [LINE_SLOTS-1:0] line_q;
  kpf_blk_t [LINE_SLOTS-1:0] shifted;
  kpf_blk_t [LINE_SLOTS-1:0] line_d;
  logic     [LINE_SLOTS-1:0] teardown_line_q;
  logic     [ ROW_PAD_W-1:0] slot;

  always_comb begin
    for (int i = 0; i < LINE_SLOTS - 1; i++) begin
      shifted[i] = line_q[i+1];
    end
    shifted[LINE_SLOTS-1] = '0;

    slot = ctl2_q.pad;
    for (int i = 0; i < LINE_SLOTS - 1; i++) begin
      if (shifted[i].valid && (slot <= ROW_PAD_W'(i))) begin
        slot = ROW_PAD_W'(i + 1);
      end
    end

    line_d = shifted;
    if (blk_d.valid) begin
      line_d[slot] = blk_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q          <= '0;
      teardown_line_q <= '0;
    end else if (!enable_i) begin
      line_q          <= '0;
      teardown_line_q <= '0;
    end else begin
      line_q          <= line_d;
      teardown_line_q <= {ctl2_q.teardown, teardown_line_q[LINE_SLOTS-1:1]};
    end
  end

  assign blk_o = line_q[0];
  assign teardown_o = teardown_line_q[0];

  // CHECKS
  logic unused_ctl;

  assign unused_ctl = ^{ctl2_q.base[FILL_W-1:FINE_W], ctl2_q.row, ctl2_q.bit_in_sym};

  `KPF_ASSERT(a_count_range, count_i <= SYM_COUNT_W'(IN_SYMS))
  `KPF_ASSERT(a_fill_below_block, fill_q < FILL_W'(BLK_W))
  `KPF_ASSERT(a_no_block_from_empty, (fill_q == '0) |-> !block_done)
  `KPF_ASSERT(a_err_in_chunk, (err_i >> count_i) == '0)
  `KPF_ASSERT(a_empty_at_marker, !(enable_i && !flush_i && marker_fault))
  `KPF_ASSERT(a_hold_clean_above_fill, (hold_q >> hold_fill_q) == '0)
  `KPF_ASSERT(a_merged_fits, ctl2_q.out || (merged >> HOLD_W) == '0)
  `KPF_ASSERT(a_no_block_with_teardown, !(blk_o.valid && teardown_o))
  `KPF_ASSERT(a_teardown_pulse, teardown_o |=> !teardown_o)
  // The pad line moves the teardown two cycles later, so the chunk after it
  // must be empty to keep the next block behind it.
  `KPF_ASSERT(a_empty_after_teardown, teardown_i |=> (count_i == '0))
  `KPF_ASSERT(a_pad_in_line, ctl2_d.out |-> (ctl2_d.pad <= ROW_PAD_W'(ROW_PAD_MAX)))
  `KPF_ASSERT(a_line_slot_free, blk_d.valid |-> !shifted[slot].valid)
  `KPF_COVER(c_marker_completes_block, marker_i && block_done && (after == '0))
  `KPF_COVER(c_marker_on_empty, marker_i && (fill_q == '0) && (count_i == '0))

`ifndef SYNTHESIS
`ifndef FORMAL
  // ORDER MODEL
  // The blocks in the line, in the order they were made. Each block that
  // leaves must be the oldest, so none is lost, repeated or passed.
  localparam int unsigned MODEL_SIZE = LINE_SLOTS + 1;

  kpf_blk_t    model_q   [MODEL_SIZE];
  int unsigned model_made_q;
  int unsigned model_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_made_q <= 0;
      model_sent_q <= 0;
    end else if (!enable_i) begin
      model_made_q <= 0;
      model_sent_q <= 0;
    end else begin
      if (blk_d.valid) begin
        model_q[model_made_q%MODEL_SIZE] <= blk_d;
        model_made_q <= model_made_q + 1;
      end
      if (blk_o.valid) begin
        model_sent_q <= model_sent_q + 1;
      end
    end
  end

  `KPF_ASSERT(a_line_order, blk_o.valid |-> (blk_o == model_q[model_sent_q%MODEL_SIZE]))
  `KPF_ASSERT(a_line_held, (model_made_q - model_sent_q) <= LINE_SLOTS)
  `KPF_ASSERT(a_line_sent_after_made, model_sent_q <= model_made_q)
`endif
`endif

endmodule
