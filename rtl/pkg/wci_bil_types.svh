// bil register block: word k sits at bits 32k+31:32k
typedef struct packed {
  logic [23:0] reserved_w3;
  logic [7:0] settle_window;
  logic [7:0] loss_count;
  logic [7:0] lock_count;
  logic [2:0] reserved_w2b;
  logic [4:0] ki_shift;
  logic [2:0] reserved_w2;
  logic [4:0] kp_shift;
  logic [7:0] unlock_window;
  logic [7:0] lock_window;
  logic [15:0] latency;
  logic signed [15:0] offset;
  logic [7:0] interval;
  logic [5:0] reserved_w0;
  logic [1:0] role;
} wci_bil_cfg_t;
localparam int unsigned BIL_CFG_WORDS = 4;
localparam wci_bil_cfg_t BIL_CFG_RESET = '{
    reserved_w3: '0,
    settle_window: 8'd2,
    loss_count: 8'd8,
    lock_count: 8'd12,
    reserved_w2b: '0,
    ki_shift: 5'd10,
    reserved_w2: '0,
    kp_shift: 5'd6,
    unlock_window: 8'd64,
    lock_window: 8'd8,
    latency: 16'd0,
    offset: 16'sd0,
    interval: 8'd1,
    reserved_w0: '0,
    role: 2'd0
};

typedef enum logic [1:0] {
  BIL_ROLE_OFF      = 2'd0,
  BIL_ROLE_LEADER   = 2'd1,
  BIL_ROLE_FOLLOWER = 2'd2,
  BIL_ROLE_RESERVED = 2'd3
} wci_bil_role_e;

// message: sync word, then role, hop - 1, slot count and status, then the CRC over those 18 bits
localparam logic [7:0] BIL_SYNC = 8'h4E;
localparam int unsigned BIL_SYNC_BITS = 8;
localparam int unsigned BIL_PAYLOAD_BITS = 18;
localparam int unsigned BIL_MESSAGE_BITS = 42;
localparam int unsigned BIL_TX_DELAY_TICKS = 16;
localparam int unsigned BIL_GAP_TICKS = 3;
localparam int unsigned BIL_POSITION_W = 18;

// frequency word and integral, one cycle per sample
localparam int unsigned BIL_FREQ_FRAC = 16;
localparam int unsigned BIL_COARSE_LIMIT = CYCLES_PER_SAMPLE / 2;

// expected arrival of the sync word's last bit, in link ticks after the leader's slot
localparam int unsigned BIL_ARRIVAL_TICKS = BIL_TX_DELAY_TICKS + BIL_SYNC_BITS - 1;
localparam int unsigned BIL_WRAP_STEPS = 7;
localparam int unsigned BIL_DIVIDE_STEPS = 5;

// decision steps after the tick that closes a steering message
typedef enum logic [2:0] {
  BIL_STEP_IDLE         = 3'd0,
  BIL_STEP_OFFSET       = 3'd1,
  BIL_STEP_WRAP         = 3'd2,
  BIL_STEP_FOLD         = 3'd3,
  BIL_STEP_ERROR        = 3'd4,
  BIL_STEP_DIVIDE       = 3'd5,
  BIL_STEP_PROPORTIONAL = 3'd6,
  BIL_STEP_INTEGRAL     = 3'd7
} wci_bil_step_e;
