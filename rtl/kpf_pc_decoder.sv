// Iterative soft-decision decoder of the eH(N, K) x eH(N, K) product code.
module kpf_pc_decoder
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 7,
    localparam int unsigned N      = 1 << CODE_R,
    localparam int unsigned K      = N - CODE_R - 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  preset_ni,
    // Input beats
    input  logic                  in_valid_i,
    input  logic                  in_start_i,
    input  logic [2*N*SOFT_W-1:0] in_data_i,
    // Output beats
    output logic                  out_valid_o,
    output logic                  out_start_o,
    output logic                  out_end_o,
    output logic                  out_uncorr_o,
    output logic [       2*K-1:0] out_data_o,
    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [          11:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [          31:0] prdata_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  `include "kpf_assert.svh"

  localparam int unsigned LINES = N / WINDOW_CYCLES;

  // RESETS
  logic rst_dp_n;
  logic block_dp;
  logic rst_csr_n;
  logic block_csr;

  kpf_reset_sync u_rst_dp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_dp_n),
      .block_o(block_dp)
  );

  kpf_reset_sync u_rst_csr (
      .clk_i  (clk_i),
      .rst_ni (preset_ni),
      .rst_no (rst_csr_n),
      .block_o(block_csr)
  );

  // REGISTERS
  logic             csr_en;
  pcd_alpha_table_t csr_alpha;
  pcd_beta_table_t  csr_beta;
  logic             receiving;
  logic             waiting;
  logic             sched_busy;
  logic             out_busy;
  logic             proto_err;
  pcd_block_event_t block_event;

  kpf_pcd_csr #(
      .CODE_R(CODE_R)
  ) u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_csr_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .pready_o   (pready_o),
      .prdata_o   (prdata_o),
      .pslverr_o  (pslverr_o),
      .irq_o      (irq_o),
      .en_o       (csr_en),
      .alpha_o    (csr_alpha),
      .beta_o     (csr_beta),
      .dp_block_i (block_dp),
      .receiving_i(receiving),
      .busy_i     (waiting || sched_busy || out_busy),
      .proto_err_i(proto_err),
      .event_i    (block_event)
  );

  // While the registers are in reset the data path runs disabled on the
  // reset tables.
  logic             en;
  pcd_alpha_table_t alpha;
  pcd_beta_table_t  beta;

  assign en    = csr_en && !block_csr;
  assign alpha = block_csr ? ALPHA_RESET : csr_alpha;
  assign beta  = block_csr ? BETA_RESET : csr_beta;

  // INPUT BUFFERS
  logic [N-1:0][N-1:0][SOFT_W-1:0] load_soft;
  logic                            ready;
  logic                            take;

  kpf_pcd_in #(
      .CODE_R(CODE_R)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_dp_n),
      .en_i       (en),
      .in_valid_i (in_valid_i),
      .in_start_i (in_start_i),
      .in_data_i  (in_data_i),
      .load_soft_o(load_soft),
      .ready_o    (ready),
      .take_i     (take),
      .receiving_o(receiving),
      .waiting_o  (waiting),
      .proto_err_o(proto_err)
  );

  // SCHEDULE
  logic          [NUM_ARRAYS-1:0] load;
  pcd_line_tag_t                  rd_tag;

  kpf_pcd_sched #(
      .CODE_R(CODE_R)
  ) u_sched (
      .clk_i   (clk_i),
      .rst_ni  (rst_dp_n),
      .ready_i (ready),
      .take_o  (take),
      .alpha_i (alpha),
      .beta_i  (beta),
      .load_o  (load),
      .rd_tag_o(rd_tag),
      .busy_o  (sched_busy)
  );

  // ARRAYS
  logic          [NUM_ARRAYS-1:0][LINES-1:0][    N-1:0][SOFT_W-1:0] rd_soft;
  logic          [NUM_ARRAYS-1:0][LINES-1:0][    N-1:0][ EXT_W-1:0] rd_ext;
  pcd_line_tag_t [     LINES-1:0]                                   siso_tag;
  logic          [     LINES-1:0][    N-1:0][EXT_W-1:0]             siso_ext;
  logic          [     LINES-1:0][    N-1:0]                        siso_dec;
  logic          [     LINES-1:0][ CODE_R:0]                        siso_corrected;

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_array
    kpf_pcd_array #(
        .CODE_R(CODE_R)
    ) u_array (
        .clk_i      (clk_i),
        .rst_ni     (rst_dp_n),
        .load_i     (load[array]),
        .load_soft_i(load_soft),
        .rd_col_i   (rd_tag.col),
        .rd_cycle_i (rd_tag.cycle),
        .rd_soft_o  (rd_soft[array]),
        .rd_ext_o   (rd_ext[array]),
        .wr_en_i    (siso_tag[0].valid && (siso_tag[0].array == ARRAY_W'(array))),
        .wr_col_i   (siso_tag[0].col),
        .wr_cycle_i (siso_tag[0].cycle),
        .wr_ext_i   (siso_ext)
    );
  end

  // Lines of the window's array. No array is numbered 3, so array 0 serves
  // as the default.
  logic [LINES-1:0][N-1:0][SOFT_W-1:0] line_soft;
  logic [LINES-1:0][N-1:0][ EXT_W-1:0] line_ext;

  always_comb begin
    line_soft = rd_soft[0];
    line_ext  = rd_ext[0];
    for (int array = 1; array < NUM_ARRAYS; array++) begin
      if (rd_tag.array == ARRAY_W'(array)) begin
        line_soft = rd_soft[array];
        line_ext  = rd_ext[array];
      end
    end
  end

  // SISOS
  for (genvar lane = 0; lane < LINES; lane++) begin : g_siso
    kpf_pcd_siso #(
        .CODE_R(CODE_R)
    ) u_siso (
        .clk_i      (clk_i),
        .rst_ni     (rst_dp_n),
        .tag_i      (rd_tag),
        .soft_i     (line_soft[lane]),
        .ext_i      (line_ext[lane]),
        .tag_o      (siso_tag[lane]),
        .ext_o      (siso_ext[lane]),
        .dec_o      (siso_dec[lane]),
        .corrected_o(siso_corrected[lane])
    );
  end

  // OUTPUT STAGE
  kpf_pcd_out #(
      .CODE_R(CODE_R)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_dp_n),
      .tag_i       (siso_tag[0]),
      .dec_i       (siso_dec),
      .corrected_i (siso_corrected),
      .out_valid_o (out_valid_o),
      .out_start_o (out_start_o),
      .out_end_o   (out_end_o),
      .out_uncorr_o(out_uncorr_o),
      .out_data_o  (out_data_o),
      .event_o     (block_event),
      .busy_o      (out_busy)
  );

  // UNUSED
  // Every SISO carries the tag, and the write-back follows SISO 0's copy.
  logic unused_tags;
  assign unused_tags = ^siso_tag[LINES-1:0];

  // CHECKS
  if (CODE_R != 3 && CODE_R != 5 && CODE_R != 7) begin : g_bad_code
    $error("kpf_pc_decoder: CODE_R must be 3, 5 or 7");
  end

  for (genvar lane = 1; lane < LINES; lane++) begin : g_check_tag
    `KPF_ASSERT_CLK(a_tags_valid_equal, clk_i, rst_dp_n, siso_tag[lane].valid == siso_tag[0].valid)
    `KPF_ASSERT_CLK(a_tags_equal, clk_i, rst_dp_n,
                    siso_tag[0].valid |-> siso_tag[lane] == siso_tag[0])
  end

  `KPF_ASSERT_CLK(a_window_array, clk_i, rst_dp_n,
                  rd_tag.valid |-> rd_tag.array < ARRAY_W'(NUM_ARRAYS))
  `KPF_ASSERT_CLK(a_one_load, clk_i, rst_dp_n, $onehot0(load))
  `KPF_ASSERT_CLK(a_load_with_take, clk_i, rst_dp_n, (load != '0) == take)

`ifndef SYNTHESIS
  // DELIVERY ORDER
  // Load edges of the started blocks are kept in order. The oldest leaves
  // at max(L + OUT_DELAY, F + K/2), where F is the edge of the previous
  // first beat since the reset. The ring holds more blocks than the three
  // arrays and two output buffers can.
  localparam int unsigned IN_FLIGHT = 8;

  int unsigned edges_q;
  int unsigned load_edge_q[IN_FLIGHT];
  int unsigned started_q;
  int unsigned delivered_q;
  int unsigned first_edge_q;
  int unsigned due_edge;
  logic first_beat;

  assign first_beat = out_valid_o && out_start_o;

  always_comb begin
    due_edge = load_edge_q[delivered_q%IN_FLIGHT] + OUT_DELAY;
    if ((delivered_q != 0) && (first_edge_q + K / 2 > due_edge)) begin
      due_edge = first_edge_q + K / 2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      edges_q      <= 0;
      started_q    <= 0;
      delivered_q  <= 0;
      first_edge_q <= 0;
    end else begin
      edges_q <= edges_q + 1;
      if (take) begin
        load_edge_q[started_q%IN_FLIGHT] <= edges_q;
        started_q <= started_q + 1;
      end
      if (first_beat) begin
        delivered_q  <= delivered_q + 1;
        first_edge_q <= edges_q;
      end
    end
  end

  `KPF_ASSERT_CLK(a_in_flight, clk_i, rst_dp_n, started_q - delivered_q <= IN_FLIGHT)
  `KPF_ASSERT_CLK(a_deliver_started, clk_i, rst_dp_n, first_beat |-> started_q != delivered_q)
  `KPF_ASSERT_CLK(a_deliver_due, clk_i, rst_dp_n,
                  started_q != delivered_q |-> first_beat == (edges_q == due_edge))
`endif

  // Outputs are known once their internal resets are released
  `KPF_ASSERT_CLK(a_out_known, clk_i, rst_dp_n, !$isunknown({out_valid_o, out_start_o, out_end_o,
                                                             out_uncorr_o}))
  `KPF_ASSERT_CLK(a_out_data_known, clk_i, rst_dp_n, out_valid_o |-> !$isunknown(out_data_o))
  `KPF_ASSERT_CLK(a_irq_known, clk_i, rst_csr_n, !$isunknown(irq_o))
  `KPF_ASSERT_CLK(a_pready_known, clk_i, rst_csr_n, !$isunknown(pready_o))

endmodule
