// Proof harness for the output skid of a transmit lane and its timer.
module kpf_fv_tx_marker_skid
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input kpf_slice_cfg_t                  slice_cfg_i,   // group view of slice 0
    input logic           [ NUM_LANES-1:0] lane_ready_i,
    input logic           [NUM_SLICES-1:0] adv_i,         // slices 1 to 7
    input logic           [    WORD_W-1:0] lane_data_i
);

  `include "kpf_assert.svh"

  localparam int unsigned STAGES = TX_WORD_STAGES - 2;  // gearbox and lane deal registers

  // TIMER AND MARKER
  kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg;
  logic             [NUM_SLICES-1:0] adv;
  logic                              adv_out;
  logic                              pop;
  logic                              running;
  kpf_tx_word_t                      word;
  logic             [           1:0] timer_level;
  logic             [           1:0] skid_level;
  kpf_tx_lane_pay_t                  lane_pay;

  always_comb begin
    slice_cfg    = '0;
    slice_cfg[0] = slice_cfg_i;
    adv          = adv_i;
    adv[0]       = adv_out;
  end

  kpf_tx_timer #(
      .SLICE(0)
  ) u_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slice_cfg_i (slice_cfg),
      .lane_ready_i(lane_ready_i),
      .adv_i       (adv),
      .adv_o       (adv_out),
      .pop_o       (pop),
      .running_o   (running),
      .word_o      (word),
      .mfas_o      (),
      .level_o     (timer_level),
      .status_o    ()
  );

  kpf_tx_marker #(
      .LANE(0)
  ) u_marker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slice_cfg_i(slice_cfg_i),
      .adv_i      (adv_out),
      .pop_i      (pop),
      .pay_i      (lane_pay),
      .data_o     (),
      .level_o    (skid_level)
  );

  // WORD STAGES
  // The gearbox and the lane deal move the descriptor through four registers
  // that load on the advance and clear on a disable. They stand in here for
  // both units, and the lane data is free.
  kpf_tx_word_t [STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (!slice_cfg_i.en) begin
      stage_q <= '0;
    end else if (adv_out) begin
      stage_q <= {stage_q[STAGES-2:0], word};
    end
  end

  assign lane_pay.word = stage_q[STAGES-1];
  assign lane_pay.data = lane_data_i;

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // INPUT RULES
  // The fields of the slice view hold in every cycle after one with EN set,
  // the cycle in which EN falls included, and are free while the slice stays
  // disabled. EN is bit 0.
  localparam int unsigned FIELDS_W = $bits(kpf_slice_cfg_t) - 1;

  kpf_slice_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= slice_cfg_i;
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && cfg_q.en) begin
      assume (slice_cfg_i[FIELDS_W:1] == cfg_q[FIELDS_W:1]);
    end
  end

  // FIRST WORD
  logic push;
  logic started_q;

  assign push = adv_out && lane_pay.word.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (!slice_cfg_i.en) begin
      started_q <= 1'b0;
    end else if (push) begin
      started_q <= 1'b1;
    end
  end

  // STAGE LEMMAS
  // A stage holds a word once the timer has counted enough advances since
  // the start.
  logic [2:0] depth;
  logic       stages_ok;

  assign depth = u_timer.depth_q;

  always_comb begin
    stages_ok = (word.valid == (depth != '0));
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_q[stage].valid != (depth > 3'(stage + 1))) begin
        stages_ok = 1'b0;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_no_overflow : assert (!push || (skid_level < 2'(TX_SKID_DEPTH)));
      f_level_range : assert (skid_level <= 2'(TX_SKID_DEPTH));
      f_not_empty_started : assert (!started_q || (skid_level != '0));
      f_empty_pop_before_start : assert (!(pop && (skid_level == '0)) || !started_q);
      f_level_copy : assert (timer_level == skid_level);

      // timer lemmas
      f_advance_rule : assert (adv_out == (running && (timer_level <= 2'd1)));
      f_idle : assert (running || ((depth == '0) && (timer_level == '0) && !started_q));
      f_depth_range : assert (depth <= 3'(TX_WORD_STAGES - 1));
      f_stages : assert (stages_ok);
      f_started_full : assert (!started_q || (depth == 3'(TX_WORD_STAGES - 1)));
      f_empty_before_start : assert (started_q || (timer_level == '0));
      f_running_enabled : assert (!running || cfg_q.en);
    end
  end

  `KPF_ASSERT(a_no_overflow, push |-> (skid_level < 2'(TX_SKID_DEPTH)))
  `KPF_ASSERT(a_not_empty_started, started_q |-> (skid_level != '0))
  `KPF_ASSERT(a_empty_pop_before_start, (pop && (skid_level == '0)) |-> !started_q)
  `KPF_ASSERT(a_level_copy, timer_level == skid_level)

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_skid_full : cover (skid_level == 2'(TX_SKID_DEPTH));
      c_empty_pop : cover (pop && (skid_level == '0) && (depth == 3'(TX_WORD_STAGES - 1)));
      c_held_ready_low : cover (started_q && !pop && push);
    end
  end

endmodule
