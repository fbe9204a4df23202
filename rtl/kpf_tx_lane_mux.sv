// Deals the instance chunks of every slice out to the physical lanes.
module kpf_tx_lane_mux
  import kpf_pkg::*;
  import kpf_tx_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kpf_slice_cfg_t   [NUM_SLICES-1:0] slice_cfg_i,
    input  logic             [NUM_SLICES-1:0] adv_i,
    input  kpf_tx_chunk_t    [NUM_SLICES-1:0] chunk_i,
    output kpf_tx_lane_pay_t [ NUM_LANES-1:0] lane_o        // after advance w+5
);

  `include "kpf_assert.svh"

  localparam int unsigned NUM_KINDS = 4;

  // LANE SELECT
  // Local lane l of a PHY carries instance l mod k, and its payload symbol i
  // is symbol 4i + l div k of that instance.
  logic [NUM_LANES-1:0][NUM_KINDS-1:0][WORD_W-1:0] candidate;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    for (genvar lane = 0; lane < LANES_PER_SLICE; lane++) begin : g_lane
      localparam int unsigned PHYS = LANES_PER_SLICE * slice + lane;

      for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_kind
        localparam int unsigned HOME = int'(kind_home(kpf_kind_e'(kind), SLICE_IDX_W'(slice)));
        localparam int unsigned LOCAL = LANES_PER_SLICE * (slice - HOME) + lane;
        localparam int unsigned INST = HOME + (LOCAL & ((1 << kind) - 1));
        localparam int unsigned ROW = LOCAL >> kind;

        for (genvar sym = 0; sym < SYMS_PER_WORD; sym++) begin : g_sym
          assign candidate[PHYS][kind][SYM_W*sym+:SYM_W] =
              chunk_i[INST].data[SYM_W*(LANES_PER_SLICE*sym+ROW)+:SYM_W];
        end
      end
    end
  end

  // LANE REGISTERS
  kpf_tx_lane_pay_t [NUM_LANES-1:0] lane_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_reg
    for (genvar lane = 0; lane < LANES_PER_SLICE; lane++) begin : g_lane
      localparam int unsigned PHYS = LANES_PER_SLICE * slice + lane;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_q[PHYS] <= '0;
        end else if (!slice_cfg_i[slice].en) begin
          lane_q[PHYS] <= '0;
        end else if (adv_i[slice]) begin
          lane_q[PHYS].word <= chunk_i[slice].word;
          lane_q[PHYS].data <= candidate[PHYS][slice_cfg_i[slice].kind];
        end
      end
    end
  end

  assign lane_o = lane_q;

  // CHECKS
  logic unused_cfg;

  always_comb begin
    unused_cfg = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      unused_cfg ^= ^{
        slice_cfg_i[slice].m,
        slice_cfg_i[slice].base,
        slice_cfg_i[slice].nphy,
        slice_cfg_i[slice].group
      };
    end
  end

  // Every lane of a PHY moves on the same descriptor, so the slot a lane reads
  // from must be at the same word as the lane's own slice.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    kpf_tx_word_t [NUM_KINDS-1:0] source_word;

    for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_kind
      localparam int unsigned HOME = int'(kind_home(kpf_kind_e'(kind), SLICE_IDX_W'(slice)));

      assign source_word[kind] = chunk_i[HOME].word;
    end

    `KPF_ASSERT(a_quiet_while_disabled,
                !slice_cfg_i[slice].en |=> (lane_q[LANES_PER_SLICE*slice+:LANES_PER_SLICE] == '0))
    `KPF_ASSERT(a_phy_lockstep,
                (slice_cfg_i[slice].en && adv_i[slice])
                |-> (source_word[slice_cfg_i[slice].kind] == chunk_i[slice].word))
  end

endmodule
