// Marker lock harness with a PRBS31 source and counters for long random runs.
module kpf_am_lock_tb
  import kpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [M_W-1:0] m_i,
    input logic [BITERR_W-1:0] marker_err_max_i,
    input logic [3:0] unlock_misses_i,
    input logic [WORD_W-1:0] data_i,
    input logic valid_i,
    input logic prbs_i,  // lane fed from the PRBS source
    input logic [30:0] prbs_seed_i,  // first 31 stream bits, loaded while prbs_i is low
    output kpf_lock_word_t word_o,
    output kpf_lane_status_t status_o,
    output kpf_lane_event_t event_o,
    output logic [31:0] prbs_words_o,
    output logic [31:0] valid_words_o,
    output logic [31:0] locked_cycles_o,
    output logic [31:0] events_o
);

  // PRBS31 SOURCE
  // x^31 + x^28 + 1, first bit first: bit n is bit n - 31 xor bit n - 28
  function automatic logic [WORD_W-1:0] prbs_word(logic [30:0] state);
    logic [WORD_W+30:0] bits;
    bits[30:0] = state;
    for (int n = 31; n < int'(WORD_W) + 31; n++) bits[n] = bits[n-31] ^ bits[n-28];
    return bits[WORD_W+30:31];
  endfunction

  logic [30:0] history;
  logic [WORD_W-1:0] prbs_data;

  assign prbs_data = prbs_word(history);

  always_ff @(posedge clk_i) begin
    if (!prbs_i) history <= prbs_seed_i;
    else history <= prbs_data[WORD_W-1:WORD_W-31];
  end

  // RESET
  // The unit stays in reset until rst_ni has been seen low at a clock edge. A
  // two-state simulator starts with random flops and inputs, which would
  // otherwise trip the unit's assertions at time zero.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_ni & reset_seen;

  // UNIT
  logic [WORD_W-1:0] lane_data;
  logic lane_valid;

  assign lane_data  = prbs_i ? prbs_data : data_i;
  assign lane_valid = prbs_i | valid_i;

  kpf_am_lock u_am_lock (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .enable_i        (enable_i),
      .m_i             (m_i),
      .marker_err_max_i(marker_err_max_i),
      .unlock_misses_i (unlock_misses_i),
      .data_i          (lane_data),
      .valid_i         (lane_valid),
      .word_o          (word_o),
      .status_o        (status_o),
      .event_o         (event_o)
  );

  // COUNTERS
  always_ff @(posedge clk_i) begin
    if (!prbs_i) begin
      prbs_words_o    <= '0;
      valid_words_o   <= '0;
      locked_cycles_o <= '0;
      events_o        <= '0;
    end else begin
      prbs_words_o    <= prbs_words_o + 32'd1;
      valid_words_o   <= valid_words_o + 32'(word_o.valid);
      locked_cycles_o <= locked_cycles_o + 32'(status_o.locked);
      events_o        <= events_o + 32'(event_o.lock_loss | event_o.biterr_valid);
    end
  end

endmodule
