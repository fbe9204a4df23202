// Instance alignment: per-slot FIFOs read in lockstep per group and routed to ports by member ID.
module kpf_inst_align
  import kpf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_i,
    input  kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg_i,
    input  kpf_blk_t         [NUM_SLICES-1:0] blk_i,
    input  kpf_oh_tag_t      [NUM_SLICES-1:0] tag_i,
    output kpf_blk_t         [NUM_SLICES-1:0] blk_o,
    output kpf_inst_status_t [NUM_GROUPS-1:0] status_o,
    output kpf_inst_event_t  [NUM_GROUPS-1:0] event_o,
    output kpf_port_event_t  [NUM_SLICES-1:0] port_event_o
);

  `include "kpf_assert.svh"

  localparam int unsigned ENTRY_W = BLK_W + 2;  // data, sof, err
  localparam int unsigned MID_IDX_W = SLICE_IDX_W;
  localparam int unsigned INST_W = 4;
  localparam int unsigned LAG_W = $clog2(INST_LAG_MAX + 2);
  localparam int unsigned FIFO_COUNT_W = $clog2(INST_FIFO_DEPTH + 2);
  localparam logic [LAG_W-1:0] LAG_OVER = LAG_W'(INST_LAG_MAX + 1);

  typedef logic [ENTRY_W-1:0] entry_t;

  // GROUP SHAPE
  logic [NUM_GROUPS-1:0][INST_W-1:0] grp_inst;
  logic [NUM_GROUPS-1:0][NUM_SLICES-1:0] grp_member;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grp_inst[g] = INST_W'(grp_cfg_i[g].nphy << grp_cfg_i[g].kind);
      for (int s = 0; s < NUM_SLICES; s++) begin
        grp_member[g][s] = grp_cfg_i[g].en && slice_cfg_i[s].en &&
            (slice_cfg_i[s].group == GROUP_IDX_W'(g)) && (s >= int'(grp_cfg_i[g].base)) &&
            (s < int'(grp_cfg_i[g].base) + int'(grp_inst[g]));
      end
    end
  end

  // SLOT VIEW OF ITS GROUP
  logic [NUM_SLICES-1:0] slot_member;
  logic [NUM_SLICES-1:0][GROUP_IDX_W-1:0] slot_group;
  logic [NUM_SLICES-1:0][GID_W-1:0] slot_gid;
  logic [NUM_SLICES-1:0][INST_W-1:0] slot_inst;
  logic [NUM_SLICES-1:0][SLICE_IDX_W-1:0] slot_base;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      slot_member[s] = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        slot_member[s] |= grp_member[g][s];
      end
      slot_group[s] = slice_cfg_i[s].group;
      slot_gid[s]   = grp_cfg_i[slot_group[s]].gid;
      slot_inst[s]  = grp_inst[slot_group[s]];
      slot_base[s]  = grp_cfg_i[slot_group[s]].base;
    end
  end

  // GROUP OUTPUTS
  kpf_grp_state_e [NUM_GROUPS-1:0] grp_state;
  logic [NUM_GROUPS-1:0][MFAS_W-1:0] grp_target;
  logic [NUM_GROUPS-1:0] grp_arm;
  logic [NUM_GROUPS-1:0] grp_abort;
  logic [NUM_GROUPS-1:0] grp_read;

  // SLOT SIGNALS
  logic [NUM_SLICES-1:0] alive_q;
  logic [NUM_SLICES-1:0] id_ok_q;
  logic [NUM_SLICES-1:0][NUM_SLICES-1:0] mid_hot_q;
  logic [NUM_SLICES-1:0][MID_IDX_W-1:0] mid_a_q;
  logic [NUM_SLICES-1:0][MID_IDX_W-1:0] mid_b_q;
  logic [NUM_SLICES-1:0][MID_IDX_W-1:0] ref_mid_q;
  logic [NUM_SLICES-1:0] lost;
  logic [NUM_SLICES-1:0] id_bad;
  logic [NUM_SLICES-1:0] started_q;
  logic [NUM_SLICES-1:0][LAG_W-1:0] lag_q;
  logic [NUM_SLICES-1:0] lag_over;
  logic [NUM_SLICES-1:0] start;
  logic [NUM_SLICES-1:0] push_raw;
  logic [NUM_SLICES-1:0] push;
  logic [NUM_SLICES-1:0] pop;
  logic [NUM_SLICES-1:0] flush;
  logic [NUM_SLICES-1:0] hold;
  logic [NUM_SLICES-1:0] full;
  entry_t [NUM_SLICES-1:0] head;
  logic [NUM_SLICES-1:0][FIFO_COUNT_W-1:0] fifo_count;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slot
    kpf_grp_state_e state;
    logic abort;
    logic filling;
    logic running;

    assign state   = grp_state[slot_group[s]];
    assign abort   = grp_abort[slot_group[s]];
    assign filling = slot_member[s] && (state == GRP_FILL);
    assign running = slot_member[s] && (state == GRP_RUN);

    // MEMBER CHECK, FIRST STAGE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alive_q[s]   <= 1'b0;
        id_ok_q[s]   <= 1'b0;
        mid_hot_q[s] <= '0;
        mid_a_q[s]   <= '0;
        mid_b_q[s]   <= '0;
      end else begin
        alive_q[s]   <= tag_i[s].in_frame && tag_i[s].in_mf && tag_i[s].ids_valid;
        id_ok_q[s]   <= (tag_i[s].mid < MID_W'(slot_inst[s])) && (tag_i[s].gid == slot_gid[s]);
        mid_hot_q[s] <= NUM_SLICES'(1) << tag_i[s].mid[MID_IDX_W-1:0];
        mid_a_q[s]   <= tag_i[s].mid[MID_IDX_W-1:0];
        mid_b_q[s]   <= mid_a_q[s];
      end
    end

    // MEMBER FAULTS
    assign lost[s] = !tag_i[s].in_frame || !tag_i[s].in_mf || tag_i[s].teardown;
    assign id_bad[s] = tag_i[s].ids_valid &&
        ((tag_i[s].mid != MID_W'(ref_mid_q[s])) || (tag_i[s].gid != slot_gid[s]));

    // FILL
    assign start[s] = filling && !started_q[s] && blk_i[s].valid && blk_i[s].sof &&
        (tag_i[s].mfas == grp_target[slot_group[s]]);
    assign push_raw[s] = blk_i[s].valid && (running || (filling && (started_q[s] || start[s])));
    assign push[s] = push_raw[s] && !abort;
    assign pop[s] = slot_member[s] && grp_read[slot_group[s]];
    assign flush[s] = !slot_member[s] || (state == GRP_WAIT) || (state == GRP_ARM) || abort;
    assign lag_over[s] = (lag_q[s] == LAG_OVER);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_mid_q[s] <= '0;
        started_q[s] <= 1'b0;
        lag_q[s]     <= '0;
      end else begin
        if (slot_member[s] && grp_arm[slot_group[s]]) begin
          ref_mid_q[s] <= mid_b_q[s];
        end
        if (flush[s]) begin
          started_q[s] <= 1'b0;
          lag_q[s]     <= '0;
        end else begin
          started_q[s] <= started_q[s] || start[s];
          if (push[s] && !lag_over[s]) begin
            lag_q[s] <= lag_q[s] + 1'b1;
          end
        end
      end
    end

    // SLOT FIFO
    kpf_inst_align_fifo #(
        .DEPTH(INST_FIFO_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush[s]),
        .push_i (push[s] && !flush[s]),
        .wdata_i({blk_i[s].sof, blk_i[s].err, blk_i[s].data}),
        .pop_i  (pop[s] && !flush[s]),
        .rdata_o(head[s]),
        .valid_o(hold[s]),
        .full_o (full[s]),
        .count_o(fifo_count[s])
    );
  end

  // GROUPS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_grp
    kpf_inst_align_grp u_grp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (grp_cfg_i[g].en),
        .member_i    (grp_member[g]),
        .inst_count_i(grp_inst[g]),
        .first_mfas_i(tag_i[grp_cfg_i[g].base].mfas),
        .alive_i     (alive_q),
        .id_ok_i     (id_ok_q),
        .mid_hot_i   (mid_hot_q),
        .lost_i      (lost),
        .id_bad_i    (id_bad),
        .started_i   (started_q),
        .lag_over_i  (lag_over),
        .hold_i      (hold),
        .full_i      (full),
        .push_i      (push_raw),
        .state_o     (grp_state[g]),
        .target_o    (grp_target[g]),
        .arm_o       (grp_arm[g]),
        .abort_o     (grp_abort[g]),
        .read_o      (grp_read[g]),
        .status_o    (status_o[g]),
        .event_o     (event_o[g])
    );
  end

  // PORT ROUTING
  // Port BASE + j reads the slot whose member ID is j. The select is a
  // register of the member IDs taken at ARM, so it is settled before FILL.
  logic [NUM_SLICES-1:0][NUM_SLICES-1:0] port_sel_q;
  kpf_blk_t [NUM_SLICES-1:0] port_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_sel_q <= '0;
    end else begin
      for (int p = 0; p < NUM_SLICES; p++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          port_sel_q[p][s] <= slot_member[s] && slot_member[p] &&
              (slot_group[s] == slot_group[p]) &&
              (SLICE_IDX_W'(slot_base[s] + ref_mid_q[s]) == SLICE_IDX_W'(p));
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_SLICES; p++) begin : g_port
    logic   leave;
    entry_t leave_entry;

    assign leave = slot_member[p] && grp_read[slot_group[p]];

    always_comb begin
      leave_entry = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (port_sel_q[p][s]) begin
          leave_entry |= head[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_blk_q[p] <= '0;
      end else if (leave) begin
        port_blk_q[p].valid <= 1'b1;
        {port_blk_q[p].sof, port_blk_q[p].err, port_blk_q[p].data} <= leave_entry;
      end else begin
        port_blk_q[p] <= '0;
      end
    end

    assign blk_o[p] = port_blk_q[p];
    assign port_event_o[p].blk = port_blk_q[p].valid;
    assign port_event_o[p].err_blk = port_blk_q[p].valid && port_blk_q[p].err;

    // CHECKS
    `KPF_ASSERT(a_port_one_source, leave |-> $onehot(port_sel_q[p]))
  end

