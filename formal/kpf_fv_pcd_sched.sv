// Proof harness for the decoder's input buffers and schedule, with blocks numbered as they complete.
module kpf_fv_pcd_sched
  import kpf_pcd_pkg::*;
#(
    parameter  int unsigned CODE_R = 3,
    localparam int unsigned N      = 1 << CODE_R,
    localparam int unsigned ROW_W  = N * SOFT_W,
    localparam int unsigned BEATS  = N / 2,
    localparam int unsigned BEAT_W = CODE_R - 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              en_i,
    input logic                              in_valid_i,
    input logic                              in_start_i,
    input logic             [2*N*SOFT_W-1:0] in_data_i,
    input pcd_alpha_table_t                  alpha_i,
    input pcd_beta_table_t                   beta_i,
    input logic             [    CODE_R-1:0] row_i,       // constant
    input logic                              watch_i      // watch the block completing now
);

  `include "kpf_assert.svh"

  localparam int unsigned GAP_MIN = 64;  // edges between complete blocks below r = 7
  localparam int unsigned GAP_W = $clog2(GAP_MIN + 1);
  localparam int unsigned PERIOD = NUM_ARRAYS * WINDOW_CYCLES;  // one window of each array
  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam int unsigned FREE = ARRAY_BUSY_EDGES + 1;  // since value of a free array
  localparam int unsigned SINCE_W = $clog2(FREE + 1);
  localparam int unsigned AGE_W = $clog2(LOAD_WAIT_MAX + 2);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  logic [N-1:0][N-1:0][SOFT_W-1:0] load_soft;
  logic ready;
  logic take;
  logic [NUM_ARRAYS-1:0] load;
  pcd_line_tag_t rd_tag;

  kpf_pcd_in #(
      .CODE_R(CODE_R)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en_i),
      .in_valid_i (in_valid_i),
      .in_start_i (in_start_i),
      .in_data_i  (in_data_i),
      .load_soft_o(load_soft),
      .ready_o    (ready),
      .take_i     (take),
      .receiving_o(),
      .waiting_o  (),
      .proto_err_o()
  );

  kpf_pcd_sched #(
      .CODE_R(CODE_R)
  ) u_sched (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_i (ready),
      .take_o  (take),
      .alpha_i (alpha_i),
      .beta_i  (beta_i),
      .load_o  (load),
      .rd_tag_o(rd_tag),
      .busy_o  ()
  );

  // START IN RESET
  logic init_q = 1'b0;
  logic [CODE_R-1:0] row_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
    row_q  <= row_i;
  end

  // INPUT RULES
  // A beat is taken with valid high while enabled. Blocks follow the rules
  // of the interface from the beat taken, and complete at their last beat.
  logic m_hunting_q;
  logic m_receiving_q;
  logic [BEAT_W-1:0] m_beat_q;
  logic beat;
  logic write;
  logic [BEAT_W-1:0] write_beat;
  logic complete;

  assign beat = en_i && in_valid_i;
  assign write = beat && (in_start_i || m_receiving_q);
  assign write_beat = in_start_i ? '0 : m_beat_q;
  assign complete = write && (write_beat == LAST_BEAT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_hunting_q   <= 1'b1;
      m_receiving_q <= 1'b0;
      m_beat_q      <= '0;
    end else if (!en_i) begin
      m_hunting_q   <= 1'b1;
      m_receiving_q <= 1'b0;
      m_beat_q      <= '0;
    end else if (write) begin
      m_hunting_q   <= 1'b0;
      m_receiving_q <= !complete;
      m_beat_q      <= complete ? '0 : write_beat + BEAT_W'(1);
    end
  end

  // Edges since the last complete block, up to GAP_MIN
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= GAP_W'(GAP_MIN);
    end else if (complete) begin
      gap_q <= GAP_W'(1);
    end else if (gap_q < GAP_W'(GAP_MIN)) begin
      gap_q <= gap_q + GAP_W'(1);
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end else begin
      assume (row_i == row_q);
    end
    if (complete) begin
      assume (gap_q == GAP_W'(GAP_MIN));
    end
  end

  // BLOCK NUMBERS
  // Complete blocks wait in order of completion, each with its age in edges
  // at the coming edge. A take starts the oldest.
  logic [1:0] waiting_q;
  logic [NUM_BUFFERS-1:0][AGE_W-1:0] age_q;
  logic [1:0] waiting_left;  // after the take at the coming edge

  assign waiting_left = waiting_q - 2'(take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      age_q     <= '0;
    end else begin
      logic [NUM_BUFFERS-1:0][AGE_W-1:0] age;
      age = age_q;
      if (take) begin
        age[0] = age[1];
      end
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (age[b] < AGE_W'(LOAD_WAIT_MAX + 1)) begin
          age[b] = age[b] + AGE_W'(1);
        end
      end
      if (complete && (waiting_left < 2'(NUM_BUFFERS))) begin
        age[waiting_left] = AGE_W'(1);
      end
      age_q <= age;
      waiting_q <= waiting_left + 2'(complete);
    end
  end

  // WINDOWS
  // Position of the coming edge in the 24-edge period of the three arrays,
  // counted from edge 0, and the edges since each array's last load.
  logic [PHASE_W-1:0] phase_q;
  logic started_q;  // the coming edge is after edge 0
  logic [NUM_ARRAYS-1:0][SINCE_W-1:0] since_q;
  logic [PHASE_W-1:0] window_phase;  // phase of the cycle now, one edge back
  logic [ARRAY_W-1:0] window_array;

  assign window_phase = (phase_q == '0) ? PHASE_W'(PERIOD - 1) : phase_q - PHASE_W'(1);
  assign window_array = ARRAY_W'(window_phase / WINDOW_CYCLES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= '0;
      started_q <= 1'b0;
      since_q   <= {NUM_ARRAYS{SINCE_W'(FREE)}};
    end else begin
      phase_q   <= (phase_q == PHASE_W'(PERIOD - 1)) ? '0 : phase_q + PHASE_W'(1);
      started_q <= 1'b1;
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        if (load[a]) begin
          since_q[a] <= SINCE_W'(1);
        end else if (since_q[a] < SINCE_W'(FREE)) begin
          since_q[a] <= since_q[a] + SINCE_W'(1);
        end
      end
    end
  end

  // WATCHED BLOCK
  // One row of one block is followed from its beat to the take of the
  // block, which must deliver it unchanged.
  logic [ROW_W-1:0] row_data;
  logic row_beat;  // the beat taken now carries the watched row
  logic [ROW_W-1:0] received_q;  // the row of the block being received
  logic watching_q;
  logic [1:0] ahead_q;  // complete blocks before the watched one
  logic [ROW_W-1:0] watched_q;

  assign row_data = in_data_i[ROW_W*row_i[0]+:ROW_W];
  assign row_beat = write && (write_beat == BEAT_W'(row_i >> 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
      watching_q <= 1'b0;
      ahead_q    <= '0;
      watched_q  <= '0;
    end else begin
      if (row_beat) begin
        received_q <= row_data;
      end
      if (take && watching_q) begin
        if (ahead_q == '0) begin
          watching_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 2'd1;
        end
      end
      if (complete && watch_i && !watching_q) begin
        watching_q <= 1'b1;
        ahead_q    <= waiting_left;
        watched_q  <= row_beat ? row_data : received_q;
      end
    end
  end

  // LAST WINDOWS
  // A started block is decoding until its last window begins, which the tag
  // shows as cycle 0 of half-iteration 7. The watched block is followed from
  // its take to that window.
  logic last_begin;
  logic watched_take;
  logic [1:0] decoding_q;  // started blocks whose last window has not begun
  logic [1:0] decoding_left;
  logic tracking_q;
  logic [1:0] lead_q;  // decoding blocks started before the followed one
  logic [ARRAY_W-1:0] tracked_q;  // array of the followed block
  logic [ARRAY_W-1:0] load_array;

  assign last_begin = rd_tag.valid && rd_tag.last && (rd_tag.cycle == '0);
  assign watched_take = take && watching_q && (ahead_q == '0);
  assign decoding_left = decoding_q - 2'(last_begin);

  always_comb begin
    load_array = '0;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      if (load[a]) begin
        load_array = ARRAY_W'(a);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoding_q <= '0;
      tracking_q <= 1'b0;
      lead_q     <= '0;
      tracked_q  <= '0;
    end else begin
      decoding_q <= decoding_left + 2'(take);
      if (last_begin && tracking_q) begin
        if (lead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          lead_q <= lead_q - 2'd1;
        end
      end
      if (watched_take && !tracking_q) begin
        tracking_q <= 1'b1;
        lead_q     <= decoding_left;
        tracked_q  <= load_array;
      end
    end
  end

  // TABLES
  // The tables as they stood in the cycle before each array's last load
  pcd_alpha_table_t [NUM_ARRAYS-1:0] alpha_q;
  pcd_beta_table_t  [NUM_ARRAYS-1:0] beta_q;

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      if (load[a]) begin
        alpha_q[a] <= alpha_i;
        beta_q[a]  <= beta_i;
      end
    end
  end

  // PROPERTIES
  // Every take starts the oldest waiting block with its data, within
  // LOAD_WAIT_MAX edges of its last beat, at the first load edge of a free
  // array. Loads fall on the array's own window, 192 edges or more apart,
  // and any two loads 56 edges or more apart. The tag names the window's
  // array, its block's half-iteration and the tables of the block's load,
  // and last windows begin in the order of the takes.
  typedef struct packed {
    logic block_data;
    logic take_waiting;
    logic buffer_free;
    logic no_overwrite;
    logic wait_bound;
    logic load_edge;
    logic load_array;
    logic one_load;
    logic load_spacing;
    logic tag_window;
    logic tag_valid;
    logic tag_half;
    logic tag_tables;
    logic take_rule;
    logic load_gap;
    logic last_started;
    logic last_order;
    logic tracked_kept;
  } sched_t;

  // Edges between any two loads. The output harness assumes this spacing
  // for the last windows of two blocks.
  localparam int unsigned LOAD_GAP_MIN = 56;

  sched_t prop;
  logic [ARRAY_W-1:0] load_edge_array;  // array of the coming edge, if a load edge
  logic [ARRAY_W-1:0] tag_array;
  logic [SINCE_W-1:0] tag_since;
  logic [HALF_W-1:0] tag_half;

  assign tag_array = rd_tag.array;
  assign tag_since = since_q[window_array];
  assign tag_half = HALF_W'((tag_since - SINCE_W'(1)) / SINCE_W'(PERIOD));
  assign load_edge_array = ARRAY_W'(phase_q / PHASE_W'(WINDOW_CYCLES));

  always_comb begin
    prop.block_data = !(take && watching_q && (ahead_q == '0)) || (load_soft[row_i] == watched_q);
    prop.take_waiting = !take || (waiting_q != '0);
    prop.buffer_free = !write || (waiting_q < 2'(NUM_BUFFERS));
    prop.no_overwrite = !u_in.write || !u_in.full_q[u_in.write_buffer_q];
    prop.wait_bound = (waiting_q == '0) || (age_q[0] <= AGE_W'(LOAD_WAIT_MAX));
    prop.load_edge = !take || (started_q && (phase_q % PHASE_W'(WINDOW_CYCLES) == '0));
    prop.load_array = 1'b1;
    prop.load_spacing = 1'b1;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      prop.load_array &= !load[a] || (phase_q / PHASE_W'(WINDOW_CYCLES) == PHASE_W'(a));
      prop.load_spacing &= !load[a] || (since_q[a] >= SINCE_W'(ARRAY_BUSY_EDGES));
    end
    prop.one_load = $countones(load) <= 1;
    prop.tag_window = !started_q || ((tag_array == window_array)
        && (rd_tag.cycle == CYCLE_W'(window_phase % PHASE_W'(WINDOW_CYCLES))));
    prop.tag_valid = !started_q || (rd_tag.valid == (tag_since < SINCE_W'(FREE)));
    prop.tag_half = !rd_tag.valid || ((rd_tag.col == tag_half[0])
        && (rd_tag.last == (tag_half == HALF_W'(NUM_HALF - 1))));
    prop.tag_tables = !rd_tag.valid || ((rd_tag.alpha == alpha_q[window_array][tag_half])
        && (rd_tag.beta == beta_q[window_array][tag_half]));
    prop.take_rule = take == (started_q && (waiting_q != '0)
        && (phase_q % PHASE_W'(WINDOW_CYCLES) == '0)
        && (since_q[load_edge_array] >= SINCE_W'(ARRAY_BUSY_EDGES)));
    prop.load_gap = 1'b1;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      prop.load_gap &= !take || (since_q[a] >= SINCE_W'(LOAD_GAP_MIN));
    end
    prop.last_started = !last_begin || (decoding_q != '0);
    prop.last_order = !(last_begin && tracking_q && (lead_q == '0)) || (rd_tag.array == tracked_q);
    prop.tracked_kept = !(tracking_q && load[tracked_q]);
  end

  // LEMMAS
  // A block waits only until the first load edge of a free array, which
  // comes within 24 edges because complete blocks end GAP_MIN edges apart.
  // The block before the last one then started START_LEAD edges or more
  // before the last one completed, the one before that GAP_MIN edges
  // earlier still, and so on, counted here against gap_q.
  localparam int unsigned START_LEAD = GAP_MIN - LOAD_WAIT_MAX;
  localparam int unsigned LAST_SINCE = (NUM_HALF - 1) * PERIOD + 1;  // since value at the last window
  localparam int unsigned COUNT_W = SINCE_W + 1;

  function automatic logic [1:0] loaded_within(logic [NUM_ARRAYS-1:0][SINCE_W-1:0] since,
                                               logic [COUNT_W-1:0] edges);
    logic [1:0] count;
    count = '0;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      count += 2'(COUNT_W'(since[a]) < edges);
    end
    return count;
  endfunction

  typedef struct packed {
    logic ranges;
    logic input_state;
    logic buffers;
    logic window;
    logic arrays;
    logic waiting;
    logic spread;
    logic next_free;
    logic received;
    logic watched;
    logic decoding;
    logic tracking;
    logic tables;
  } sched_lemma_t;

  sched_lemma_t lemma;
  logic [COUNT_W-1:0] gap;
  logic [COUNT_W-1:0] lead_1;  // edges back to the starts of the blocks before the last
  logic [COUNT_W-1:0] lead_2;
  logic [COUNT_W-1:0] lead_3;
  logic [NUM_ARRAYS-1:0][PHASE_W-1:0] to_load;  // edges to the array's next load edge

  assign gap    = COUNT_W'(gap_q);
  assign lead_1 = gap + COUNT_W'(START_LEAD);
  assign lead_2 = lead_1 + COUNT_W'(GAP_MIN);
  assign lead_3 = lead_2 + COUNT_W'(GAP_MIN);

  always_comb begin
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      if (phase_q <= PHASE_W'(a * WINDOW_CYCLES)) begin
        to_load[a] = PHASE_W'(a * WINDOW_CYCLES) - phase_q;
      end else begin
        to_load[a] = PHASE_W'(a * WINDOW_CYCLES + PERIOD) - phase_q;
      end
    end
  end

  always_comb begin
    lemma.ranges = (phase_q < PHASE_W'(PERIOD)) && (gap_q != '0);
    lemma.ranges &= started_q || ((phase_q == '0) && (u_sched.busy_q == '0));
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      lemma.ranges &= since_q[a] != '0;
    end

    lemma.input_state = (u_in.hunting_q == m_hunting_q) && (u_in.receiving_q == m_receiving_q);
    lemma.input_state &= u_in.beat_q == m_beat_q;

    lemma.buffers = $countones(u_in.full_q) == 32'(waiting_q);
    lemma.buffers &= u_in.ready_q == (waiting_q != '0);
    lemma.buffers &= (waiting_q == '0) || u_in.full_q[u_in.read_buffer_q];
    lemma.buffers &= u_in.write_buffer_q == u_in.read_buffer_q + 1'(waiting_q);

    lemma.window = u_sched.cycle_q == CYCLE_W'(window_phase % PHASE_W'(WINDOW_CYCLES));
    lemma.window &= u_sched.array_q == window_array;

    // busy for 192 edges after a load, in half-iteration since / 24, with
    // loads on the array's own load edges only
    lemma.arrays = 1'b1;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      lemma.arrays &= u_sched.busy_q[a] == (since_q[a] < SINCE_W'(FREE));
      lemma.arrays &= !u_sched.busy_q[a]
          || (u_sched.half_q[a] == HALF_W'((since_q[a] - SINCE_W'(1)) / SINCE_W'(PERIOD)));
      lemma.arrays &= !u_sched.busy_q[a] || ((32'(since_q[a]) + 32'(to_load[a])) % PERIOD == 0);
    end

    lemma.waiting = waiting_q <= 2'd1;
    lemma.waiting &= (waiting_q == '0) || (age_q[0] == AGE_W'(gap_q));

    // With the last block started, at most one array was loaded since the
    // block before, and none more than LOAD_WAIT_MAX edges after the last
    // block completed. With the last block waiting, none was loaded since,
    // and an array loaded before lead_3 is free at its next load edge.
    lemma.next_free = 1'b1;
    if (waiting_q == '0) begin
      lemma.spread = loaded_within(since_q, lead_1) <= 2'd1;
      lemma.spread &= loaded_within(since_q, lead_2) <= 2'd2;
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        lemma.spread &= COUNT_W'(since_q[a]) + COUNT_W'(LOAD_WAIT_MAX) >= gap;
      end
    end else begin
      lemma.spread = loaded_within(since_q, lead_1) == '0;
      lemma.spread &= loaded_within(since_q, lead_2) <= 2'd1;
      lemma.spread &= loaded_within(since_q, lead_3) <= 2'd2;
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        lemma.next_free &= (COUNT_W'(since_q[a]) < lead_3)
            || (COUNT_W'(to_load[a]) + gap <= COUNT_W'(LOAD_WAIT_MAX));
      end
    end

    lemma.received = !(m_receiving_q && (m_beat_q > BEAT_W'(row_i >> 1)))
        || (u_in.rows_q[u_in.write_buffer_q][row_i] == received_q);
    lemma.watched = !watching_q || (ahead_q < waiting_q);
    lemma.watched &= !watching_q
        || (u_in.rows_q[u_in.read_buffer_q+1'(ahead_q)][row_i] == watched_q);

    // A block decodes while its array's since value is LAST_SINCE or less,
    // and the blocks ahead of the followed one were loaded before it.
    lemma.decoding = 32'(decoding_q) == 32'(loaded_within(since_q, COUNT_W'(LAST_SINCE + 1)));
    lemma.tracking = !tracking_q || (since_q[tracked_q] <= SINCE_W'(LAST_SINCE));
    lemma.tracking &= !tracking_q || (32'(tracked_q) < NUM_ARRAYS);
    if (tracking_q) begin
      logic [1:0] older;
      older = '0;
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        older += 2'((since_q[a] > since_q[tracked_q]) && (since_q[a] <= SINCE_W'(LAST_SINCE)));
      end
      lemma.tracking &= lead_q == older;
    end
    lemma.tables = 1'b1;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      lemma.tables &= !u_sched.busy_q[a]
          || ((u_sched.alpha_q[a] == alpha_q[a]) && (u_sched.beta_q[a] == beta_q[a]));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_block_data : assert (prop.block_data);
      f_take_waiting : assert (prop.take_waiting);
      f_buffer_free : assert (prop.buffer_free);
      f_no_overwrite : assert (prop.no_overwrite);
      f_wait_bound : assert (prop.wait_bound);
      f_load_edge : assert (prop.load_edge);
      f_load_array : assert (prop.load_array);
      f_one_load : assert (prop.one_load);
      f_load_spacing : assert (prop.load_spacing);
      f_tag_window : assert (prop.tag_window);
      f_tag_valid : assert (prop.tag_valid);
      f_tag_half : assert (prop.tag_half);
      f_tag_tables : assert (prop.tag_tables);
      f_take_rule : assert (prop.take_rule);
      f_load_gap : assert (prop.load_gap);
      f_last_started : assert (prop.last_started);
      f_last_order : assert (prop.last_order);
      f_tracked_kept : assert (prop.tracked_kept);

      f_ranges : assert (lemma.ranges);
      f_input_state : assert (lemma.input_state);
      f_buffers : assert (lemma.buffers);
      f_window : assert (lemma.window);
      f_arrays : assert (lemma.arrays);
      f_waiting : assert (lemma.waiting);
      f_spread : assert (lemma.spread);
      f_next_free : assert (lemma.next_free);
      f_received : assert (lemma.received);
      f_watched : assert (lemma.watched);
      f_decoding : assert (lemma.decoding);
      f_tracking : assert (lemma.tracking);
      f_tables : assert (lemma.tables);
    end
  end

  `KPF_ASSERT(a_block_data, prop.block_data)
  `KPF_ASSERT(a_take_waiting, prop.take_waiting)
  `KPF_ASSERT(a_buffer_free, prop.buffer_free)
  `KPF_ASSERT(a_no_overwrite, prop.no_overwrite)
  `KPF_ASSERT(a_wait_bound, prop.wait_bound)
  `KPF_ASSERT(a_load_edge, prop.load_edge)
  `KPF_ASSERT(a_load_array, prop.load_array)
  `KPF_ASSERT(a_one_load, prop.one_load)
  `KPF_ASSERT(a_load_spacing, prop.load_spacing)
  `KPF_ASSERT(a_tag_window, prop.tag_window)
  `KPF_ASSERT(a_tag_valid, prop.tag_valid)
  `KPF_ASSERT(a_tag_half, prop.tag_half)
  `KPF_ASSERT(a_tag_tables, prop.tag_tables)
  `KPF_ASSERT(a_take_rule, prop.take_rule)
  `KPF_ASSERT(a_load_gap, prop.load_gap)
  `KPF_ASSERT(a_last_started, prop.last_started)
  `KPF_ASSERT(a_last_order, prop.last_order)
  `KPF_ASSERT(a_tracked_kept, prop.tracked_kept)

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_watched_take : cover (take && watching_q && (ahead_q == '0));
      c_window_wait : cover (take && (age_q[0] == AGE_W'(WINDOW_CYCLES)));
      c_restart : cover (beat && in_start_i && m_receiving_q);
      c_take_disabled : cover (take && !en_i);
      c_last_order : cover (last_begin && tracking_q && (lead_q != '0));
    end
  end

endmodule
