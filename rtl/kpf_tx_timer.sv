// Lane period timer, group start and advance control of one transmit slice.
module kpf_tx_timer
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  kpf_slice_cfg_t       [NUM_SLICES-1:0] slice_cfg_i,   // data path copy, every slice
    input  logic                 [ NUM_LANES-1:0] lane_ready_i,
    input  logic                 [NUM_SLICES-1:0] adv_i,         // adv_o of every slice
    output logic                                  adv_o,         // registered advance
    output logic                                  pop_o,         // lane 0 of the PHY takes a word
    output logic                                  running_o,     // high from cycle S+1
    output kpf_tx_word_t                          word_o,        // stage T1
    output logic                 [    MFAS_W-1:0] mfas_o,        // MFAS of the current frame
    output logic                 [           1:0] level_o,       // copy of the skid level c
    output kpf_tx_slice_status_t                  status_o
);

  `include "kpf_assert.svh"

  localparam int unsigned NUM_KINDS = 4;
  localparam int unsigned DELAY_W = $clog2(TX_START_DELAY);
  localparam int unsigned DEPTH_W = $clog2(TX_WORD_STAGES);
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned INST_W = 7;  // instances of a group, up to 64 before the fit check
  localparam logic signed [SLIP_W-1:0] SLIP_MAX = {1'b0, {(SLIP_W - 1) {1'b1}}};
  localparam logic signed [SLIP_W-1:0] SLIP_MIN = {1'b1, {(SLIP_W - 1) {1'b0}}};
  localparam logic signed [SLIP_W-1:0] SLIP_HIGH = SLIP_W'(TX_SLIP_LIMIT);
  localparam logic signed [SLIP_W-1:0] SLIP_LOW = -SLIP_W'(TX_SLIP_LIMIT);

  kpf_slice_cfg_t cfg;
  logic           enable;

  assign cfg    = slice_cfg_i[SLICE];
  assign enable = cfg.en;

  // LANE 0 READY
  logic [NUM_KINDS-1:0] ready_by_kind;
  logic                 lane0_ready;
  logic                 mismatch;

  for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_kind
    localparam int unsigned HOME = int'(kind_home(kpf_kind_e'(kind), SLICE_IDX_W'(SLICE)));

    assign ready_by_kind[kind] = lane_ready_i[LANES_PER_SLICE*HOME];
  end

  assign lane0_ready = ready_by_kind[cfg.kind];

  always_comb begin
    mismatch = 1'b0;
    for (int lane = 0; lane < LANES_PER_SLICE; lane++) begin
      if (lane_ready_i[LANES_PER_SLICE*SLICE+lane] != lane0_ready) begin
        mismatch = 1'b1;
      end
    end
  end

  // GROUP START
  // Each slice evaluates the rule for its whole group from the group's own
  // fields, so every slice of the group starts at the same edge.
  logic [NUM_SLICES-1:0] phy_home;
  logic [NUM_SLICES-1:0] home_ready;
  logic [    INST_W-1:0] instances;
  logic [DELAY_W-1:0] delay_q, delay_d;
  logic group_ready;
  logic armed;
  logic start;

  assign instances = INST_W'(cfg.nphy) << cfg.kind;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      phy_home[slice] = (INST_W'(slice) >= INST_W'(cfg.base))
          && (INST_W'(slice) < INST_W'(cfg.base) + instances)
          && ((SLICE_IDX_W'(slice) & kind_mask(cfg.kind)) == '0);
      home_ready[slice] = lane_ready_i[LANES_PER_SLICE*slice];
    end
  end

  assign group_ready = &(home_ready | ~phy_home);
  assign armed = delay_q == DELAY_W'(TX_START_DELAY - 1);
  assign start = armed && group_ready;

  always_comb begin
    delay_d = delay_q;
    if (!enable) begin
      delay_d = '0;
    end else if (!armed) begin
      delay_d = delay_q + DELAY_W'(1);
    end
  end

  // ADVANCE AND SKID LEVEL
  logic running_q, running_d;
  logic adv_q, adv_d;
  logic [LEVEL_W-1:0] level_q, level_d;
  logic [DEPTH_W-1:0] depth_q, depth_d;  // advances since the start, up to 5
  logic pipe_full;
  logic push;
  logic pop;
  logic pop_taken;

  assign pipe_full = depth_q == DEPTH_W'(TX_WORD_STAGES - 1);
  assign push      = adv_q && pipe_full;
  assign pop       = running_q && lane0_ready;
  assign pop_taken = pop && (level_q != '0);

  always_comb begin
    running_d = enable && (running_q || start);

    level_d   = level_q + LEVEL_W'(push) - LEVEL_W'(pop_taken);
    if (!enable) begin
      level_d = '0;
    end

    depth_d = depth_q;
    if (!enable) begin
      depth_d = '0;
    end else if (adv_q && !pipe_full) begin
      depth_d = depth_q + DEPTH_W'(1);
    end

    adv_d = running_d && (level_d <= LEVEL_W'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q   <= '0;
      running_q <= 1'b0;
      adv_q     <= 1'b0;
      level_q   <= '0;
      depth_q   <= '0;
    end else begin
      delay_q   <= delay_d;
      running_q <= running_d;
      adv_q     <= adv_d;
      level_q   <= level_d;
      depth_q   <= depth_d;
    end
  end

  // PERIOD CONSTANTS
  // 257M is M in both bytes.
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] period_m6_q;
  logic [PERIOD_W-1:0] m257;

  assign m257 = PERIOD_W'({cfg.m, cfg.m});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q    <= '0;
      period_m6_q <= '0;
    end else if (!enable) begin
      period_q    <= '0;
      period_m6_q <= '0;
    end else begin
      period_q    <= m257 + PERIOD_W'(MARKER_SYMS);
      period_m6_q <= m257 + PERIOD_W'(MARKER_SYMS - SYMS_PER_WORD);
    end
  end

  // PERIOD POSITION
  // The position and the symbols left in the period step side by side. The
  // wrap flag for the next word comes from the current remainder, so the
  // decode never waits on the modulo step.
  logic [PERIOD_W-1:0] pos_q, pos_d;
  logic [PERIOD_W-1:0] remain_q, remain_d;  // P - pos
  logic wrap_q, wrap_d;  // pos + 6 reaches the next period
  logic [COUNT_W-1:0] count_q, count_d;
  logic [MFAS_W-1:0] mfas_q, mfas_d;
  logic [SYM_POS_W-1:0] head;  // first position of the next period

  assign head = SYM_POS_W'(SYMS_PER_WORD) - remain_q[SYM_POS_W-1:0];

  always_comb begin
    pos_d    = pos_q;
    remain_d = remain_q;
    wrap_d   = wrap_q;
    count_d  = count_q;
    mfas_d   = mfas_q;

    if (!running_q) begin
      pos_d    = '0;
      remain_d = period_q;
      wrap_d   = 1'b0;
      count_d  = TX_COUNT_START;
      mfas_d   = TX_MFAS_START;
    end else if (adv_q) begin
      if (wrap_q) begin
        pos_d    = PERIOD_W'(head);
        remain_d = period_m6_q + remain_q;
        wrap_d   = 1'b0;
        count_d  = count_q + COUNT_W'(1);
        mfas_d   = mfas_q + MFAS_W'(1);
      end else begin
        pos_d    = pos_q + PERIOD_W'(SYMS_PER_WORD);
        remain_d = remain_q - PERIOD_W'(SYMS_PER_WORD);
        wrap_d   = remain_q <= PERIOD_W'(2 * SYMS_PER_WORD);
      end
    end

    if (!enable) begin
      pos_d    = '0;
      remain_d = '0;
      wrap_d   = 1'b0;
      count_d  = '0;
      mfas_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q    <= '0;
      remain_q <= '0;
      wrap_q   <= 1'b0;
      count_q  <= '0;
      mfas_q   <= '0;
    end else begin
      pos_q    <= pos_d;
      remain_q <= remain_d;
      wrap_q   <= wrap_d;
      count_q  <= count_d;
      mfas_q   <= mfas_d;
    end
  end

  // WORD DECODE
  localparam int unsigned LAST_MARKER_ONLY = MARKER_SYMS - SYMS_PER_WORD;  // 6

  logic         [MK_IDX_W-1:0] pos_low;
  logic                        near_start;
  logic                        marker_lead;
  logic                        marker_only;
  logic                        frame_start;
  logic                        marker_tail;
  kpf_tx_word_t                word_d;

  assign pos_low = pos_q[MK_IDX_W-1:0];
  assign near_start = pos_q[PERIOD_W-1:MK_IDX_W] == '0;
  assign marker_lead = near_start && (pos_low < MK_IDX_W'(MARKER_SYMS));
  assign marker_only = near_start && (pos_low <= MK_IDX_W'(LAST_MARKER_ONLY));
  assign frame_start = near_start && (pos_low > MK_IDX_W'(LAST_MARKER_ONLY))
      && (pos_low <= MK_IDX_W'(MARKER_SYMS));
  assign marker_tail = wrap_q && (remain_q[SYM_POS_W-1:0] != SYM_POS_W'(SYMS_PER_WORD));

  always_comb begin
    word_d          = '0;
    word_d.valid    = 1'b1;
    word_d.sof      = frame_start;
    word_d.mk_lead  = marker_lead;
    word_d.mk_first = marker_lead ? pos_low : '0;
    word_d.count    = marker_tail ? count_q + COUNT_W'(1) : count_q;

    if (marker_only) begin
      word_d.payload = '0;
    end else if (marker_lead) begin
      word_d.payload = PAY_W'(pos_low - MK_IDX_W'(LAST_MARKER_ONLY));
    end else if (marker_tail) begin
      word_d.payload = remain_q[PAY_W-1:0];
    end else begin
      word_d.payload = PAY_W'(SYMS_PER_WORD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_o <= '0;
    end else if (!enable) begin
      word_o <= '0;
    end else if (adv_q) begin
      word_o <= word_d;
    end
  end

  // SLIP
  // Own advances minus those of the group's first PHY, one step per edge at most.
  logic signed [SLIP_W-1:0] slip_q, slip_d;
  logic alarm_q, alarm_d;
  logic first_adv;
  logic slip_up;
  logic slip_down;

  assign first_adv = adv_i[cfg.base];
  assign slip_up   = adv_q && !first_adv && (slip_q != SLIP_MAX);
  assign slip_down = !adv_q && first_adv && (slip_q != SLIP_MIN);

  always_comb begin
    slip_d = slip_q;
    if (slip_up) begin
      slip_d = slip_q + SLIP_W'(1);
    end else if (slip_down) begin
      slip_d = slip_q - SLIP_W'(1);
    end
    alarm_d = alarm_q || (slip_d > SLIP_HIGH) || (slip_d < SLIP_LOW);

    if (!enable) begin
      slip_d  = '0;
      alarm_d = 1'b0;
    end
  end

  // The mismatch status is one cycle late to keep the ready inputs off the
  // counters. It is not cleared by the enable, so the last running cycle
  // (Edq + 1) still reaches the CSR.
  logic mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_q     <= '0;
      alarm_q    <= 1'b0;
      mismatch_q <= 1'b0;
    end else begin
      slip_q     <= slip_d;
      alarm_q    <= alarm_d;
      mismatch_q <= running_q && mismatch;
    end
  end

  // OUTPUTS
  assign adv_o               = adv_q;
  assign pop_o               = pop;
  assign running_o           = running_q;
  assign level_o             = level_q;
  assign mfas_o              = mfas_q;
  assign status_o.running    = running_q;
  assign status_o.mismatch   = mismatch_q;
  assign status_o.slip_alarm = alarm_q;

  // CHECKS
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^cfg.group;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (slice != SLICE) begin
        unused_inputs ^= ^slice_cfg_i[slice];
        unused_inputs ^= ^lane_ready_i[LANES_PER_SLICE*slice+1+:LANES_PER_SLICE-1];
      end
    end
  end

  // The fields of the slice are those of its group in every running cycle,
  // the cycle after EN falls included. A BASE above the slice wraps the
  // offset to 121 or more, above any instance count.
  logic [INST_W-1:0] offset;
  logic              in_group;

  assign offset   = INST_W'(SLICE) - INST_W'(cfg.base);
  assign in_group = offset < instances;

  // Markers in the word from the layout fields
  logic [PAY_W-1:0] word_markers;

  always_comb begin
    if (word_o.payload == PAY_W'(SYMS_PER_WORD)) begin
      word_markers = '0;
    end else if (!word_o.mk_lead) begin
      word_markers = PAY_W'(SYMS_PER_WORD) - word_o.payload;
    end else if (word_o.mk_first <= MK_IDX_W'(LAST_MARKER_ONLY)) begin
      word_markers = PAY_W'(SYMS_PER_WORD);
    end else begin
      word_markers = PAY_W'(MK_IDX_W'(MARKER_SYMS) - word_o.mk_first);
    end
  end

  `KPF_ASSERT(a_position_range, running_q |-> (pos_q < period_q))
  `KPF_ASSERT(a_position_remain, running_q |-> (pos_q + remain_q == period_q))
  `KPF_ASSERT(a_wrap_flag, running_q |-> (wrap_q == (remain_q <= PERIOD_W'(SYMS_PER_WORD))))
  `KPF_ASSERT(a_word_symbols,
              word_o.valid |-> (word_o.payload + word_markers == PAY_W'(SYMS_PER_WORD)))
  `KPF_ASSERT(a_tail_from_zero, (word_o.valid && !word_o.mk_lead) |-> (word_o.mk_first == '0))
  `KPF_ASSERT(a_advance_running, adv_q |-> running_q)
  `KPF_ASSERT(a_level_range, level_q <= LEVEL_W'(TX_SKID_DEPTH))
  `KPF_ASSERT(a_level_zero_idle, !running_q |-> (level_q == '0))
  `KPF_ASSERT(a_alarm_held, (alarm_q && enable) |=> alarm_q)
  `KPF_ASSERT(a_running_in_group, running_q |-> in_group)
  `KPF_COVER(c_period_wrap, adv_q && wrap_q)
  `KPF_COVER(c_level_full, level_q == LEVEL_W'(TX_SKID_DEPTH))
  `KPF_COVER(c_slip_alarm, alarm_d && !alarm_q)

endmodule
