// Receive group framer: 32 lanes in, eight instances of 257-bit blocks out.
module kpf_rx_framer
  import kpf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        preset_ni,
    // Lanes
    input  logic [NUM_LANES*WORD_W-1:0] lane_data_i,
    input  logic [       NUM_LANES-1:0] lane_valid_i,
    // Decoder port
    output logic [NUM_LANES*WORD_W-1:0] dec_data_o,
    output logic [       NUM_LANES-1:0] dec_valid_o,
    output logic [NUM_LANES*MTAG_W-1:0] dec_mtag_o,
    input  logic [NUM_LANES*WORD_W-1:0] dec_data_i,
    input  logic [       NUM_LANES-1:0] dec_valid_i,
    input  logic [       NUM_LANES-1:0] dec_uncorr_i,
    // Blocks
    output logic [NUM_SLICES*BLK_W-1:0] blk_data_o,
    output logic [      NUM_SLICES-1:0] blk_valid_o,
    output logic [      NUM_SLICES-1:0] blk_sof_o,
    output logic [      NUM_SLICES-1:0] blk_err_o,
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
  kpf_glb_cfg_t                           csr_glb_cfg;
  kpf_grp_cfg_t     [NUM_GROUPS-1:0]      csr_grp_cfg;
  kpf_slice_cfg_t   [NUM_SLICES-1:0]      csr_slice_cfg;
  kpf_glb_cfg_t                           glb_cfg;
  kpf_grp_cfg_t     [NUM_GROUPS-1:0]      grp_cfg;
  kpf_slice_cfg_t   [NUM_SLICES-1:0]      slice_cfg;

  // LANE SIDE
  kpf_lock_word_t   [ NUM_LANES-1:0]      lock_word;
  kpf_lane_status_t [ NUM_LANES-1:0]      lane_status;
  kpf_lane_event_t  [ NUM_LANES-1:0]      lane_event;
  kpf_lane_phy_t    [ NUM_LANES-1:0]      lane_phy;
  logic             [NUM_GROUPS-1:0]      map_commit;
  logic             [NUM_GROUPS-1:0]      map_change;
  kpf_map_status_t  [NUM_GROUPS-1:0]      map_status;
  kpf_lane_word_t   [ NUM_LANES-1:0]      deskew_word;
  kpf_phy_ctl_t     [NUM_SLICES-1:0]      deskew_phy_ctl;
  logic             [NUM_SLICES-1:0]      phy_armed;
  logic             [NUM_SLICES-1:0]      phy_released;
  logic             [NUM_GROUPS-1:0]      lane_skew_alarm;
  logic             [NUM_GROUPS-1:0]      align_alarm;
  kpf_row_pad_t     [NUM_SLICES-1:0]      row_pad;
  kpf_lane_word_t   [ NUM_LANES-1:0]      xbar_word;
  kpf_phy_ctl_t     [NUM_SLICES-1:0]      xbar_phy_ctl;

  // INSTANCE SIDE
  kpf_dec_word_t    [ NUM_LANES-1:0]      dec_word;
  kpf_phy_ctl_t     [NUM_SLICES-1:0]      dec_phy_ctl;
  logic             [NUM_GROUPS-1:0][5:0] dec_err;
  kpf_blk_t         [NUM_SLICES-1:0]      gbx_blk;
  logic             [NUM_SLICES-1:0]      gbx_teardown;
  kpf_blk_t         [NUM_SLICES-1:0]      oh_blk;
  kpf_oh_tag_t      [NUM_SLICES-1:0]      oh_tag;
  kpf_slot_status_t [NUM_SLICES-1:0]      slot_status;
  kpf_slot_event_t  [NUM_SLICES-1:0]      slot_event;
  kpf_blk_t         [NUM_SLICES-1:0]      out_blk;
  kpf_inst_status_t [NUM_GROUPS-1:0]      inst_status;
  kpf_inst_event_t  [NUM_GROUPS-1:0]      inst_event;
  kpf_port_event_t  [NUM_SLICES-1:0]      port_event;

  // REGISTERS
  kpf_csr u_csr (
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
      .lane_status_i (lane_status),
      .lane_event_i  (lane_event),
      .map_status_i  (map_status),
      .phy_armed_i   (phy_armed),
      .phy_released_i(phy_released),
      .lane_skew_i   (lane_skew_alarm),
      .align_alarm_i (align_alarm),
      .dec_err_i     (dec_err),
      .slot_status_i (slot_status),
      .slot_event_i  (slot_event),
      .inst_status_i (inst_status),
      .inst_event_i  (inst_event),
      .port_event_i  (port_event),
      .glb_cfg_o     (csr_glb_cfg),
      .grp_cfg_o     (csr_grp_cfg),
      .slice_cfg_o   (csr_slice_cfg)
  );

  kpf_cfg_sync u_cfg_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_dp_n),
      .block_i    (block_csr),
      .glb_cfg_i  (csr_glb_cfg),
      .grp_cfg_i  (csr_grp_cfg),
      .slice_cfg_i(csr_slice_cfg),
      .glb_cfg_o  (glb_cfg),
      .grp_cfg_o  (grp_cfg),
      .slice_cfg_o(slice_cfg)
  );

  // MARKER LOCK
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    kpf_am_lock u_am_lock (
        .clk_i           (clk_i),
        .rst_ni          (rst_dp_n),
        .enable_i        (slice_cfg[lane/LANES_PER_SLICE].en),
        .m_i             (slice_cfg[lane/LANES_PER_SLICE].m),
        .marker_err_max_i(glb_cfg.marker_err_max),
        .unlock_misses_i (glb_cfg.unlock_misses),
        .data_i          (lane_data_i[lane*WORD_W+:WORD_W]),
        .valid_i         (lane_valid_i[lane]),
        .word_o          (lock_word[lane]),
        .status_o        (lane_status[lane]),
        .event_o         (lane_event[lane])
    );
  end

  // LANE DESKEW
  kpf_lane_deskew u_lane_deskew (
      .clk_i        (clk_i),
      .rst_ni       (rst_dp_n),
      .slice_cfg_i  (slice_cfg),
      .word_i       (lock_word),
      .lane_status_i(lane_status),
      .lane_phy_i   (lane_phy),
      .map_commit_i (map_commit),
      .map_change_i (map_change),
      .word_o       (deskew_word),
      .phy_ctl_o    (deskew_phy_ctl),
      .armed_o      (phy_armed),
      .released_o   (phy_released),
      .skew_alarm_o (lane_skew_alarm),
      .align_alarm_o(align_alarm),
      .row_pad_o    (row_pad)
  );

  // LANE REORDER
  kpf_lane_xbar u_lane_xbar (
      .clk_i        (clk_i),
      .rst_ni       (rst_dp_n),
      .slice_cfg_i  (slice_cfg),
      .grp_cfg_i    (grp_cfg),
      .lane_status_i(lane_status),
      .word_i       (deskew_word),
      .phy_ctl_i    (deskew_phy_ctl),
      .lane_phy_o   (lane_phy),
      .map_commit_o (map_commit),
      .map_change_o (map_change),
      .map_status_o (map_status),
      .word_o       (xbar_word),
      .phy_ctl_o    (xbar_phy_ctl)
  );

  // DECODER PORT
  kpf_dec_port u_dec_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_dp_n),
      .slice_cfg_i  (slice_cfg),
      .dec_latency_i(glb_cfg.dec_latency),
      .word_i       (xbar_word),
      .phy_ctl_i    (xbar_phy_ctl),
      .dec_data_o   (dec_data_o),
      .dec_valid_o  (dec_valid_o),
      .dec_mtag_o   (dec_mtag_o),
      .dec_data_i   (dec_data_i),
      .dec_valid_i  (dec_valid_i),
      .dec_uncorr_i (dec_uncorr_i),
      .word_o       (dec_word),
      .phy_ctl_o    (dec_phy_ctl),
      .dec_err_o    (dec_err)
  );

  // PER-SLOT INSTANCE PATH
  for (genvar slot = 0; slot < NUM_SLICES; slot++) begin : g_slot
    kpf_deinterleave #(
        .SLOT(slot)
    ) u_deinterleave (
        .clk_i      (clk_i),
        .rst_ni     (rst_dp_n),
        .slice_cfg_i(slice_cfg[slot]),
        .word_i     (dec_word),
        .phy_ctl_i  (dec_phy_ctl),
        .row_pad_i  (row_pad),
        .blk_o      (gbx_blk[slot]),
        .teardown_o (gbx_teardown[slot])
    );

    kpf_oh_extract u_oh_extract (
        .clk_i      (clk_i),
        .rst_ni     (rst_dp_n),
        .slice_cfg_i(slice_cfg[slot]),
        .blk_i      (gbx_blk[slot]),
        .teardown_i (gbx_teardown[slot]),
        .blk_o      (oh_blk[slot]),
        .tag_o      (oh_tag[slot]),
        .status_o   (slot_status[slot]),
        .event_o    (slot_event[slot])
    );
  end

  // INSTANCE ALIGNMENT
  kpf_inst_align u_inst_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_dp_n),
      .grp_cfg_i   (grp_cfg),
      .slice_cfg_i (slice_cfg),
      .blk_i       (oh_blk),
      .tag_i       (oh_tag),
      .blk_o       (out_blk),
      .status_o    (inst_status),
      .event_o     (inst_event),
      .port_event_o(port_event)
  );

  // OUTPUTS
  for (genvar port = 0; port < NUM_SLICES; port++) begin : g_port
    assign blk_data_o[port*BLK_W+:BLK_W] = out_blk[port].data;
    assign blk_valid_o[port] = out_blk[port].valid;
    assign blk_sof_o[port] = out_blk[port].sof;
    assign blk_err_o[port] = out_blk[port].err;
  end

  // CHECKS
  `KPF_ASSERT(a_blk_valid_known, !$isunknown(blk_valid_o))
  `KPF_ASSERT(a_dec_valid_known, !$isunknown(dec_valid_o))

endmodule
