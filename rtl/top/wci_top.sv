`include "wci_assert.svh"

module wci_top
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // microphones and accessory
    output logic                 pdm_clk_o,
    input  logic [MIC_COUNT-1:0] pdm_data_i,
    output logic                 tdm_bclk_o,
    output logic                 tdm_fsync_o,
    input  logic                 tdm_data_i,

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

    // implant link
    output logic link_data_o,
    output logic link_active_o,
    input  logic bt_strobe_i,
    input  logic bt_data_i,

    // binaural radio
    output logic bin_tx_o,
    output logic bin_active_o,
    input  logic bin_strobe_i,
    input  logic bin_data_i,

    // acoustic receiver
    output logic rcv_data_o,
    output logic rcv_en_o,

    // status
    output logic                  irq_o,
    output logic                  status_asleep_o,
    output logic                  status_stimulating_o,
    output logic                  status_lockout_o,
    output logic [STRATEGY_W-1:0] status_strategy_o
);

  logic rst_n;

  // clocks
  logic [UNIT_COUNT-1:0] clk_enable;
  logic [UNIT_COUNT-1:0] unit_clk;
  logic [UNIT_COUNT-1:0] unit_busy;

  // control
  wci_tick_t tick;
  wci_timebase_t timebase;
  wci_steer_t steer;
  wci_command_t command;
  wci_cfg_req_t [UNIT_COUNT-1:0] cfg_req;
  wci_cfg_rsp_t [UNIT_COUNT-1:0] cfg_rsp;
  wci_status_t status;
  wci_bt_bit_t bt_bit;
  wci_bt_bit_t bin_bit;

  // committed configuration
  wci_pdm_cfg_t pdm_cfg;
  wci_fe_cfg_t fe_cfg;
  wci_fft_cfg_t fft_cfg;
  wci_env_cfg_t env_cfg;
  wci_feat_cfg_t feat_cfg;
  wci_tree_cfg_t tree_cfg;
  wci_arb_cfg_t arb_cfg;
  wci_sel_cfg_t sel_cfg;
  wci_map_cfg_t map_cfg;
  wci_stim_cfg_t stim_cfg;
  wci_link_cfg_t link_cfg;
  wci_bil_cfg_t bil_cfg;
  wci_aco_cfg_t aco_cfg;
  wci_aco_section_cfg_t [1:0] aco_section;

  // sample path
  wci_mic_set_t mic_set;
  wci_sample_t sample;
  wci_wake_t wake;
  wci_sample_t acoustic_sample;

  // frame path
  wci_bin_t bin;
  logic bin_ready;
  wci_chan_rec_t chan_rec;
  wci_chan_rec_t feat_chan_rec;
  wci_chan_rec_t sel_chan_rec;
  logic feat_chan_ready;
  logic sel_chan_ready;
  wci_plane_t plane;
  logic plane_ready;
  wci_vote_t vote;
  logic vote_ready;
  wci_strategy_t strategy;

  // stimulation path
  channel_mask_t channel_mask;
  electrode_mask_t electrode_fault;
  wci_sel_rec_t sel_rec;
  logic sel_rec_ready;
  wci_map_rec_t map_rec;
  logic map_rec_ready;
  wci_pulse_rec_t pulse_rec;
  logic pulse_rec_ready;
  wci_stim_frame_t stim_frame;
  wci_link_req_t link_req;

  // unit status
  wci_fft_status_t fft_status;
  wci_tree_status_t tree_status;
  wci_stim_status_t stim_status;
  wci_link_status_t link_status;
  wci_bil_status_t bil_status;
  wci_aco_status_t aco_status;

  wci_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_unit_gate
    wci_clock_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (clk_enable[unit] || !rst_n),
        .test_enable_i(1'b0),
        .gated_clk_o  (unit_clk[unit])
    );
  end

  wci_ctl u_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .paddr_i      (paddr_i),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .pdm_clk_o    (pdm_clk_o),
      .tdm_bclk_o   (tdm_bclk_o),
      .tdm_fsync_o  (tdm_fsync_o),
      .bt_strobe_i  (bt_strobe_i),
      .bt_data_i    (bt_data_i),
      .bt_bit_o     (bt_bit),
      .bin_strobe_i (bin_strobe_i),
      .bin_data_i   (bin_data_i),
      .bin_bit_o    (bin_bit),
      .tick_o       (tick),
      .timebase_o   (timebase),
      .steer_i      (steer),
      .command_o    (command),
      .clk_enable_o (clk_enable),
      .unit_busy_i  (unit_busy),
      .cfg_req_o    (cfg_req),
      .cfg_rsp_i    (cfg_rsp),
      .wake_i       (wake),
      .pdm_cfg_o    (pdm_cfg),
      .fe_cfg_o     (fe_cfg),
      .fft_cfg_o    (fft_cfg),
      .env_cfg_o    (env_cfg),
      .feat_cfg_o   (feat_cfg),
      .tree_cfg_o   (tree_cfg),
      .arb_cfg_o    (arb_cfg),
      .sel_cfg_o    (sel_cfg),
      .map_cfg_o    (map_cfg),
      .stim_cfg_o   (stim_cfg),
      .link_cfg_o   (link_cfg),
      .bil_cfg_o    (bil_cfg),
      .aco_cfg_o    (aco_cfg),
      .aco_section_o(aco_section),
      .fft_status_i (fft_status),
      .tree_status_i(tree_status),
      .strategy_i   (strategy),
      .stim_status_i(stim_status),
      .link_status_i(link_status),
      .bil_status_i (bil_status),
      .aco_status_i (aco_status),
      .irq_o        (irq_o),
      .status_o     (status)
  );

  assign status_asleep_o      = status.asleep;
  assign status_stimulating_o = status.stimulating;
  assign status_lockout_o     = status.lockout;
  assign status_strategy_o    = status.strategy;

  // units without a table answer nothing on the configuration bus
  assign cfg_rsp[UNIT_PDM]    = '0;
  assign cfg_rsp[UNIT_FE]     = '0;
  assign cfg_rsp[UNIT_FFT]    = '0;
  assign cfg_rsp[UNIT_FEAT]   = '0;
  assign cfg_rsp[UNIT_ARB]    = '0;
  assign cfg_rsp[UNIT_BIL]    = '0;

  logic unused_cfg_req;
  assign unused_cfg_req = ^{cfg_req[UNIT_PDM], cfg_req[UNIT_FE], cfg_req[UNIT_FFT], cfg_req[UNIT_FEAT],
                            cfg_req[UNIT_ARB], cfg_req[UNIT_BIL]};

  // a channel record goes to wci_feat and wci_sel together, so each sees it only while the other
  // is ready as well; both readies depend on state alone
  always_comb begin
    feat_chan_rec = chan_rec;
    feat_chan_rec.valid = chan_rec.valid && sel_chan_ready;
    sel_chan_rec = chan_rec;
    sel_chan_rec.valid = chan_rec.valid && feat_chan_ready;
  end

  wci_pdm u_pdm (
      .clk_i     (unit_clk[UNIT_PDM]),
      .rst_ni    (rst_n),
      .tick_i    (tick),
      .cfg_i     (pdm_cfg),
      .pdm_data_i(pdm_data_i),
      .tdm_data_i(tdm_data_i),
      .mic_o     (mic_set),
      .busy_o    (unit_busy[UNIT_PDM])
  );

  wci_fe u_fe (
      .clk_i     (unit_clk[UNIT_FE]),
      .rst_ni    (rst_n),
      .tick_i    (tick),
      .cfg_i     (fe_cfg),
      .strategy_i(strategy),
      .mic_i     (mic_set),
      .sample_o  (sample),
      .acoustic_o(acoustic_sample),
      .wake_o    (wake),
      .busy_o    (unit_busy[UNIT_FE])
  );

  wci_fft u_fft (
      .clk_i      (unit_clk[UNIT_FFT]),
      .rst_ni     (rst_n),
      .tick_i     (tick),
      .cfg_i      (fft_cfg),
      .command_i  (command),
      .sample_i   (sample),
      .bin_o      (bin),
      .bin_ready_i(bin_ready),
      .status_o   (fft_status),
      .busy_o     (unit_busy[UNIT_FFT])
  );

  wci_env u_env (
      .clk_i       (unit_clk[UNIT_ENV]),
      .rst_ni      (rst_n),
      .tick_i      (tick),
      .cfg_i       (env_cfg),
      .strategy_i  (strategy),
      .cfg_req_i   (cfg_req[UNIT_ENV]),
      .cfg_rsp_o   (cfg_rsp[UNIT_ENV]),
      .bin_i       (bin),
      .bin_ready_o (bin_ready),
      .chan_o      (chan_rec),
      .feat_ready_i(feat_chan_ready),
      .sel_ready_i (sel_chan_ready),
      .busy_o      (unit_busy[UNIT_ENV])
  );

  wci_feat u_feat (
      .clk_i        (unit_clk[UNIT_FEAT]),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .cfg_i        (feat_cfg),
      .chan_i       (feat_chan_rec),
      .chan_ready_o (feat_chan_ready),
      .plane_o      (plane),
      .plane_ready_i(plane_ready),
      .busy_o       (unit_busy[UNIT_FEAT])
  );

  wci_tree u_tree (
      .clk_i        (unit_clk[UNIT_TREE]),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .cfg_i        (tree_cfg),
      .command_i    (command),
      .cfg_req_i    (cfg_req[UNIT_TREE]),
      .cfg_rsp_o    (cfg_rsp[UNIT_TREE]),
      .plane_i      (plane),
      .plane_ready_o(plane_ready),
      .vote_o       (vote),
      .vote_ready_i (vote_ready),
      .status_o     (tree_status),
      .busy_o       (unit_busy[UNIT_TREE])
  );

  wci_arb u_arb (
      .clk_i        (unit_clk[UNIT_ARB]),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .cfg_i        (arb_cfg),
      .tree_status_i(tree_status),
      .vote_i       (vote),
      .vote_ready_o (vote_ready),
      .strategy_o   (strategy),
      .busy_o       (unit_busy[UNIT_ARB])
  );

  wci_sel u_sel (
      .clk_i         (unit_clk[UNIT_SEL]),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .cfg_i         (sel_cfg),
      .strategy_i    (strategy),
      .cfg_req_i     (cfg_req[UNIT_SEL]),
      .cfg_rsp_o     (cfg_rsp[UNIT_SEL]),
      .sample_i      (sample),
      .chan_i        (sel_chan_rec),
      .chan_ready_o  (sel_chan_ready),
      .channel_mask_i(channel_mask),
      .sel_o         (sel_rec),
      .sel_ready_i   (sel_rec_ready),
      .busy_o        (unit_busy[UNIT_SEL])
  );

  wci_map u_map (
      .clk_i            (unit_clk[UNIT_MAP]),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .cfg_i            (map_cfg),
      .strategy_i       (strategy),
      .cfg_req_i        (cfg_req[UNIT_MAP]),
      .cfg_rsp_o        (cfg_rsp[UNIT_MAP]),
      .electrode_fault_i(electrode_fault),
      .channel_mask_o   (channel_mask),
      .sel_i            (sel_rec),
      .sel_ready_o      (sel_rec_ready),
      .map_o            (map_rec),
      .map_ready_i      (map_rec_ready),
      .busy_o           (unit_busy[UNIT_MAP])
  );

  wci_stim u_stim (
      .clk_i            (unit_clk[UNIT_STIM]),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .timebase_i       (timebase),
      .cfg_i            (stim_cfg),
      .strategy_i       (strategy),
      .command_i        (command),
      .cfg_req_i        (cfg_req[UNIT_STIM]),
      .cfg_rsp_o        (cfg_rsp[UNIT_STIM]),
      .electrode_fault_i(electrode_fault),
      .map_i            (map_rec),
      .map_ready_o      (map_rec_ready),
      .link_req_i       (link_req),
      .frame_o          (stim_frame),
      .pulse_o          (pulse_rec),
      .pulse_ready_i    (pulse_rec_ready),
      .status_o         (stim_status),
      .busy_o           (unit_busy[UNIT_STIM])
  );

  wci_link u_link (
      .clk_i            (unit_clk[UNIT_LINK]),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .cfg_i            (link_cfg),
      .command_i        (command),
      .cfg_req_i        (cfg_req[UNIT_LINK]),
      .cfg_rsp_o        (cfg_rsp[UNIT_LINK]),
      .frame_i          (stim_frame),
      .link_req_o       (link_req),
      .pulse_i          (pulse_rec),
      .pulse_ready_o    (pulse_rec_ready),
      .bt_bit_i         (bt_bit),
      .electrode_fault_o(electrode_fault),
      .link_data_o      (link_data_o),
      .link_active_o    (link_active_o),
      .status_o         (link_status),
      .busy_o           (unit_busy[UNIT_LINK])
  );

  wci_bil u_bil (
      .clk_i        (unit_clk[UNIT_BIL]),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .timebase_i   (timebase),
      .cfg_i        (bil_cfg),
      .stim_status_i(stim_status),
      .bin_bit_i    (bin_bit),
      .bin_tx_o     (bin_tx_o),
      .bin_active_o (bin_active_o),
      .steer_o      (steer),
      .status_o     (bil_status),
      .busy_o       (unit_busy[UNIT_BIL])
  );

  if (HAS_ACOUSTIC) begin : g_aco
    wci_aco u_aco (
        .clk_i     (unit_clk[UNIT_ACO]),
        .rst_ni    (rst_n),
        .tick_i    (tick),
        .cfg_i     (aco_cfg),
        .section_i (aco_section),
        .sample_i  (acoustic_sample),
        .cfg_req_i (cfg_req[UNIT_ACO]),
        .cfg_rsp_o (cfg_rsp[UNIT_ACO]),
        .status_o  (aco_status),
        .rcv_data_o(rcv_data_o),
        .rcv_en_o  (rcv_en_o),
        .busy_o    (unit_busy[UNIT_ACO])
    );
  end else begin : g_no_aco
    // the acoustic table region answers every access with an error
    always_comb begin
      cfg_rsp[UNIT_ACO]       = '0;
      cfg_rsp[UNIT_ACO].ack   = cfg_req[UNIT_ACO].valid;
      cfg_rsp[UNIT_ACO].error = 1'b1;
    end

    assign aco_status = '0;
    assign rcv_data_o = 1'b0;
    assign rcv_en_o = 1'b0;
    assign unit_busy[UNIT_ACO] = 1'b0;

    logic unused_aco;
    assign unused_aco = ^{aco_cfg, aco_section, acoustic_sample, cfg_req[UNIT_ACO], unit_clk[UNIT_ACO]};
  end

  `WCI_ASSERT_KNOWN(status_known_a, {irq_o, link_active_o, status}, clk_i, rst_n)
  `WCI_ASSERT_KNOWN(receiver_known_a, {rcv_data_o, rcv_en_o}, clk_i, rst_n)
  `WCI_ASSERT_NEVER(receiver_data_without_enable_a, rcv_data_o && !rcv_en_o, clk_i, rst_n)
  `WCI_ASSERT_NEVER(receiver_in_reset_a, !rst_n && (rcv_data_o || rcv_en_o), clk_i, 1'b1)
  `WCI_ASSERT_NEVER(ready_in_reset_a, !rst_n && pready_o, clk_i, 1'b1)

endmodule
