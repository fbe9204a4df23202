// Shared widths, types and constants of the receive group framer.
package kpf_pkg;

  // GEOMETRY
  localparam int unsigned NUM_LANES = 32;
  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned LANES_PER_SLICE = 4;
  localparam int unsigned SYM_W = 10;
  localparam int unsigned SYMS_PER_WORD = 6;
  localparam int unsigned WORD_W = SYM_W * SYMS_PER_WORD;  // 60
  localparam int unsigned BLK_W = 257;
  localparam int unsigned MARKER_SYMS = 12;
  localparam int unsigned MARKER_W = MARKER_SYMS * SYM_W;  // 120

  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned SLICE_IDX_W = $clog2(NUM_SLICES);
  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int unsigned SYM_POS_W = 3;
  localparam int unsigned BIT_PHASE_W = 4;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned MFAS_W = 8;
  localparam int unsigned GID_W = 8;
  localparam int unsigned MID_W = 8;
  localparam int unsigned M_W = 8;
  localparam int unsigned NPHY_W = 4;
  localparam int unsigned BITERR_W = 7;
  localparam int unsigned DEC_LAT_W = 8;

  // LINE FORMAT
  localparam logic [63:0] MARKER_SYNC = 64'hC2F0_35A9_6E1B_4D87;
  localparam logic [23:0] MARKER_PAD = 24'h5A_C396;
  localparam int unsigned MARKER_SYNC_W = 64;
  localparam int unsigned MARKER_LANE_LSB = 64;
  localparam int unsigned MARKER_PAD_LSB = 96;

  localparam logic [31:0] OH_FAW = 32'h3E5A_C17B;
  localparam int unsigned OH_FAW_LSB = 0;
  localparam int unsigned OH_MFAS_LSB = 32;
  localparam int unsigned OH_GID_LSB = 40;
  localparam int unsigned OH_MID_LSB = 48;
  localparam int unsigned OH_RSVD_LSB = 56;
  localparam int unsigned OH_CRC_LSB = 241;
  localparam int unsigned OH_CRC_W = 16;
  localparam logic [15:0] OH_CRC_POLY = 16'h1021;
  localparam logic [15:0] OH_CRC_INIT = 16'hFFFF;

  // RECEIVER CONSTANTS
  localparam int unsigned VALID_LOSS_CYCLES = 64;
  localparam int unsigned LANE_FIFO_DEPTH = 128;
  localparam int unsigned LANE_LAG_MAX = 128;
  localparam int unsigned INST_FIFO_DEPTH = 512;
  localparam int unsigned INST_LAG_MAX = 512;
  localparam int unsigned DEC_LAT_MAX = 128;
  localparam int unsigned DRAIN_CYCLES = 256;
  localparam int unsigned FAW_GOOD_TO_IF = 2;
  localparam int unsigned FAW_BAD_TO_OOF = 5;
  localparam int unsigned MFAS_BAD_TO_OOM = 5;
  localparam int unsigned DEFECT_TICKS = 3;
  localparam int unsigned TARGET_COUNT_AHEAD = 2;
  localparam int unsigned TARGET_MFAS_AHEAD = 5;

  // PHY KINDS
  typedef enum logic [1:0] {
    KIND_100G = 2'd0,
    KIND_200G = 2'd1,
    KIND_400G = 2'd2,
    KIND_800G = 2'd3
  } kpf_kind_e;

  // Instances per PHY of a kind (k), as a one-hot friendly mask k - 1.
  function automatic logic [2:0] kind_mask(kpf_kind_e kind);
    case (kind)
      KIND_100G: kind_mask = 3'd0;
      KIND_200G: kind_mask = 3'd1;
      KIND_400G: kind_mask = 3'd3;
      default:   kind_mask = 3'd7;
    endcase
  endfunction

  // Instance position of slot inside its PHY (q) and the PHY's home slice.
  function automatic logic [2:0] kind_q(kpf_kind_e kind, logic [2:0] slice);
    kind_q = slice & kind_mask(kind);
  endfunction

  function automatic logic [2:0] kind_home(kpf_kind_e kind, logic [2:0] slice);
    kind_home = slice & ~kind_mask(kind);
  endfunction

  // CONFIGURATION
  typedef struct packed {
    logic [GID_W-1:0] gid;
    logic [M_W-1:0] m;
    logic [SLICE_IDX_W-1:0] base;
    logic [NPHY_W-1:0] nphy;
    kpf_kind_e kind;
    logic en;
  } kpf_grp_cfg_t;

  // Per-slice view of the group that owns the slice.
  typedef struct packed {
    logic [M_W-1:0] m;
    logic [SLICE_IDX_W-1:0] base;
    logic [NPHY_W-1:0] nphy;
    kpf_kind_e kind;
    logic [GROUP_IDX_W-1:0] group;
    logic en;
  } kpf_slice_cfg_t;

  typedef struct packed {
    logic [DEC_LAT_W-1:0] dec_latency;
    logic [3:0] unlock_misses;
    logic [BITERR_W-1:0] marker_err_max;
  } kpf_glb_cfg_t;

  // WORDS AND TAGS
  typedef struct packed {
    logic present;
    logic [SYM_POS_W-1:0] pos;
  } kpf_mtag_t;

  localparam int unsigned MTAG_W = $bits(kpf_mtag_t);

  // Symbol-aligned lane word leaving marker lock.
  typedef struct packed {
    logic valid;
    kpf_mtag_t mtag;
    logic [COUNT_W-1:0] count;
    logic [WORD_W-1:0] data;
  } kpf_lock_word_t;

  // Lane word between deskew, crossbar and decoder port.
  typedef struct packed {
    logic valid;
    kpf_mtag_t mtag;
    logic [WORD_W-1:0] data;
  } kpf_lane_word_t;

  // Lane word returned by the decoder port.
  typedef struct packed {
    logic valid;
    kpf_mtag_t mtag;
    logic uncorr;
    logic [WORD_W-1:0] data;
  } kpf_dec_word_t;

  // Per-PHY control riding with the word stream, indexed by home slice.
  typedef struct packed {logic teardown;} kpf_phy_ctl_t;

  // ROW PADS
  // A bit can leave the lane pipeline up to ROW_PAD_MAX cycles after the lane
  // word that brought it. Per PHY, a block ending in a given row (symbol
  // position) of the deskewed words gets the cycles it must still wait to make
  // that delay the same for every block.
  localparam int unsigned ROW_PAD_MAX = 2;
  localparam int unsigned ROW_PAD_W = 2;

  typedef struct packed {
    logic [SYM_POS_W-1:0] split_row;  // row marker lock cut across two words
    logic [BIT_PHASE_W-1:0] split_bit;  // first bit of that row from the later word
    logic [SYMS_PER_WORD-1:0][ROW_PAD_W-1:0] pad;  // for a bit from the earlier word
  } kpf_row_pad_t;

  // Marker lock cuts its word from bit PHASE of one input word on and sends
  // it with the next one, so every bit waits a cycle except the last PHASE
  // bits of symbol 5. The deskew cuts its word from symbol SHIFT of the
  // previous written word on, in the same way, by whole symbols. A phase of
  // zero gives a split bit of SYM_W, which no bit reaches.
  function automatic kpf_row_pad_t row_pads(logic [BIT_PHASE_W-1:0] phase,
                                            logic [SYM_POS_W-1:0] shift);
    kpf_row_pad_t pads;
    pads.split_row = SYM_POS_W'(SYMS_PER_WORD - 1) - shift;
    pads.split_bit = BIT_PHASE_W'(SYM_W) - phase;
    for (int row = 0; row < SYMS_PER_WORD; row++) begin
      logic deskew_wait;
      deskew_wait   = (shift != '0) && (row < SYMS_PER_WORD - int'(shift));
      pads.pad[row] = ROW_PAD_W'(ROW_PAD_MAX - 1) - ROW_PAD_W'(deskew_wait);
    end
    return pads;
  endfunction

  // Decoder tag delay line entry, one per PHY slot.
  typedef struct packed {
    logic [1:0] spare;
    logic teardown;
    kpf_mtag_t mtag;
    logic valid;
  } kpf_dec_entry_t;

  typedef struct packed {
    logic valid;
    logic sof;
    logic err;
    logic [BLK_W-1:0] data;
  } kpf_blk_t;

  // Overhead tags riding with each block from overhead to instance alignment.
  typedef struct packed {
    logic teardown;
    logic in_frame;
    logic in_mf;
    logic ids_valid;
    logic [MFAS_W-1:0] mfas;
    logic [MID_W-1:0] mid;
    logic [GID_W-1:0] gid;
  } kpf_oh_tag_t;

  // LANE MAP
  typedef struct packed {
    logic mapped;
    logic [SLICE_IDX_W-1:0] home;
  } kpf_lane_phy_t;

  // STATUS AND EVENTS
  typedef struct packed {
    logic locked;
    logic [LANE_IDX_W-1:0] lane;
    logic [BIT_PHASE_W-1:0] phase;
    logic [COUNT_W-1:0] count;
  } kpf_lane_status_t;

  typedef struct packed {
    logic lock_loss;
    logic biterr_valid;
    logic [BITERR_W-1:0] biterr;
  } kpf_lane_event_t;

  typedef struct packed {
    logic in_frame;
    logic in_mf;
    logic lof;
    logic lom;
    logic [MFAS_W-1:0] exp_mfas;
    logic oh_valid;
    logic [MFAS_W-1:0] oh_mfas;
    logic [GID_W-1:0] oh_gid;
    logic [MID_W-1:0] oh_mid;
    logic [31:0] oh_rsvd;
  } kpf_slot_status_t;

  typedef struct packed {
    logic crc_err;
    logic lof_rise;
    logic lom_rise;
  } kpf_slot_event_t;

  typedef enum logic [1:0] {
    GRP_WAIT = 2'd0,
    GRP_ARM  = 2'd1,
    GRP_FILL = 2'd2,
    GRP_RUN  = 2'd3
  } kpf_grp_state_e;

  typedef struct packed {
    kpf_grp_state_e state;
    logic member_err;
  } kpf_inst_status_t;

  typedef struct packed {
    logic skew_alarm;
    logic member_err;
  } kpf_inst_event_t;

  typedef struct packed {
    logic blk;
    logic err_blk;
  } kpf_port_event_t;

  typedef struct packed {
    logic all_locked;
    logic committed;
    logic map_err;
  } kpf_map_status_t;

endpackage
