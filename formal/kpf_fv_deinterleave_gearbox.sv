// Proof harness for the deinterleave gearbox and its pad line.
module kpf_fv_deinterleave_gearbox
  import kpf_pkg::*;
#(
    parameter  int unsigned IN_SYMS     = LANES_PER_SLICE * SYMS_PER_WORD,
    localparam int unsigned IN_W        = IN_SYMS * SYM_W,
    localparam int unsigned SYM_COUNT_W = $clog2(IN_SYMS + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           enable_i,
    input logic                           flush_i,
    input logic                           teardown_i,
    input logic         [       IN_W-1:0] data_i,
    input logic         [SYM_COUNT_W-1:0] count_i,
    input logic         [    IN_SYMS-1:0] err_i,
    input logic                           marker_i,
    input kpf_row_pad_t                   row_pad_i
);

  localparam int unsigned HOLD_W = BLK_W - 1;
  localparam int unsigned LINE_SLOTS = ROW_PAD_MAX + 1;
  localparam int unsigned ROW_BITS = LANES_PER_SLICE * SYM_W;
  localparam int unsigned COUNT_W = 4;  // block numbers, modulo 16
  localparam int unsigned TIME_W = 3;  // cycle numbers, modulo 8
  localparam int unsigned ENTRY_W = $clog2(LINE_SLOTS + 1);
  localparam int unsigned ENTRIES = 1 << ENTRY_W;

  kpf_blk_t blk;
  logic     teardown;

  kpf_deinterleave_gearbox #(
      .IN_SYMS(IN_SYMS)
  ) u_gbx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (enable_i),
      .flush_i   (flush_i),
      .teardown_i(teardown_i),
      .data_i    (data_i),
      .count_i   (count_i),
      .err_i     (err_i),
      .marker_i  (marker_i),
      .row_pad_i (row_pad_i),
      .blk_o     (blk),
      .teardown_o(teardown)
  );

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // INPUT RULES
  // The deinterleave raises teardown_i once per teardown, in the first cycle
  // of flush_i, and its next chunk is empty because the slot is then out of
  // frame. The pad line needs that empty chunk: without it a block of the
  // next frame with a short pad leaves with the teardown or ahead of it.
  logic teardown_in_q;
  logic pads_legal;

  always_comb begin
    pads_legal = 1'b1;
    for (int row = 0; row < SYMS_PER_WORD; row++) begin
      if (row_pad_i.pad[row] > ROW_PAD_W'(ROW_PAD_MAX)) begin
        pads_legal = 1'b0;
      end
      if ((row_pad_i.split_row == SYM_POS_W'(row)) && (row_pad_i.split_bit < BIT_PHASE_W'(SYM_W))
          && (row_pad_i.pad[row] == ROW_PAD_W'(ROW_PAD_MAX))) begin
        pads_legal = 1'b0;
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (count_i <= SYM_COUNT_W'(IN_SYMS));
      assume ((err_i >> count_i) == '0);
      assume ((data_i >> (32'(count_i) * SYM_W)) == '0);
      assume (!(enable_i && !flush_i && u_gbx.marker_fault));
      assume (pads_legal);
      assume (!teardown_i || flush_i);
      assume (!(teardown_in_q && teardown_i));
      assume (!teardown_in_q || (count_i == '0));
    end
  end

  // PAD OF EACH BLOCK
  // Taken again from the inputs: the last bit of a block is chunk bit
  // BLK_W - 1 - fill, in the chunk row and symbol bit that hold it. The pad is
  // read from row_pad_i a cycle later, when the gearbox reads it.
  logic        [  SYM_POS_W-1:0] last_row;
  logic        [BIT_PHASE_W-1:0] last_sym_bit;
  logic        [  SYM_POS_W-1:0] row1_q;
  logic        [BIT_PHASE_W-1:0] sym_bit1_q;
  logic        [  ROW_PAD_W-1:0] pad_in;
  logic        [  ROW_PAD_W-1:0] pad2_q;
  int unsigned                   last_bit;

  always_comb begin
    last_bit = BLK_W - 1 - int'(u_gbx.fill_q);
    last_row = '0;
    last_sym_bit = '0;
    for (int row = 0; row < SYMS_PER_WORD; row++) begin
      for (int lane = 0; lane < LANES_PER_SLICE; lane++) begin
        for (int bit_index = 0; bit_index < SYM_W; bit_index++) begin
          if (last_bit == row * ROW_BITS + lane * SYM_W + bit_index) begin
            last_row = SYM_POS_W'(row);
            last_sym_bit = BIT_PHASE_W'(bit_index);
          end
        end
      end
    end
    pad_in = row_pad_i.pad[row1_q];
    if ((row1_q == row_pad_i.split_row) && (sym_bit1_q >= row_pad_i.split_bit)) begin
      pad_in = pad_in + ROW_PAD_W'(1);
    end
  end

  // BLOCK LEDGER
  // Every block made (blk_d) gets the next make number and an entry with its
  // contents, pad, make cycle and whether no earlier block would sit at or
  // above its pad slot in the next cycle. A block made in cycle T leaves in
  // cycle T + 1 + delay, as every block left in T + 1 before the pad line.
  // A disable empties the line, so the ledger drops every block not sent.
  typedef struct packed {
    kpf_blk_t             blk;
    logic [ROW_PAD_W-1:0] pad;
    logic [TIME_W-1:0]    made;
    logic                 exact;
  } entry_t;

  kpf_blk_t                               made_blk;
  logic                                   made_exact;
  logic     [    TIME_W-1:0]              now_q;
  logic     [   COUNT_W-1:0]              made_q;
  logic     [   COUNT_W-1:0]              sent_q;
  logic     [   COUNT_W-1:0]              made_next;
  logic     [   COUNT_W-1:0]              held;
  entry_t   [   ENTRIES-1:0]              entry_q;
  logic     [LINE_SLOTS-1:0][COUNT_W-1:0] snap_q;  // made count as each teardown entered the line
  logic                                   teardown_out_q;
  logic                                   blk_out_q;

  assign made_blk = u_gbx.blk_d;
  assign made_next = made_q + COUNT_W'(made_blk.valid);
  assign held = made_q - sent_q;

  always_comb begin
    made_exact = 1'b1;
    for (int i = 0; i < LINE_SLOTS; i++) begin
      if (u_gbx.shifted[i].valid && (ROW_PAD_W'(i) >= pad2_q)) begin
        made_exact = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_in_q  <= 1'b0;
      teardown_out_q <= 1'b0;
      blk_out_q      <= 1'b0;
      row1_q         <= '0;
      sym_bit1_q     <= '0;
      pad2_q         <= '0;
      now_q          <= '0;
      made_q         <= '0;
      sent_q         <= '0;
      entry_q        <= '0;
      snap_q         <= '0;
    end else begin
      teardown_in_q  <= enable_i && teardown_i;
      teardown_out_q <= teardown;
      blk_out_q      <= blk.valid;
      row1_q         <= last_row;
      sym_bit1_q     <= last_sym_bit;
      pad2_q         <= enable_i ? pad_in : '0;
      now_q          <= now_q + 1'b1;
      if (!enable_i) begin
        sent_q <= made_q;
        snap_q <= '0;
      end else begin
        made_q <= made_next;
        sent_q <= sent_q + COUNT_W'(blk.valid);
        snap_q <= {made_next, snap_q[LINE_SLOTS-1:1]};
        if (made_blk.valid) begin
          entry_q[made_q[ENTRY_W-1:0]] <= '{
              blk: made_blk,
              pad: pad2_q,
              made: now_q,
              exact: made_exact
          };
        end
      end
    end
  end

  // LINE CONTENTS
  // The valid slots of the line, bottom up, hold the blocks from sent_q on.
  // A slot's delay is the one its block gets if it stays in the line.
  entry_t [LINE_SLOTS-1:0]             slot_entry;
  logic   [LINE_SLOTS-1:0][TIME_W-1:0] slot_delay;
  logic   [LINE_SLOTS-1:0]             line_ok;
  logic   [   COUNT_W-1:0]             line_count;

  always_comb begin
    line_count = '0;
    line_ok = '1;
    for (int i = 0; i < LINE_SLOTS; i++) begin
      slot_entry[i] = entry_q[ENTRY_W'(sent_q+line_count)];
      slot_delay[i] = now_q + TIME_W'(i) - slot_entry[i].made - 1'b1;
      if (u_gbx.line_q[i].valid) begin
        if (u_gbx.line_q[i] != slot_entry[i].blk) line_ok[i] = 1'b0;
        if (slot_delay[i] < TIME_W'(slot_entry[i].pad)) line_ok[i] = 1'b0;
        if (slot_delay[i] > TIME_W'(ROW_PAD_MAX)) line_ok[i] = 1'b0;
        if (slot_entry[i].exact && (slot_delay[i] != TIME_W'(slot_entry[i].pad))) line_ok[i] = 1'b0;
        line_count = line_count + 1'b1;
      end
    end
  end

  // TEARDOWN ORDER
  // A block made before a teardown entered the line (by make number below
  // its snapshot) must leave ahead of it, and no later block may leave while
  // it is still in the line.
  logic [LINE_SLOTS-1:0] passed;
  logic [LINE_SLOTS-1:0] teardown_ok;

  always_comb begin
    passed = '0;
    teardown_ok = '1;
    for (int i = 0; i < LINE_SLOTS; i++) begin
      if (u_gbx.teardown_line_q[i]) begin
        passed[i] = blk.valid && (held <= made_q - snap_q[i]);

        // a flush and an empty chunk follow, so nothing is made behind it
        if (snap_q[i] != made_q) teardown_ok[i] = 1'b0;
        for (int j = i; j < LINE_SLOTS; j++) begin
          if (u_gbx.line_q[j].valid) teardown_ok[i] = 1'b0;
        end
      end
    end
  end

  // FILL LEMMAS
  // Each stage carries the fill before and after its chunk, which chain from
  // stage to stage, and its data is clean above the chunk.
  localparam int unsigned FILL_W = $clog2(HOLD_W + IN_W + 1);
  localparam int unsigned FINE_W = 4;

  logic [FILL_W-1:0] chunk1_end;
  logic [FILL_W-1:0] chunk2_end;
  logic              stage1_clean;
  logic              stage2_clean;

  assign chunk1_end = u_gbx.ctl1_q.after + (u_gbx.ctl1_q.out ? FILL_W'(BLK_W) : '0);
  assign chunk2_end = u_gbx.ctl2_q.after + (u_gbx.ctl2_q.out ? FILL_W'(BLK_W) : '0);
  assign stage1_clean = u_gbx.ctl1_q.clear ? (u_gbx.data1_q == '0)
      : ((u_gbx.data1_q >> (chunk1_end - u_gbx.ctl1_q.base)) == '0);
  assign stage2_clean = u_gbx.ctl2_q.clear ? (u_gbx.coarse_q == '0)
      : ((u_gbx.coarse_q >> (chunk2_end - u_gbx.ctl2_q.base[FINE_W-1:0])) == '0);

  // Teardowns on their way out, newest first, spaced apart by the input rules
  logic [LINE_SLOTS+2:0] teardown_chain;

  assign teardown_chain = {
    u_gbx.ctl1_q.teardown, u_gbx.ctl2_q.teardown, u_gbx.teardown_line_q, teardown_out_q
  };

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // no loss or duplication
      f_held_bound : assert (held <= COUNT_W'(LINE_SLOTS));
      f_sent_after_made : assert (!blk.valid || (held != '0));
      f_held_in_line : assert (held == line_count);
      f_slot_in_line : assert (!made_blk.valid || (u_gbx.slot < ROW_PAD_W'(LINE_SLOTS)));

      // order and latency, slot 0 being the block that leaves
      f_line_contents : assert (&line_ok);
      f_order : assert (!blk.valid || (blk == entry_q[sent_q[ENTRY_W-1:0]].blk));
      f_pad_selected : assert (!made_blk.valid || (u_gbx.ctl2_q.pad == pad2_q));

      // teardown in stream order
      f_teardown_behind : assert (!teardown || (held <= made_q - snap_q[0]));
      f_teardown_not_passed : assert (passed == '0);

      // the module's own assertions
      f_fill_below_block : assert (int'(u_gbx.fill_q) < BLK_W);
      f_hold_clean_above_fill : assert ((u_gbx.hold_q >> u_gbx.hold_fill_q) == '0);
      f_merged_fits : assert (u_gbx.ctl2_q.out || ((u_gbx.merged >> HOLD_W) == '0));
      f_no_block_with_teardown : assert (!(blk.valid && teardown));
      f_teardown_pulse : assert (!(teardown_out_q && teardown));
      f_no_block_from_empty : assert (!((u_gbx.fill_q == '0) && u_gbx.block_done));
      f_line_slot_free : assert (!made_blk.valid || !u_gbx.shifted[u_gbx.slot].valid);

      // pipeline lemmas
      f_stage1_cleared : assert (!(u_gbx.ctl1_q.clear && u_gbx.ctl1_q.out));
      f_stage2_cleared : assert (!(u_gbx.ctl2_q.clear && u_gbx.ctl2_q.out));
      f_stage1_after : assert (u_gbx.ctl1_q.after == u_gbx.fill_q);
      f_stage1_base : assert (int'(u_gbx.ctl1_q.base) < BLK_W);
      f_stage1_order : assert (u_gbx.ctl1_q.clear || (chunk1_end >= u_gbx.ctl1_q.base));
      f_stage1_clean : assert (stage1_clean);
      f_stage2_chain : assert (u_gbx.ctl1_q.clear || (u_gbx.ctl2_q.after == u_gbx.ctl1_q.base));
      f_stage2_fills :
      assert ((int'(u_gbx.ctl2_q.base) < BLK_W) && (int'(u_gbx.ctl2_q.after) < BLK_W));
      f_stage2_order : assert (u_gbx.ctl2_q.clear || (chunk2_end >= u_gbx.ctl2_q.base));
      f_stage2_clean : assert (stage2_clean);
      f_hold_chain : assert (u_gbx.ctl2_q.clear || (u_gbx.hold_fill_q == u_gbx.ctl2_q.base));
      f_hold_fill : assert (int'(u_gbx.hold_fill_q) < BLK_W);
      f_teardown_seen : assert (teardown_in_q == u_gbx.ctl1_q.teardown);
      f_teardown_spaced : assert ((teardown_chain & (teardown_chain >> 1)) == '0);
      f_teardown_flushed :
      assert (!u_gbx.ctl1_q.teardown || (u_gbx.ctl1_q.clear && (u_gbx.fill_q == '0)));
      f_teardown_gap :
      assert (!u_gbx.ctl2_q.teardown || (!u_gbx.ctl2_q.out && !u_gbx.ctl1_q.out
          && (u_gbx.fill_q == '0)));
      f_teardown_gap_line :
      assert (!u_gbx.teardown_line_q[LINE_SLOTS-1] || (!u_gbx.ctl2_q.out && !u_gbx.ctl1_q.out));
      f_teardown_gap_late : assert (!u_gbx.teardown_line_q[LINE_SLOTS-2] || !u_gbx.ctl2_q.out);
      f_teardown_line : assert (&teardown_ok);
      f_row1_range : assert (row1_q < SYM_POS_W'(SYMS_PER_WORD));
      f_sym_bit1_range : assert (sym_bit1_q < BIT_PHASE_W'(SYM_W));
      f_place_stage1 :
      assert (!u_gbx.ctl1_q.out || ((u_gbx.ctl1_q.row == row1_q) && (u_gbx.ctl1_q.bit_in_sym == sym_bit1_q)));
      f_pad_legal2 : assert (!u_gbx.ctl2_q.out || (pad2_q <= ROW_PAD_W'(ROW_PAD_MAX)));
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_line_full : cover (held == COUNT_W'(LINE_SLOTS));
      c_block_raised : cover (made_blk.valid && (u_gbx.slot > pad2_q));
      c_longest_pad :
      cover (blk.valid && entry_q[sent_q[ENTRY_W-1:0]].exact
          && (entry_q[sent_q[ENTRY_W-1:0]].pad == ROW_PAD_W'(ROW_PAD_MAX)));
      c_teardown_behind_block : cover (teardown && blk_out_q);
    end
  end

endmodule
