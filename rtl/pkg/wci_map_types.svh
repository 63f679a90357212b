// map register block: word k sits at bits 32k+31:32k
typedef struct packed {
  logic [31-ELECTRODE_COUNT:0] reserved_w2;
  electrode_mask_t electrode_mask;
  logic [19:0] reserved_w1;
  level_t base_level;
  logic [7:0] reserved_w0;
  logic [7:0] volume;
  logic [3:0] reserved_w0b;
  logic signed [LEVEL_W-1:0] sensitivity;
} wci_map_cfg_t;
localparam int unsigned MAP_CFG_WORDS = 3;
localparam wci_map_cfg_t MAP_CFG_RESET = '{
    reserved_w2: '0,
    electrode_mask: '0,
    reserved_w1: '0,
    base_level: 12'd1600,
    reserved_w0: '0,
    volume: 8'd255,
    reserved_w0b: '0,
    sensitivity: '0
};

// loudness-growth curves, 16 segments of 64 level steps
localparam int unsigned CURVE_POINTS = 17;
localparam int unsigned CURVE_SEGMENT_W = 6;
localparam int unsigned MAGNITUDE_W = 16;

// table word index bases in the map region
localparam logic [CFG_ADDR_W-1:0] MAP_LIMIT_BASE = 12'h100;
localparam logic [CFG_ADDR_W-1:0] MAP_ELECTRODE_BASE = 12'h140;

// operation carried alongside each product
typedef enum logic [2:0] {
  MAP_OP_ACTIVE   = 3'd0,
  MAP_OP_RANGE    = 3'd1,
  MAP_OP_PREVIOUS = 3'd2,
  MAP_OP_BLEND    = 3'd3,
  MAP_OP_FINAL    = 3'd4
} wci_map_op_e;
