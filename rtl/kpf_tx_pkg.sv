// Widths, types and constants of the transmit group framer.
package kpf_tx_pkg;

  import kpf_pkg::*;

  // TRANSMIT CONSTANTS
  localparam int unsigned TX_FIFO_DEPTH = 4;  // blocks per slot
  localparam int unsigned TX_START_DELAY = 32;  // cycles from the data path enable
  localparam int unsigned TX_SLIP_LIMIT = 256;  // advances between a PHY and the first PHY
  localparam int unsigned TX_SKID_DEPTH = 2;
  localparam int unsigned TX_WORD_STAGES = 6;  // advance at which word w enters the skid
  localparam logic [MFAS_W-1:0] TX_MFAS_START = '0;
  localparam logic [COUNT_W-1:0] TX_COUNT_START = '0;
  localparam logic [BLK_W-1:0] TX_REPLACEMENT_BLOCK = '1;

  localparam int unsigned CHUNK_SYMS = LANES_PER_SLICE * SYMS_PER_WORD;  // 24
  localparam int unsigned CHUNK_W = CHUNK_SYMS * SYM_W;  // 240
  localparam int unsigned PERIOD_W = 17;  // P up to 65,547 symbols
  localparam int unsigned MK_IDX_W = 4;  // marker symbol index, 0 to 11
  localparam int unsigned PAY_W = 3;  // payload symbols per lane word, 0 to 6
  localparam int unsigned SLIP_W = 10;  // signed advance difference, saturating
  localparam int unsigned FIFO_CNT_W = $clog2(TX_FIFO_DEPTH + 1);

  // WORD DESCRIPTOR
  // What the timer decodes for one lane word of its slice. Every lane of a
  // PHY carries the same layout in the same advance.
  typedef struct packed {
    logic valid;  // word of a running stream
    logic sof;  // the first payload symbol of a frame is in this word
    logic mk_lead;  // marker symbols come before the payload symbols
    logic [MK_IDX_W-1:0] mk_first;  // index of the first marker symbol in the word
    logic [PAY_W-1:0] payload;  // payload symbols per lane (n)
    logic [COUNT_W-1:0] count;  // marker count of the current period
  } kpf_tx_word_t;

  // Instance chunk of one advance: 4n symbols in instance order, symbol 0
  // in bits 9:0.
  typedef struct packed {
    kpf_tx_word_t word;
    logic [CHUNK_W-1:0] data;
  } kpf_tx_chunk_t;

  // Payload symbols of one lane word, payload symbol 0 in bits 9:0.
  typedef struct packed {
    kpf_tx_word_t word;
    logic [WORD_W-1:0] data;
  } kpf_tx_lane_pay_t;

  // CONFIGURATION
  typedef struct packed {
    logic mid_override;
    logic [MID_W-1:0] mid;
    logic [31:0] diag;
  } kpf_tx_slot_cfg_t;

  // STATUS AND EVENTS
  typedef struct packed {
    logic running;
    logic mismatch;    // a lane of the slice shows another ready than its PHY's lane 0
    logic slip_alarm;  // held until the group is disabled
  } kpf_tx_slice_status_t;

  typedef struct packed {
    logic running;
    logic oh_valid;  // an OH block has been taken since the start
    logic [MFAS_W-1:0] mfas;  // MFAS of the last OH block taken
    logic [FIFO_CNT_W-1:0] level;
  } kpf_tx_slot_status_t;

  typedef struct packed {
    logic blk;  // client block taken from the FIFO
    logic oh;  // OH block taken
    logic underrun;  // replacement block taken
  } kpf_tx_slot_event_t;

  // CRC-16 of the OH block, one bit at a time, for building constants.
  function automatic logic [OH_CRC_W-1:0] oh_crc(logic [OH_CRC_LSB-1:0] bits);
    logic [OH_CRC_W-1:0] crc;
    logic feedback;
    crc = OH_CRC_INIT;
    for (int index = 0; index < OH_CRC_LSB; index++) begin
      feedback = crc[OH_CRC_W-1] ^ bits[index];
      crc = {crc[OH_CRC_W-2:0], 1'b0};
      if (feedback) begin
        crc ^= OH_CRC_POLY;
      end
    end
    return crc;
  endfunction

endpackage
