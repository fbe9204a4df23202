// Interrupt status, enable and request of a register file.
module kpf_csr_irq #(
    parameter int unsigned IRQ_W = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [IRQ_W-1:0] event_i,         // sets status bits
    input  logic [IRQ_W-1:0] clear_i,         // W1C bits of a status write
    input  logic [IRQ_W-1:0] enable_write_i,  // enable bits written at this edge
    input  logic [IRQ_W-1:0] enable_data_i,
    output logic [IRQ_W-1:0] status_o,
    output logic [IRQ_W-1:0] enable_o,
    output logic             irq_o
);

  `include "kpf_assert.svh"

  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] enable_q;
  logic             irq_q;

  // STATUS AND ENABLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      // An event at the clearing edge wins over the clear.
      status_q <= (status_q & ~clear_i) | event_i;
      enable_q <= (enable_q & ~enable_write_i) | (enable_data_i & enable_write_i);
      irq_q    <= |(status_q & enable_q);
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o    = irq_q;

  // CHECKS
`ifndef SYNTHESIS
  // The edge that removes the reset still holds the status in reset and
  // drops its events, so the event check starts one edge later.
  logic checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
    end
  end
`endif

  `KPF_ASSERT(a_event_sets, (checked_q && |event_i) |=> &(status_q | ~$past(event_i)))
  `KPF_ASSERT(a_clear_clears, |clear_i |=> ~|(status_q & $past(clear_i & ~event_i)))
  `KPF_ASSERT(a_rise_needs_event, 1'b1 |=> ~|(status_q & ~$past(status_q | event_i)))
  `KPF_ASSERT(a_enable_holds, 1'b1 |=> ~|((enable_q ^ $past(enable_q)) & ~$past(enable_write_i)))
  `KPF_ASSERT(a_irq_follows, 1'b1 |=> (irq_q == |$past(status_q & enable_q)))

endmodule
