// Overhead block register of one transmit slot, with its CRC-16.
module kpf_tx_oh_build
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    localparam int unsigned DIAG_W = 32
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              build_i,
    input  logic [MFAS_W-1:0] mfas_i,
    input  logic [ GID_W-1:0] gid_i,
    input  logic [ MID_W-1:0] mid_i,
    input  logic [DIAG_W-1:0] diag_i,
    output logic [ BLK_W-1:0] blk_o,
    output logic [MFAS_W-1:0] mfas_o,
    output logic              built_o   // a block was built since the clear
);

  `include "kpf_assert.svh"

  // Every field that changes lies in bits 32 to 87, from MFAS to the end of
  // the diagnostic bits. The rest of the block is constant.
  localparam int unsigned VAR_LSB = OH_MFAS_LSB;
  localparam int unsigned VAR_W = OH_RSVD_LSB + DIAG_W - OH_MFAS_LSB;  // 56

  typedef logic [OH_CRC_W-1:0][VAR_W-1:0] crc_rows_t;

  // CRC CONSTANTS
  // The CRC is affine in the block bits: the CRC of the constant part, XOR
  // the CRC change of each variable bit that is set.
  function automatic logic [OH_CRC_LSB-1:0] fixed_bits();
    logic [OH_CRC_LSB-1:0] bits;
    bits = '0;
    bits[OH_FAW_LSB+:$bits(OH_FAW)] = OH_FAW;
    return bits;
  endfunction

  function automatic crc_rows_t crc_rows();
    crc_rows_t rows;
    logic [OH_CRC_W-1:0] zero_crc;
    logic [OH_CRC_W-1:0] column;
    zero_crc = oh_crc('0);
    for (int b = 0; b < VAR_W; b++) begin
      column = oh_crc(OH_CRC_LSB'(1) << (VAR_LSB + b)) ^ zero_crc;
      for (int i = 0; i < OH_CRC_W; i++) begin
        rows[i][b] = column[i];
      end
    end
    return rows;
  endfunction

  localparam logic [OH_CRC_LSB-1:0] FIXED_BITS = fixed_bits();
  localparam logic [OH_CRC_W-1:0] FIXED_CRC = oh_crc(FIXED_BITS);
  localparam crc_rows_t CRC_ROWS = crc_rows();

  // FIELDS AND CRC
  logic [   VAR_W-1:0] var_d;
  logic [OH_CRC_W-1:0] crc_d;

  always_comb begin
    var_d = '0;
    var_d[OH_MFAS_LSB-VAR_LSB+:MFAS_W] = mfas_i;
    var_d[OH_GID_LSB-VAR_LSB+:GID_W] = gid_i;
    var_d[OH_MID_LSB-VAR_LSB+:MID_W] = mid_i;
    var_d[OH_RSVD_LSB-VAR_LSB+:DIAG_W] = diag_i;

    for (int i = 0; i < OH_CRC_W; i++) begin
      crc_d[i] = FIXED_CRC[i] ^ (^(var_d & CRC_ROWS[i]));
    end
  end

  // BLOCK REGISTER
  logic [   VAR_W-1:0] var_q;
  logic [OH_CRC_W-1:0] crc_q;
  logic                built_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      var_q   <= '0;
      crc_q   <= '0;
      built_q <= 1'b0;
    end else if (clear_i) begin
      var_q   <= '0;
      crc_q   <= '0;
      built_q <= 1'b0;
    end else if (build_i) begin
      var_q   <= var_d;
      crc_q   <= crc_d;
      built_q <= 1'b1;
    end
  end

  // The most significant CRC bit is sent first.
  always_comb begin
    blk_o = BLK_W'(FIXED_BITS);
    blk_o[VAR_LSB+:VAR_W] = var_q;
    for (int i = 0; i < OH_CRC_W; i++) begin
      blk_o[OH_CRC_LSB+i] = crc_q[OH_CRC_W-1-i];
    end
  end

  assign mfas_o  = var_q[OH_MFAS_LSB-VAR_LSB+:MFAS_W];
  assign built_o = built_q;

  // CHECKS
  `KPF_ASSERT(a_crc_matches, built_q |-> (crc_q == oh_crc(blk_o[OH_CRC_LSB-1:0])))
  `KPF_ASSERT(a_block_known, built_q |-> !$isunknown(blk_o))

endmodule
