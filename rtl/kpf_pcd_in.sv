// Input beats and the two block buffers of the product-code decoder.
module kpf_pcd_in
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 7,
    localparam int unsigned N      = 1 << CODE_R
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     en_i,
    input  logic                                     in_valid_i,
    input  logic                                     in_start_i,
    input  logic [2*N*SOFT_W-1:0]                    in_data_i,
    output logic [         N-1:0][N-1:0][SOFT_W-1:0] load_soft_o,  // oldest complete block
    output logic                                     ready_o,
    input  logic                                     take_i,
    output logic                                     receiving_o,
    output logic                                     waiting_o,
    output logic                                     proto_err_o
);

  `include "kpf_assert.svh"

  localparam int unsigned BEATS = N / 2;
  localparam int unsigned BEAT_W = CODE_R - 1;
  localparam int unsigned BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int unsigned ROW_W = N * SOFT_W;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  if (CODE_R != 3 && CODE_R != 5 && CODE_R != 7) begin : g_bad_code_r
    $error("kpf_pcd_in: CODE_R must be 3, 5 or 7");
  end

  // BEAT RULES
  logic hunting_q, hunting_d;  // no block begun since the reset or a disable
  logic receiving_q, receiving_d;
  logic [BEAT_W-1:0] beat_q, beat_d;  // next beat of the block being received
  logic proto_err_q, proto_err_d;
  logic beat;
  logic begin_block;
  logic next_beat;
  logic write;
  logic last;
  logic [BEAT_W-1:0] write_beat;

  assign beat = en_i && in_valid_i;
  assign begin_block = beat && in_start_i;
  assign next_beat = beat && !in_start_i && receiving_q;
  assign write = begin_block || next_beat;
  assign write_beat = begin_block ? '0 : beat_q;
  assign last = write && (write_beat == LAST_BEAT);
  assign proto_err_d = (begin_block && receiving_q) ||
      (beat && !in_start_i && !receiving_q && !hunting_q);

  always_comb begin
    hunting_d   = hunting_q;
    receiving_d = receiving_q;
    beat_d      = beat_q;
    if (!en_i) begin
      hunting_d   = 1'b1;
      receiving_d = 1'b0;
      beat_d      = '0;
    end else if (write) begin
      hunting_d   = 1'b0;
      receiving_d = !last;
      beat_d      = write_beat + BEAT_W'(1);
    end
  end

  // BUFFER STATES
  // A block is written into the buffer after the last one completed and is
  // taken from the buffer of the oldest complete block.
  logic [NUM_BUFFERS-1:0] full_q, full_d;
  logic [BUFFER_W-1:0] write_buffer_q, write_buffer_d;
  logic [BUFFER_W-1:0] read_buffer_q, read_buffer_d;
  logic ready_q, ready_d;

  always_comb begin
    full_d = full_q;
    if (take_i) begin
      full_d[read_buffer_q] = 1'b0;
    end
    if (last) begin
      full_d[write_buffer_q] = 1'b1;
    end
  end

  assign write_buffer_d = last ? write_buffer_q + BUFFER_W'(1) : write_buffer_q;
  assign read_buffer_d = take_i ? read_buffer_q + BUFFER_W'(1) : read_buffer_q;
  assign ready_d = |full_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hunting_q      <= 1'b1;
      receiving_q    <= 1'b0;
      beat_q         <= '0;
      proto_err_q    <= 1'b0;
      full_q         <= '0;
      write_buffer_q <= '0;
      read_buffer_q  <= '0;
      ready_q        <= 1'b0;
    end else begin
      hunting_q      <= hunting_d;
      receiving_q    <= receiving_d;
      beat_q         <= beat_d;
      proto_err_q    <= proto_err_d;
      full_q         <= full_d;
      write_buffer_q <= write_buffer_d;
      read_buffer_q  <= read_buffer_d;
      ready_q        <= ready_d;
    end
  end

  // BUFFERS
  // Beat b writes rows 2b and 2b + 1. Only the two rows of the beat are
  // indexed, which keeps the simulation fast. The buffers are packed, so that
  // synthesis builds registers and no memory.
  logic [NUM_BUFFERS-1:0][N-1:0][ROW_W-1:0] rows_q;

  always_ff @(posedge clk_i) begin
    if (write) begin
      rows_q[write_buffer_q][{write_beat, 1'b0}] <= in_data_i[ROW_W-1:0];
      rows_q[write_buffer_q][{write_beat, 1'b1}] <= in_data_i[2*ROW_W-1:ROW_W];
    end
  end

  assign load_soft_o = rows_q[read_buffer_q];

  assign ready_o     = ready_q;
  assign waiting_o   = ready_q;
  assign receiving_o = receiving_q;
  assign proto_err_o = proto_err_q;

  // CHECKS
  // Below r = 7 blocks that end less than 64 edges apart can fill both
  // buffers, and the interface leaves the outcome open.
  `KPF_ASSERT(a_no_overwrite, write |-> !full_q[write_buffer_q])
  `KPF_ASSERT(a_take_needs_ready, take_i |-> ready_q)
  `KPF_ASSERT(a_ready_full, ready_q == |full_q)
  `KPF_ASSERT(a_read_oldest, |full_q |-> full_q[read_buffer_q])
  `KPF_ASSERT(a_hunting_not_receiving, !(hunting_q && receiving_q))
  `KPF_ASSERT(a_beat_zero_idle, !receiving_q |-> beat_q == '0)

  `KPF_COVER(c_begin_from_hunt, begin_block && hunting_q)
  `KPF_COVER(c_begin_from_idle, begin_block && !hunting_q && !receiving_q)
  `KPF_COVER(c_restart, begin_block && receiving_q)
  `KPF_COVER(c_beat_while_idle, beat && !in_start_i && !receiving_q && !hunting_q)
  `KPF_COVER(c_drop_on_disable, !en_i && receiving_q)

`ifndef SYNTHESIS
  // ORDER MODEL
  // Blocks numbered as they complete must be taken in the same order.
  int unsigned completed_q;
  int unsigned taken_q;
  int unsigned number_q[NUM_BUFFERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= 0;
      taken_q     <= 0;
    end else begin
      if (last) begin
        completed_q <= completed_q + 1;
        number_q[write_buffer_q] <= completed_q;
      end
      if (take_i) begin
        taken_q <= taken_q + 1;
      end
    end
  end

  `KPF_ASSERT(a_take_in_order, take_i |-> number_q[read_buffer_q] == taken_q)

  // Edge of each buffer's last beat, against which its take is timed
  int unsigned edges_q;
  int unsigned last_edge_q[NUM_BUFFERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= 0;
    end else begin
      edges_q <= edges_q + 1;
      if (last) begin
        last_edge_q[write_buffer_q] <= edges_q;
      end
    end
  end

  `KPF_ASSERT(a_start_wait_block, take_i |-> edges_q - last_edge_q[read_buffer_q] <= LOAD_WAIT_MAX)
`endif

endmodule
