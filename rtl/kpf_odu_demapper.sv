// ODU demapper: extracts lower-order channels from the tributary slots of bonded groups.
module kpf_odu_demapper
  import kpf_odm_pkg::*;
#(
    parameter  int unsigned NUM_PORTS    = ODM_PORTS,
    parameter  int unsigned NUM_CHANNELS = ODM_CHANNELS,
    localparam int unsigned ENTRIES      = NUM_PORTS * SLOTS_PER_PORT
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        preset_ni,
    // Blocks
    input  logic [ NUM_PORTS*BLK_W-1:0] blk_data_i,
    input  logic [       NUM_PORTS-1:0] blk_valid_i,
    input  logic [       NUM_PORTS-1:0] blk_sof_i,
    input  logic [       NUM_PORTS-1:0] blk_err_i,
    // Words
    output logic [       NUM_PORTS-1:0] word_valid_o,
    output logic [NUM_PORTS*CHAN_W-1:0] word_chan_o,
    output logic [ NUM_PORTS*BLK_W-1:0] word_data_o,
    output logic [       NUM_PORTS-1:0] word_err_o,
    // JC events
    output logic [       NUM_PORTS-1:0] evt_valid_o,
    output logic [NUM_PORTS*CHAN_W-1:0] evt_chan_o,
    output logic [  NUM_PORTS*CM_W-1:0] evt_cm_o,
    output logic [   NUM_PORTS*D_W-1:0] evt_d_o,
    output logic [     NUM_PORTS*3-1:0] evt_status_o,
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

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(NUM_PORTS + 1);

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

  // REGISTERS
  odm_grp_cfg_t      [   NUM_PORTS-1:0]              grp_cfg;
  logic                                              map_write;
  logic              [     ENTRY_W-1:0]              map_write_index;
  odm_map_entry_t                                    map_write_entry;
  logic              [   NUM_PORTS-1:0]              commit;
  logic              [   NUM_PORTS-1:0]              commit_pending;
  logic              [   NUM_PORTS-1:0]              commit_rejected;
  logic              [   NUM_PORTS-1:0]              reject_event;
  odm_map_entry_t    [     ENTRIES-1:0]              standby;
  odm_active_entry_t [     ENTRIES-1:0]              active;
  logic              [NUM_CHANNELS-1:0]              chan_claimed;
  logic              [NUM_CHANNELS-1:0][GROUP_W-1:0] chan_group;
  logic              [   NUM_PORTS-1:0]              grp_claims;
  odm_grp_state_e    [   NUM_PORTS-1:0]              grp_state_status;
  logic              [   NUM_PORTS-1:0]              sync_loss;
  odm_slot_status_t  [     ENTRIES-1:0]              slot_status;
  odm_chan_run_t     [NUM_CHANNELS-1:0]              chan_run;
  logic              [NUM_CHANNELS-1:0]              chan_msim;
  logic                                              loj_event;
  logic                                              msim_event;
  logic              [NUM_CHANNELS-1:0]              jc_fail;
  logic              [     COUNT_W-1:0]              word_count;
  logic              [     COUNT_W-1:0]              err_word_count;

  kpf_odm_csr #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_csr_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .irq_o            (irq_o),
      .dp_block_i       (block_dp),
      .grp_cfg_o        (grp_cfg),
      .map_write_o      (map_write),
      .map_write_index_o(map_write_index),
      .map_write_entry_o(map_write_entry),
      .commit_o         (commit),
      .commit_pending_i (commit_pending),
      .commit_rejected_i(commit_rejected),
      .reject_event_i   (reject_event),
      .standby_i        (standby),
      .active_i         (active),
      .chan_claimed_i   (chan_claimed),
      .chan_group_i     (chan_group),
      .grp_claims_i     (grp_claims),
      .grp_state_i      (grp_state_status),
      .sync_loss_i      (sync_loss),
      .slot_status_i    (slot_status),
      .chan_run_i       (chan_run),
      .chan_msim_i      (chan_msim),
      .loj_event_i      (loj_event),
      .msim_event_i     (msim_event),
      .jc_fail_i        (jc_fail),
      .word_count_i     (word_count),
      .err_word_count_i (err_word_count)
  );

  // The data path sees every group disabled while the registers are in reset.
  odm_grp_cfg_t [NUM_PORTS-1:0] grp_cfg_dp;

  always_comb begin
    for (int group = 0; group < NUM_PORTS; group++) begin
      grp_cfg_dp[group]    = grp_cfg[group];
      grp_cfg_dp[group].en = grp_cfg[group].en && !block_csr;
    end
  end

  // FRAME AND CALENDAR
  odm_lane_tag_t  [NUM_PORTS-1:0]            frame_tag;
  logic           [NUM_PORTS-1:0][BLK_W-1:0] frame_data;
  odm_grp_evt_t   [NUM_PORTS-1:0]            frame_grp_evt;
  logic           [NUM_PORTS-1:0]            frame_port_leave;
  odm_grp_state_e [NUM_PORTS-1:0]            grp_state;

  kpf_odm_frame #(
      .NUM_PORTS(NUM_PORTS)
  ) u_frame (
      .clk_i             (clk_i),
      .rst_ni            (rst_dp_n),
      .blk_data_i        (blk_data_i),
      .blk_valid_i       (blk_valid_i),
      .blk_sof_i         (blk_sof_i),
      .blk_err_i         (blk_err_i),
      .grp_cfg_i         (grp_cfg_dp),
      .tag_o             (frame_tag),
      .data_o            (frame_data),
      .grp_evt_o         (frame_grp_evt),
      .port_leave_o      (frame_port_leave),
      .grp_state_o       (grp_state),
      .grp_state_status_o(grp_state_status),
      .sync_loss_o       (sync_loss)
  );

  // MAPS AND OWNER LOOKUP
  odm_lane_tag_t     [   NUM_PORTS-1:0]            map_tag;
  logic              [   NUM_PORTS-1:0][BLK_W-1:0] map_data;
  odm_active_entry_t [   NUM_PORTS-1:0]            map_owner;
  odm_grp_evt_t      [   NUM_PORTS-1:0]            map_grp_evt;
  logic              [   NUM_PORTS-1:0]            map_port_leave;
  logic              [NUM_CHANNELS-1:0]            chan_restart;

  kpf_odm_map #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_map (
      .clk_i            (clk_i),
      .rst_dp_ni        (rst_dp_n),
      .rst_csr_ni       (rst_csr_n),
      .dp_block_i       (block_dp),
      .grp_cfg_i        (grp_cfg),
      .map_write_i      (map_write),
      .map_write_index_i(map_write_index),
      .map_write_entry_i(map_write_entry),
      .commit_i         (commit),
      .commit_pending_o (commit_pending),
      .commit_rejected_o(commit_rejected),
      .reject_event_o   (reject_event),
      .standby_o        (standby),
      .active_o         (active),
      .chan_claimed_o   (chan_claimed),
      .chan_group_o     (chan_group),
      .grp_claims_o     (grp_claims),
      .tag_i            (frame_tag),
      .data_i           (frame_data),
      .grp_evt_i        (frame_grp_evt),
      .port_leave_i     (frame_port_leave),
      .grp_state_i      (grp_state),
      .tag_o            (map_tag),
      .data_o           (map_data),
      .owner_o          (map_owner),
      .grp_evt_o        (map_grp_evt),
      .port_leave_o     (map_port_leave),
      .restart_o        (chan_restart)
  );

  // SLOT OVERHEAD
  odm_event_t     [NUM_PORTS-1:0] jc_event;
  odm_jc_result_t [NUM_PORTS-1:0] jc_result;

  kpf_odm_jc #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_jc (
      .clk_i        (clk_i),
      .rst_ni       (rst_dp_n),
      .tag_i        (map_tag),
      .data_i       (map_data),
      .owner_i      (map_owner),
      .grp_evt_i    (map_grp_evt),
      .port_leave_i (map_port_leave),
      .active_i     (active),
      .csr_block_i  (block_csr),
      .evt_o        (jc_event),
      .jc_result_o  (jc_result),
      .chan_msim_o  (chan_msim),
      .slot_status_o(slot_status),
      .msim_event_o (msim_event),
      .jc_fail_o    (jc_fail)
  );

  // CHANNEL TABLE
  odm_word_t [NUM_PORTS-1:0] gmp_word;

  kpf_odm_gmp #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_gmp (
      .clk_i         (clk_i),
      .rst_ni        (rst_dp_n),
      .tag_i         (map_tag),
      .data_i        (map_data),
      .owner_i       (map_owner),
      .grp_evt_i     (map_grp_evt),
      .restart_i     (chan_restart),
      .chan_group_i  (chan_group),
      .chan_claimed_i(chan_claimed),
      .jc_result_i   (jc_result),
      .chan_msim_i   (chan_msim),
      .word_o        (gmp_word),
      .chan_run_o    (chan_run),
      .loj_event_o   (loj_event)
  );

  // OUTPUT LANES
  kpf_odm_out #(
      .NUM_PORTS(NUM_PORTS)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_dp_n),
      .word_i          (gmp_word),
      .evt_i           (jc_event),
      .word_valid_o    (word_valid_o),
      .word_chan_o     (word_chan_o),
      .word_data_o     (word_data_o),
      .word_err_o      (word_err_o),
      .evt_valid_o     (evt_valid_o),
      .evt_chan_o      (evt_chan_o),
      .evt_cm_o        (evt_cm_o),
      .evt_d_o         (evt_d_o),
      .evt_status_o    (evt_status_o),
      .word_count_o    (word_count),
      .err_word_count_o(err_word_count)
  );

  // CHECKS
  // The lanes are idle while the internal reset is asserted. In the cycle
  // after the flag is set, before the reset asserts, a word may still leave.
  `KPF_ASSERT_CLK(a_no_word_in_reset, clk_i, 1'b1, (rst_dp_n === 1'b0) |-> (word_valid_o == '0))
  `KPF_ASSERT_CLK(a_no_event_in_reset, clk_i, 1'b1, (rst_dp_n === 1'b0) |-> (evt_valid_o == '0))

endmodule
