// Soft values and extrinsic values of one block, read and written by rows or columns.
module kpf_pcd_array
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 7,
    localparam int unsigned N      = 1 << CODE_R,
    localparam int unsigned LINES  = N / WINDOW_CYCLES
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  load_i,       // wins over a write
    input  logic [      N-1:0][N-1:0][SOFT_W-1:0] load_soft_i,
    input  logic                                  rd_col_i,
    input  logic [CYCLE_W-1:0]                    rd_cycle_i,
    output logic [  LINES-1:0][N-1:0][SOFT_W-1:0] rd_soft_o,
    output logic [  LINES-1:0][N-1:0][ EXT_W-1:0] rd_ext_o,
    input  logic                                  wr_en_i,
    input  logic                                  wr_col_i,
    input  logic [CYCLE_W-1:0]                    wr_cycle_i,
    input  logic [  LINES-1:0][N-1:0][ EXT_W-1:0] wr_ext_i
);

  `include "kpf_assert.svh"

  localparam int unsigned INDEX_W = CODE_R;
  localparam int unsigned GROUP_W = CODE_R - CYCLE_W;  // line within a window cycle

  if (CODE_R != 3 && CODE_R != 5 && CODE_R != 7) begin : g_bad_code_r
    $error("kpf_pcd_array: CODE_R must be 3, 5 or 7");
  end

  // Line l of window cycle c is line c * LINES + l
  function automatic logic [INDEX_W-1:0] line_index(logic [CYCLE_W-1:0] cycle,
                                                    logic [INDEX_W-1:0] line);
    return (INDEX_W'(cycle) << GROUP_W) | line;
  endfunction

  // STORAGE
  // The load writes every soft value and clears every extrinsic value, so
  // neither needs a reset. Both are packed, so that synthesis builds
  // registers and no memory.
  logic [N-1:0][N-1:0][SOFT_W-1:0] soft_q;  // [row][column]
  logic [N-1:0][N-1:0][EXT_W-1:0] ext_q;

  // WRITE
  // A load clears the extrinsic values as a write of zeros to every group,
  // so that load_i reaches the registers through a few shared gates and not
  // through the enable logic of each one. At r = 7 the direct form missed the
  // clock before repair.
  logic [LINES-1:0][N-1:0][EXT_W-1:0] write_ext;
  logic [WINDOW_CYCLES-1:0] row_write;
  logic [WINDOW_CYCLES-1:0] col_write;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      write_ext[line] = load_i ? '0 : wr_ext_i[line];
    end
  end

  for (genvar group = 0; group < WINDOW_CYCLES; group++) begin : g_group
    assign row_write[group] = load_i || (wr_en_i && !wr_col_i && (wr_cycle_i == CYCLE_W'(group)));
    assign col_write[group] = load_i || (wr_en_i && wr_col_i && (wr_cycle_i == CYCLE_W'(group)));
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      soft_q <= load_soft_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < WINDOW_CYCLES; group++) begin
      for (int line = 0; line < LINES; line++) begin
        if (wr_col_i) begin
          if (col_write[group]) begin
            for (int row = 0; row < N; row++) begin
              ext_q[row][line_index(CYCLE_W'(group), INDEX_W'(line))] <= write_ext[line][row];
            end
          end
        end else if (row_write[group]) begin
          ext_q[line_index(CYCLE_W'(group), INDEX_W'(line))] <= write_ext[line];
        end
      end
    end
  end

  // READ
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      if (rd_col_i) begin
        for (int row = 0; row < N; row++) begin
          rd_soft_o[line][row] = soft_q[row][line_index(rd_cycle_i, INDEX_W'(line))];
          rd_ext_o[line][row]  = ext_q[row][line_index(rd_cycle_i, INDEX_W'(line))];
        end
      end else begin
        rd_soft_o[line] = soft_q[line_index(rd_cycle_i, INDEX_W'(line))];
        rd_ext_o[line]  = ext_q[line_index(rd_cycle_i, INDEX_W'(line))];
      end
    end
  end

`ifndef SYNTHESIS
  // WRITE-BACK SPAN
  // A line read in cycle i of window m of the block comes back at edge
  // L + 24m + i + 1 + SISO_STAGES after its load edge L. A write at the load
  // edge itself belongs to the block before and is dropped.
  localparam int unsigned WINDOW_PERIOD = NUM_ARRAYS * WINDOW_CYCLES;

  int unsigned since_load_q;  // edges since the load edge
  logic loaded_q;
  int unsigned span;
  logic write_in_span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      since_load_q <= 0;
    end else if (load_i) begin
      loaded_q     <= 1'b1;
      since_load_q <= 0;
    end else if (since_load_q < 2 * ARRAY_BUSY_EDGES) begin
      since_load_q <= since_load_q + 1;
    end
  end

  assign span = since_load_q - SISO_STAGES;
  assign write_in_span = loaded_q && (since_load_q >= SISO_STAGES) &&
      (span < ARRAY_BUSY_EDGES) && (32'(wr_cycle_i) == span % WINDOW_PERIOD) &&
      (wr_col_i == ((span / WINDOW_PERIOD) % 2 == 1));

  `KPF_ASSERT(a_write_in_span, wr_en_i && !load_i |-> write_in_span)
  `KPF_COVER(c_write_at_load, wr_en_i && load_i)

  // ROWS AGAINST COLUMNS
  // A few positions are followed through loads and writes of either kind,
  // and every read of one by rows or columns must return its last value.
  // The second sits on row 0, whose positions a column write places first
  // in its line.
  localparam int unsigned CHECKS = 2;
  localparam int unsigned CHECK_ROWS[CHECKS] = '{5, 0};
  localparam int unsigned CHECK_COLS[CHECKS] = '{9 % N, N - 1};

  for (genvar check = 0; check < CHECKS; check++) begin : g_check
    localparam int unsigned CHECK_ROW = CHECK_ROWS[check];
    localparam int unsigned CHECK_COL = CHECK_COLS[check];

    logic [SOFT_W-1:0] check_soft_q;
    logic [EXT_W-1:0] check_ext_q;
    logic check_known_q;
    logic check_by_row_q;
    logic row_write_hit;
    logic col_write_hit;
    logic row_read_hit;
    logic col_read_hit;

    assign row_write_hit = wr_en_i && !load_i && !wr_col_i && (32'(wr_cycle_i) == CHECK_ROW / LINES);
    assign col_write_hit = wr_en_i && !load_i && wr_col_i && (32'(wr_cycle_i) == CHECK_COL / LINES);
    assign row_read_hit = !rd_col_i && (32'(rd_cycle_i) == CHECK_ROW / LINES);
    assign col_read_hit = rd_col_i && (32'(rd_cycle_i) == CHECK_COL / LINES);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_known_q  <= 1'b0;
        check_by_row_q <= 1'b0;
        check_soft_q   <= '0;
        check_ext_q    <= '0;
      end else if (load_i) begin
        check_known_q  <= 1'b1;
        check_by_row_q <= 1'b0;
        check_soft_q   <= load_soft_i[CHECK_ROW][CHECK_COL];
        check_ext_q    <= '0;
      end else if (row_write_hit) begin
        check_by_row_q <= 1'b1;
        check_ext_q    <= wr_ext_i[CHECK_ROW%LINES][CHECK_COL];
      end else if (col_write_hit) begin
        check_by_row_q <= 1'b0;
        check_ext_q    <= wr_ext_i[CHECK_COL%LINES][CHECK_ROW];
      end
    end

    `KPF_ASSERT(
        a_col_read_after_write,
        check_known_q && col_read_hit |-> rd_ext_o[CHECK_COL%LINES][CHECK_ROW] == check_ext_q)
    `KPF_ASSERT(
        a_row_read_after_write,
        check_known_q && row_read_hit |-> rd_ext_o[CHECK_ROW%LINES][CHECK_COL] == check_ext_q)
    `KPF_ASSERT(
        a_col_read_soft,
        check_known_q && col_read_hit |-> rd_soft_o[CHECK_COL%LINES][CHECK_ROW] == check_soft_q)
    `KPF_ASSERT(
        a_row_read_soft,
        check_known_q && row_read_hit |-> rd_soft_o[CHECK_ROW%LINES][CHECK_COL] == check_soft_q)
    `KPF_COVER(c_col_read_of_row_write, check_known_q && check_by_row_q && col_read_hit)
  end

  // SHADOW ARRAY
  // Every position is also kept in a plain [row][column] copy, and every
  // line read by rows or columns must match it.
  logic [N-1:0][N-1:0][SOFT_W-1:0] shadow_soft_q;
  logic [N-1:0][N-1:0][EXT_W-1:0] shadow_ext_q;
  logic shadow_known_q;
  logic [LINES-1:0][N-1:0][SOFT_W-1:0] shadow_rd_soft;
  logic [LINES-1:0][N-1:0][EXT_W-1:0] shadow_rd_ext;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= 1'b0;
    end else if (load_i) begin
      shadow_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      shadow_soft_q <= load_soft_i;
      for (int row = 0; row < N; row++) begin
        shadow_ext_q[row] <= '0;
      end
    end else if (wr_en_i) begin
      for (int line = 0; line < LINES; line++) begin
        for (int pos = 0; pos < N; pos++) begin
          if (wr_col_i) begin
            shadow_ext_q[pos][INDEX_W'(32'(wr_cycle_i)*LINES+line)] <= wr_ext_i[line][pos];
          end else begin
            shadow_ext_q[INDEX_W'(32'(wr_cycle_i)*LINES+line)][pos] <= wr_ext_i[line][pos];
          end
        end
      end
    end
  end

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      for (int pos = 0; pos < N; pos++) begin
        if (rd_col_i) begin
          shadow_rd_soft[line][pos] = shadow_soft_q[pos][INDEX_W'(32'(rd_cycle_i)*LINES+line)];
          shadow_rd_ext[line][pos]  = shadow_ext_q[pos][INDEX_W'(32'(rd_cycle_i)*LINES+line)];
        end else begin
          shadow_rd_soft[line][pos] = shadow_soft_q[INDEX_W'(32'(rd_cycle_i)*LINES+line)][pos];
          shadow_rd_ext[line][pos]  = shadow_ext_q[INDEX_W'(32'(rd_cycle_i)*LINES+line)][pos];
        end
      end
    end
  end

  `KPF_ASSERT(a_read_shadow,
              shadow_known_q |-> (rd_soft_o == shadow_rd_soft) && (rd_ext_o == shadow_rd_ext))
`endif

endmodule
