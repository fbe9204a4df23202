// Instance alignment: per-slot FIFOs read in lockstep per group and routed to ports by member ID.
module kpf_inst_align
  import kpf_pkg::*;
#(
    parameter int unsigned SLICES     = NUM_SLICES,
    parameter int unsigned FIFO_DEPTH = INST_FIFO_DEPTH,
    parameter int unsigned LAG_MAX    = INST_LAG_MAX
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kpf_grp_cfg_t     [NUM_GROUPS-1:0] grp_cfg_i,
    input  kpf_slice_cfg_t   [    SLICES-1:0] slice_cfg_i,
    input  kpf_blk_t         [    SLICES-1:0] blk_i,
    input  kpf_oh_tag_t      [    SLICES-1:0] tag_i,
    output kpf_blk_t         [    SLICES-1:0] blk_o,
    output kpf_inst_status_t [NUM_GROUPS-1:0] status_o,
    output kpf_inst_event_t  [NUM_GROUPS-1:0] event_o,
    output kpf_port_event_t  [    SLICES-1:0] port_event_o
);

  `include "kpf_assert.svh"

  localparam int unsigned ENTRY_W = BLK_W + 2;  // data, sof, err
  localparam int unsigned MID_IDX_W = SLICE_IDX_W;
  localparam int unsigned INST_W = 4;
  localparam int unsigned LAG_W = $clog2(LAG_MAX + 2);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 3);
  localparam logic [LAG_W-1:0] LAG_OVER = LAG_W'(LAG_MAX + 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [NUM_GROUPS-1:0] group_set_t;

  // SHAPE DECODE
  // The configuration of an enabled group never changes, so its shape is
  // decoded into registers. The slot logic then sees only these registers.
  logic       [    SLICES-1:0]                  slot_member_d;
  group_set_t [    SLICES-1:0]                  slot_hot_d;
  logic       [    SLICES-1:0][      GID_W-1:0] slot_gid_d;
  logic       [    SLICES-1:0][     INST_W-1:0] slot_inst_d;
  logic       [    SLICES-1:0][SLICE_IDX_W-1:0] slot_base_d;
  logic       [NUM_GROUPS-1:0][     INST_W-1:0] grp_inst_d;
  logic       [NUM_GROUPS-1:0][     SLICES-1:0] grp_first_d;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grp_inst_d[g] = INST_W'(grp_cfg_i[g].nphy << grp_cfg_i[g].kind);
      for (int s = 0; s < SLICES; s++) begin
        grp_first_d[g][s] = (int'(grp_cfg_i[g].base) == s);
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      slot_gid_d[s] = grp_cfg_i[slice_cfg_i[s].group].gid;
      slot_inst_d[s] = grp_inst_d[slice_cfg_i[s].group];
      slot_base_d[s] = grp_cfg_i[slice_cfg_i[s].group].base;
      slot_member_d[s] = slice_cfg_i[s].en && grp_cfg_i[slice_cfg_i[s].group].en &&
          (s >= int'(slot_base_d[s])) && (s < int'(slot_base_d[s]) + int'(slot_inst_d[s]));
      for (int g = 0; g < NUM_GROUPS; g++) begin
        slot_hot_d[s][g] = slot_member_d[s] && (slice_cfg_i[s].group == GROUP_IDX_W'(g));
      end
    end
  end

  // SHAPE REGISTERS
  group_set_t [    SLICES-1:0]                  slot_hot_q;  // one-hot group of a member slot
  logic       [    SLICES-1:0][      GID_W-1:0] slot_gid_q;
  logic       [    SLICES-1:0][     INST_W-1:0] slot_inst_q;
  logic       [    SLICES-1:0][SLICE_IDX_W-1:0] slot_base_q;
  logic       [NUM_GROUPS-1:0][     INST_W-1:0] grp_inst_q;
  logic       [NUM_GROUPS-1:0][     SLICES-1:0] grp_first_q;  // slot BASE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hot_q  <= '0;
      slot_gid_q  <= '0;
      slot_inst_q <= '0;
      slot_base_q <= '0;
      grp_inst_q  <= '0;
      grp_first_q <= '0;
    end else begin
      slot_hot_q  <= slot_hot_d;
      slot_gid_q  <= slot_gid_d;
      slot_inst_q <= slot_inst_d;
      slot_base_q <= slot_base_d;
      grp_inst_q  <= grp_inst_d;
      grp_first_q <= grp_first_d;
    end
  end

  // DERIVED SHAPE
  logic       [    SLICES-1:0]             slot_member;
  logic       [NUM_GROUPS-1:0][SLICES-1:0] grp_member;
  group_set_t                              grp_live;  // has a member slot

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      slot_member[s] = |slot_hot_q[s];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        grp_member[g][s] = slot_hot_q[s][g];
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grp_live[g] = |grp_member[g];
    end
  end

  // GROUP OUTPUTS
  kpf_grp_state_e [NUM_GROUPS-1:0]                   grp_state;
  logic           [NUM_GROUPS-1:0][      MFAS_W-1:0] grp_target;
  group_set_t                                        grp_en;
  group_set_t                                        grp_filling;
  group_set_t                                        grp_running;
  group_set_t                                        grp_arm;
  group_set_t                                        grp_read;
  group_set_t                                        grp_deliver;
  group_set_t                                        grp_flush_next;

  // SLOT SIGNALS
  logic           [    SLICES-1:0]                   alive_q;
  logic           [    SLICES-1:0]                   id_ok_q;
  logic           [    SLICES-1:0][      SLICES-1:0] mid_hot_q;
  logic           [    SLICES-1:0][   MID_IDX_W-1:0] mid_a_q;
  logic           [    SLICES-1:0][   MID_IDX_W-1:0] mid_b_q;
  logic           [    SLICES-1:0][   MID_IDX_W-1:0] ref_mid_q;
  logic           [    SLICES-1:0]                   lost;
  logic           [    SLICES-1:0]                   id_bad;
  logic           [    SLICES-1:0]                   started_q;
  logic           [    SLICES-1:0][       LAG_W-1:0] lag_q;
  logic           [    SLICES-1:0]                   lag_over;
  logic           [    SLICES-1:0]                   start;
  logic           [    SLICES-1:0]                   push_raw;
  logic           [    SLICES-1:0]                   push;
  logic           [    SLICES-1:0]                   pop;
  logic           [    SLICES-1:0]                   flush_q;
  logic           [    SLICES-1:0]                   hold;
  logic           [    SLICES-1:0]                   full;
  entry_t         [    SLICES-1:0]                   head;
  logic           [    SLICES-1:0][      MFAS_W-1:0] slot_mfas;
  logic           [    SLICES-1:0][FIFO_COUNT_W-1:0] fifo_count;

  for (genvar s = 0; s < SLICES; s++) begin : g_slot
    logic filling;
    logic running;
    logic flush_next;
    logic [MFAS_W-1:0] target;

    assign filling = |(slot_hot_q[s] & grp_filling);
    assign running = |(slot_hot_q[s] & grp_running);
    assign flush_next = !slot_member[s] || |(slot_hot_q[s] & grp_flush_next);
    assign slot_mfas[s] = tag_i[s].mfas;

    kpf_onehot_select #(
        .COUNT(NUM_GROUPS),
        .WIDTH(MFAS_W)
    ) u_target_select (
        .mask_i(slot_hot_q[s]),
        .data_i(grp_target),
        .data_o(target)
    );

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
        id_ok_q[s]   <= (tag_i[s].mid < MID_W'(slot_inst_q[s])) && (tag_i[s].gid == slot_gid_q[s]);
        mid_hot_q[s] <= SLICES'(1) << tag_i[s].mid[MID_IDX_W-1:0];
        mid_a_q[s]   <= tag_i[s].mid[MID_IDX_W-1:0];
        mid_b_q[s]   <= mid_a_q[s];
      end
    end

    // MEMBER FAULTS
    assign lost[s] = !tag_i[s].in_frame || !tag_i[s].in_mf || tag_i[s].teardown;
    assign id_bad[s] = tag_i[s].ids_valid &&
        ((tag_i[s].mid != MID_W'(ref_mid_q[s])) || (tag_i[s].gid != slot_gid_q[s]));

    // FILL
    // An abort does not stop the slot FIFOs. They are flushed in the next
    // cycle, when the group is back in WAIT, and only a push into a full FIFO
    // is held back, to keep its order intact until then.
    assign start[s] = filling && !started_q[s] && blk_i[s].valid && blk_i[s].sof &&
        (tag_i[s].mfas == target);
    assign push_raw[s] = blk_i[s].valid && (running || (filling && (started_q[s] || start[s])));
    assign pop[s] = |(slot_hot_q[s] & grp_read);
    assign push[s] = push_raw[s] && !(full[s] && !pop[s]);
    assign lag_over[s] = (lag_q[s] == LAG_OVER);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flush_q[s]   <= 1'b1;
        ref_mid_q[s] <= '0;
        started_q[s] <= 1'b0;
        lag_q[s]     <= '0;
      end else begin
        flush_q[s] <= flush_next;
        if (|(slot_hot_q[s] & grp_arm)) begin
          ref_mid_q[s] <= mid_b_q[s];
        end
        if (flush_q[s]) begin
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
        .DEPTH(FIFO_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_q[s]),
        .push_i (push[s] && !flush_q[s]),
        .wdata_i({blk_i[s].sof, blk_i[s].err, blk_i[s].data}),
        .pop_i  (pop[s] && !flush_q[s]),
        .rdata_o(head[s]),
        .valid_o(hold[s]),
        .full_o (full[s]),
        .count_o(fifo_count[s])
    );
  end

  // GROUPS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_grp
    logic [MFAS_W-1:0] first_mfas;

    kpf_onehot_select #(
        .COUNT(SLICES),
        .WIDTH(MFAS_W)
    ) u_first_select (
        .mask_i(grp_first_q[g]),
        .data_i(slot_mfas),
        .data_o(first_mfas)
    );

    // The group starts once its decoded shape is in place. A disable takes
    // effect at once.
    assign grp_en[g] = grp_cfg_i[g].en && grp_live[g];
    assign grp_filling[g] = (grp_state[g] == GRP_FILL);
    assign grp_running[g] = (grp_state[g] == GRP_RUN);

    kpf_inst_align_grp #(
        .SLICES(SLICES)
    ) u_grp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (grp_en[g]),
        .member_i    (grp_member[g]),
        .inst_count_i(grp_inst_q[g]),
        .first_mfas_i(first_mfas),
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
        .read_o      (grp_read[g]),
        .deliver_o   (grp_deliver[g]),
        .flush_next_o(grp_flush_next[g]),
        .status_o    (status_o[g]),
        .event_o     (event_o[g])
    );
  end

  // PORT ROUTING
  // Port BASE + j reads the slot whose member ID is j. The select is a
  // register of the member IDs taken at ARM, so it is settled before FILL.
  logic     [SLICES-1:0][SLICES-1:0] port_sel_q;
  kpf_blk_t [SLICES-1:0]             port_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_sel_q <= '0;
    end else begin
      for (int p = 0; p < SLICES; p++) begin
        for (int s = 0; s < SLICES; s++) begin
          port_sel_q[p][s] <= |(slot_hot_q[s] & slot_hot_q[p]) &&
              (SLICE_IDX_W'(slot_base_q[s] + ref_mid_q[s]) == SLICE_IDX_W'(p));
        end
      end
    end
  end

  for (genvar p = 0; p < SLICES; p++) begin : g_port
    logic   leave;
    entry_t leave_entry;

    assign leave = |(slot_hot_q[p] & grp_deliver);

    kpf_onehot_select #(
        .COUNT(SLICES),
        .WIDTH(ENTRY_W)
    ) u_leave_select (
        .mask_i(port_sel_q[p]),
        .data_i(head),
        .data_o(leave_entry)
    );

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

  // CHECKS
  for (genvar s = 0; s < SLICES; s++) begin : g_shape_check
    `KPF_ASSERT(a_slot_one_group, $onehot0(slot_hot_q[s]))
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_first_check
    `KPF_ASSERT(a_group_one_first, grp_live[g] |-> $onehot(grp_first_q[g]))
  end

`ifndef SYNTHESIS
  // ORDER CHECKS
  // Blocks written to and read from each slot FIFO since its last flush. The
  // difference is the FIFO fill, and every slot of a reading group holds one.
  logic [SLICES-1:0][31:0] written_q;
  logic [SLICES-1:0][31:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      read_q    <= '0;
    end else begin
      for (int s = 0; s < SLICES; s++) begin
        if (flush_q[s]) begin
          written_q[s] <= '0;
          read_q[s]    <= '0;
        end else begin
          written_q[s] <= written_q[s] + 32'(push[s]);
          read_q[s]    <= read_q[s] + 32'(pop[s]);
        end
      end
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_order
    `KPF_ASSERT(a_fill_matches_count, written_q[s] - read_q[s] == 32'(fifo_count[s]))
    `KPF_ASSERT(a_read_not_ahead, read_q[s] <= written_q[s])
    `KPF_ASSERT(a_pop_holds, pop[s] && !flush_q[s] |-> hold[s])
    `KPF_ASSERT(a_no_fifo_overflow, !(push[s] && !pop[s] && full[s] && !flush_q[s]))
  end

  // Slots of a group read together, so they have read the same number of blocks.
  for (genvar s = 1; s < SLICES; s++) begin : g_lockstep
    `KPF_ASSERT(a_lockstep,
                |(slot_hot_q[s] & slot_hot_q[s-1] & grp_running) |-> read_q[s] == read_q[s-1])
  end
`endif

endmodule
