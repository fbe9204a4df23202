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

  logic [CNT_W-1:0] count_q;
  logic [  CNT_W:0] sum;
  logic [CNT_W-1:0] count_d;

  // An event at the clearing edge starts the next value.
  assign sum = {1'b0, count_q} + (CNT_W + 1)'(inc_i);

  always_comb begin
    if (clear_i) begin
      count_d = CNT_W'(inc_i);
    end else if (sum[CNT_W]) begin
      count_d = '1;
    end else begin
      count_d = sum[CNT_W-1:0];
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
