// Instance alignment with flat ports for the testbench.
module kpf_inst_align_tb
  import kpf_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic [  NUM_GROUPS*$bits(kpf_grp_cfg_t)-1:0] grp_cfg_i,
    input  logic [NUM_SLICES*$bits(kpf_slice_cfg_t)-1:0] slice_cfg_i,
    input  logic [                       NUM_SLICES-1:0] blk_valid_i,
    input  logic [                       NUM_SLICES-1:0] blk_sof_i,
    input  logic [                       NUM_SLICES-1:0] blk_err_i,
    input  logic [                 NUM_SLICES*BLK_W-1:0] blk_data_i,
    input  logic [   NUM_SLICES*$bits(kpf_oh_tag_t)-1:0] tag_i,
    output logic [                       NUM_SLICES-1:0] blk_valid_o,
    output logic [                       NUM_SLICES-1:0] blk_sof_o,
    output logic [                       NUM_SLICES-1:0] blk_err_o,
    output logic [                 NUM_SLICES*BLK_W-1:0] blk_data_o,
    output logic [                     NUM_GROUPS*2-1:0] state_o,
    output logic [                       NUM_GROUPS-1:0] member_err_o,
    output logic [                       NUM_GROUPS-1:0] skew_alarm_o,
    output logic [                       NUM_GROUPS-1:0] member_err_event_o,
    output logic [                       NUM_SLICES-1:0] port_blk_o,
    output logic [                       NUM_SLICES-1:0] port_err_blk_o
);

  // RESET
  // The unit stays in reset until the testbench has driven rst_ni low once, because a
  // simulator with random start values would otherwise run its checks at time 0.
  logic reset_seen = 1'b0;
  logic rst_n;

  always @(posedge clk_i) if (!rst_ni) reset_seen <= 1'b1;
  assign rst_n = rst_ni & reset_seen;

  kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg;
  kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg;
  kpf_blk_t         [NUM_SLICES-1:0] blk_in;
  kpf_oh_tag_t      [NUM_SLICES-1:0] tag;
  kpf_blk_t         [NUM_SLICES-1:0] blk_out;
  kpf_inst_status_t [NUM_GROUPS-1:0] status;
  kpf_inst_event_t  [NUM_GROUPS-1:0] inst_event;
  kpf_port_event_t  [NUM_SLICES-1:0] port_event;

  assign grp_cfg = grp_cfg_i;
  assign slice_cfg = slice_cfg_i;
  assign tag = tag_i;

  for (genvar slot = 0; slot < NUM_SLICES; slot++) begin : g_slot
    assign blk_in[slot].valid = blk_valid_i[slot];
    assign blk_in[slot].sof = blk_sof_i[slot];
    assign blk_in[slot].err = blk_err_i[slot];
    assign blk_in[slot].data = blk_data_i[slot*BLK_W+:BLK_W];

    assign blk_valid_o[slot] = blk_out[slot].valid;
    assign blk_sof_o[slot] = blk_out[slot].sof;
    assign blk_err_o[slot] = blk_out[slot].err;
    assign blk_data_o[slot*BLK_W+:BLK_W] = blk_out[slot].data;
    assign port_blk_o[slot] = port_event[slot].blk;
    assign port_err_blk_o[slot] = port_event[slot].err_blk;
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    assign state_o[group*2+:2] = status[group].state;
    assign member_err_o[group] = status[group].member_err;
    assign skew_alarm_o[group] = inst_event[group].skew_alarm;
    assign member_err_event_o[group] = inst_event[group].member_err;
  end

  kpf_inst_align u_inst_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .grp_cfg_i   (grp_cfg),
      .slice_cfg_i (slice_cfg),
      .blk_i       (blk_in),
      .tag_i       (tag),
      .blk_o       (blk_out),
      .status_o    (status),
      .event_o     (inst_event),
      .port_event_o(port_event)
  );

endmodule
