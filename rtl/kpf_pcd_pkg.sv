// Widths, types and constants of the product-code decoder.
package kpf_pcd_pkg;

  // SOFT VALUES AND ARITHMETIC
  localparam int unsigned SOFT_W = 4;  // {hard decision, reliability}
  localparam int unsigned REL_W = 3;
  localparam int unsigned CHAN_W = 5;  // R = (1 - 2h)(2q + 1), -15 to 15
  localparam int unsigned RP_W = 6;  // R', -31 to 31
  localparam int unsigned MAG_W = 5;  // |R'|, 1 to 31
  localparam int unsigned EXT_W = 5;  // W, -15 to 15
  localparam int unsigned METRIC_W = 8;  // 0 to 155
  localparam int unsigned ALPHA_W = 4;  // units of 1/8
  localparam int unsigned BETA_W = 4;  // units of W
  localparam int signed RP_MAX = 31;
  localparam int signed EXT_MAX = 15;

  // CHASE SEARCH
  localparam int unsigned NUM_LRP = 4;
  localparam int unsigned NUM_PATTERNS = 16;
  localparam int unsigned PATTERN_W = 4;
  localparam int unsigned NUM_SLOTS = NUM_LRP + NUM_PATTERNS / 2;  // positions that can have a competitor

  // SCHEDULE
  localparam int unsigned NUM_HALF = 8;  // half-iterations per block
  localparam int unsigned HALF_W = 3;
  localparam int unsigned NUM_ARRAYS = 3;
  localparam int unsigned ARRAY_W = 2;
  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned WINDOW_CYCLES = 8;
  localparam int unsigned CYCLE_W = 3;  // cycle within a window
  localparam int unsigned ARRAY_BUSY_EDGES = NUM_HALF * NUM_ARRAYS * WINDOW_CYCLES;  // 192
  localparam int unsigned LOAD_WAIT_MAX = NUM_ARRAYS * WINDOW_CYCLES;  // 24
  // Register stages of a SISO, from its input register, which takes the
  // array's lines, to its output register. W is written into the array at the
  // edge after the output register takes it.
  localparam int unsigned SISO_STAGES = 16;
  // Edges from a block's load edge to its first output beat, when the
  // output is free
  localparam int unsigned OUT_DELAY = 200;

  // REGISTERS
  localparam logic [31:0] PCD_ID_VALUE = 32'h4B50_4344;
  localparam logic [31:0] PCD_VERSION_VALUE = 32'h0001_0000;
  localparam logic [NUM_HALF-1:0][ALPHA_W-1:0] ALPHA_RESET = 32'h8765_4320;
  localparam logic [NUM_HALF-1:0][BETA_W-1:0] BETA_RESET = 32'hFEDC_A864;
  localparam int unsigned CORR_BLOCK_W = 15;  // corrected bits of a block at r = 7, up to 16,384

  // TYPES
  typedef logic [NUM_HALF-1:0][ALPHA_W-1:0] pcd_alpha_table_t;
  typedef logic [NUM_HALF-1:0][BETA_W-1:0] pcd_beta_table_t;

  // What travels with the lines of one window cycle through the SISOs and
  // back to the array
  typedef struct packed {
    logic valid;
    logic [ARRAY_W-1:0] array;
    logic col;  // lines are columns (odd half-iteration)
    logic last;  // half-iteration 7, decisions go to the output
    logic [CYCLE_W-1:0] cycle;  // lines cycle * N/8 to cycle * N/8 + N/8 - 1
    logic [ALPHA_W-1:0] alpha;
    logic [BETA_W-1:0] beta;
  } pcd_line_tag_t;

  // Block events for the registers, at the edge of the first output beat
  typedef struct packed {
    logic delivered;
    logic uncorr;
    logic [CORR_BLOCK_W-1:0] corrected;
  } pcd_block_event_t;

  // A position carries information unless it is 0 or a power of two
  function automatic logic pcd_is_info(int unsigned pos);
    return (pos != 0) && ((pos & (pos - 1)) != 0);
  endfunction

endpackage
