// Overhead CRC-16 check as a two-stage parallel XOR tree.
module kpf_oh_extract_crc
  import kpf_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [BLK_W-1:0] data_i,
    output logic             crc_ok_o  // two cycles after data_i
);

  `include "kpf_assert.svh"

  localparam int unsigned COVER_W = OH_CRC_LSB;  // bits 0 to 240
  localparam int unsigned PART_W = 64;
  localparam int unsigned NUM_PARTS = (COVER_W + PART_W - 1) / PART_W;
  localparam int unsigned PAD_W = NUM_PARTS * PART_W;
  localparam int unsigned TERM_W = PAD_W + 1;  // data mask, then the constant from the start value

  typedef logic [OH_CRC_W-1:0][TERM_W-1:0] crc_matrix_t;

  // Runs the serial register symbolically: each bit is a set of data bits plus a constant.
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t state;
    logic [TERM_W-1:0] feedback;
    for (int i = 0; i < OH_CRC_W; i++) begin
      state[i] = '0;
      state[i][PAD_W] = OH_CRC_INIT[i];
    end
    for (int b = 0; b < COVER_W; b++) begin
      feedback = state[OH_CRC_W-1];
      feedback[b] = ~feedback[b];
      for (int i = OH_CRC_W - 1; i > 0; i--) begin
        state[i] = state[i-1];
      end
      state[0] = '0;
      for (int i = 0; i < OH_CRC_W; i++) begin
        if (OH_CRC_POLY[i]) begin
          state[i] = state[i] ^ feedback;
        end
      end
    end
    return state;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();

  logic [PAD_W-1:0] cover_pad;
  logic [NUM_PARTS-1:0][OH_CRC_W-1:0] part_d, part_q;
  logic [OH_CRC_W-1:0] rx_crc_d, rx_crc_q;
  logic [OH_CRC_W-1:0] crc_calc;
  logic crc_ok_q;

  assign cover_pad = PAD_W'(data_i[COVER_W-1:0]);

  // STAGE 1: PARTIAL SUMS
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int i = 0; i < OH_CRC_W; i++) begin
        part_d[p][i] = ^(cover_pad[p*PART_W+:PART_W] & CRC_MATRIX[i][p*PART_W+:PART_W]);
      end
    end
    // The most significant CRC bit is sent first.
    for (int i = 0; i < OH_CRC_W; i++) begin
      rx_crc_d[OH_CRC_W-1-i] = data_i[OH_CRC_LSB+i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q   <= '0;
      rx_crc_q <= '0;
    end else if (en_i) begin
      part_q   <= part_d;
      rx_crc_q <= rx_crc_d;
    end
  end

  // STAGE 2: FOLD AND COMPARE
  always_comb begin
    for (int i = 0; i < OH_CRC_W; i++) begin
      crc_calc[i] = CRC_MATRIX[i][PAD_W];
      for (int p = 0; p < NUM_PARTS; p++) begin
        crc_calc[i] ^= part_q[p][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_ok_q <= 1'b0;
    end else begin
      crc_ok_q <= (crc_calc == rx_crc_q);
    end
  end

  assign crc_ok_o = crc_ok_q;

  // CHECKS
  `KPF_ASSERT(a_crc_known, !$isunknown(crc_ok_q))

endmodule
