// Saturating clear-on-read event counter.
module kpf_csr_counter #(
    parameter int unsigned INC_W = 1,
    parameter int unsigned CNT_W = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [INC_W-1:0] inc_i,
    input  logic             clear_i,
    output logic [CNT_W-1:0] count_o
);

  `include "kpf_assert.svh"

  localparam int unsigned HIGH_W = CNT_W - INC_W;

  logic [ CNT_W-1:0] count_q;
  logic [ CNT_W-1:0] count_d;
  logic [   INC_W:0] low_sum;
  logic [HIGH_W-1:0] high;
  logic [HIGH_W-1:0] high_next;
  logic              high_full;
  logic              overflow;

  // The part above the increment steps by one at most. Its next value and its full flag come
  // straight from the register, so the late increment only passes a short adder and the
  // selects.
  assign high      = count_q[CNT_W-1:INC_W];
  assign high_next = high + HIGH_W'(1);
  assign high_full = &high;
  assign low_sum   = {1'b0, count_q[INC_W-1:0]} + {1'b0, inc_i};
  assign overflow  = low_sum[INC_W] && high_full;

  // An event at the clearing edge starts the next value.
  always_comb begin
    if (clear_i) begin
      count_d = CNT_W'(inc_i);
    end else if (overflow) begin
      count_d = '1;
    end else begin
      count_d = {low_sum[INC_W] ? high_next : high, low_sum[INC_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // CHECKS
  `KPF_ASSERT(a_saturated_holds, (&count_q && !clear_i) |=> &count_q)

endmodule
