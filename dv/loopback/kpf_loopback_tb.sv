// Transmitter looped back into the receiver through lanes with bit offsets and skew.
`include "kpf_assert.svh"

module kpf_loopback_tb #(
    parameter int unsigned DELAY_W = 10
) (
    input logic clk_i,
    input logic tx_rst_ni,
    input logic tx_preset_ni,
    input logic rx_rst_ni,
    input logic rx_preset_ni,

    // TRANSMITTER APB
    input  logic        tx_psel_i,
    input  logic        tx_penable_i,
    input  logic        tx_pwrite_i,
    input  logic [11:0] tx_paddr_i,
    input  logic [31:0] tx_pwdata_i,
    input  logic [ 3:0] tx_pstrb_i,
    input  logic [ 2:0] tx_pprot_i,
    output logic        tx_pready_o,
    output logic        tx_pslverr_o,
    output logic [31:0] tx_prdata_o,
    output logic        tx_irq_o,

    // RECEIVER APB
    input  logic        rx_psel_i,
    input  logic        rx_penable_i,
    input  logic        rx_pwrite_i,
    input  logic [11:0] rx_paddr_i,
    input  logic [31:0] rx_pwdata_i,
    input  logic [ 3:0] rx_pstrb_i,
    input  logic [ 2:0] rx_pprot_i,
    output logic        rx_pready_o,
    output logic        rx_pslverr_o,
    output logic [31:0] rx_prdata_o,
    output logic        rx_irq_o,

    // TRANSMITTER BLOCKS AND LANE READY
    input  logic [2055:0] blk_data_i,
    input  logic [   7:0] blk_valid_i,
    output logic [   7:0] blk_ready_o,
    input  logic [  31:0] lane_ready_i,

    // LANE CONNECTION
    input logic [      32*6-1:0] lane_offset_i,  // bits, 0 to 59
    input logic [32*DELAY_W-1:0] lane_delay_i,   // cycles

    // RECEIVER DECODER PORT
    output logic [1919:0] dec_data_o,
    output logic [  31:0] dec_valid_o,
    output logic [ 127:0] dec_mtag_o,
    input  logic [1919:0] dec_data_i,
    input  logic [  31:0] dec_valid_i,
    input  logic [  31:0] dec_uncorr_i,

    // RECEIVER BLOCKS
    output logic [2055:0] blk_data_o,
    output logic [   7:0] blk_valid_o,
    output logic [   7:0] blk_sof_o,
    output logic [   7:0] blk_err_o
);

  localparam int unsigned LANES = 32;
  localparam int unsigned WORD_BITS = 60;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned DEPTH = 1 << DELAY_W;

  logic [LANES*WORD_BITS-1:0] tx_lane_data;
  logic [LANES*WORD_BITS-1:0] rx_lane_data;
  logic [LANES-1:0] rx_lane_valid;

  // TRANSMITTER
  kpf_tx_framer u_tx (
      .clk_i       (clk_i),
      .rst_ni      (tx_rst_ni),
      .preset_ni   (tx_preset_ni),
      .blk_data_i  (blk_data_i),
      .blk_valid_i (blk_valid_i),
      .blk_ready_o (blk_ready_o),
      .lane_data_o (tx_lane_data),
      .lane_ready_i(lane_ready_i),
      .psel_i      (tx_psel_i),
      .penable_i   (tx_penable_i),
      .pwrite_i    (tx_pwrite_i),
      .paddr_i     (tx_paddr_i),
      .pwdata_i    (tx_pwdata_i),
      .pstrb_i     (tx_pstrb_i),
      .pprot_i     (tx_pprot_i),
      .pready_o    (tx_pready_o),
      .pslverr_o   (tx_pslverr_o),
      .prdata_o    (tx_prdata_o),
      .irq_o       (tx_irq_o)
  );

  // LANES
  // A word reaches the receiver in the cycles in which lane_ready_i took it,
  // delayed by whole cycles and shifted by the lane's bit offset. With an
  // offset, the word starts inside the word the lane took before.
  logic [DELAY_W:0] age_q;  // cycles since reset, saturating at DEPTH

  always_ff @(posedge clk_i or negedge tx_rst_ni) begin
    if (!tx_rst_ni) age_q <= '0;
    else if (age_q != (DELAY_W + 1)'(DEPTH)) age_q <= age_q + 1'b1;
  end

  logic [DELAY_W-1:0] write_q;

  always_ff @(posedge clk_i or negedge tx_rst_ni) begin
    if (!tx_rst_ni) write_q <= '0;
    else write_q <= write_q + 1'b1;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [WORD_BITS-1:0] word;
    logic [WORD_BITS-1:0] previous_q;
    logic [2*WORD_BITS-1:0] pair;
    logic [WORD_BITS-1:0] shifted;
    logic [OFFSET_W-1:0] offset;
    logic [DELAY_W-1:0] delay;
    logic [WORD_BITS:0] entry;
    logic [WORD_BITS:0] line_q[DEPTH];
    logic [WORD_BITS:0] delayed;

    assign word   = tx_lane_data[lane*WORD_BITS+:WORD_BITS];
    assign offset = lane_offset_i[lane*OFFSET_W+:OFFSET_W];
    assign delay  = lane_delay_i[lane*DELAY_W+:DELAY_W];

    always_ff @(posedge clk_i or negedge tx_rst_ni) begin
      if (!tx_rst_ni) previous_q <= '0;
      else if (lane_ready_i[lane]) previous_q <= word;
    end

    assign pair = {word, previous_q};
    assign shifted = pair[(OFFSET_W+1)'(offset)+:WORD_BITS];
    assign entry = {lane_ready_i[lane], shifted};

    always_ff @(posedge clk_i) begin
      line_q[write_q] <= entry;
    end

    // The memory is not cleared at reset, so an entry is read only once the
    // lanes have run for the delay since the reset.
    always_comb begin
      if (delay == '0) delayed = entry;
      else if (age_q < (DELAY_W + 1)'(delay)) delayed = '0;
      else delayed = line_q[write_q-delay];
    end

    assign rx_lane_valid[lane] = delayed[WORD_BITS];
    assign rx_lane_data[lane*WORD_BITS+:WORD_BITS] =
        delayed[WORD_BITS] ? delayed[WORD_BITS-1:0] : '0;

    `KPF_ASSERT_CLK(a_offset_in_word, clk_i, tx_rst_ni, offset < OFFSET_W'(WORD_BITS))
  end

  `KPF_ASSERT_CLK(a_lanes_known, clk_i, tx_rst_ni, !$isunknown(tx_lane_data))
  `KPF_ASSERT_CLK(a_settings_stable, clk_i, tx_rst_ni, $stable({lane_offset_i, lane_delay_i}))

  // RECEIVER
  kpf_rx_framer u_rx (
      .clk_i       (clk_i),
      .rst_ni      (rx_rst_ni),
      .preset_ni   (rx_preset_ni),
      .lane_data_i (rx_lane_data),
      .lane_valid_i(rx_lane_valid),
      .dec_data_o  (dec_data_o),
      .dec_valid_o (dec_valid_o),
      .dec_mtag_o  (dec_mtag_o),
      .dec_data_i  (dec_data_i),
      .dec_valid_i (dec_valid_i),
      .dec_uncorr_i(dec_uncorr_i),
      .blk_data_o  (blk_data_o),
      .blk_valid_o (blk_valid_o),
      .blk_sof_o   (blk_sof_o),
      .blk_err_o   (blk_err_o),
      .psel_i      (rx_psel_i),
      .penable_i   (rx_penable_i),
      .pwrite_i    (rx_pwrite_i),
      .paddr_i     (rx_paddr_i),
      .pwdata_i    (rx_pwdata_i),
      .pstrb_i     (rx_pstrb_i),
      .pprot_i     (rx_pprot_i),
      .pready_o    (rx_pready_o),
      .pslverr_o   (rx_pslverr_o),
      .prdata_o    (rx_prdata_o),
      .irq_o       (rx_irq_o)
  );

endmodule