`ifndef SYNTHESIS
  // ORDER CHECKS
  // Blocks written to and read from each slot FIFO since its last flush. The
  // difference is the FIFO fill, and every slot of a reading group holds one.
  logic [NUM_SLICES-1:0][31:0] written_q;
  logic [NUM_SLICES-1:0][31:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      read_q    <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (flush[s]) begin
          written_q[s] <= '0;
          read_q[s]    <= '0;
        end else begin
          written_q[s] <= written_q[s] + 32'(push[s]);
          read_q[s]    <= read_q[s] + 32'(pop[s]);
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_order
    `KPF_ASSERT(a_fill_matches_count, written_q[s] - read_q[s] == 32'(fifo_count[s]))
    `KPF_ASSERT(a_read_not_ahead, read_q[s] <= written_q[s])
    `KPF_ASSERT(a_pop_holds, pop[s] && !flush[s] |-> hold[s])
    `KPF_ASSERT(a_no_fifo_overflow, !(push[s] && !pop[s] && full[s] && !flush[s]))
  end

  // Slots of a group read together, so they have read the same number of blocks.
  for (genvar s = 1; s < NUM_SLICES; s++) begin : g_lockstep
    `KPF_ASSERT(a_lockstep,
                slot_member[s] && slot_member[s-1] &&
                (slot_group[s] == slot_group[s-1]) &&
                (grp_state[slot_group[s]] == GRP_RUN) |-> read_q[s] == read_q[s-1])
  end
`endif

endmodule
