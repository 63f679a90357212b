package wci_pkg;

  import wci_cfg_pkg::*;

  // timebase
  localparam int unsigned CYCLES_PER_SAMPLE = 4000;
  localparam int unsigned PDM_PERIOD = 50;
  localparam int unsigned TDM_BIT_PERIOD = 125;
  localparam int unsigned LINK_BIT_PERIOD = 32;
  localparam int unsigned TICKS_PER_SAMPLE = CYCLES_PER_SAMPLE / LINK_BIT_PERIOD;
  localparam int unsigned BOUNDARY_PHASE = 512;
  localparam int unsigned START_DELAY_TICKS = 75;
  localparam int unsigned HOLDOFF_TICKS = 8700;
  localparam int unsigned HOP_MIN = 4;
  localparam int unsigned HOP_MAX = 32;
  localparam int unsigned HOP_W = 6;
  localparam int unsigned FRAME_ID_W = 8;
  localparam int unsigned CYCLE_W = 12;
  localparam int unsigned SLOT_PHASE = BOUNDARY_PHASE + START_DELAY_TICKS * LINK_BIT_PERIOD;
  // a cycle with no strobe and no pin edge, where the fine corrections stall or skip
  localparam int unsigned CORRECTION_CYCLE = 2001;

  // sample and frame path
  localparam int unsigned SAMPLE_W = 20;
  localparam int unsigned FFT_POINTS = 128;
  localparam int unsigned FFT_STAGES = 7;
  localparam int unsigned FFT_DATA_W = 20;
  localparam int unsigned TWIDDLE_W = 18;
  localparam int unsigned BIN_COUNT = FFT_POINTS / 2 + 1;
  localparam int unsigned BIN_W = 7;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned SNR_W = 12;
  localparam int unsigned FEATURE_W = 12;
  localparam int unsigned FEATURE_COUNT = 32;
  localparam int unsigned FEATURE_INDEX_W = 5;

  // decision
  localparam int unsigned STRATEGY_W = 3;
  localparam int unsigned SCORE_W = 3;
  localparam int unsigned SCORE_SUM_W = 6;
  localparam int unsigned BUCKET_COUNT = 16;
  localparam int unsigned BUCKET_W = 4;
  localparam int unsigned TREE_DEPTH_MAX = 16;
  localparam int unsigned NODE_INDEX_W = $clog2(TREE_NODES);
  localparam int unsigned BLEND_W = 9;

  // stimulation
  localparam int unsigned CHANNEL_W = 5;
  localparam int unsigned ELECTRODE_W = 5;
  localparam int unsigned CODE_W = 8;
  localparam int unsigned PHASE_W = 8;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned SELECT_MIN = 4;
  localparam int unsigned SELECT_MAX = 12;
  localparam int unsigned ZC_CHANNELS = 4;

  // bilateral synchronization
  localparam int unsigned BIL_ERROR_W = 18;
  localparam int unsigned BIL_FREQ_W = 18;

  // forward link
  localparam int unsigned SEQ_W = 8;
  localparam logic [7:0] LINK_SYNC = 8'hA7;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;
  localparam int unsigned TELEMETRY_REQ_W = 8;

  // host port
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned CFG_ADDR_W = 12;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [FEATURE_W-1:0] feature_t;
  typedef logic [STRATEGY_W-1:0] strategy_t;
  typedef logic [CHANNEL_COUNT-1:0] channel_mask_t;
  typedef logic [ELECTRODE_COUNT-1:0] electrode_mask_t;

  // gated units, one clock gate each
  typedef enum logic [3:0] {
    UNIT_PDM  = 4'd0,
    UNIT_FE   = 4'd1,
    UNIT_FFT  = 4'd2,
    UNIT_ENV  = 4'd3,
    UNIT_FEAT = 4'd4,
    UNIT_TREE = 4'd5,
    UNIT_ARB  = 4'd6,
    UNIT_SEL  = 4'd7,
    UNIT_MAP  = 4'd8,
    UNIT_STIM = 4'd9,
    UNIT_LINK = 4'd10,
    UNIT_BIL  = 4'd11,
    UNIT_ACO  = 4'd12
  } wci_unit_e;
  localparam int unsigned UNIT_COUNT = 13;

  // register blocks, one per unit, 0x20 bytes apart from REG_BLOCK_BASE
  typedef enum logic [3:0] {
    BLOCK_CTL = 4'd0,
    BLOCK_PDM = 4'd1,
    BLOCK_FE = 4'd2,
    BLOCK_FFT = 4'd3,
    BLOCK_ENV = 4'd4,
    BLOCK_FEAT = 4'd5,
    BLOCK_TREE = 4'd6,
    BLOCK_ARB = 4'd7,
    BLOCK_SEL = 4'd8,
    BLOCK_MAP = 4'd9,
    BLOCK_STIM = 4'd10,
    BLOCK_LINK = 4'd11,
    BLOCK_BIL = 4'd12,
    BLOCK_ACO = 4'd13,
    BLOCK_ACO_SECTION1 = 4'd14,
    BLOCK_ACO_SECTION2 = 4'd15
  } wci_block_e;
  localparam int unsigned BLOCK_COUNT = 16;
  localparam logic [APB_ADDR_W-1:0] REG_BLOCK_BASE = 16'h0100;

  // live registers
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLEAR = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROP_COUNT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_COUNT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQUENCE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMPLIANCE = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TELEMETRY = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIL_PHASE = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIL_FREQ = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIL_DISCARD = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIL_PEER = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACO_STATUS = 16'h0044;

  // table regions, reached over the configuration bus, by address bits 15:12
  localparam logic [3:0] REGION_ENV = 4'h1;
  localparam logic [3:0] REGION_SEL = 4'h2;
  localparam logic [3:0] REGION_MAP = 4'h3;
  localparam logic [3:0] REGION_STIM = 4'h4;
  localparam logic [3:0] REGION_LINK = 4'h5;
  localparam logic [3:0] REGION_ACO = 4'h6;
  localparam logic [1:0] REGION_TREE = 2'b10;

  localparam logic [31:0] BLOCK_ID = 32'h5743_0100;

  // timebase and sequencer strobes, each one cycle wide
  typedef struct packed {
    logic pdm;
    logic tdm_bit;
    logic link_bit;
    logic sample;
    logic boundary;
    logic frame_start;
    logic slot;
    logic slot_frame;
    logic commit;
    logic wake;
    logic asleep;
    logic [HOP_W-1:0] hop;
    logic [FRAME_ID_W-1:0] frame_id;
  } wci_tick_t;

  // timebase position and coarse step, ctl to bil and stim
  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic [HOP_W-1:0]   coarse;
  } wci_timebase_t;

  // timebase corrections, bil to ctl, each request one cycle wide
  typedef struct packed {
    logic fine;
    logic lengthen;
    logic coarse;
    logic [HOP_W-1:0] samples;
  } wci_steer_t;

  // host actions that take effect at once, one cycle wide
  typedef struct packed {
    logic swap_request;
    logic clear_image_error;
    logic clear_lockout;
    logic clear_overflow;
    logic clear_faults;
    logic clear_compliance;
    logic clear_telemetry;
    logic telemetry_request;
    logic [ELECTRODE_W-1:0] telemetry_electrode;
  } wci_command_t;

  // configuration bus to unit-owned tables
  typedef struct packed {
    logic valid;
    logic write;
    logic [CFG_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } wci_cfg_req_t;

  typedef struct packed {
    logic ack;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } wci_cfg_rsp_t;

  // pdm to fe, one set per sample tick
  typedef struct packed {
    logic valid;
    sample_t [MIC_COUNT-1:0] mic;
    sample_t accessory;
  } wci_mic_set_t;

  // fe to fft and sel, and the acoustic sample from fe to aco, one per sample tick
  typedef struct packed {
    logic valid;
    sample_t value;
  } wci_sample_t;

  // fe to ctl, with every sample
  typedef struct packed {
    logic valid;
    logic above;
  } wci_wake_t;

  // fft to env
  typedef struct packed {
    logic valid;
    logic last;
    logic [BIN_W-1:0] index;
    logic signed [FFT_DATA_W-1:0] re;
    logic signed [FFT_DATA_W-1:0] im;
    logic [SHIFT_W-1:0] shift;
  } wci_bin_t;

  // env to feat and sel, channels in order, then the broadband record
  typedef struct packed {
    logic valid;
    logic last;
    logic broadband;
    logic [CHANNEL_W-1:0] channel;
    level_t level;
    logic signed [SNR_W-1:0] snr;
    level_t gained;
  } wci_chan_rec_t;

  // feat to tree, MSB plane first
  typedef struct packed {
    logic valid;
    logic last;
    logic [$clog2(FEATURE_W)-1:0] plane;
    logic [FEATURE_COUNT-1:0] bits;
  } wci_plane_t;

  // tree to arb
  typedef struct packed {
    logic valid;
    logic error;
    strategy_t winner;
    logic [STRATEGY_COUNT-1:0][SCORE_SUM_W-1:0] sum;
    logic [BUCKET_W-1:0] bucket;
  } wci_vote_t;

  // arb to consumers, changes only on frame_start
  typedef struct packed {
    strategy_t active;
    strategy_t previous;
    logic fading;
    logic [BLEND_W-1:0] blend;
  } wci_strategy_t;

  // sel to map
  typedef struct packed {
    logic valid;
    logic last;
    logic present;
    logic [CHANNEL_W-1:0] channel;
    level_t level;
    logic zc_valid;
    logic [OFFSET_W-1:0] zc_offset;
  } wci_sel_rec_t;

  // map to stim
  typedef struct packed {
    logic valid;
    logic last;
    logic present;
    logic [CHANNEL_W-1:0] channel;
    logic [ELECTRODE_W-1:0] electrode;
    logic [CODE_W-1:0] code;
    logic zc_valid;
    logic [OFFSET_W-1:0] zc_offset;
  } wci_map_rec_t;

  // stim to link, pulled one record at a time
  typedef struct packed {
    logic valid;
    logic last;
    logic present;
    logic [ELECTRODE_W-1:0] electrode;
    logic [PHASE_W-1:0] width;
    logic [GAP_W-1:0] gap;
    logic [CODE_W-1:0] code;
    logic [OFFSET_W-1:0] offset;
  } wci_pulse_rec_t;

  // stim to link, level
  typedef struct packed {
    logic ready;
    logic [FRAME_ID_W-1:0] frame_id;
  } wci_stim_frame_t;

  // link to stim, decided once at the slot
  typedef struct packed {
    logic take;
    logic drop;
  } wci_link_req_t;

  // back-telemetry bit after the synchronizer
  typedef struct packed {
    logic valid;
    logic data;
  } wci_bt_bit_t;

  // unit status to ctl
  typedef struct packed {
    logic overflow;
    logic overflow_event;
  } wci_fft_status_t;

  typedef struct packed {
    logic image_error;
    logic error_event;
    logic active_image;
    logic swap_pending;
  } wci_tree_status_t;

  typedef struct packed {
    logic stimulating;
    logic lockout;
    logic violation_event;
  } wci_stim_status_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic frame_event;
    logic drop_event;
    logic fault_event;
    logic compliance_event;
    logic telemetry_failure;
    logic telemetry_event;
    electrode_mask_t fault;
    electrode_mask_t compliance;
  } wci_link_status_t;

  // last valid message of the other processor
  typedef struct packed {
    logic valid;
    logic role;
    logic [HOP_W-1:0] hop;
    logic [7:0] slot;
    logic [3:0] status;
  } wci_bil_peer_t;

  typedef struct packed {
    logic locked;
    logic lock_event;
    logic unlock_event;
    logic conflict_event;
    logic mismatch_event;
    logic discard_event;
    logic signed [BIL_ERROR_W-1:0] phase_error;
    logic signed [BIL_FREQ_W-1:0] freq;
    wci_bil_peer_t peer;
  } wci_bil_status_t;

  typedef struct packed {
    logic output_on;
    logic settled;
    logic overflow_event;
    logic overload_event;
    logic clip_event;
  } wci_aco_status_t;

  // top-level status outputs
  typedef struct packed {
    logic asleep;
    logic stimulating;
    logic lockout;
    strategy_t strategy;
  } wci_status_t;

  // interrupt bits
  typedef enum logic [3:0] {
    IRQ_IMAGE_ERROR  = 4'd0,
    IRQ_CHECKER      = 4'd1,
    IRQ_TELEMETRY    = 4'd2,
    IRQ_COMPLIANCE   = 4'd3,
    IRQ_FAULT        = 4'd4,
    IRQ_DROP         = 4'd5,
    IRQ_OVERFLOW     = 4'd6,
    IRQ_BIL_CONFLICT = 4'd7,
    IRQ_BIL_MISMATCH = 4'd8,
    IRQ_BIL_LOCK     = 4'd9,
    IRQ_BIL_UNLOCK   = 4'd10,
    IRQ_ACO_OVERLOAD = 4'd11
  } wci_irq_e;
  localparam int unsigned IRQ_COUNT = 12;

  // per-unit register layouts and state enums
  `include "wci_ctl_types.svh"
  `include "wci_pdm_types.svh"
  `include "wci_fe_types.svh"
  `include "wci_fft_types.svh"
  `include "wci_env_types.svh"
  `include "wci_feat_types.svh"
  `include "wci_tree_types.svh"
  `include "wci_arb_types.svh"
  `include "wci_sel_types.svh"
  `include "wci_map_types.svh"
  `include "wci_stim_types.svh"
  `include "wci_link_types.svh"
  `include "wci_bil_types.svh"
  `include "wci_aco_types.svh"

endpackage
