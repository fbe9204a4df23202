// Slot overhead check: frame and multiframe alignment, defects and captured OH fields.
module kpf_oh_extract
  import kpf_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  kpf_slice_cfg_t   slice_cfg_i,
    input  kpf_blk_t         blk_i,
    input  logic             teardown_i,
    output kpf_blk_t         blk_o,
    output kpf_oh_tag_t      tag_o,
    output kpf_slot_status_t status_o,
    output kpf_slot_event_t  event_o
);

  `include "kpf_assert.svh"

  localparam int unsigned PERIOD_W = 17;  // P is at most 65,547
  localparam int unsigned FAW_W = 32;
  localparam int unsigned RSVD_W = 32;
  localparam int unsigned RUN_W = 3;
  localparam int unsigned TICK_W = 2;
  localparam logic [PERIOD_W-1:0] SYMS_PER_CYCLE = PERIOD_W'(SYMS_PER_WORD);

  logic enable;
  logic cfg_unused;  // only EN and M are used here

  assign enable = slice_cfg_i.en;
  assign cfg_unused = ^{slice_cfg_i.base, slice_cfg_i.nphy, slice_cfg_i.kind, slice_cfg_i.group};

  // STAGE 1: FAW
  kpf_blk_t blk1_q;
  logic     teardown1_q;
  logic     faw_ok1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk1_q      <= '0;
      teardown1_q <= 1'b0;
      faw_ok1_q   <= 1'b0;
    end else begin
      blk1_q.valid <= enable && blk_i.valid;
      blk1_q.sof   <= blk_i.sof;
      blk1_q.err   <= blk_i.err;
      blk1_q.data  <= blk_i.data;
      teardown1_q  <= enable && teardown_i;
      faw_ok1_q    <= (blk_i.data[OH_FAW_LSB+:FAW_W] == OH_FAW);
    end
  end

  // STAGE 2: CRC
  kpf_blk_t blk2_q;
  logic     teardown2_q;
  logic     faw_ok2_q;
  logic     crc_ok2;

  kpf_oh_extract_crc u_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (blk_i.valid && blk_i.sof),
      .data_i  (blk_i.data),
      .crc_ok_o(crc_ok2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk2_q      <= '0;
      teardown2_q <= 1'b0;
      faw_ok2_q   <= 1'b0;
    end else begin
      blk2_q       <= blk1_q;
      blk2_q.valid <= enable && blk1_q.valid;
      teardown2_q  <= enable && teardown1_q;
      faw_ok2_q    <= faw_ok1_q;
    end
  end

  // OH BLOCK CLASSES
  logic oh_checked;
  logic faw_good;
  logic faw_bad;
  logic crc_good;
  logic crc_bad;
  logic [MFAS_W-1:0] rx_mfas;

  assign oh_checked = blk2_q.valid && blk2_q.sof && !blk2_q.err;
  assign faw_good = oh_checked && faw_ok2_q;
  assign faw_bad = oh_checked && !faw_ok2_q;
  assign crc_good = oh_checked && crc_ok2;
  assign crc_bad = oh_checked && !crc_ok2;
  assign rx_mfas = blk2_q.data[OH_MFAS_LSB+:MFAS_W];

  // FRAME ALIGNMENT
  logic in_frame_q, in_frame_d;
  logic [RUN_W-1:0] faw_run_q, faw_run_d;  // good FAWs in OOF, bad FAWs in IF

  always_comb begin
    in_frame_d = in_frame_q;
    faw_run_d  = faw_run_q;
    if (!enable || teardown2_q) begin
      in_frame_d = 1'b0;
      faw_run_d  = '0;
    end else if (in_frame_q) begin
      if (faw_good) begin
        faw_run_d = '0;
      end else if (faw_bad) begin
        faw_run_d = faw_run_q + 1'b1;
        if (faw_run_d == RUN_W'(FAW_BAD_TO_OOF)) begin
          in_frame_d = 1'b0;
          faw_run_d  = '0;
        end
      end
    end else begin
      if (faw_bad) begin
        faw_run_d = '0;
      end else if (faw_good) begin
        faw_run_d = faw_run_q + 1'b1;
        if (faw_run_d == RUN_W'(FAW_GOOD_TO_IF)) begin
          in_frame_d = 1'b1;
          faw_run_d  = '0;
        end
      end
    end
  end

  // MULTIFRAME ALIGNMENT
  // Only OH blocks that arrive while the slot is already in frame count. The
  // block that ends IM does not open the next pair.
  logic in_mf_q, in_mf_d;
  logic [MFAS_W-1:0] exp_mfas_q, exp_mfas_d;
  logic [MFAS_W-1:0] prev_mfas_q, prev_mfas_d;
  logic prev_good_q, prev_good_d;
  logic [RUN_W-1:0] mfas_run_q, mfas_run_d;  // CRC-good mismatches in IM

  always_comb begin
    in_mf_d     = in_mf_q;
    exp_mfas_d  = exp_mfas_q;
    prev_mfas_d = prev_mfas_q;
    prev_good_d = prev_good_q;
    mfas_run_d  = mfas_run_q;
    if (!in_frame_d || !in_frame_q) begin
      in_mf_d     = 1'b0;
      exp_mfas_d  = '0;
      prev_mfas_d = '0;
      prev_good_d = 1'b0;
      mfas_run_d  = '0;
    end else begin
      if (crc_good) begin
        prev_mfas_d = rx_mfas;
        prev_good_d = 1'b1;
      end else if (crc_bad) begin
        prev_good_d = 1'b0;
      end

      if (in_mf_q) begin
        if (blk2_q.valid && blk2_q.sof) begin
          exp_mfas_d = exp_mfas_q + 1'b1;
        end
        if (crc_good) begin
          if (rx_mfas == exp_mfas_d) begin
            mfas_run_d = '0;
          end else begin
            mfas_run_d = mfas_run_q + 1'b1;
            if (mfas_run_d == RUN_W'(MFAS_BAD_TO_OOM)) begin
              in_mf_d     = 1'b0;
              exp_mfas_d  = '0;
              mfas_run_d  = '0;
              prev_good_d = 1'b0;
            end
          end
        end
      end else if (crc_good && prev_good_q && (rx_mfas == prev_mfas_q + 1'b1)) begin
        in_mf_d    = 1'b1;
        exp_mfas_d = rx_mfas;
        mfas_run_d = '0;
      end
    end
  end

  // CAPTURED FIELDS
  logic cap_valid_q, cap_valid_d;
  logic ids_valid_q, ids_valid_d;
  logic [MFAS_W-1:0] cap_mfas_q, cap_mfas_d;
  logic [GID_W-1:0] cap_gid_q, cap_gid_d;
  logic [MID_W-1:0] cap_mid_q, cap_mid_d;
  logic [RSVD_W-1:0] cap_rsvd_q, cap_rsvd_d;

  always_comb begin
    cap_valid_d = cap_valid_q;
    ids_valid_d = ids_valid_q;
    cap_mfas_d  = cap_mfas_q;
    cap_gid_d   = cap_gid_q;
    cap_mid_d   = cap_mid_q;
    cap_rsvd_d  = cap_rsvd_q;
    if (crc_good) begin
      cap_valid_d = 1'b1;
      ids_valid_d = 1'b1;
      cap_mfas_d  = rx_mfas;
      cap_gid_d   = blk2_q.data[OH_GID_LSB+:GID_W];
      cap_mid_d   = blk2_q.data[OH_MID_LSB+:MID_W];
      cap_rsvd_d  = blk2_q.data[OH_RSVD_LSB+:RSVD_W];
    end
    if (!in_frame_d && (in_frame_q || teardown2_q)) begin
      ids_valid_d = 1'b0;
    end
    if (!enable) begin
      cap_valid_d = 1'b0;
      ids_valid_d = 1'b0;
      cap_mfas_d  = '0;
      cap_gid_d   = '0;
      cap_mid_d   = '0;
      cap_rsvd_d  = '0;
    end
  end

  // FRAME TIMER
  logic [PERIOD_W-1:0] period_m6_q, period_m6_d;  // P - 6
  logic [PERIOD_W-1:0] timer_q, timer_d;
  logic tick;

  assign period_m6_d = PERIOD_W'({slice_cfg_i.m, slice_cfg_i.m}) + PERIOD_W'(MARKER_SYMS - SYMS_PER_WORD);
  assign tick = (timer_q >= period_m6_q);

  always_comb begin
    if (!enable) begin
      timer_d = '0;
    end else if (tick) begin
      timer_d = timer_q - period_m6_q;
    end else begin
      timer_d = timer_q + SYMS_PER_CYCLE;
    end
  end

  // DEFECTS
  logic [TICK_W-1:0] frame_ticks_q, frame_ticks_d;
  logic [TICK_W-1:0] mf_ticks_q, mf_ticks_d;
  logic lof_q, lof_d;
  logic lom_q, lom_d;

  function automatic logic [TICK_W-1:0] tick_count(logic changed, logic tick_now,
                                                   logic [TICK_W-1:0] ticks);
    if (changed) begin
      return '0;
    end else if (tick_now && (ticks != TICK_W'(DEFECT_TICKS))) begin
      return ticks + 1'b1;
    end
    return ticks;
  endfunction

  always_comb begin
    frame_ticks_d = tick_count(in_frame_d != in_frame_q, tick, frame_ticks_q);
    mf_ticks_d    = tick_count(in_mf_d != in_mf_q, tick, mf_ticks_q);
    lof_d         = lof_q;
    lom_d         = lom_q;
    if (frame_ticks_d == TICK_W'(DEFECT_TICKS)) begin
      lof_d = !in_frame_d;
    end
    if (mf_ticks_d == TICK_W'(DEFECT_TICKS)) begin
      lom_d = !in_mf_d;
    end
    if (!enable) begin
      frame_ticks_d = '0;
      mf_ticks_d    = '0;
      lof_d         = 1'b0;
      lom_d         = 1'b0;
    end
  end

  // STATE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q    <= 1'b0;
      faw_run_q     <= '0;
      in_mf_q       <= 1'b0;
      exp_mfas_q    <= '0;
      prev_mfas_q   <= '0;
      prev_good_q   <= 1'b0;
      mfas_run_q    <= '0;
      cap_valid_q   <= 1'b0;
      ids_valid_q   <= 1'b0;
      cap_mfas_q    <= '0;
      cap_gid_q     <= '0;
      cap_mid_q     <= '0;
      cap_rsvd_q    <= '0;
      period_m6_q   <= '0;
      timer_q       <= '0;
      frame_ticks_q <= '0;
      mf_ticks_q    <= '0;
      lof_q         <= 1'b0;
      lom_q         <= 1'b0;
    end else begin
      in_frame_q <= in_frame_d;
      faw_run_q <= faw_run_d;
      in_mf_q <= in_mf_d;
      exp_mfas_q <= exp_mfas_d;
      prev_mfas_q <= prev_mfas_d;
      prev_good_q <= prev_good_d;
      mfas_run_q <= mfas_run_d;
      cap_valid_q <= cap_valid_d;
      ids_valid_q <= ids_valid_d;
      cap_mfas_q <= cap_mfas_d;
      cap_gid_q <= cap_gid_d;
      cap_mid_q <= cap_mid_d;
      cap_rsvd_q <= cap_rsvd_d;
      period_m6_q <= period_m6_d;
      timer_q <= timer_d;
      frame_ticks_q <= frame_ticks_d;
      mf_ticks_q <= mf_ticks_d;
      lof_q <= lof_d;
      lom_q <= lom_d;
    end
  end

  // OUTPUT STAGE
  kpf_blk_t blk_q;
  logic teardown_q;
  kpf_slot_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q      <= '0;
      teardown_q <= 1'b0;
      event_q    <= '0;
    end else begin
      blk_q            <= blk2_q;
      blk_q.valid      <= enable && blk2_q.valid;
      teardown_q       <= enable && teardown2_q;
      event_q.crc_err  <= enable && crc_bad;
      event_q.lof_rise <= enable && lof_d && !lof_q;
      event_q.lom_rise <= enable && lom_d && !lom_q;
    end
  end

  assign blk_o = blk_q;

  always_comb begin
    tag_o           = '0;
    tag_o.teardown  = teardown_q;
    tag_o.in_frame  = in_frame_q;
    tag_o.in_mf     = in_mf_q;
    tag_o.ids_valid = ids_valid_q;
    tag_o.mfas      = exp_mfas_q;
    tag_o.mid       = cap_mid_q;
    tag_o.gid       = cap_gid_q;
  end

  always_comb begin
    status_o          = '0;
    status_o.in_frame = in_frame_q;
    status_o.in_mf    = in_mf_q;
    status_o.lof      = lof_q;
    status_o.lom      = lom_q;
    status_o.exp_mfas = exp_mfas_q;
    status_o.oh_valid = cap_valid_q;
    status_o.oh_mfas  = cap_mfas_q;
    status_o.oh_gid   = cap_gid_q;
    status_o.oh_mid   = cap_mid_q;
    status_o.oh_rsvd  = cap_rsvd_q;
  end

  assign event_o = event_q;

  // CHECKS
  `KPF_ASSERT(a_mf_needs_frame, in_mf_q |-> in_frame_q)
  `KPF_ASSERT(a_ids_need_capture, ids_valid_q |-> cap_valid_q)
  `KPF_ASSERT(a_timer_below_period, enable && $past(enable) |-> timer_q <= period_m6_q + 5)
  `KPF_ASSERT(a_disabled_quiet, !enable |=> !blk_q.valid && !in_frame_q && !lof_q && !lom_q)
  `KPF_ASSERT(a_teardown_oof, teardown_q |-> !in_frame_q && !in_mf_q && !ids_valid_q)
  `KPF_ASSERT(a_mfas_zero_oom, !in_mf_q |-> exp_mfas_q == '0)
  `KPF_ASSERT(a_in_known, !$isunknown({blk_i.valid, teardown_i}))
  `KPF_ASSERT(a_sof_known, blk_i.valid |-> !$isunknown({blk_i.sof, blk_i.err}))

endmodule
