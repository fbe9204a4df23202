// Proof harness for the period timers of the slices of one PHY.
module kpf_fv_tx_timer_phy
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    parameter int unsigned SLICES = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input kpf_slice_cfg_t                  slice_cfg_i,   // group view, the same in every slice
    input logic           [ NUM_LANES-1:0] lane_ready_i,
    input logic           [NUM_SLICES-1:0] adv_i          // slices outside the PHY
);

  `include "kpf_assert.svh"

  // TIMERS
  kpf_slice_cfg_t [NUM_SLICES-1:0]      slice_cfg;
  logic           [NUM_SLICES-1:0]      adv;
  logic           [    SLICES-1:0]      adv_out;
  logic           [    SLICES-1:0]      running;
  kpf_tx_word_t   [    SLICES-1:0]      word;
  logic           [    SLICES-1:0][1:0] level;

  always_comb begin
    slice_cfg = '0;
    adv = adv_i;
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_cfg[slice] = slice_cfg_i;
      adv[slice] = adv_out[slice];
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    kpf_tx_timer #(
        .SLICE(slice)
    ) u_timer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .slice_cfg_i (slice_cfg),
        .lane_ready_i(lane_ready_i),
        .adv_i       (adv),
        .adv_o       (adv_out[slice]),
        .pop_o       (),
        .running_o   (running[slice]),
        .word_o      (word[slice]),
        .mfas_o      (),
        .level_o     (level[slice]),
        .status_o    ()
    );
  end

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // INPUT RULES
  // The slice view of a group is all zero while the group is disabled and
  // holds while it is enabled, because an enabled group takes only a disable.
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
    if (!slice_cfg_i.en) begin
      assume (slice_cfg_i == '0);
    end
    if (rst_ni && slice_cfg_i.en && cfg_q.en) begin
      assume (slice_cfg_i == cfg_q);
    end
  end

  // TIMER STATE
  // Every register of a timer except the late mismatch flag, which follows
  // the readies of its own slice.
  typedef struct packed {
    logic [4:0]          delay;
    logic                running;
    logic                adv;
    logic [1:0]          level;
    logic [2:0]          depth;
    logic [PERIOD_W-1:0] period;
    logic [PERIOD_W-1:0] period_m6;
    logic [PERIOD_W-1:0] pos;
    logic [PERIOD_W-1:0] remain;
    logic                wrap;
    logic [COUNT_W-1:0]  count;
    logic [MFAS_W-1:0]   mfas;
    kpf_tx_word_t        word;
    logic [SLIP_W-1:0]   slip;
    logic                alarm;
  } timer_state_t;

  timer_state_t [SLICES-1:0] state;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_state
    assign state[slice] = '{
            delay: g_slice[slice].u_timer.delay_q,
            running: g_slice[slice].u_timer.running_q,
            adv: g_slice[slice].u_timer.adv_q,
            level: g_slice[slice].u_timer.level_q,
            depth: g_slice[slice].u_timer.depth_q,
            period: g_slice[slice].u_timer.period_q,
            period_m6: g_slice[slice].u_timer.period_m6_q,
            pos: g_slice[slice].u_timer.pos_q,
            remain: g_slice[slice].u_timer.remain_q,
            wrap: g_slice[slice].u_timer.wrap_q,
            count: g_slice[slice].u_timer.count_q,
            mfas: g_slice[slice].u_timer.mfas_q,
            word: g_slice[slice].u_timer.word_o,
            slip: g_slice[slice].u_timer.slip_q,
            alarm: g_slice[slice].u_timer.alarm_q
        };
  end

  // PHY HOME
  // The kind of the last cycle, with which the state was built
  logic [SLICES-1:0][SLICE_IDX_W-1:0] home;
  logic [SLICES-1:0][SLICE_IDX_W-1:0] home_q;
  logic [SLICES-1:0]                  out_equal;
  logic [SLICES-1:0]                  state_equal;

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      home[slice] = kind_home(slice_cfg_i.kind, SLICE_IDX_W'(slice));
      home_q[slice] = kind_home(cfg_q.kind, SLICE_IDX_W'(slice));
      out_equal[slice] = !running[slice]
          || ((adv_out[slice] == adv_out[home[slice]]) && (word[slice] == word[home[slice]])
          && (level[slice] == level[home[slice]]));
      state_equal[slice] = !cfg_q.en || (state[slice] == state[home_q[slice]]);
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_outputs_equal : assert (&out_equal);

      // the state was cleared in the cycle after a disable
      f_state_equal : assert (&state_equal);
      f_state_idle : assert (cfg_q.en || (state == '0));
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_check
    logic [SLICE_IDX_W-1:0] check_home;

    assign check_home = kind_home(slice_cfg_i.kind, SLICE_IDX_W'(slice));

    `KPF_ASSERT(a_adv_equal, running[slice] |-> (adv_out[slice] == adv_out[check_home]))
    `KPF_ASSERT(a_word_equal, running[slice] |-> (word[slice] == word[check_home]))
    `KPF_ASSERT(a_level_equal, running[slice] |-> (level[slice] == level[check_home]))
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_phy_running : cover (running[SLICES-1] && (slice_cfg_i.kind == KIND_400G) && word[0].valid);
    end
  end

endmodule
