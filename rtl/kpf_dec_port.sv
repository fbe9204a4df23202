// Decoder port with its own delay line of valid, marker tag and PHY control.
module kpf_dec_port
  import kpf_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  kpf_slice_cfg_t [      NUM_SLICES-1:0]                          slice_cfg_i,
    input  logic           [       DEC_LAT_W-1:0]                          dec_latency_i,
    input  kpf_lane_word_t [       NUM_LANES-1:0]                          word_i,
    input  kpf_phy_ctl_t   [      NUM_SLICES-1:0]                          phy_ctl_i,
    output logic           [NUM_LANES*WORD_W-1:0]                          dec_data_o,
    output logic           [       NUM_LANES-1:0]                          dec_valid_o,
    output logic           [NUM_LANES*MTAG_W-1:0]                          dec_mtag_o,
    input  logic           [NUM_LANES*WORD_W-1:0]                          dec_data_i,
    input  logic           [       NUM_LANES-1:0]                          dec_valid_i,
    input  logic           [       NUM_LANES-1:0]                          dec_uncorr_i,
    output kpf_dec_word_t  [       NUM_LANES-1:0]                          word_o,
    output kpf_phy_ctl_t   [      NUM_SLICES-1:0]                          phy_ctl_o,
    output logic           [      NUM_GROUPS-1:0][$clog2(NUM_LANES+1)-1:0] dec_err_o
);

  `include "kpf_assert.svh"

  localparam int unsigned ERR_W = $clog2(NUM_LANES + 1);
  localparam int unsigned ENTRY_W = $bits(kpf_dec_entry_t);
  localparam int unsigned LINE_W = NUM_SLICES * ENTRY_W;
  localparam int unsigned LINE_DEPTH = DEC_LAT_MAX;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int unsigned FILL_W = DEC_LAT_W + 1;
  localparam int unsigned SLICE_ERR_W = $clog2(LANES_PER_SLICE + 1);

  // The RAM path adds a write, a registered read and an output flop, so
  // it covers settings from 3 upward and the flops take 1 and 2.
  localparam int unsigned RAM_MIN_LATENCY = 3;

  logic [NUM_SLICES-1:0] slice_en;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_en
    assign slice_en[slice] = slice_cfg_i[slice].en;
  end

  // SEND
  kpf_lane_word_t [NUM_LANES-1:0] send_d;
  kpf_lane_word_t [NUM_LANES-1:0] send_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (slice_en[lane/LANES_PER_SLICE] && word_i[lane].valid) begin
        send_d[lane] = word_i[lane];
      end else begin
        send_d[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q <= '0;
    end else begin
      send_q <= send_d;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_send_port
    assign dec_data_o[lane*WORD_W+:WORD_W] = send_q[lane].data;
    assign dec_valid_o[lane] = send_q[lane].valid;
    assign dec_mtag_o[lane*MTAG_W+:MTAG_W] = send_q[lane].mtag;
  end

  // DELAY LINE ENTRIES
  // Every lane of a PHY carries the same valid and tag, so each slice
  // stores the view of its first lane.
  kpf_dec_entry_t [NUM_SLICES-1:0] entry_d;
  kpf_dec_entry_t [NUM_SLICES-1:0] entry_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      entry_d[slice].spare = '0;
      entry_d[slice].valid = send_d[slice*LANES_PER_SLICE].valid;
      entry_d[slice].mtag = send_d[slice*LANES_PER_SLICE].mtag;
      entry_d[slice].teardown = slice_en[slice] && phy_ctl_i[slice].teardown;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // LATENCY AND FILL
  logic [DEC_LAT_W-1:0] latency_q;
  logic [   FILL_W-1:0] fill_q;
  logic                 filling;
  logic                 use_ram;

  assign filling = fill_q < (FILL_W'(latency_q) + FILL_W'(2));
  assign use_ram = latency_q >= DEC_LAT_W'(RAM_MIN_LATENCY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q <= '0;
      fill_q    <= '0;
    end else begin
      latency_q <= dec_latency_i;
      if (dec_latency_i != latency_q) begin
        fill_q <= '0;
      end else if (filling) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end
  end

  // SHORT LINE
  logic [1:0][LINE_W-1:0] short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_q <= '0;
    end else begin
      short_q <= {short_q[0], entry_q};
    end
  end

  // LONG LINE
  // The entry written at one edge is read latency - 2 edges later, so the
  // read address trails the write pointer by that much and never meets it.
  logic [LINE_ADDR_W-1:0] write_ptr_q;
  logic [LINE_ADDR_W-1:0] read_ptr;
  logic [     LINE_W-1:0] ram_rdata;
  logic [     LINE_W-1:0] long_q;

  assign read_ptr = write_ptr_q - latency_q[LINE_ADDR_W-1:0] + LINE_ADDR_W'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + LINE_ADDR_W'(1);
    end
  end

  kpf_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_W)
  ) u_line_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .waddr_i(write_ptr_q),
      .wdata_i(entry_q),
      .re_i   (use_ram),
      .raddr_i(read_ptr),
      .rdata_o(ram_rdata)
  );

  // The RAM holds unknown values until written, so the output flop only
  // takes them while the RAM path is selected and the fill mask hides them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= '0;
    end else if (use_ram) begin
      long_q <= ram_rdata;
    end
  end

  // DELAYED ENTRIES
  logic           [    LINE_W-1:0] line_out;
  kpf_dec_entry_t [NUM_SLICES-1:0] line_entry;
  kpf_dec_entry_t [NUM_SLICES-1:0] delayed;
  logic           [NUM_SLICES-1:0] marker_only;
  logic           [NUM_SLICES-1:0] prev_present_d;
  logic           [NUM_SLICES-1:0] prev_present_q;

  always_comb begin
    if (latency_q == DEC_LAT_W'(1)) begin
      line_out = short_q[0];
    end else if (latency_q == DEC_LAT_W'(2)) begin
      line_out = short_q[1];
    end else begin
      line_out = long_q;
    end
  end

  assign line_entry = line_out;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (slice_en[slice] && !filling) begin
        delayed[slice] = line_entry[slice];
      end else begin
        delayed[slice] = '0;
      end

      marker_only[slice] = delayed[slice].valid &&
          ((delayed[slice].mtag.present && (delayed[slice].mtag.pos == '0)) ||
           prev_present_q[slice]);

      if (!slice_en[slice] || filling) begin
        prev_present_d[slice] = 1'b0;
      end else if (delayed[slice].valid) begin
        prev_present_d[slice] = delayed[slice].mtag.present;
      end else begin
        prev_present_d[slice] = prev_present_q[slice];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_present_q <= '0;
    end else begin
      prev_present_q <= prev_present_d;
    end
  end

  // RETURN
  kpf_dec_word_t [ NUM_LANES-1:0] return_d;
  kpf_dec_word_t [ NUM_LANES-1:0] return_q;
  logic          [ NUM_LANES-1:0] gap;
  kpf_phy_ctl_t  [NUM_SLICES-1:0] phy_ctl_d;
  kpf_phy_ctl_t  [NUM_SLICES-1:0] phy_ctl_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      automatic int slice = lane / LANES_PER_SLICE;
      gap[lane] = delayed[slice].valid && !dec_valid_i[lane] && !marker_only[slice];
      return_d[lane].valid = delayed[slice].valid;
      return_d[lane].mtag = delayed[slice].mtag;
      return_d[lane].uncorr = delayed[slice].valid && (dec_uncorr_i[lane] || gap[lane]);
      return_d[lane].data = delayed[slice].valid ? dec_data_i[lane*WORD_W+:WORD_W] : '0;
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      phy_ctl_d[slice].teardown = delayed[slice].teardown;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q  <= '0;
      phy_ctl_q <= '0;
    end else begin
      return_q  <= return_d;
      phy_ctl_q <= phy_ctl_d;
    end
  end

  assign word_o = return_q;
  assign phy_ctl_o = phy_ctl_q;

  // DECODER ERRORS
  logic [NUM_SLICES-1:0][SLICE_ERR_W-1:0] slice_err_d;
  logic [NUM_SLICES-1:0][SLICE_ERR_W-1:0] slice_err_q;
  logic [NUM_SLICES-1:0][GROUP_IDX_W-1:0] slice_group_q;
  logic [NUM_GROUPS-1:0][      ERR_W-1:0] group_err_d;
  logic [NUM_GROUPS-1:0][      ERR_W-1:0] group_err_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_err_d[slice] = '0;
      for (int index = 0; index < LANES_PER_SLICE; index++) begin
        slice_err_d[slice] += SLICE_ERR_W'(gap[slice*LANES_PER_SLICE+index]);
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_err_d[group] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_group_q[slice] == GROUP_IDX_W'(group)) begin
          group_err_d[group] += ERR_W'(slice_err_q[slice]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_err_q   <= '0;
      slice_group_q <= '0;
      group_err_q   <= '0;
    end else begin
      slice_err_q <= slice_err_d;
      group_err_q <= group_err_d;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        slice_group_q[slice] <= slice_cfg_i[slice].group;
      end
    end
  end

  assign dec_err_o = group_err_q;

  // UNUSED CONFIGURATION
  logic unused_cfg;

  always_comb begin
    unused_cfg = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      unused_cfg ^= ^{slice_cfg_i[slice].m, slice_cfg_i[slice].base, slice_cfg_i[slice].nphy};
    end
  end

  // CHECKS
  // Every lane of an enabled slice must match the first lane of its PHY.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    logic [SLICE_IDX_W-1:0] home;
    logic [ LANE_IDX_W-1:0] home_lane;
    logic                   lanes_equal;

    assign home = kind_home(slice_cfg_i[slice].kind, SLICE_IDX_W'(slice));
    assign home_lane = {home, 2'b00};

    always_comb begin
      lanes_equal = 1'b1;
      for (int index = 0; index < LANES_PER_SLICE; index++) begin
        automatic int lane = slice * LANES_PER_SLICE + index;
        if (word_i[lane].valid != word_i[home_lane].valid) begin
          lanes_equal = 1'b0;
        end
        if (word_i[lane].valid && (word_i[lane].mtag != word_i[home_lane].mtag)) begin
          lanes_equal = 1'b0;
        end
      end
    end

    `KPF_ASSERT(a_phy_lanes_equal, slice_en[slice] |-> lanes_equal)
    `KPF_ASSERT(a_mtag_pos_range,
                (slice_en[slice] && word_i[slice*LANES_PER_SLICE].valid &&
                 word_i[slice*LANES_PER_SLICE].mtag.present)
                |-> (word_i[slice*LANES_PER_SLICE].mtag.pos < SYM_POS_W'(SYMS_PER_WORD)))
  end

  `KPF_ASSERT(a_latency_range, (latency_q == '0) || (latency_q <= DEC_LAT_W'(DEC_LAT_MAX)))
  `KPF_ASSERT(a_quiet_while_filling, filling |=> ((return_q == '0) && (phy_ctl_q == '0)))
  `KPF_ASSERT(a_delayed_known, !$isunknown(delayed))

endmodule
