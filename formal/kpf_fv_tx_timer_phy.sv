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
  kpf_slice_cfg_t       [NUM_SLICES-1:0]      slice_cfg;
  logic                 [NUM_SLICES-1:0]      adv;
  logic                 [    SLICES-1:0]      adv_out;
  logic                 [    SLICES-1:0]      running;
  kpf_tx_word_t         [    SLICES-1:0]      word;
  logic                 [    SLICES-1:0][1:0] level;
  kpf_tx_slice_status_t [    SLICES-1:0]      status;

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
        .status_o    (status[slice])
    );
  end

  // START IN RESET
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // INPUT RULES
  // The data path copy takes the fields of a slice only with a set EN, and
  // an enabled group takes only a disable. So the fields hold in every cycle
  // after one with EN set, the cycle in which EN falls included. They are
  // free while the slice stays disabled. EN is bit 0.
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

  // READY MISMATCH
  // The late mismatch flag against lane 0 of the group's PHY, the cycle in
  // which EN falls included
  kpf_kind_e                 kind_seen_q;  // KIND of the last cycle with EN set
  logic      [NUM_LANES-1:0] ready_q;
  logic      [   SLICES-1:0] running_q;
  logic      [   SLICES-1:0] mismatch;
  logic      [   SLICES-1:0] mismatch_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_seen_q <= KIND_100G;
      ready_q     <= '0;
      running_q   <= '0;
    end else begin
      if (slice_cfg_i.en) begin
        kind_seen_q <= slice_cfg_i.kind;
      end
      ready_q   <= lane_ready_i;
      running_q <= running;
    end
  end

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      automatic int lane0 = LANES_PER_SLICE * int'(kind_home(kind_seen_q, SLICE_IDX_W'(slice)));
      mismatch[slice] = status[slice].mismatch;
      mismatch_expected[slice] = running_q[slice]
          && (ready_q[LANES_PER_SLICE*slice+:LANES_PER_SLICE] != {LANES_PER_SLICE{ready_q[lane0]}});
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_outputs_equal : assert (&out_equal);

      // the state was cleared in the cycle after a disable
      f_state_equal : assert (&state_equal);
      f_state_idle : assert (cfg_q.en || (state == '0));

      f_kind_seen : assert (!cfg_q.en || (kind_seen_q == cfg_q.kind));
      f_mismatch : assert (mismatch == mismatch_expected);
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
      c_mismatch_after_fall : cover (mismatch[SLICES-1] && !cfg_q.en && (kind_seen_q == KIND_400G));
    end
  end

endmodule
