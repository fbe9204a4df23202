// Proof harness for the block intake of a transmit slot.
module kpf_fv_tx_blk_source
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input kpf_slice_cfg_t                slice_cfg_i,
    input logic             [ GID_W-1:0] gid_i,
    input kpf_tx_slot_cfg_t              slot_cfg_i,
    input logic                          live_en_i,
    input logic             [ BLK_W-1:0] blk_data_i,
    input logic                          blk_valid_i,
    input logic                          running_i,
    input logic             [MFAS_W-1:0] mfas_i,
    input logic                          take_i,
    input logic                          take_oh_i
);

  `include "kpf_assert.svh"

  logic blk_ready;

  kpf_tx_blk_source #(
      .SLOT(SLOT)
  ) u_source (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slice_cfg_i(slice_cfg_i),
      .gid_i      (gid_i),
      .slot_cfg_i (slot_cfg_i),
      .live_en_i  (live_en_i),
      .blk_data_i (blk_data_i),
      .blk_valid_i(blk_valid_i),
      .blk_ready_o(blk_ready),
      .running_i  (running_i),
      .mfas_i     (mfas_i),
      .take_i     (take_i),
      .take_oh_i  (take_oh_i),
      .pay_blk_o  (),
      .oh_blk_o   (),
      .status_o   (),
      .event_o    ()
  );

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // INPUT RULES
  // The register enable of a slot falls two edges ahead of its data path
  // enable, so live_en_i is already low in the cycle the data path enable
  // falls. Without this rule the registered FIFO ready still shows room in
  // that cycle.
  logic enable;
  logic enable_q;
  logic write_q;

  assign enable = slice_cfg_i.en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      enable_q <= enable;
      write_q  <= u_source.u_fifo.push_i;
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && enable_q && !enable) begin
      assume (!live_en_i);
    end
  end

  // PROPERTIES
  logic write;

  assign write = u_source.u_fifo.push_i;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_ready_live : assert (live_en_i || !blk_ready);
      f_ready_enabled : assert (enable || !blk_ready);
      f_no_write_live : assert (live_en_i || !write);
      f_no_write_disabled : assert (enable || !write);
      f_write_accepted : assert (write == (blk_valid_i && blk_ready));

      // the FIFO ready follows the data path enable of the last cycle
      f_room_enabled : assert (enable_q || !u_source.u_fifo.ready_q);
      f_room :
      assert (!u_source.u_fifo.ready_q || (u_source.u_fifo.level_q < FIFO_CNT_W'(TX_FIFO_DEPTH)));
    end
  end

  `KPF_ASSERT(a_ready_live, !live_en_i |-> !blk_ready)
  `KPF_ASSERT(a_ready_enabled, !enable |-> !blk_ready)
  `KPF_ASSERT(a_no_write_live, !live_en_i |-> !write)
  `KPF_ASSERT(a_no_write_disabled, !enable |-> !write)

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_write : cover (write);
      c_full_write : cover (write && u_source.u_fifo.level_q == FIFO_CNT_W'(TX_FIFO_DEPTH - 1));
      c_disable_after_write : cover (enable_q && !enable && write_q);
    end
  end

endmodule
