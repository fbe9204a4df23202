// Transmit group framer: eight instances of 257-bit blocks in, 32 lanes out.
module kpf_tx_framer
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        preset_ni,
    // Blocks
    input  logic [NUM_SLICES*BLK_W-1:0] blk_data_i,
    input  logic [      NUM_SLICES-1:0] blk_valid_i,
    output logic [      NUM_SLICES-1:0] blk_ready_o,
    // Lanes
    output logic [NUM_LANES*WORD_W-1:0] lane_data_o,
    input  logic [       NUM_LANES-1:0] lane_ready_i,
    // APB
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic [                11:0] paddr_i,
    input  logic [                31:0] pwdata_i,
    input  logic [                 3:0] pstrb_i,
    input  logic [                 2:0] pprot_i,
    output logic                        pready_o,
    output logic [                31:0] prdata_o,
    output logic                        pslverr_o,
    output logic                        irq_o
);

  `include "kpf_assert.svh"

  // RESETS
  logic rst_dp_n;
  logic block_dp;
  logic rst_csr_n;
  logic block_csr;

  kpf_reset_sync u_rst_dp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_dp_n),
      .block_o(block_dp)
  );

  kpf_reset_sync u_rst_csr (
      .clk_i  (clk_i),
      .rst_ni (preset_ni),
      .rst_no (rst_csr_n),
      .block_o(block_csr)
  );

  // CONFIGURATION
  kpf_grp_cfg_t         [NUM_GROUPS-1:0]             csr_grp_cfg;
  kpf_slice_cfg_t       [NUM_SLICES-1:0]             csr_slice_cfg;
  kpf_tx_slot_cfg_t     [NUM_SLICES-1:0]             csr_slot_cfg;
  logic                 [NUM_SLICES-1:0]             live_en;
  kpf_grp_cfg_t         [NUM_GROUPS-1:0]             grp_cfg;
  kpf_slice_cfg_t       [NUM_SLICES-1:0]             slice_cfg;
  kpf_tx_slot_cfg_t     [NUM_SLICES-1:0]             slot_cfg;

  // SLICE SIDE
  logic                 [NUM_SLICES-1:0]             adv;
  logic                 [NUM_SLICES-1:0]             pop;
  logic                 [NUM_SLICES-1:0]             running;
  kpf_tx_word_t         [NUM_SLICES-1:0]             word;
  logic                 [NUM_SLICES-1:0][MFAS_W-1:0] mfas;
  logic                 [NUM_SLICES-1:0][       1:0] timer_level;
  kpf_tx_slice_status_t [NUM_SLICES-1:0]             slice_status;

  // SLOT SIDE
  logic                 [NUM_SLICES-1:0]             take;
  logic                 [NUM_SLICES-1:0]             take_oh;
  logic                 [NUM_SLICES-1:0][ BLK_W-1:0] pay_blk;
  logic                 [NUM_SLICES-1:0][ BLK_W-1:0] oh_blk;
  kpf_tx_chunk_t        [NUM_SLICES-1:0]             chunk;
  kpf_tx_slot_status_t  [NUM_SLICES-1:0]             slot_status;
  kpf_tx_slot_event_t   [NUM_SLICES-1:0]             slot_event;

  // LANE SIDE
  kpf_tx_lane_pay_t     [ NUM_LANES-1:0]             lane_pay;
  logic                 [ NUM_LANES-1:0][       1:0] marker_level;

  // REGISTERS
  kpf_tx_csr u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_csr_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .dp_block_i    (block_dp),
      .slice_status_i(slice_status),
      .slot_status_i (slot_status),
      .slot_event_i  (slot_event),
      .grp_cfg_o     (csr_grp_cfg),
      .slice_cfg_o   (csr_slice_cfg),
      .slot_cfg_o    (csr_slot_cfg),
      .live_en_o     (live_en)
  );

  kpf_tx_cfg_sync u_cfg_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_dp_n),
      .block_i    (block_csr),
      .grp_cfg_i  (csr_grp_cfg),
      .slice_cfg_i(csr_slice_cfg),
      .slot_cfg_i (csr_slot_cfg),
      .grp_cfg_o  (grp_cfg),
      .slice_cfg_o(slice_cfg),
      .slot_cfg_o (slot_cfg)
  );

  // PER-SLICE PATH
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    kpf_tx_timer #(
        .SLICE(slice)
    ) u_timer (
        .clk_i       (clk_i),
        .rst_ni      (rst_dp_n),
        .slice_cfg_i (slice_cfg),
        .lane_ready_i(lane_ready_i),
        .adv_i       (adv),
        .adv_o       (adv[slice]),
        .pop_o       (pop[slice]),
        .running_o   (running[slice]),
        .word_o      (word[slice]),
        .mfas_o      (mfas[slice]),
        .level_o     (timer_level[slice]),
        .status_o    (slice_status[slice])
    );

    kpf_tx_blk_source #(
        .SLOT(slice)
    ) u_blk_source (
        .clk_i      (clk_i),
        .rst_ni     (rst_dp_n),
        .slice_cfg_i(slice_cfg[slice]),
        .gid_i      (grp_cfg[slice_cfg[slice].group].gid),
        .slot_cfg_i (slot_cfg[slice]),
        .live_en_i  (live_en[slice]),
        .blk_data_i (blk_data_i[slice*BLK_W+:BLK_W]),
        .blk_valid_i(blk_valid_i[slice]),
        .blk_ready_o(blk_ready_o[slice]),
        .running_i  (running[slice]),
        .mfas_i     (mfas[slice]),
        .take_i     (take[slice]),
        .take_oh_i  (take_oh[slice]),
        .pay_blk_o  (pay_blk[slice]),
        .oh_blk_o   (oh_blk[slice]),
        .status_o   (slot_status[slice]),
        .event_o    (slot_event[slice])
    );

    kpf_tx_gearbox u_gearbox (
        .clk_i    (clk_i),
        .rst_ni   (rst_dp_n),
        .enable_i (slice_cfg[slice].en),
        .adv_i    (adv[slice]),
        .word_i   (word[slice]),
        .take_o   (take[slice]),
        .take_oh_o(take_oh[slice]),
        .pay_blk_i(pay_blk[slice]),
        .oh_blk_i (oh_blk[slice]),
        .chunk_o  (chunk[slice])
    );
  end

  // LANE DEAL
  kpf_tx_lane_mux u_lane_mux (
      .clk_i      (clk_i),
      .rst_ni     (rst_dp_n),
      .slice_cfg_i(slice_cfg),
      .adv_i      (adv),
      .chunk_i    (chunk),
      .lane_o     (lane_pay)
  );

  // MARKERS AND SKIDS
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    kpf_tx_marker #(
        .LANE(lane)
    ) u_marker (
        .clk_i      (clk_i),
        .rst_ni     (rst_dp_n),
        .slice_cfg_i(slice_cfg[lane/LANES_PER_SLICE]),
        .adv_i      (adv[lane/LANES_PER_SLICE]),
        .pop_i      (pop[lane/LANES_PER_SLICE]),
        .pay_i      (lane_pay[lane]),
        .data_o     (lane_data_o[lane*WORD_W+:WORD_W]),
        .level_o    (marker_level[lane])
    );
  end

  // CHECKS
  // The data path checks follow its internal reset, as in the units.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check_slice
    logic [SLICE_IDX_W-1:0] home;
    assign home = kind_home(slice_cfg[slice].kind, SLICE_IDX_W'(slice));

    `KPF_ASSERT_CLK(a_phy_adv_equal, clk_i, rst_dp_n, running[slice] |-> (adv[slice] == adv[home]))
    `KPF_ASSERT_CLK(a_phy_word_equal, clk_i, rst_dp_n,
                    running[slice] |-> (word[slice] == word[home]))
    `KPF_ASSERT_CLK(a_phy_level_equal, clk_i, rst_dp_n,
                    running[slice] |-> (timer_level[slice] == timer_level[home]))
    `KPF_ASSERT_CLK(a_phy_mfas_equal, clk_i, rst_dp_n,
                    running[slice] |-> (mfas[slice] == mfas[home]))

    // The OH block is built one frame ahead, so the block taken must still
    // carry the frame the timer is in
    `KPF_ASSERT_CLK(a_oh_mfas_timer, clk_i, rst_dp_n,
                    take_oh[slice] |-> (oh_blk[slice][OH_MFAS_LSB+:MFAS_W] == mfas[slice]))
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check_lane
    `KPF_ASSERT_CLK(a_skid_level_equal, clk_i, rst_dp_n,
                    marker_level[lane] == timer_level[lane/LANES_PER_SLICE])
  end

  // Enabled during the reset itself, the window it covers
  `KPF_ASSERT_CLK(a_no_ready_in_reset, clk_i, 1'b1, (rst_dp_n === 1'b0) |-> (blk_ready_o == '0))

  // Descriptor of each word kept beside the pipeline, so that the gearbox
  // and the lane deal are checked to pass on the timer's fields unchanged
`ifndef SYNTHESIS
  localparam int unsigned HISTORY = 4;  // advances from the timer stage to the lane stage

  kpf_tx_word_t [NUM_SLICES-1:0][HISTORY-1:0] word_history_q;

  always_ff @(posedge clk_i or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      word_history_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (!slice_cfg[slice].en) begin
          word_history_q[slice] <= '0;
        end else if (adv[slice]) begin
          word_history_q[slice] <= {word_history_q[slice][HISTORY-2:0], word[slice]};
        end
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check_history
    `KPF_ASSERT_CLK(a_chunk_word_kept, clk_i, rst_dp_n,
                    chunk[slice].word == word_history_q[slice][HISTORY-2])
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check_lane_word
    `KPF_ASSERT_CLK(a_lane_word_kept, clk_i, rst_dp_n,
                    lane_pay[lane].word == word_history_q[lane/LANES_PER_SLICE][HISTORY-1])
  end
`endif

  // Outputs are known once both internal resets are released
  logic resets_done;
  assign resets_done = rst_dp_n && rst_csr_n;

  `KPF_ASSERT_CLK(a_blk_ready_known, clk_i, resets_done, !$isunknown(blk_ready_o))
  `KPF_ASSERT_CLK(a_irq_known, clk_i, rst_csr_n, !$isunknown(irq_o))

endmodule
