// stim register block: word k sits at bits 32k+31:32k
typedef struct packed {
  logic [7:0][15:0] period;
  logic [15:0] reserved_w1;
  logic [7:0] ramp_frames;
  logic [7:0] spacing;
  logic [6:0] reserved_w0;
  logic enable;
  logic [7:0] min_gap;
  logic [1:0] reserved_w0b;
  logic [GAP_W-1:0] gap;
  logic [PHASE_W-1:0] width;
} wci_stim_cfg_t;
localparam int unsigned STIM_CFG_WORDS = 6;
localparam wci_stim_cfg_t STIM_CFG_RESET = '{
    period: {8{16'd35556}},
    reserved_w1: '0,
    ramp_frames: 8'd8,
    spacing: 8'(SPACING_MIN_TICKS),
    reserved_w0: '0,
    enable: 1'b0,
    min_gap: 8'd4,
    reserved_w0b: '0,
    gap: 6'd4,
    width: 8'd50
};

// scheduler timing
localparam int unsigned STIM_DUE_W = 19;
localparam int unsigned STIM_TIME_W = 16;
localparam int unsigned STIM_STEP_W = 14;
localparam int unsigned STIM_COARSE_MAX = 62;
localparam int unsigned STIM_PERIOD_W = 16;
localparam int unsigned STIM_STAGGER_SHIFT = 6;
localparam int unsigned STIM_FORGET_TICKS = 4096;
localparam int unsigned STIM_LIMIT_W = 16;
localparam int unsigned STIM_WIDTH_MIN = 2;
localparam int unsigned STIM_GAP_MIN = 1;

// record path queues
localparam int unsigned STIM_RECORD_DEPTH = 2;
localparam int unsigned STIM_OUTPUT_DEPTH = 1;

typedef enum logic [2:0] {
  STIM_SCHED_IDLE  = 3'd0,
  STIM_SCHED_START = 3'd1,
  STIM_SCHED_CATCH = 3'd2,
  STIM_SCHED_PICK  = 3'd3,
  STIM_SCHED_PLACE = 3'd4
} wci_stim_sched_e;

typedef enum logic [1:0] {
  STIM_GUARD_NORMAL = 2'd0,
  STIM_GUARD_RAMP   = 2'd1,
  STIM_GUARD_LOCKED = 2'd2
} wci_stim_guard_e;
