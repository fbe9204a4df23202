// Block FIFO of one transmit slot in flops, with a registered ready.
module kpf_tx_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 257,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,  // wins over push and pop
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] head_o,   // valid while level_o is above zero
    output logic [LEVEL_W-1:0] level_o,
    output logic               ready_o   // room after the last edge, low after a flush
);

  `include "kpf_assert.svh"

  // POINTERS AND LEVEL
  logic [ADDR_W-1:0] wr_ptr_q, wr_ptr_d;
  logic [ADDR_W-1:0] rd_ptr_q, rd_ptr_d;
  logic [LEVEL_W-1:0] level_q, level_d;
  logic ready_q, ready_d;

  function automatic logic [ADDR_W-1:0] next_ptr(logic [ADDR_W-1:0] ptr);
    return (ptr == ADDR_W'(DEPTH - 1)) ? '0 : ptr + ADDR_W'(1);
  endfunction

  always_comb begin
    wr_ptr_d = push_i ? next_ptr(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d = pop_i ? next_ptr(rd_ptr_q) : rd_ptr_q;
    case ({
      push_i, pop_i
    })
      2'b10:   level_d = level_q + LEVEL_W'(1);
      2'b01:   level_d = level_q - LEVEL_W'(1);
      default: level_d = level_q;
    endcase

    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      level_d  = '0;
    end
    ready_d = !flush_i && (level_d < LEVEL_W'(DEPTH));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
      ready_q  <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
      ready_q  <= ready_d;
    end
  end

  // STORAGE
  // The entries carry no control and are read only below the level, so they
  // take neither the reset nor the flush.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (push_i && !flush_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign head_o  = mem_q[rd_ptr_q];
  assign level_o = level_q;
  assign ready_o = ready_q;

  // CHECKS
  `KPF_ASSERT(a_no_overflow, !(push_i && !pop_i && !flush_i && (level_q == LEVEL_W'(DEPTH))))
  `KPF_ASSERT(a_no_underflow, !(pop_i && !flush_i && (level_q == '0)))
  `KPF_ASSERT(a_level_max, level_q <= LEVEL_W'(DEPTH))
  `KPF_ASSERT(a_ready_has_room, ready_q |-> (level_q < LEVEL_W'(DEPTH)))

`ifndef SYNTHESIS
`ifndef FORMAL
  // ORDER MODEL
  // A shadow copy of every entry in write order. Each pop must return the
  // oldest entry, so no block is lost, repeated or reordered.
  localparam int unsigned MODEL_SIZE = DEPTH + 1;

  logic        [WIDTH-1:0] model_mem   [MODEL_SIZE];
  int unsigned             model_wr;
  int unsigned             model_rd;
  int unsigned             model_level;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_wr <= 0;
      model_rd <= 0;
    end else if (flush_i) begin
      model_wr <= 0;
      model_rd <= 0;
    end else begin
      if (push_i) begin
        model_mem[model_wr] <= data_i;
        model_wr <= (model_wr == MODEL_SIZE - 1) ? 0 : model_wr + 1;
      end
      if (pop_i) begin
        model_rd <= (model_rd == MODEL_SIZE - 1) ? 0 : model_rd + 1;
      end
    end
  end

  assign model_level = (model_wr >= model_rd) ? model_wr - model_rd :
      model_wr + MODEL_SIZE - model_rd;

  `KPF_ASSERT(a_pop_in_order, (pop_i && !flush_i) |-> (head_o == model_mem[model_rd]))
  `KPF_ASSERT(a_level_model, 32'(level_q) == model_level)
`endif
`endif

endmodule
