// Instance alignment state of one group: member check, target MFAS, fill, lockstep read and aborts.
module kpf_inst_align_grp
  import kpf_pkg::*;
#(
    parameter int unsigned SLICES = NUM_SLICES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic [SLICES-1:0] member_i,
    input logic [3:0] inst_count_i,  // I, 1 to 8
    input logic [MFAS_W-1:0] first_mfas_i,  // live MFAS tag of slot BASE
    // Member check, one register after the tags
    input logic [SLICES-1:0] alive_i,
    input logic [SLICES-1:0] id_ok_i,
    input logic [SLICES-1:0][SLICES-1:0] mid_hot_i,
    // Live member faults
    input logic [SLICES-1:0] lost_i,
    input logic [SLICES-1:0] id_bad_i,
    // Slot FIFOs
    input logic [SLICES-1:0] started_i,
    input logic [SLICES-1:0] lag_over_i,
    input logic [SLICES-1:0] hold_i,
    input logic [SLICES-1:0] full_i,
    input logic [SLICES-1:0] push_i,  // offered, before the full check
    output kpf_grp_state_e state_o,
    output logic [MFAS_W-1:0] target_o,
    output logic arm_o,  // WAIT to ARM, take the member IDs
    output logic read_o,  // pop every member slot
    output logic deliver_o,  // present the popped blocks, unless the group stops
    output logic flush_next_o,  // the slots flush in the next cycle
    output kpf_inst_status_t status_o,
    output kpf_inst_event_t event_o
);

  `include "kpf_assert.svh"

  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_SETTLED = 2'd2;  // member check pipeline depth

  kpf_grp_state_e state_q, state_d;
  logic [AGE_W-1:0] wait_age_q, wait_age_d;
  logic [MFAS_W-1:0] target_q, target_d;
  logic member_err_q, member_err_d;
  logic all_alive_q;
  logic ids_ok_q;
  logic fault_q;
  logic fault_id_q;
  kpf_inst_event_t event_q;

  // MEMBER CHECK
  // Every member has a MID below I, and together they cover 0 to I - 1, so
  // the MIDs are all different.
  logic any_member;
  logic [SLICES-1:0] mid_seen;
  logic [SLICES-1:0] mid_needed;
  logic all_alive_d;
  logic ids_ok_d;

  assign any_member = |member_i;

  always_comb begin
    mid_seen = '0;
    for (int s = 0; s < SLICES; s++) begin
      if (member_i[s]) begin
        mid_seen |= mid_hot_i[s];
      end
    end
    for (int j = 0; j < SLICES; j++) begin
      mid_needed[j] = (j < int'(inst_count_i));
    end
  end

  assign all_alive_d = any_member && ((alive_i | ~member_i) == '1);
  assign ids_ok_d = ((id_ok_i | ~member_i) == '1) && ((mid_seen & mid_needed) == mid_needed);

  // FILL AND READ
  logic active;
  logic all_started;
  logic all_hold;
  logic read_raw;
  logic lag_alarm;
  logic overflow;
  logic skew_alarm;
  logic abort;

  assign active = (state_q != GRP_WAIT);
  assign all_started = ((started_i | ~member_i) == '1);
  assign all_hold = ((hold_i | ~member_i) == '1);
  assign read_raw = ((state_q == GRP_FILL) || (state_q == GRP_RUN)) && any_member && all_hold;

  // The lag is counted by each slot from its target OH block. Any count past
  // the limit while a slot has not started means the lag cannot pass.
  assign lag_alarm = (state_q == GRP_FILL) && !all_started && |(lag_over_i & member_i);

  // Blocks that arrive with gaps on one PHY can still grow the lag in RUN.
  // A push into a full FIFO is then taken as a skew alarm, before it writes.
  assign overflow = |(push_i & full_i & member_i) && !read_raw;

  assign skew_alarm = active && (lag_alarm || overflow);
  assign abort = active && (fault_q || skew_alarm);

  // STATE MACHINE
  always_comb begin
    state_d      = state_q;
    wait_age_d   = wait_age_q;
    target_d     = target_q;
    member_err_d = member_err_q;
    case (state_q)
      GRP_WAIT: begin
        if (wait_age_q != AGE_SETTLED) begin
          wait_age_d = wait_age_q + 1'b1;
        end else if (all_alive_q && ids_ok_q) begin
          state_d      = GRP_ARM;
          member_err_d = 1'b0;
        end else begin
          member_err_d = all_alive_q;
        end
      end
      GRP_ARM: begin
        target_d = first_mfas_i + MFAS_W'(TARGET_MFAS_AHEAD);
        state_d  = GRP_FILL;
      end
      GRP_FILL: begin
        if (read_raw) begin
          state_d = GRP_RUN;
        end
      end
      default: ;
    endcase
    if (abort) begin
      state_d    = GRP_WAIT;
      wait_age_d = '0;
      if (fault_q && fault_id_q) begin
        member_err_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= GRP_WAIT;
      wait_age_q   <= '0;
      target_q     <= '0;
      member_err_q <= 1'b0;
      all_alive_q  <= 1'b0;
      ids_ok_q     <= 1'b0;
      fault_q      <= 1'b0;
      fault_id_q   <= 1'b0;
      event_q      <= '0;
    end else if (!en_i) begin
      state_q      <= GRP_WAIT;
      wait_age_q   <= '0;
      target_q     <= '0;
      member_err_q <= 1'b0;
      all_alive_q  <= 1'b0;
      ids_ok_q     <= 1'b0;
      fault_q      <= 1'b0;
      fault_id_q   <= 1'b0;
      event_q      <= '0;
    end else begin
      state_q            <= state_d;
      wait_age_q         <= wait_age_d;
      target_q           <= target_d;
      member_err_q       <= member_err_d;
      all_alive_q        <= all_alive_d;
      ids_ok_q           <= ids_ok_d;
      fault_q            <= active && |((lost_i | id_bad_i) & member_i);
      fault_id_q         <= active && |(id_bad_i & member_i);
      event_q.skew_alarm <= skew_alarm;
      event_q.member_err <= member_err_d && !member_err_q;
    end
  end

  assign state_o  = state_q;
  assign target_o = target_q;
  assign arm_o    = en_i && (state_q == GRP_WAIT) && (state_d == GRP_ARM);
  assign read_o   = read_raw;
  assign deliver_o = en_i && read_raw && !abort;

  // The slot flush is a register, set from the state that follows this cycle
  assign flush_next_o = !en_i || (state_d == GRP_WAIT) || (state_d == GRP_ARM);

  always_comb begin
    status_o            = '0;
    status_o.state      = state_q;
    status_o.member_err = member_err_q;
  end

  assign event_o = event_q;

  // CHECKS
  `KPF_ASSERT(a_run_all_started, (state_q == GRP_RUN) |-> all_started)
  `KPF_ASSERT(a_read_all_hold, read_o |-> all_hold && all_started)
  `KPF_ASSERT(a_no_push_outside_fill,
              |(push_i & member_i) |-> (state_q == GRP_FILL) || (state_q == GRP_RUN))
  `KPF_ASSERT(a_wait_quiet, (state_q == GRP_WAIT) |-> !read_o)
  `KPF_ASSERT(a_member_err_in_wait, member_err_q |-> (state_q == GRP_WAIT))
  `KPF_ASSERT(a_disabled_idle, !en_i |=> (state_q == GRP_WAIT) && !member_err_q)

endmodule
