// aco register block: word k sits at bits 32k+31:32k
typedef struct packed {
  logic [16:0] reserved_w1;
  logic [14:0] ceiling;
  logic [7:0] delay;
  logic [3:0] release_shift;
  logic [3:0] attack_shift;
  logic [3:0] reserved_w0b;
  logic [3:0] fade_shift;
  logic [6:0] reserved_w0;
  logic enable;
} wci_aco_cfg_t;
localparam int unsigned ACO_CFG_WORDS = 2;
localparam wci_aco_cfg_t ACO_CFG_RESET = '{
    reserved_w1: '0,
    ceiling: 15'h7FFF,
    delay: 8'd0,
    release_shift: 4'd10,
    attack_shift: 4'd4,
    reserved_w0b: '0,
    fade_shift: 4'd6,
    reserved_w0: '0,
    enable: 1'b0
};

// crossover section blocks, one coefficient per word, signed Q2.16
localparam int unsigned ACO_COEF_W = 18;

typedef struct packed {
  logic [13:0] reserved_w4;
  logic signed [ACO_COEF_W-1:0] a2;
  logic [13:0] reserved_w3;
  logic signed [ACO_COEF_W-1:0] a1;
  logic [13:0] reserved_w2;
  logic signed [ACO_COEF_W-1:0] b2;
  logic [13:0] reserved_w1;
  logic signed [ACO_COEF_W-1:0] b1;
  logic [13:0] reserved_w0;
  logic signed [ACO_COEF_W-1:0] b0;
} wci_aco_section_cfg_t;
localparam int unsigned ACO_SECTION_CFG_WORDS = 5;
localparam wci_aco_section_cfg_t ACO_SECTION_CFG_RESET = '{
    reserved_w4: '0,
    a2: '0,
    reserved_w3: '0,
    a1: '0,
    reserved_w2: '0,
    b2: '0,
    reserved_w1: '0,
    b1: '0,
    reserved_w0: '0,
    b0: 18'sd65536
};

// gain table, unsigned Q4.12, reset to unity
localparam int unsigned ACO_GAIN_ENTRIES = 32;
localparam int unsigned ACO_GAIN_W = 16;
localparam logic [ACO_GAIN_W-1:0] ACO_GAIN_RESET = 16'h1000;

// delay line and output stages
localparam int unsigned ACO_DELAY_DEPTH = 256;
localparam int unsigned ACO_WORD_W = 16;
localparam int unsigned ACO_PDM_PER_SAMPLE = CYCLES_PER_SAMPLE / PDM_PERIOD;

// output states, advanced at each sample handover
typedef enum logic [2:0] {
  ACO_OFF      = 3'd0,
  ACO_FILL     = 3'd1,
  ACO_FADE_IN  = 3'd2,
  ACO_ON       = 3'd3,
  ACO_FADE_OUT = 3'd4,
  ACO_FLUSH    = 3'd5
} wci_aco_state_e;
