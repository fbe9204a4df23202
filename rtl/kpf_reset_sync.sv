// Reset synchronizer that asserts and releases on a clock edge.
module kpf_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,  // asynchronous reset input
    output logic rst_no,  // internal reset
    output logic block_o  // set one edge before rst_no falls, cleared one edge after it rises
);

  // These flops have no reset of their own. Clearing them asynchronously would
  // assert the internal reset in mid-cycle, which is what this stage exists to
  // avoid. Held low for four edges, the input sets them all.
  logic [3:0] sync_q;

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[2:0], rst_ni};
  end

  // The first stage samples the asynchronous input and can be undecided for
  // a cycle, so neither output reads it.
  assign rst_no  = sync_q[2];
  assign block_o = ~&sync_q[3:1];

endmodule
