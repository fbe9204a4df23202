// Decoding windows, array states and block starts of the product-code decoder.
module kpf_pcd_sched
  import kpf_pcd_pkg::*;
#(
    parameter int unsigned CODE_R = 7
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              ready_i,   // a complete block waits
    output logic                              take_o,    // the block starts at the coming edge
    input  pcd_alpha_table_t                  alpha_i,
    input  pcd_beta_table_t                   beta_i,
    output logic             [NUM_ARRAYS-1:0] load_o,
    output pcd_line_tag_t                     rd_tag_o,
    output logic                              busy_o
);

  `include "kpf_assert.svh"

  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(WINDOW_CYCLES - 1);
  localparam logic [ARRAY_W-1:0] LAST_ARRAY = ARRAY_W'(NUM_ARRAYS - 1);
  localparam logic [HALF_W-1:0] LAST_HALF = HALF_W'(NUM_HALF - 1);

  if (CODE_R != 3 && CODE_R != 5 && CODE_R != 7) begin : g_bad_code_r
    $error("kpf_pcd_sched: CODE_R must be 3, 5 or 7");
  end

  // WINDOW COUNTER
  // Edge 0 is the third edge at which rst_ni is high, and the internal reset
  // rises just after the second, so edge 0 is the first edge these registers
  // see. They reset to cycle 7 of the window before window 0, on array 2. Edge
  // 0 then starts cycle 0 of window 0 on array 0, and every window ends at an
  // edge 8k, the load edge of the next array. No block can be ready before
  // edge 0, so that edge never loads.
  logic [CYCLE_W-1:0] cycle_q, cycle_d;
  logic [ARRAY_W-1:0] array_q, array_d;
  logic window_end;  // the coming edge is a load edge

  assign window_end = cycle_q == LAST_CYCLE;
  assign cycle_d = cycle_q + CYCLE_W'(1);

  always_comb begin
    array_d = array_q;
    if (window_end) begin
      array_d = (array_q == LAST_ARRAY) ? '0 : array_q + ARRAY_W'(1);
    end
  end

  // START RULE
  // An array is free for the load edge of its next window once its block
  // has had its eighth window, 24 windows after its own load edge.
  logic [NUM_ARRAYS-1:0] busy_q, busy_d;
  logic [NUM_ARRAYS-1:0][HALF_W-1:0] half_q, half_d;  // half-iteration of the array's block
  logic [NUM_ARRAYS-1:0] free;

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_free
    assign free[array]   = !busy_q[array] || (half_q[array] == LAST_HALF);
    assign load_o[array] = window_end && ready_i && free[array] && (array_d == ARRAY_W'(array));
  end

  assign take_o = |load_o;

  // ARRAY STATES
  pcd_alpha_table_t [NUM_ARRAYS-1:0] alpha_q, alpha_d;
  pcd_beta_table_t [NUM_ARRAYS-1:0] beta_q, beta_d;

  always_comb begin
    busy_d  = busy_q;
    half_d  = half_q;
    alpha_d = alpha_q;
    beta_d  = beta_q;
    for (int array = 0; array < NUM_ARRAYS; array++) begin
      if (load_o[array]) begin
        busy_d[array]  = 1'b1;
        half_d[array]  = '0;
        alpha_d[array] = alpha_i;
        beta_d[array]  = beta_i;
      end else if (window_end && (array_d == ARRAY_W'(array)) && busy_q[array]) begin
        if (half_q[array] == LAST_HALF) begin
          busy_d[array] = 1'b0;
        end else begin
          half_d[array] = half_q[array] + HALF_W'(1);
        end
      end
    end
  end

  // LINE TAG
  pcd_line_tag_t tag_q, tag_d;
  logic tag_busy;
  logic [HALF_W-1:0] tag_half;
  pcd_alpha_table_t tag_alpha;
  pcd_beta_table_t tag_beta;

  always_comb begin
    tag_busy  = 1'b0;
    tag_half  = '0;
    tag_alpha = '0;
    tag_beta  = '0;
    for (int array = 0; array < NUM_ARRAYS; array++) begin
      if (array_d == ARRAY_W'(array)) begin
        tag_busy  = busy_d[array];
        tag_half  = half_d[array];
        tag_alpha = alpha_d[array];
        tag_beta  = beta_d[array];
      end
    end

    tag_d.valid = tag_busy;
    tag_d.array = array_d;
    tag_d.col   = tag_half[0];
    tag_d.last  = tag_half == LAST_HALF;
    tag_d.cycle = cycle_d;
    tag_d.alpha = tag_alpha[tag_half];
    tag_d.beta  = tag_beta[tag_half];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= LAST_CYCLE;
      array_q <= LAST_ARRAY;
      busy_q  <= '0;
      half_q  <= '0;
      alpha_q <= {NUM_ARRAYS{ALPHA_RESET}};
      beta_q  <= {NUM_ARRAYS{BETA_RESET}};
      tag_q   <= '{valid: 1'b0, array: LAST_ARRAY, cycle: LAST_CYCLE, default: '0};
    end else begin
      cycle_q <= cycle_d;
      array_q <= array_d;
      busy_q  <= busy_d;
      half_q  <= half_d;
      alpha_q <= alpha_d;
      beta_q  <= beta_d;
      tag_q   <= tag_d;
    end
  end

  assign rd_tag_o = tag_q;
  assign busy_o   = |busy_q;

  // CHECKS
  `KPF_ASSERT(a_take_needs_ready, take_o |-> ready_i)
  `KPF_ASSERT(a_one_load, $onehot0(load_o))
  `KPF_ASSERT(a_load_at_load_edge, take_o |-> window_end)
  `KPF_ASSERT(a_tag_window, (tag_q.cycle == cycle_q) && (tag_q.array == array_q))
  `KPF_ASSERT(a_array_range, array_q <= LAST_ARRAY)

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_array_checks
    `KPF_ASSERT(a_load_free, load_o[array] |-> !busy_q[array] || (half_q[array] == LAST_HALF))
    `KPF_COVER(c_load, load_o[array])
  end

  `KPF_COVER(c_all_busy, &busy_q)

`ifndef SYNTHESIS
  // SCHEDULE MODEL
  // Edges since the reset, and edges since each array's last load, counted
  // apart from the design. In the cycle after edge e, edges_q is e + 1.
  localparam int unsigned WINDOW_PERIOD = NUM_ARRAYS * WINDOW_CYCLES;

  int unsigned since_load_q[NUM_ARRAYS];

  int unsigned edges_q;
  int unsigned wait_q;  // edges a ready block has waited
  logic [NUM_ARRAYS-1:0] loaded_q;
  pcd_alpha_table_t [NUM_ARRAYS-1:0] model_alpha_q;
  pcd_beta_table_t [NUM_ARRAYS-1:0] model_beta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q  <= 0;
      loaded_q <= '0;
      wait_q   <= 0;
      for (int array = 0; array < NUM_ARRAYS; array++) begin
        since_load_q[array] <= 0;
      end
    end else begin
      edges_q <= edges_q + 1;
      wait_q  <= (take_o || !ready_i) ? 0 : wait_q + 1;
      for (int array = 0; array < NUM_ARRAYS; array++) begin
        if (load_o[array]) begin
          loaded_q[array] <= 1'b1;
          since_load_q[array] <= 0;
          model_alpha_q[array] <= alpha_i;
          model_beta_q[array] <= beta_i;
        end else if (since_load_q[array] < 2 * ARRAY_BUSY_EDGES) begin
          since_load_q[array] <= since_load_q[array] + 1;
        end
      end
    end
  end

  // The tag names the array of the window by the edge count alone, so the
  // arrays never share a window.
  int unsigned window;
  int unsigned since_load;
  int unsigned model_half;
  logic tag_valid_ok;
  logic tag_half_ok;
  logic tag_tables_ok;

  assign window = (edges_q - 1) / WINDOW_CYCLES;
  assign since_load = since_load_q[rd_tag_o.array];
  assign model_half = since_load / WINDOW_PERIOD;
  assign tag_valid_ok = rd_tag_o.valid == (loaded_q[rd_tag_o.array] && (since_load < ARRAY_BUSY_EDGES));
  assign tag_half_ok = (since_load % WINDOW_PERIOD == 32'(rd_tag_o.cycle)) &&
      (rd_tag_o.col == model_half[0]) && (rd_tag_o.last == (model_half == NUM_HALF - 1));
  assign tag_tables_ok = (rd_tag_o.alpha == model_alpha_q[rd_tag_o.array][model_half[HALF_W-1:0]]) &&
      (rd_tag_o.beta == model_beta_q[rd_tag_o.array][model_half[HALF_W-1:0]]);

  `KPF_ASSERT(a_tag_cycle, edges_q != 0 |-> 32'(rd_tag_o.cycle) == (edges_q - 1) % WINDOW_CYCLES)
  `KPF_ASSERT(a_tag_array, edges_q != 0 |-> 32'(rd_tag_o.array) == window % NUM_ARRAYS)
  `KPF_ASSERT(a_tag_valid, edges_q != 0 |-> tag_valid_ok)
  `KPF_ASSERT(a_tag_half, rd_tag_o.valid |-> tag_half_ok)
  `KPF_ASSERT(a_tag_tables, rd_tag_o.valid |-> tag_tables_ok)
  `KPF_ASSERT(a_start_wait, ready_i |-> wait_q < LOAD_WAIT_MAX)
  `KPF_COVER(c_start_after_ready, take_o && $rose(ready_i))
  `KPF_COVER(c_start_wait_max, take_o && (wait_q == LOAD_WAIT_MAX - 1))

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_model_checks
    `KPF_ASSERT(a_load_spacing,
                load_o[array] |-> !loaded_q[array] || (since_load_q[array] >= ARRAY_BUSY_EDGES - 1))
  end

  // A ready block starts at the next load edge, counted from edge 0, whose
  // array has been free since its block's eighth window.
  logic [ARRAY_W-1:0] load_edge_array;
  logic load_edge;
  logic load_edge_free;

  assign load_edge = (edges_q != 0) && (edges_q % WINDOW_CYCLES == 0);
  assign load_edge_array = ARRAY_W'((edges_q / WINDOW_CYCLES) % NUM_ARRAYS);
  assign load_edge_free = !loaded_q[load_edge_array] ||
      (since_load_q[load_edge_array] >= ARRAY_BUSY_EDGES - 1);

  `KPF_ASSERT(a_take_rule, take_o == (ready_i && load_edge && load_edge_free))
`endif

endmodule
