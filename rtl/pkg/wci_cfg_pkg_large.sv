package wci_cfg_pkg;

  localparam bit BUILD_SMALL = 1'b0;

  // front end
  localparam int unsigned MIC_COUNT = 2;
  localparam bit HAS_BEAMFORMER = 1'b1;
  localparam bit HAS_ACCESSORY = 1'b1;
  localparam bit HAS_ACOUSTIC = 1'b1;

  // channels and electrodes
  localparam int unsigned CHANNEL_COUNT = 22;
  localparam int unsigned ELECTRODE_COUNT = 22;

  // decision trees
  localparam int unsigned TREE_COUNT = 8;
  localparam int unsigned TREE_NODES = 256;
  localparam bit TREE_IN_SRAM = 1'b1;
  localparam int unsigned STRATEGY_COUNT = 8;

  // stimulation budget
  localparam int unsigned PULSE_BUDGET_PPS = 32000;
  localparam int unsigned SPACING_MIN_TICKS = (2_000_000 + PULSE_BUDGET_PPS - 1) / PULSE_BUDGET_PPS;

endpackage
