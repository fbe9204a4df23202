// Synchronous one-read one-write RAM with a one-cycle read.
module kpf_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "kpf_assert.svh"

`ifdef KPF_RAM_MACROS

  // MACRO TILING
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = 7;
  localparam int unsigned ROWS = DEPTH / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PAD_W = COLS * TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if ((ROWS * TILE_DEPTH != DEPTH) || ((ROWS & (ROWS - 1)) != 0)) begin : g_bad_depth
    $error("kpf_ram_1r1w: DEPTH must be a power-of-two multiple of the tile depth");
  end

  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] row_rdata;
  logic [ROW_W-1:0] read_row_q;

  assign wdata_pad = PAD_W'(wdata_i);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_we;
    logic row_re;

    if (ROWS > 1) begin : g_decode
      assign row_we = we_i && (waddr_i[ADDR_W-1:TILE_ADDR_W] == ROW_W'(row));
      assign row_re = re_i && (raddr_i[ADDR_W-1:TILE_ADDR_W] == ROW_W'(row));
    end else begin : g_single
      assign row_we = we_i;
      assign row_re = re_i;
    end

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .rclk     (clk_i),
          .wen_in   (row_we),
          .ren_in   (row_re),
          .waddr_in (waddr_i[TILE_ADDR_W-1:0]),
          .raddr_in (raddr_i[TILE_ADDR_W-1:0]),
          .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ('1),
          .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // READ ROW SELECT
  if (ROWS > 1) begin : g_row_select
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= raddr_i[ADDR_W-1:TILE_ADDR_W];
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_no_row_select
    assign read_row_q = '0;
    assign rdata_o = row_rdata[0][WIDTH-1:0];
  end

`else

  // BEHAVIORAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

  // CHECKS
  `KPF_ASSERT(a_no_same_address, !(we_i && re_i && (waddr_i == raddr_i)))

endmodule
