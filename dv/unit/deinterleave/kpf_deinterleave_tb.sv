// Eight deinterleave slots on one word bus and the row pad function, with flat ports.
module kpf_deinterleave_tb
  import kpf_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic [NUM_SLICES*$bits(kpf_slice_cfg_t)-1:0] slice_cfg_i,
    input  logic [                        NUM_LANES-1:0] word_valid_i,
    input  logic [                        NUM_LANES-1:0] word_present_i,
    input  logic [              NUM_LANES*SYM_POS_W-1:0] word_pos_i,
    input  logic [                        NUM_LANES-1:0] word_uncorr_i,
    input  logic [                 NUM_LANES*WORD_W-1:0] word_data_i,
    input  logic [                       NUM_SLICES-1:0] teardown_i,
    input  logic [  NUM_SLICES*$bits(kpf_row_pad_t)-1:0] row_pad_i,
    input  logic [                      BIT_PHASE_W-1:0] pad_phase_i,
    input  logic [                        SYM_POS_W-1:0] pad_shift_i,
    output logic [                       NUM_SLICES-1:0] blk_valid_o,
    output logic [                       NUM_SLICES-1:0] blk_sof_o,
    output logic [                       NUM_SLICES-1:0] blk_err_o,
    output logic [                 NUM_SLICES*BLK_W-1:0] blk_data_o,
    output logic [                       NUM_SLICES-1:0] teardown_o,
    output logic [             $bits(kpf_row_pad_t)-1:0] row_pads_o
);

  // RESET
  // The units stay in reset until the testbench has driven rst_ni low once, because a
  // simulator with random start values would otherwise run their checks at time 0.
  logic reset_seen = 1'b0;
  logic rst_n;

  always @(posedge clk_i) if (!rst_ni) reset_seen <= 1'b1;
  assign rst_n = rst_ni & reset_seen;

  kpf_slice_cfg_t [NUM_SLICES-1:0] slice_cfg;
  kpf_dec_word_t  [ NUM_LANES-1:0] word;
  kpf_phy_ctl_t   [NUM_SLICES-1:0] phy_ctl;
  kpf_row_pad_t   [NUM_SLICES-1:0] row_pad;
  kpf_blk_t       [NUM_SLICES-1:0] blk;

  assign slice_cfg = slice_cfg_i;
  assign row_pad   = row_pad_i;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign word[lane].valid = word_valid_i[lane];
    assign word[lane].mtag.present = word_present_i[lane];
    assign word[lane].mtag.pos = word_pos_i[lane*SYM_POS_W+:SYM_POS_W];
    assign word[lane].uncorr = word_uncorr_i[lane];
    assign word[lane].data = word_data_i[lane*WORD_W+:WORD_W];
  end

  for (genvar slot = 0; slot < NUM_SLICES; slot++) begin : g_slot
    assign phy_ctl[slot].teardown = teardown_i[slot];

    kpf_deinterleave #(
        .SLOT(slot)
    ) u_deinterleave (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .slice_cfg_i(slice_cfg[slot]),
        .word_i     (word),
        .phy_ctl_i  (phy_ctl),
        .row_pad_i  (row_pad),
        .blk_o      (blk[slot]),
        .teardown_o (teardown_o[slot])
    );

    assign blk_valid_o[slot] = blk[slot].valid;
    assign blk_sof_o[slot] = blk[slot].sof;
    assign blk_err_o[slot] = blk[slot].err;
    assign blk_data_o[slot*BLK_W+:BLK_W] = blk[slot].data;
  end

  // ROW PAD FUNCTION
  assign row_pads_o = row_pads(pad_phase_i, pad_shift_i);

endmodule
