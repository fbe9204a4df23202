// Slot overhead of the ODU demapper: JC checks, TSO persistence and MSIM.
module kpf_odm_jc
  import kpf_odm_pkg::*;
#(
    parameter  int unsigned NUM_PORTS    = ODM_PORTS,
    parameter  int unsigned NUM_CHANNELS = ODM_CHANNELS,
    localparam int unsigned ENTRIES      = NUM_PORTS * SLOTS_PER_PORT
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  odm_lane_tag_t     [   NUM_PORTS-1:0]            tag_i,          // after edge e + 2
    input  logic              [   NUM_PORTS-1:0][BLK_W-1:0] data_i,
    input  odm_active_entry_t [   NUM_PORTS-1:0]            owner_i,
    input  odm_grp_evt_t      [   NUM_PORTS-1:0]            grp_evt_i,
    input  logic              [   NUM_PORTS-1:0]            port_leave_i,
    input  odm_active_entry_t [     ENTRIES-1:0]            active_i,       // after edge X + 2
    input  logic                                            csr_block_i,    // register block flag
    output odm_event_t        [   NUM_PORTS-1:0]            evt_o,          // after edge e + 3
    output odm_jc_result_t    [   NUM_PORTS-1:0]            jc_result_o,    // after edge e + 3
    output logic              [NUM_CHANNELS-1:0]            chan_msim_o,    // after edge e + 6
    output odm_slot_status_t  [     ENTRIES-1:0]            slot_status_o,  // after edge e + 6
    output logic                                            msim_event_o,   // after edge e + 5
    output logic              [NUM_CHANNELS-1:0]            jc_fail_o       // after edge e + 5
);

  `include "kpf_assert.svh"

  localparam int unsigned CRC8_W = 8;
  localparam int unsigned CRC5_W = 5;
  localparam int unsigned CM_FIELD_W = OH_CRC8_LSB - OH_CM_LSB;  // JC.CM and two reserved bits
  localparam int unsigned TSO_W = CHAN_W + 1;
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] COUNT_ACCEPT = 2'd3;
  localparam int unsigned STATUS_STAGES = STATUS_DELAY - 3;  // persistence is written at e + 3

  // Serial CRC register, lowest bit number first.
  function automatic logic [CRC8_W-1:0] crc8(logic [CM_FIELD_W-1:0] bits);
    logic [CRC8_W-1:0] crc;
    logic feedback;
    crc = CRC8_INIT;
    for (int b = 0; b < CM_FIELD_W; b++) begin
      feedback = crc[CRC8_W-1] ^ bits[b];
      crc = {crc[CRC8_W-2:0], 1'b0} ^ (CRC8_POLY & {CRC8_W{feedback}});
    end
    return crc;
  endfunction

  function automatic logic [CRC5_W-1:0] crc5(logic [D_W-1:0] bits);
    logic [CRC5_W-1:0] crc;
    logic feedback;
    crc = CRC5_INIT;
    for (int b = 0; b < D_W; b++) begin
      feedback = crc[CRC5_W-1] ^ bits[b];
      crc = {crc[CRC5_W-2:0], 1'b0} ^ (CRC5_POLY & {CRC5_W{feedback}});
    end
    return crc;
  endfunction

  // JC FIELDS
  logic    [NUM_PORTS-1:0]             oh_taken;
  logic    [NUM_PORTS-1:0]             jc_slot;
  logic    [NUM_PORTS-1:0]             tso_write;
  logic    [NUM_PORTS-1:0][ TSO_W-1:0] tso_value;  // valid, then channel
  logic    [NUM_PORTS-1:0][CRC8_W-1:0] crc8_received;
  logic    [NUM_PORTS-1:0][CRC5_W-1:0] crc5_received;
  logic    [NUM_PORTS-1:0][  CM_W-1:0] lane_pm;
  odm_jc_t [NUM_PORTS-1:0]             jc;

  always_comb begin
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      oh_taken[lane]  = tag_i[lane].valid && tag_i[lane].oh && tag_i[lane].taken;
      jc_slot[lane]   = oh_taken[lane] && owner_i[lane].valid && owner_i[lane].jc;
      tso_write[lane] = oh_taken[lane] && tag_i[lane].oh_good;
      tso_value[lane] = {data_i[lane][OH_TSO_VALID_BIT], data_i[lane][OH_TSO_LSB+:CHAN_W]};

      // The top CRC bit is sent first.
      for (int i = 0; i < CRC8_W; i++) begin
        crc8_received[lane][CRC8_W-1-i] = data_i[lane][OH_CRC8_LSB+i];
      end
      for (int i = 0; i < CRC5_W; i++) begin
        crc5_received[lane][CRC5_W-1-i] = data_i[lane][OH_CRC5_LSB+i];
      end

      lane_pm[lane] = '0;
      for (int group = 0; group < NUM_PORTS; group++) begin
        if (tag_i[lane].group == GROUP_W'(group)) begin
          lane_pm[lane] = grp_evt_i[group].pm;
        end
      end

      jc[lane].cm      = data_i[lane][OH_CM_LSB+:CM_W];
      jc[lane].d       = data_i[lane][OH_D_LSB+:D_W];
      jc[lane].crc8_ok = (crc8(data_i[lane][OH_CM_LSB+:CM_FIELD_W]) == crc8_received[lane]);
      jc[lane].crc5_ok = (crc5(data_i[lane][OH_D_LSB+:D_W]) == crc5_received[lane]);
      jc[lane].cm_ok   = (jc[lane].cm <= lane_pm[lane]);
    end
  end

  // EVENTS AND RESULTS
  odm_event_t     [NUM_PORTS-1:0] evt_d;
  odm_event_t     [NUM_PORTS-1:0] evt_q;
  odm_jc_result_t [NUM_PORTS-1:0] result_d;
  odm_jc_result_t [NUM_PORTS-1:0] result_q;

  always_comb begin
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      evt_d[lane].valid = jc_slot[lane] && tag_i[lane].oh_good;
      evt_d[lane].chan = owner_i[lane].chan;
      evt_d[lane].jc = jc[lane];

      result_d[lane].good = jc_slot[lane] && tag_i[lane].oh_good && jc[lane].crc8_ok
          && jc[lane].cm_ok;
      result_d[lane].failed = jc_slot[lane] && !result_d[lane].good;
      result_d[lane].chan = owner_i[lane].chan;
      result_d[lane].cm = jc[lane].cm;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q    <= '0;
      result_q <= '0;
    end else begin
      evt_q    <= evt_d;
      result_q <= result_d;
    end
  end

  assign evt_o       = evt_q;
  assign jc_result_o = result_q;

  // FAILED JC PULSES
  logic [NUM_CHANNELS-1:0] fail_d;
  logic [NUM_CHANNELS-1:0] fail_q;
  logic [NUM_CHANNELS-1:0] fail_out_q;

  always_comb begin
    fail_d = '0;
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        if (result_q[lane].failed && (result_q[lane].chan == CHAN_W'(chan))) begin
          fail_d[chan] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q     <= '0;
      fail_out_q <= '0;
    end else begin
      fail_q     <= fail_d;
      fail_out_q <= fail_q;
    end
  end

  assign jc_fail_o = fail_out_q;

  // TSO PERSISTENCE
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][  TSO_W-1:0] candidate_q;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][  TSO_W-1:0] candidate_d;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][COUNT_W-1:0] count_q;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][COUNT_W-1:0] count_d;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0]              accepted_q;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0]              accepted_d;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][  TSO_W-1:0] accepted_tso_q;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][  TSO_W-1:0] accepted_tso_d;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0]              entry_write;
  logic [NUM_PORTS-1:0]                                  lane_accept;

  always_comb begin
    lane_accept = '0;
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      for (int slot = 0; slot < SLOTS_PER_PORT; slot++) begin
        candidate_d[lane][slot] = candidate_q[lane][slot];
        count_d[lane][slot] = count_q[lane][slot];
        accepted_d[lane][slot] = accepted_q[lane][slot];
        accepted_tso_d[lane][slot] = accepted_tso_q[lane][slot];
        entry_write[lane][slot] = tso_write[lane] && (tag_i[lane].slot == SLOT_W'(slot));

        if (port_leave_i[lane]) begin
          candidate_d[lane][slot] = '0;
          count_d[lane][slot] = '0;
          accepted_d[lane][slot] = 1'b0;
          accepted_tso_d[lane][slot] = '0;
        end else if (entry_write[lane][slot]) begin
          candidate_d[lane][slot] = tso_value[lane];
          if ((count_q[lane][slot] == '0) || (candidate_q[lane][slot] != tso_value[lane])) begin
            count_d[lane][slot] = COUNT_W'(1);
          end else if (count_q[lane][slot] != COUNT_ACCEPT) begin
            count_d[lane][slot] = count_q[lane][slot] + COUNT_W'(1);
          end
          if (count_d[lane][slot] == COUNT_ACCEPT) begin
            accepted_d[lane][slot] = 1'b1;
            accepted_tso_d[lane][slot] = tso_value[lane];
            lane_accept[lane] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q    <= '0;
      count_q        <= '0;
      accepted_q     <= '0;
      accepted_tso_q <= '0;
    end else begin
      candidate_q    <= candidate_d;
      count_q        <= count_d;
      accepted_q     <= accepted_d;
      accepted_tso_q <= accepted_tso_d;
    end
  end

  // REGISTER RESET
  // The register reset empties the maps at L + 1, but the disable it causes
  // clears the persistence only at L + 4. The compared map is held at L + 2
  // and L + 3 to avoid an MSIM against the empty map. The owners follow the
  // empty map from L + 3, so the channels leave MSIM with their restart.
  logic csr_block_q;
  logic csr_block_prev_q;
  logic map_hold_q;  // after L + 1 and L + 2
  logic map_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_block_q      <= 1'b0;
      csr_block_prev_q <= 1'b0;
      map_hold_q       <= 1'b0;
      map_held_q       <= 1'b0;
    end else begin
      csr_block_q      <= csr_block_i;
      csr_block_prev_q <= csr_block_q;
      map_hold_q       <= (csr_block_i && !csr_block_q) || (csr_block_q && !csr_block_prev_q);
      map_held_q       <= map_hold_q;
    end
  end

  // SLOT MSIM
  // The active map moves at X + 2 and the persistence at e + 3, so the map
  // is delayed by one edge to give both the same latency.
  odm_active_entry_t [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] active_q;
  odm_active_entry_t [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] owner_q;  // in step with msim_q
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] msim_d;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] msim_q;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] msim_prev_q;
  logic [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] msim_out_q;
  logic msim_event_q;

  // Two unassigned values match whatever their channel bits.
  always_comb begin
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      for (int slot = 0; slot < SLOTS_PER_PORT; slot++) begin
        msim_d[lane][slot] = accepted_q[lane][slot]
            && ((accepted_tso_q[lane][slot][CHAN_W] != active_q[lane][slot].valid)
            || (active_q[lane][slot].valid
            && (accepted_tso_q[lane][slot][CHAN_W-1:0] != active_q[lane][slot].chan)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      owner_q      <= '0;
      msim_q       <= '0;
      msim_prev_q  <= '0;
      msim_out_q   <= '0;
      msim_event_q <= 1'b0;
    end else begin
      if (!map_hold_q) begin
        active_q <= active_i;
      end
      owner_q      <= map_held_q ? '0 : active_q;
      msim_q       <= msim_d;
      msim_prev_q  <= msim_q;
      msim_out_q   <= msim_prev_q;
      msim_event_q <= ((msim_q & ~msim_prev_q) != '0);
    end
  end

  assign msim_event_o = msim_event_q;

  // CHANNEL MSIM
  logic [NUM_CHANNELS-1:0] chan_msim_d;
  logic [NUM_CHANNELS-1:0] chan_msim_q;
  logic [NUM_CHANNELS-1:0] chan_msim_out_q;

  always_comb begin
    chan_msim_d = '0;
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      for (int slot = 0; slot < SLOTS_PER_PORT; slot++) begin
        for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
          if (msim_q[lane][slot] && owner_q[lane][slot].valid
              && (owner_q[lane][slot].chan == CHAN_W'(chan))) begin
            chan_msim_d[chan] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_msim_q     <= '0;
      chan_msim_out_q <= '0;
    end else begin
      chan_msim_q     <= chan_msim_d;
      chan_msim_out_q <= chan_msim_q;
    end
  end

  assign chan_msim_o = chan_msim_out_q;

  // SLOT STATUS
  // The accepted TSO is kept a second time, written by the same requests
  // three edges later, instead of passing every entry through three stages.
  logic [STATUS_STAGES-1:0][     NUM_PORTS-1:0]             leave_delay_q;
  logic [STATUS_STAGES-1:0][     NUM_PORTS-1:0]             accept_delay_q;
  logic [STATUS_STAGES-1:0][     NUM_PORTS-1:0][SLOT_W-1:0] slot_delay_q;
  logic [STATUS_STAGES-1:0][     NUM_PORTS-1:0][ TSO_W-1:0] tso_delay_q;
  logic [    NUM_PORTS-1:0][SLOTS_PER_PORT-1:0]             status_accepted_q;
  logic [    NUM_PORTS-1:0][SLOTS_PER_PORT-1:0][ TSO_W-1:0] status_tso_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_delay_q  <= '0;
      accept_delay_q <= '0;
      slot_delay_q   <= '0;
      tso_delay_q    <= '0;
    end else begin
      leave_delay_q[0]  <= port_leave_i;
      accept_delay_q[0] <= lane_accept;
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        slot_delay_q[0][lane] <= tag_i[lane].slot;
      end
      tso_delay_q[0] <= tso_value;
      for (int stage = 1; stage < STATUS_STAGES; stage++) begin
        leave_delay_q[stage]  <= leave_delay_q[stage-1];
        accept_delay_q[stage] <= accept_delay_q[stage-1];
        slot_delay_q[stage]   <= slot_delay_q[stage-1];
        tso_delay_q[stage]    <= tso_delay_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_accepted_q <= '0;
      status_tso_q      <= '0;
    end else begin
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        for (int slot = 0; slot < SLOTS_PER_PORT; slot++) begin
          if (leave_delay_q[STATUS_STAGES-1][lane]) begin
            status_accepted_q[lane][slot] <= 1'b0;
            status_tso_q[lane][slot]      <= '0;
          end else if (accept_delay_q[STATUS_STAGES-1][lane]
              && (slot_delay_q[STATUS_STAGES-1][lane] == SLOT_W'(slot))) begin
            status_accepted_q[lane][slot] <= 1'b1;
            status_tso_q[lane][slot]      <= tso_delay_q[STATUS_STAGES-1][lane];
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      for (int slot = 0; slot < SLOTS_PER_PORT; slot++) begin
        slot_status_o[lane*SLOTS_PER_PORT+slot].msim = msim_out_q[lane][slot];
        slot_status_o[lane*SLOTS_PER_PORT+slot].accepted = status_accepted_q[lane][slot];
        slot_status_o[lane*SLOTS_PER_PORT+slot].tso_valid = status_tso_q[lane][slot][CHAN_W];
        slot_status_o[lane*SLOTS_PER_PORT+slot].tso_chan = status_tso_q[lane][slot][CHAN_W-1:0];
      end
    end
  end

  // UNUSED
  logic unused_inputs;

  always_comb begin
    unused_inputs = 1'b0;
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      unused_inputs ^= ^{
        data_i[lane][BLK_W-1:OH_CRC5_LSB+CRC5_W],
        data_i[lane][OH_TSO_VALID_BIT-1:OH_TSO_LSB+CHAN_W],
        data_i[lane][OH_TSO_LSB-1:0],
        tag_i[lane].err,
        tag_i[lane].grouped,
        tag_i[lane].member,
        tag_i[lane].run,
        grp_evt_i[lane].mf_start,
        grp_evt_i[lane].round_end,
        grp_evt_i[lane].leave
      };
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      unused_inputs ^= active_i[entry].jc;
    end
  end

  // CHECKS
  logic [NUM_CHANNELS-1:0][NUM_PORTS-1:0] chan_results;  // by channel, then lane

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        chan_results[chan][lane] = (result_d[lane].good || result_d[lane].failed)
            && (result_d[lane].chan == CHAN_W'(chan));
      end
    end
  end

  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan_check
    `KPF_ASSERT(a_one_jc_per_channel, $onehot0(chan_results[chan]))
  end

  for (genvar lane = 0; lane < NUM_PORTS; lane++) begin : g_lane_check
    `KPF_ASSERT(a_event_on_oh_lane, evt_d[lane].valid |-> (tag_i[lane].oh && tag_i[lane].taken))
    `KPF_ASSERT(a_good_or_failed, !(result_d[lane].good && result_d[lane].failed))
    `KPF_ASSERT(a_leave_without_write, port_leave_i[lane] |-> !tso_write[lane])
  end

  // The copy for the status lags by three edges, so it is compared only
  // once three edges have passed out of reset.
  `KPF_ASSERT(a_status_follows, ({$past(rst_ni, 1), $past(rst_ni, 2), $past(rst_ni, 3)
                                } === 3'b111) |-> ({status_accepted_q, status_tso_q} == $past
                                ({accepted_q, accepted_tso_q}, 3)))

  for (genvar lane = 0; lane < NUM_PORTS; lane++) begin : g_entry_check
    for (genvar slot = 0; slot < SLOTS_PER_PORT; slot++) begin : g_slot
      `KPF_ASSERT(a_accepted_has_count, accepted_q[lane][slot] |-> (count_q[lane][slot] != '0))
    end
  end

`ifndef SYNTHESIS
  // From L + 2 on, only a change of the accepted TSO may move MSIM.
  for (genvar lane = 0; lane < NUM_PORTS; lane++) begin : g_reset_check
    for (genvar slot = 0; slot < SLOTS_PER_PORT; slot++) begin : g_slot
      logic [TSO_W:0] persistence;
      assign persistence = {accepted_q[lane][slot], accepted_tso_q[lane][slot]};
      `KPF_ASSERT(a_register_reset_keeps_msim,
                  (csr_block_prev_q && $stable(persistence)) |-> $stable(msim_d[lane][slot]))
    end
  end
`endif

endmodule
