// Induction lemmas and reachability checks for the instance FIFO.
module kpf_fv_inst_align_fifo #(
    parameter  int unsigned DEPTH   = 512,
    parameter  int unsigned WIDTH   = 259,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 3),
    localparam int unsigned SKID    = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             pop_i
);

  logic [  WIDTH-1:0] rdata;
  logic               valid;
  logic               full;
  logic [COUNT_W-1:0] count;

  kpf_inst_align_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .valid_o(valid),
      .full_o (full),
      .count_o(count)
  );

  // ORDER LEMMAS
  // Every stored word is the push number of its place in line: the skid
  // holds the oldest, the RAM word in flight the next, and the RAM the rest
  // from the read pointer on.
  logic [WIDTH-1:0] next_number;
  logic             skid_ok;
  logic             ram_ok;

  assign next_number = u_fifo.formal_rd_q + WIDTH'(u_fifo.skid_count_q);

  always_comb begin
    skid_ok = 1'b1;
    for (int i = 0; i < SKID; i++) begin
      if ((int'(u_fifo.skid_count_q) > i) && (u_fifo.skid_q[i] != u_fifo.formal_rd_q + WIDTH'(i))) begin
        skid_ok = 1'b0;
      end
    end
    if (u_fifo.inflight_q && (u_fifo.u_ram.rdata_q != next_number)) begin
      skid_ok = 1'b0;
    end
    ram_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      logic [ADDR_W-1:0] offset;
      offset = ADDR_W'(i) - u_fifo.rptr_q;
      if ((COUNT_W'(offset) < u_fifo.ram_count_q)
          && (u_fifo.u_ram.mem[i] != next_number + WIDTH'(u_fifo.inflight_q) + WIDTH'(offset))) begin
        ram_ok = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_start_empty :
      assert (u_fifo.formal_past_q || ((u_fifo.count_q == '0)
          && (u_fifo.ram_count_q == '0) && (u_fifo.skid_count_q == '0) && !u_fifo.inflight_q
          && (u_fifo.wptr_q == '0) && (u_fifo.rptr_q == '0)
          && (u_fifo.formal_wr_q == '0) && (u_fifo.formal_rd_q == '0)));
    end
    if (rst_ni && u_fifo.formal_past_q) begin
      f_count_sum :
      assert (u_fifo.count_q == u_fifo.ram_count_q
          + COUNT_W'(u_fifo.skid_count_q) + COUNT_W'(u_fifo.inflight_q));
      f_numbers : assert (u_fifo.formal_wr_q - u_fifo.formal_rd_q == WIDTH'(u_fifo.count_q));
      f_pointers : assert (u_fifo.wptr_q == ADDR_W'(u_fifo.rptr_q + u_fifo.ram_count_q));
      f_skid_ahead :
      assert ((u_fifo.ram_count_q == '0)
          || (COUNT_W'(u_fifo.skid_count_q) + COUNT_W'(u_fifo.inflight_q) == COUNT_W'(SKID)));
      f_skid_order : assert (skid_ok);
      f_ram_order : assert (ram_ok);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_full_pop : cover (full && push_i && pop_i);
      c_ram_head : cover (u_fifo.inflight_q && pop_i && (u_fifo.ram_count_q != '0));
      c_flush_full : cover (flush_i && full);
    end
  end

endmodule
