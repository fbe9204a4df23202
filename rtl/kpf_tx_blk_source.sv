// Block FIFO, replacement blocks and overhead block of one transmit slot.
module kpf_tx_blk_source
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input kpf_slice_cfg_t slice_cfg_i,  // data path copy of slice SLOT
    input logic [GID_W-1:0] gid_i,  // data path copy of the group's GID
    input kpf_tx_slot_cfg_t slot_cfg_i,  // data path copy of SLOT_MID, SLOT_DIAG
    input logic live_en_i,  // slot owned by a group enabled in the registers
    input logic [BLK_W-1:0] blk_data_i,
    input logic blk_valid_i,
    output logic blk_ready_o,
    input logic running_i,
    input logic [MFAS_W-1:0] mfas_i,  // timer's MFAS of the current frame
    input logic take_i,  // payload block taken at this edge
    input logic take_oh_i,  // OH block taken at this edge
    output logic [BLK_W-1:0] pay_blk_o,  // FIFO head, or the replacement block
    output logic [BLK_W-1:0] oh_blk_o,  // OH block of the next frame
    output kpf_tx_slot_status_t status_o,
    output kpf_tx_slot_event_t event_o
);

  `include "kpf_assert.svh"

  logic enable;
  logic cfg_unused;  // only EN and BASE are used here

  assign enable = slice_cfg_i.en;
  assign cfg_unused = ^{slice_cfg_i.m, slice_cfg_i.nphy, slice_cfg_i.kind, slice_cfg_i.group};

  // BLOCK FIFO
  logic                  fifo_ready;
  logic                  write;
  logic                  pop;
  logic                  have_blk;
  logic [     BLK_W-1:0] head;
  logic [FIFO_CNT_W-1:0] level;

  assign blk_ready_o = fifo_ready && live_en_i;
  assign write = blk_valid_i && blk_ready_o;
  assign have_blk = level != '0;
  assign pop = take_i && have_blk;

  kpf_tx_fifo #(
      .DEPTH(TX_FIFO_DEPTH),
      .WIDTH(BLK_W)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!enable),
      .push_i (write),
      .data_i (blk_data_i),
      .pop_i  (pop),
      .head_o (head),
      .level_o(level),
      .ready_o(fifo_ready)
  );

  assign pay_blk_o = have_blk ? head : TX_REPLACEMENT_BLOCK;

  // OH BLOCK
  // The block of frame 0 is built in the first running cycle, with the
  // timer's MFAS of that frame, and the block of every later frame at the
  // take of the one before, with the MFAS of the frame after the timer's.
  logic              oh_built;
  logic              oh_build;
  logic [MFAS_W-1:0] oh_mfas;
  logic [MFAS_W-1:0] next_mfas;
  logic [ MID_W-1:0] mid;

  assign oh_build = take_oh_i || (running_i && !oh_built);
  assign next_mfas = mfas_i + MFAS_W'(oh_built);
  assign mid = slot_cfg_i.mid_override ? slot_cfg_i.mid : MID_W'(SLOT) - MID_W'(slice_cfg_i.base);

  kpf_tx_oh_build u_oh_build (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(!enable),
      .build_i(oh_build),
      .mfas_i (next_mfas),
      .gid_i  (gid_i),
      .mid_i  (mid),
      .diag_i (slot_cfg_i.diag),
      .blk_o  (oh_blk_o),
      .mfas_o (oh_mfas),
      .built_o(oh_built)
  );

  // EVENTS AND STATUS
  kpf_tx_slot_event_t              event_q;
  logic                            oh_sent_q;
  logic               [MFAS_W-1:0] last_mfas_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q     <= '0;
      oh_sent_q   <= 1'b0;
      last_mfas_q <= '0;
    end else if (!enable) begin
      event_q     <= '0;
      oh_sent_q   <= 1'b0;
      last_mfas_q <= '0;
    end else begin
      event_q.blk      <= pop;
      event_q.oh       <= take_oh_i;
      event_q.underrun <= take_i && !have_blk;
      if (take_oh_i) begin
        oh_sent_q   <= 1'b1;
        last_mfas_q <= oh_mfas;
      end
    end
  end

  assign event_o           = event_q;
  assign status_o.running  = running_i;
  assign status_o.oh_valid = oh_sent_q;
  assign status_o.mfas     = last_mfas_q;
  assign status_o.level    = level;

  // CHECKS
  `KPF_ASSERT(a_no_write_disabled, !(write && !enable))
  `KPF_ASSERT(a_one_take, !(take_i && take_oh_i))
  `KPF_ASSERT(a_take_running, (take_i || take_oh_i) |-> (enable && running_i))
  `KPF_ASSERT(a_oh_built_before_take, take_oh_i |-> oh_built)
  `KPF_ASSERT(a_ready_known, !$isunknown(blk_ready_o))
  `KPF_COVER(c_underrun, take_i && !have_blk)
  `KPF_COVER(c_take_and_write, pop && write)
  `KPF_COVER(c_fifo_full, level == FIFO_CNT_W'(TX_FIFO_DEPTH))

endmodule
