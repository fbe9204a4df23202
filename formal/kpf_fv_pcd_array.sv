// Proof harness for a decoder array, following one free position through loads and writes.
module kpf_fv_pcd_array
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 3,
    localparam int unsigned N      = 1 << CODE_R,
    localparam int unsigned LINES  = N / WINDOW_CYCLES
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  load_i,
    input logic [      N-1:0][N-1:0][SOFT_W-1:0] load_soft_i,
    input logic                                  rd_col_i,
    input logic [CYCLE_W-1:0]                    rd_cycle_i,
    input logic                                  wr_en_i,
    input logic                                  wr_col_i,
    input logic [CYCLE_W-1:0]                    wr_cycle_i,
    input logic [  LINES-1:0][N-1:0][ EXT_W-1:0] wr_ext_i,
    input logic [ CODE_R-1:0]                    row_i,        // constant
    input logic [ CODE_R-1:0]                    col_i         // constant
);

  `include "kpf_assert.svh"

  localparam int unsigned GROUP_W = CODE_R - CYCLE_W;  // line within a window cycle

  logic [LINES-1:0][N-1:0][SOFT_W-1:0] rd_soft;
  logic [LINES-1:0][N-1:0][ EXT_W-1:0] rd_ext;

  kpf_pcd_array #(
      .CODE_R(CODE_R)
  ) u_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (load_i),
      .load_soft_i(load_soft_i),
      .rd_col_i   (rd_col_i),
      .rd_cycle_i (rd_cycle_i),
      .rd_soft_o  (rd_soft),
      .rd_ext_o   (rd_ext),
      .wr_en_i    (wr_en_i),
      .wr_col_i   (wr_col_i),
      .wr_cycle_i (wr_cycle_i),
      .wr_ext_i   (wr_ext_i)
  );

  // START IN RESET
  logic init_q = 1'b0;
  logic [CODE_R-1:0] row_q;
  logic [CODE_R-1:0] col_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
    row_q  <= row_i;
    col_q  <= col_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end else begin
      assume (row_i == row_q);
      assume (col_i == col_q);
    end
  end

  // WATCHED POSITION
  // Row r is line r mod LINES of window cycle r / LINES, and so is column c
  // when the lines are columns.
  logic [CYCLE_W-1:0] row_cycle;
  logic [CYCLE_W-1:0] col_cycle;
  logic [GROUP_W:0] row_line;
  logic [GROUP_W:0] col_line;
  logic row_write;
  logic col_write;
  logic row_read;
  logic col_read;

  assign row_cycle = CYCLE_W'(row_i >> GROUP_W);
  assign col_cycle = CYCLE_W'(col_i >> GROUP_W);
  assign row_line  = (GROUP_W + 1)'(row_i & CODE_R'(LINES - 1));
  assign col_line  = (GROUP_W + 1)'(col_i & CODE_R'(LINES - 1));
  assign row_write = wr_en_i && !load_i && !wr_col_i && (wr_cycle_i == row_cycle);
  assign col_write = wr_en_i && !load_i && wr_col_i && (wr_cycle_i == col_cycle);
  assign row_read  = !rd_col_i && (rd_cycle_i == row_cycle);
  assign col_read  = rd_col_i && (rd_cycle_i == col_cycle);

  // Last value given to the position, and whether it has one. The soft
  // value comes only from a load, the extrinsic value from a load (zero) or
  // a write of either kind.
  logic soft_known_q;
  logic ext_known_q;
  logic [SOFT_W-1:0] soft_q;
  logic [EXT_W-1:0] ext_q;
  logic by_row_q;  // the last write was by rows

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_known_q <= 1'b0;
      ext_known_q  <= 1'b0;
      soft_q       <= '0;
      ext_q        <= '0;
      by_row_q     <= 1'b0;
    end else if (load_i) begin
      soft_known_q <= 1'b1;
      ext_known_q  <= 1'b1;
      soft_q       <= load_soft_i[row_i][col_i];
      ext_q        <= '0;
      by_row_q     <= 1'b0;
    end else if (row_write) begin
      ext_known_q <= 1'b1;
      ext_q       <= wr_ext_i[row_line][col_i];
      by_row_q    <= 1'b1;
    end else if (col_write) begin
      ext_known_q <= 1'b1;
      ext_q       <= wr_ext_i[col_line][row_i];
      by_row_q    <= 1'b0;
    end
  end

  // PROPERTIES
  logic row_ext_ok;
  logic col_ext_ok;
  logic row_soft_ok;
  logic col_soft_ok;

  assign row_ext_ok  = !(ext_known_q && row_read) || (rd_ext[row_line][col_i] == ext_q);
  assign col_ext_ok  = !(ext_known_q && col_read) || (rd_ext[col_line][row_i] == ext_q);
  assign row_soft_ok = !(soft_known_q && row_read) || (rd_soft[row_line][col_i] == soft_q);
  assign col_soft_ok = !(soft_known_q && col_read) || (rd_soft[col_line][row_i] == soft_q);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_row_ext : assert (row_ext_ok);
      f_col_ext : assert (col_ext_ok);
      f_row_soft : assert (row_soft_ok);
      f_col_soft : assert (col_soft_ok);

      // storage lemmas
      f_ext_stored : assert (!ext_known_q || (u_array.ext_q[row_i][col_i] == ext_q));
      f_soft_stored : assert (!soft_known_q || (u_array.soft_q[row_i][col_i] == soft_q));
    end
  end

  `KPF_ASSERT(a_row_ext, row_ext_ok)
  `KPF_ASSERT(a_col_ext, col_ext_ok)
  `KPF_ASSERT(a_row_soft, row_soft_ok)
  `KPF_ASSERT(a_col_soft, col_soft_ok)

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_col_read_of_row_write : cover (ext_known_q && by_row_q && col_read && (ext_q != '0));
      c_row_read_of_col_write : cover (ext_known_q && !by_row_q && row_read && (ext_q != '0));
    end
  end

endmodule
