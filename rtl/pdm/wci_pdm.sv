`include "wci_assert.svh"

module wci_pdm
  import wci_cfg_pkg::*;
  import wci_pkg::*;
  import wci_pdm_coef_pkg::*;
(
    input  logic                         clk_i,
    // disable iff in the assertion macros reads the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  wci_tick_t                    tick_i,
    input  wci_pdm_cfg_t                 cfg_i,
    input  logic         [MIC_COUNT-1:0] pdm_data_i,
    input  logic                         tdm_data_i,
    output wci_mic_set_t                 mic_o,
    output logic                         busy_o
);

  localparam int unsigned CicW = 23;
  localparam int unsigned GainW = 16;
  localparam int unsigned ProductW = SAMPLE_W + GainW;
  localparam int unsigned MixShift = 14;
  localparam int unsigned TdmW = 16;
  localparam logic [4:0] LastPhase = 5'(CIC_RATIO - 1);
  localparam logic [2:0] LastStage = 3'(CIC_ORDER - 1);
  localparam logic [2:0] AccessoryLane = 3'd2;
  localparam logic [2:0] LastLane = 3'd4;
  localparam logic signed [ProductW-1:0] MixHalf = ProductW'(1) <<< (MixShift - 1);
  localparam logic signed [ProductW-1:0] SampleMax = ProductW'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ProductW-1:0] SampleMin = -(ProductW'(1) <<< (SAMPLE_W - 1));

  wci_pdm_state_e state_q;
  logic [2:0] stage_q;
  logic [4:0] phase_q;
  logic [1:0] quarter_q;
  logic [1:0] run_quarter_q;
  logic trigger;

  logic cic_load;
  logic cic_step;
  logic hb1_push;
  logic hb1_start;
  logic hb2_push;
  logic hb2_start;
  logic [MIC_COUNT-1:0] hb1_valid;
  logic [MIC_COUNT-1:0] hb2_valid;
  logic signed [CicW-1:0] cic_value[MIC_COUNT];
  logic signed [CicW-1:0] hb1_result[MIC_COUNT];
  sample_t hb2_result[MIC_COUNT];

  logic signed [TdmW-1:0] accessory_in;
  logic accessory_on;

  logic mul_valid;
  sample_t mul_a;
  logic signed [GainW-1:0] mul_b;
  logic product_valid;
  logic signed [ProductW-1:0] product;
  logic signed [ProductW-1:0] rounded;
  sample_t mixed;
  logic [1:0][GainW-1:0] mic_gain;

  sample_t [MIC_COUNT-1:0] mic_q;
  sample_t accessory_q;
  logic out_valid_q;

  // pdm tick position within the sample period
  assign trigger = tick_i.pdm && phase_q == LastPhase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= '0;
      quarter_q <= '0;
    end else if (tick_i.pdm) begin
      phase_q <= trigger ? '0 : phase_q + 1'b1;
      if (trigger) begin
        quarter_q <= quarter_q + 1'b1;
      end
    end
  end

  // schedule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PDM_IDLE;
      stage_q       <= '0;
      run_quarter_q <= '0;
    end else begin
      unique case (state_q)
        PDM_IDLE: begin
          if (trigger) begin
            state_q       <= PDM_LOAD;
            run_quarter_q <= quarter_q;
          end
        end
        PDM_LOAD: begin
          state_q <= PDM_COMB;
          stage_q <= '0;
        end
        PDM_COMB: begin
          stage_q <= stage_q + 1'b1;
          if (stage_q == LastStage) begin
            state_q <= PDM_PUSH;
          end
        end
        PDM_PUSH: begin
          state_q <= run_quarter_q[0] ? PDM_HB1 : PDM_IDLE;
        end
        PDM_HB1: begin
          if (hb1_valid[0]) begin
            state_q <= (run_quarter_q == 2'd3) ? PDM_HB2 : PDM_IDLE;
          end
        end
        PDM_HB2: begin
          if (hb2_valid[0]) begin
            state_q <= PDM_MIX;
            stage_q <= '0;
          end
        end
        PDM_MIX: begin
          stage_q <= stage_q + 1'b1;
          if (stage_q == LastLane) begin
            state_q <= PDM_IDLE;
          end
        end
        default: state_q <= PDM_IDLE;
      endcase
    end
  end

  assign cic_load  = state_q == PDM_LOAD;
  assign cic_step  = state_q == PDM_COMB;
  assign hb1_push  = state_q == PDM_PUSH;
  assign hb1_start = hb1_push && run_quarter_q[0];
  assign hb2_push  = state_q == PDM_HB1 && hb1_valid[0];
  assign hb2_start = hb2_push && run_quarter_q == 2'd3;

  // one decimator per microphone, all in lockstep
  for (genvar m = 0; m < MIC_COUNT; m++) begin : g_mic
    wci_pdm_cic #(
        .WIDTH(CicW)
    ) u_cic (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .tick_i (tick_i.pdm),
        .data_i (pdm_data_i[m]),
        .load_i (cic_load),
        .step_i (cic_step),
        .stage_i(stage_q),
        .value_o(cic_value[m])
    );

    wci_pdm_halfband #(
        .TAPS      (HB1_TAPS),
        .SHIFT     (HB1_SHIFT),
        .TABLE_SIZE(HB1_TABLE_SIZE),
        .TABLE     (HB1_TABLE),
        .IN_W      (CicW),
        .OUT_W     (CicW)
    ) u_hb1 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .push_i  (hb1_push),
        .sample_i(cic_value[m]),
        .start_i (hb1_start),
        .valid_o (hb1_valid[m]),
        .result_o(hb1_result[m])
    );

    wci_pdm_halfband #(
        .TAPS      (HB2_TAPS),
        .SHIFT     (HB2_SHIFT),
        .TABLE_SIZE(HB2_TABLE_SIZE),
        .TABLE     (HB2_TABLE),
        .IN_W      (CicW),
        .OUT_W     (SAMPLE_W)
    ) u_hb2 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .push_i  (hb2_push),
        .sample_i(hb1_result[m]),
        .start_i (hb2_start),
        .valid_o (hb2_valid[m]),
        .result_o(hb2_result[m])
    );
  end

  // tdm receiver, the block is master
  if (HAS_ACCESSORY) begin : g_tdm
    logic [4:0] tdm_bit_q;
    logic slot_q;
    logic slot_now;
    logic [TdmW-2:0] shift_q;
    logic signed [TdmW-1:0] word_q;

    assign slot_now = (tdm_bit_q == '0) ? cfg_i.tdm_slot : slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tdm_bit_q <= '0;
        slot_q    <= 1'b0;
        word_q    <= '0;
      end else if (tick_i.tdm_bit) begin
        tdm_bit_q <= tdm_bit_q + 1'b1;
        slot_q    <= slot_now;
        if (tdm_bit_q[4] == slot_now && tdm_bit_q[3:0] == 4'hf) begin
          word_q <= {shift_q, tdm_data_i};
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (tick_i.tdm_bit && tdm_bit_q[4] == slot_now) begin
        shift_q <= {shift_q[TdmW-3:0], tdm_data_i};
      end
    end

    assign accessory_in = word_q;
    assign accessory_on = cfg_i.accessory_enable;

    `WCI_ASSERT(tdm_aligned_a,
                !(tick_i.tdm_bit && tdm_bit_q == '0) || (phase_q == 5'd1 && quarter_q == '0), clk_i,
                rst_ni)
  end else begin : g_no_tdm
    // the small build has no accessory input
    logic unused_tdm;
    assign unused_tdm   = ^{tdm_data_i, tick_i.tdm_bit, cfg_i.tdm_slot, cfg_i.accessory_enable,
                            cfg_i.accessory_gain};
    assign accessory_in = '0;
    assign accessory_on = 1'b0;
  end

  // mixer lanes: microphones, then the accessory
  assign mic_gain = {cfg_i.mic1_gain, cfg_i.mic0_gain};

  always_comb begin
    mul_valid = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    if (state_q == PDM_MIX) begin
      for (int m = 0; m < MIC_COUNT; m++) begin
        if (stage_q == 3'(m)) begin
          mul_valid = 1'b1;
          mul_a     = hb2_result[m];
          mul_b     = mic_gain[m];
        end
      end
      if (accessory_on && stage_q == AccessoryLane) begin
        mul_valid = 1'b1;
        mul_a     = {accessory_in, 4'b0000};
        mul_b     = cfg_i.accessory_gain;
      end
    end
  end

  wci_mul #(
      .A_WIDTH(SAMPLE_W),
      .B_WIDTH(GainW)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (mul_valid),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .valid_o  (product_valid),
      .product_o(product)
  );

  assign rounded = (product + MixHalf) >>> MixShift;
  assign mixed = (rounded > SampleMax) ? SampleMax[SAMPLE_W-1:0] :
                 (rounded < SampleMin) ? SampleMin[SAMPLE_W-1:0] : rounded[SAMPLE_W-1:0];

  // output set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mic_q       <= '0;
      accessory_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= state_q == PDM_MIX && stage_q == LastLane;
      if (state_q == PDM_MIX) begin
        for (int m = 0; m < MIC_COUNT; m++) begin
          if (stage_q == 3'(m + 2)) begin
            mic_q[m] <= mixed;
          end
        end
        if (stage_q == LastLane) begin
          accessory_q <= accessory_on ? mixed : '0;
        end
      end
    end
  end

  assign mic_o.valid = out_valid_q;
  assign mic_o.mic = mic_q;
  assign mic_o.accessory = accessory_q;

  assign busy_o = tick_i.pdm || (HAS_ACCESSORY && tick_i.tdm_bit) || state_q != PDM_IDLE ||
                  out_valid_q;

  // unused tick fields and the second gain in a one-microphone build
  logic unused_inputs;
  assign unused_inputs = ^{tick_i.link_bit, tick_i.sample, tick_i.boundary, tick_i.frame_start,
                           tick_i.slot, tick_i.slot_frame, tick_i.commit, tick_i.wake,
                           tick_i.asleep, tick_i.hop, tick_i.frame_id, mic_gain[1],
                           cfg_i.reserved_w1, product_valid};

  `WCI_ASSERT(trigger_when_idle_a, !trigger || state_q == PDM_IDLE, clk_i, rst_ni)
  `WCI_ASSERT(lanes_in_step_a, &hb2_valid == |hb2_valid && &hb1_valid == |hb1_valid, clk_i, rst_ni)
  `WCI_ASSERT(
      product_on_time_a,
      !(state_q == PDM_MIX && stage_q >= 3'd2 && 32'(stage_q) - 2 < MIC_COUNT) || product_valid,
      clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `WCI_COVER(accessory_mixed_c, out_valid_q && accessory_on, clk_i, rst_ni)

endmodule
