`include "wci_assert.svh"

module wci_ctl
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic clk_i,
    // the assertions sample the reset synchronously for their disable
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // host
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // interface clocks and back telemetry
    output logic        pdm_clk_o,
    output logic        tdm_bclk_o,
    output logic        tdm_fsync_o,
    input  logic        bt_strobe_i,
    input  logic        bt_data_i,
    output wci_bt_bit_t bt_bit_o,
    input  logic        bin_strobe_i,
    input  logic        bin_data_i,
    output wci_bt_bit_t bin_bit_o,

    // timebase and commands
    output wci_tick_t     tick_o,
    output wci_timebase_t timebase_o,
    input  wci_steer_t    steer_i,
    output wci_command_t  command_o,

    // clock gates and configuration bus
    output logic         [UNIT_COUNT-1:0] clk_enable_o,
    input  logic         [UNIT_COUNT-1:0] unit_busy_i,
    output wci_cfg_req_t [UNIT_COUNT-1:0] cfg_req_o,
    input  wci_cfg_rsp_t [UNIT_COUNT-1:0] cfg_rsp_i,
    input  wci_wake_t                     wake_i,

    // committed configuration
    output wci_pdm_cfg_t pdm_cfg_o,
    output wci_fe_cfg_t fe_cfg_o,
    output wci_fft_cfg_t fft_cfg_o,
    output wci_env_cfg_t env_cfg_o,
    output wci_feat_cfg_t feat_cfg_o,
    output wci_tree_cfg_t tree_cfg_o,
    output wci_arb_cfg_t arb_cfg_o,
    output wci_sel_cfg_t sel_cfg_o,
    output wci_map_cfg_t map_cfg_o,
    output wci_stim_cfg_t stim_cfg_o,
    output wci_link_cfg_t link_cfg_o,
    output wci_bil_cfg_t bil_cfg_o,
    output wci_aco_cfg_t aco_cfg_o,
    output wci_aco_section_cfg_t [1:0] aco_section_o,

    // unit status
    input  wci_fft_status_t  fft_status_i,
    input  wci_tree_status_t tree_status_i,
    input  wci_strategy_t    strategy_i,
    input  wci_stim_status_t stim_status_i,
    input  wci_link_status_t link_status_i,
    input  wci_bil_status_t  bil_status_i,
    input  wci_aco_status_t  aco_status_i,
    output logic             irq_o,
    output wci_status_t      status_o
);

  // register block layout, in wci_block_e order
  localparam int unsigned BlockSizes[BLOCK_COUNT] = '{
      CTL_CFG_WORDS,
      PDM_CFG_WORDS,
      FE_CFG_WORDS,
      FFT_CFG_WORDS,
      ENV_CFG_WORDS,
      FEAT_CFG_WORDS,
      TREE_CFG_WORDS,
      ARB_CFG_WORDS,
      SEL_CFG_WORDS,
      MAP_CFG_WORDS,
      STIM_CFG_WORDS,
      LINK_CFG_WORDS,
      BIL_CFG_WORDS,
      ACO_CFG_WORDS,
      ACO_SECTION_CFG_WORDS,
      ACO_SECTION_CFG_WORDS
  };

  localparam int unsigned OffsetCtl = 0;
  localparam int unsigned OffsetPdm = OffsetCtl + CTL_CFG_WORDS;
  localparam int unsigned OffsetFe = OffsetPdm + PDM_CFG_WORDS;
  localparam int unsigned OffsetFft = OffsetFe + FE_CFG_WORDS;
  localparam int unsigned OffsetEnv = OffsetFft + FFT_CFG_WORDS;
  localparam int unsigned OffsetFeat = OffsetEnv + ENV_CFG_WORDS;
  localparam int unsigned OffsetTree = OffsetFeat + FEAT_CFG_WORDS;
  localparam int unsigned OffsetArb = OffsetTree + TREE_CFG_WORDS;
  localparam int unsigned OffsetSel = OffsetArb + ARB_CFG_WORDS;
  localparam int unsigned OffsetMap = OffsetSel + SEL_CFG_WORDS;
  localparam int unsigned OffsetStim = OffsetMap + MAP_CFG_WORDS;
  localparam int unsigned OffsetLink = OffsetStim + STIM_CFG_WORDS;
  localparam int unsigned OffsetBil = OffsetLink + LINK_CFG_WORDS;
  localparam int unsigned OffsetAco = OffsetBil + BIL_CFG_WORDS;
  localparam int unsigned OffsetSection1 = OffsetAco + ACO_CFG_WORDS;
  localparam int unsigned OffsetSection2 = OffsetSection1 + ACO_SECTION_CFG_WORDS;
  localparam int unsigned WordCount = OffsetSection2 + ACO_SECTION_CFG_WORDS;
  localparam int unsigned WordIndexW = $clog2(WordCount);

  localparam logic [WordCount-1:0][APB_DATA_W-1:0] ResetWords = {
    ACO_SECTION_CFG_RESET,
    ACO_SECTION_CFG_RESET,
    ACO_CFG_RESET,
    BIL_CFG_RESET,
    LINK_CFG_RESET,
    STIM_CFG_RESET,
    MAP_CFG_RESET,
    SEL_CFG_RESET,
    ARB_CFG_RESET,
    TREE_CFG_RESET,
    FEAT_CFG_RESET,
    ENV_CFG_RESET,
    FFT_CFG_RESET,
    FE_CFG_RESET,
    PDM_CFG_RESET,
    CTL_CFG_RESET
  };

  logic [WordCount-1:0][APB_DATA_W-1:0] shadow;
  logic [WordCount-1:0][APB_DATA_W-1:0] committed;
  logic [WordCount-1:0][APB_DATA_W-1:0] copy_words;
  logic shadow_write;
  logic [WordIndexW-1:0] shadow_word;
  logic [APB_DATA_W-1:0] shadow_wdata;
  logic [3:0] shadow_wstrb;
  logic copy;
  logic commit_pending;
  wci_ctl_cfg_t ctl_shadow;
  wci_ctl_cfg_t ctl_cfg;
  wci_ctl_cfg_t ctl_copy;

  wci_ctl_regs #(
      .BLOCK_SIZES (BlockSizes),
      .WORD_COUNT  (WordCount),
      .WORD_INDEX_W(WordIndexW)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .shadow_i        (shadow),
      .shadow_write_o  (shadow_write),
      .shadow_word_o   (shadow_word),
      .shadow_wdata_o  (shadow_wdata),
      .shadow_wstrb_o  (shadow_wstrb),
      .copy_i          (copy),
      .commit_pending_o(commit_pending),
      .cfg_req_o       (cfg_req_o),
      .cfg_rsp_i       (cfg_rsp_i),
      .asleep_i        (tick_o.asleep),
      .frame_start_i   (tick_o.frame_start),
      .fft_status_i    (fft_status_i),
      .tree_status_i   (tree_status_i),
      .strategy_i      (strategy_i),
      .stim_status_i   (stim_status_i),
      .link_status_i   (link_status_i),
      .bil_status_i    (bil_status_i),
      .aco_status_i    (aco_status_i),
      .command_o       (command_o),
      .irq_o           (irq_o)
  );

  // hop is clamped on its way into the committed copy
  always_comb begin
    ctl_shadow = wci_ctl_cfg_t'(shadow[OffsetCtl]);
    ctl_copy   = ctl_shadow;
    if (ctl_shadow.hop < HOP_W'(HOP_MIN)) begin
      ctl_copy.hop = HOP_W'(HOP_MIN);
    end else if (ctl_shadow.hop > HOP_W'(HOP_MAX)) begin
      ctl_copy.hop = HOP_W'(HOP_MAX);
    end
    copy_words = shadow;
    copy_words[OffsetCtl] = ctl_copy;
  end

  wci_ctl_config #(
      .WORD_COUNT  (WordCount),
      .WORD_INDEX_W(WordIndexW),
      .RESET_WORDS (ResetWords)
  ) u_config (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (shadow_write),
      .word_i      (shadow_word),
      .wdata_i     (shadow_wdata),
      .wstrb_i     (shadow_wstrb),
      .copy_i      (copy),
      .copy_words_i(copy_words),
      .shadow_o    (shadow),
      .committed_o (committed)
  );

  assign ctl_cfg = wci_ctl_cfg_t'(committed[OffsetCtl]);

  wci_ctl_timebase u_timebase (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hop_i           (ctl_cfg.hop),
      .sleep_samples_i (ctl_cfg.sleep_samples),
      .commit_pending_i(commit_pending),
      .wake_i          (wake_i),
      .steer_i         (steer_i),
      .copy_o          (copy),
      .tick_o          (tick_o),
      .timebase_o      (timebase_o),
      .pdm_clk_o       (pdm_clk_o),
      .tdm_bclk_o      (tdm_bclk_o),
      .tdm_fsync_o     (tdm_fsync_o)
  );

  // committed structs
  assign pdm_cfg_o = wci_pdm_cfg_t'(committed[OffsetPdm+:PDM_CFG_WORDS]);
  assign fe_cfg_o = wci_fe_cfg_t'(committed[OffsetFe+:FE_CFG_WORDS]);
  assign fft_cfg_o = wci_fft_cfg_t'(committed[OffsetFft+:FFT_CFG_WORDS]);
  assign env_cfg_o = wci_env_cfg_t'(committed[OffsetEnv+:ENV_CFG_WORDS]);
  assign feat_cfg_o = wci_feat_cfg_t'(committed[OffsetFeat+:FEAT_CFG_WORDS]);
  assign tree_cfg_o = wci_tree_cfg_t'(committed[OffsetTree+:TREE_CFG_WORDS]);
  assign arb_cfg_o = wci_arb_cfg_t'(committed[OffsetArb+:ARB_CFG_WORDS]);
  assign sel_cfg_o = wci_sel_cfg_t'(committed[OffsetSel+:SEL_CFG_WORDS]);
  assign map_cfg_o = wci_map_cfg_t'(committed[OffsetMap+:MAP_CFG_WORDS]);
  assign stim_cfg_o = wci_stim_cfg_t'(committed[OffsetStim+:STIM_CFG_WORDS]);
  assign link_cfg_o = wci_link_cfg_t'(committed[OffsetLink+:LINK_CFG_WORDS]);
  assign bil_cfg_o = wci_bil_cfg_t'(committed[OffsetBil+:BIL_CFG_WORDS]);
  assign aco_cfg_o = wci_aco_cfg_t'(committed[OffsetAco+:ACO_CFG_WORDS]);
  assign aco_section_o[0] = wci_aco_section_cfg_t'(committed[OffsetSection1+:ACO_SECTION_CFG_WORDS]);
  assign aco_section_o[1] = wci_aco_section_cfg_t'(committed[OffsetSection2+:ACO_SECTION_CFG_WORDS]);

  // clock enables
  logic [UNIT_COUNT-1:0] request_valid;
  logic [UNIT_COUNT-1:0] response_ack;

  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_enable
    assign request_valid[unit] = cfg_req_o[unit].valid;
    assign response_ack[unit]  = cfg_rsp_i[unit].ack;
  end

  assign clk_enable_o = unit_busy_i | request_valid;

  // back telemetry and binaural radio pins
  wci_strobe_sync u_bt_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .strobe_i(bt_strobe_i),
      .data_i  (bt_data_i),
      .bit_o   (bt_bit_o)
  );

  wci_strobe_sync u_bin_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .strobe_i(bin_strobe_i),
      .data_i  (bin_data_i),
      .bit_o   (bin_bit_o)
  );

  // status pins
  always_comb begin
    status_o             = '0;
    status_o.asleep      = tick_o.asleep;
    status_o.stimulating = stim_status_i.stimulating;
    status_o.lockout     = stim_status_i.lockout;
    status_o.strategy    = strategy_i.active;
  end

  // protection bits and reserved fields are not used
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, ctl_cfg.reserved_w0};

  `WCI_ASSERT(committed_at_commit_a, $stable(committed) || tick_o.commit, clk_i, rst_ni)
  `WCI_ASSERT(one_request_a, $onehot0(request_valid), clk_i, rst_ni)
  `WCI_ASSERT_NEVER(ack_without_request_a, |(response_ack & ~request_valid), clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(enable_known_a, clk_enable_o, clk_i, rst_ni)

endmodule
