// Assertion macros shared by every module.
`ifndef KPF_ASSERT_SVH
`define KPF_ASSERT_SVH

// Concurrent assertion on clk_i, disabled while rst_ni is low. The internal
// resets come out of synchronizer flops that have no reset of their own, so
// an unknown reset also disables the check.
`ifndef SYNTHESIS
`define KPF_ASSERT(label, prop) \
  label: assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (prop)) \
    else $error("%m: %s", `"label`");
`define KPF_ASSERT_CLK(label, clk, rst_n, prop) \
  label: assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop)) \
    else $error("%m: %s", `"label`");
`define KPF_COVER(label, prop) \
  label: cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (prop));
`else
`define KPF_ASSERT(label, prop)
`define KPF_ASSERT_CLK(label, clk, rst_n, prop)
`define KPF_COVER(label, prop)
`endif

`endif
