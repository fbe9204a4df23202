// Slot FIFO of one RAM and a three-entry flop skid that holds the head.
module kpf_inst_align_fifo #(
    parameter  int unsigned DEPTH   = 512,
    parameter  int unsigned WIDTH   = 259,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 3)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,  // wins over push and pop
    input  logic               push_i,
    input  logic [  WIDTH-1:0] wdata_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] rdata_o,  // head, valid while valid_o is set
    output logic               valid_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "kpf_assert.svh"

  // The FIFO holds DEPTH + 2 entries. A lag of DEPTH blocks can need them all
  // in RUN, because at m = 4 the block cadence repeats only every third frame
  // and a later span of DEPTH + 1 blocks can be a cycle shorter than the one
  // from the target OH block. With the skid kept full whenever the RAM holds
  // data, the RAM never fills, so its read and write addresses never meet in
  // one cycle.
  localparam int unsigned CAPACITY = DEPTH + 2;
  localparam int unsigned SKID = 3;

  // POINTERS AND COUNTS
  logic [ADDR_W-1:0] wptr_q, rptr_q;
  logic [COUNT_W-1:0] ram_count_q, ram_count_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic [1:0] skid_count_q, skid_count_d;
  logic inflight_q;
  logic [1:0] skid_left;
  logic [1:0] skid_landed;
  logic ram_we;
  logic ram_re;
  logic bypass;
  logic [WIDTH-1:0] ram_rdata;
  logic [SKID-1:0][WIDTH-1:0] skid_q, skid_d;
  logic [ADDR_W-1:0] wptr_d, rptr_d;

  // Entries left in the skid after the pop, then with the RAM word in flight.
  assign skid_left = skid_count_q - {1'b0, pop_i};
  assign skid_landed = skid_left + {1'b0, inflight_q};

  // A push skips the RAM when the RAM is empty and the skid has room behind
  // the word in flight. The skid then stays full whenever the RAM holds data,
  // so the head never waits for a RAM read.
  assign bypass = push_i && (ram_count_q == '0) && (skid_landed < 2'(SKID));
  assign ram_we = push_i && !bypass && !flush_i;
  assign ram_re = (ram_count_q != '0) && (skid_landed < 2'(SKID)) && !flush_i;

  // SKID
  always_comb begin
    skid_d = skid_q;
    if (pop_i) begin
      for (int i = 0; i < SKID - 1; i++) begin
        skid_d[i] = skid_q[i+1];
      end
    end
    if (inflight_q) begin
      skid_d[skid_left] = ram_rdata;
    end
    if (bypass) begin
      skid_d[skid_landed] = wdata_i;
    end
    skid_count_d = skid_landed + {1'b0, bypass};
  end

  // NEXT COUNTS
  // The pointers and counts are stepped ahead of the enables, which arrive late in the cycle
  // and only select the step.
  always_comb begin
    wptr_d = ram_we ? wptr_q + ADDR_W'(1) : wptr_q;
    rptr_d = ram_re ? rptr_q + ADDR_W'(1) : rptr_q;
    case ({
      ram_we, ram_re
    })
      2'b10:   ram_count_d = ram_count_q + COUNT_W'(1);
      2'b01:   ram_count_d = ram_count_q - COUNT_W'(1);
      default: ram_count_d = ram_count_q;
    endcase
    case ({
      push_i, pop_i
    })
      2'b10:   count_d = count_q + COUNT_W'(1);
      2'b01:   count_d = count_q - COUNT_W'(1);
      default: count_d = count_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q       <= '0;
      rptr_q       <= '0;
      ram_count_q  <= '0;
      count_q      <= '0;
      skid_count_q <= '0;
      inflight_q   <= 1'b0;
    end else if (flush_i) begin
      wptr_q       <= '0;
      rptr_q       <= '0;
      ram_count_q  <= '0;
      count_q      <= '0;
      skid_count_q <= '0;
      inflight_q   <= 1'b0;
    end else begin
      wptr_q       <= wptr_d;
      rptr_q       <= rptr_d;
      ram_count_q  <= ram_count_d;
      count_q      <= count_d;
      skid_count_q <= skid_count_d;
      inflight_q   <= ram_re;
    end
  end

  // Skid data carries no control and needs no reset.
  always_ff @(posedge clk_i) begin
    skid_q <= skid_d;
  end

  // RAM
  kpf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(wptr_q),
      .wdata_i(wdata_i),
      .re_i   (ram_re),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  assign rdata_o = skid_q[0];
  assign valid_o = (skid_count_q != '0);
  assign full_o  = (count_q == COUNT_W'(CAPACITY));
  assign count_o = count_q;

  // CHECKS
  `KPF_ASSERT(a_no_overflow, !(push_i && !pop_i && full_o && !flush_i))
  `KPF_ASSERT(a_no_underflow, !(pop_i && !valid_o && !flush_i))
  `KPF_ASSERT(a_count_sum, count_q == ram_count_q + COUNT_W'(skid_count_q) + COUNT_W'(inflight_q))
  `KPF_ASSERT(a_count_max, count_q <= COUNT_W'(CAPACITY))
  `KPF_ASSERT(a_skid_room, COUNT_W'(skid_count_q) + COUNT_W'(inflight_q) <= COUNT_W'(SKID))
  `KPF_ASSERT(a_ram_never_full, ram_count_q < COUNT_W'(DEPTH))
  `KPF_ASSERT(a_head_first, (ram_count_q != '0) || inflight_q |-> skid_count_q != '0)

`ifndef SYNTHESIS
`ifndef FORMAL
  // ORDER MODEL
  // A shadow copy of every entry in write order. Each pop must return the
  // oldest entry, so no block is lost, repeated or reordered.
  localparam int unsigned MODEL_SIZE = CAPACITY + 1;

  logic [WIDTH-1:0] model_mem[MODEL_SIZE];
  int unsigned model_wr;
  int unsigned model_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_wr <= 0;
      model_rd <= 0;
    end else if (flush_i) begin
      model_wr <= 0;
      model_rd <= 0;
    end else begin
      if (push_i) begin
        model_mem[model_wr] <= wdata_i;
        model_wr <= (model_wr == MODEL_SIZE - 1) ? 0 : model_wr + 1;
      end
      if (pop_i) begin
        model_rd <= (model_rd == MODEL_SIZE - 1) ? 0 : model_rd + 1;
      end
    end
  end

  `KPF_ASSERT(a_pop_in_order, pop_i && !flush_i |-> rdata_o == model_mem[model_rd])

  // Entries held, counted from the shadow copy
  int unsigned model_count;

  assign model_count = (model_wr >= model_rd) ? model_wr - model_rd : model_wr + MODEL_SIZE - model_rd;

  `KPF_ASSERT(a_count_model, 32'(count_q) == model_count)
`endif
`endif

`ifdef FORMAL
  // PROOF HARNESS
  // Each pushed word carries its push number, so a pop must return the pop
  // number. The FIFO never looks at the data, so this covers any data.
  logic [WIDTH-1:0] formal_wr_q;
  logic [WIDTH-1:0] formal_rd_q;
  logic formal_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_wr_q   <= '0;
      formal_rd_q   <= '0;
      formal_past_q <= 1'b0;
    end else begin
      formal_past_q <= 1'b1;
      if (flush_i) begin
        formal_rd_q <= formal_wr_q;
      end else begin
        formal_wr_q <= formal_wr_q + WIDTH'(push_i);
        formal_rd_q <= formal_rd_q + WIDTH'(pop_i);
      end
    end
  end

  // The proof starts in reset. This flop is the only one that relies on its
  // initial value, and it exists only in the proof.
  logic formal_init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    formal_init_q <= 1'b1;
  end

  always_comb begin
    if (!formal_init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!push_i || (wdata_i == formal_wr_q));
      assume (!(push_i && !pop_i && full_o));
      assume (!pop_i || valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && formal_past_q) begin
      assert (!pop_i || flush_i || (rdata_o == formal_rd_q));
      assert (count_q == COUNT_W'(formal_wr_q - formal_rd_q));
      assert (count_q <= COUNT_W'(CAPACITY));
      assert (ram_count_q < COUNT_W'(DEPTH));
      assert (!(ram_we && ram_re && (wptr_q == rptr_q)));
      assert (COUNT_W'(skid_count_q) + COUNT_W'(inflight_q) <= COUNT_W'(SKID));
    end
  end
`endif

endmodule
