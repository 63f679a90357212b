`include "wci_assert.svh"

module wci_fe
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic          clk_i,
    // disable iff in the assertion macros reads the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input  logic          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  wci_tick_t     tick_i,
    input  wci_fe_cfg_t   cfg_i,
    input  wci_strategy_t strategy_i,
    input  wci_mic_set_t  mic_i,
    output wci_sample_t   sample_o,
    output wci_sample_t   acoustic_o,
    output wci_wake_t     wake_o,
    output logic          busy_o
);

  localparam int unsigned MulAWidth = 22;
  localparam int unsigned MulBWidth = 18;
  localparam int unsigned ProductW = MulAWidth + MulBWidth;
  localparam logic signed [MulAWidth-1:0] SampleMax = MulAWidth'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [MulAWidth-1:0] SampleMin = -(MulAWidth'(1) <<< (SAMPLE_W - 1));
  localparam logic signed [ProductW-1:0] GainHalf = ProductW'(1) <<< 15;

  function automatic sample_t clamp_sample(logic signed [MulAWidth-1:0] value);
    if (value > SampleMax) return SampleMax[SAMPLE_W-1:0];
    if (value < SampleMin) return SampleMin[SAMPLE_W-1:0];
    return value[SAMPLE_W-1:0];
  endfunction

  // schedule steps
  localparam logic [5:0] StepSum = 6'd7;
  localparam logic [5:0] StepLevel = 6'd31;
  localparam logic [5:0] StepEnvelope = 6'd32;
  localparam logic [5:0] StepGain = 6'd33;
  localparam logic [5:0] StepApply = 6'd34;
  localparam logic [5:0] StepLast = 6'd36;

  logic running_q;
  logic [5:0] step_q;
  sample_t front_q;
  sample_t back_q;
  sample_t accessory_q;

  logic signed [MulAWidth-1:0] beam;
  logic beam_mul_valid;
  logic signed [MulAWidth-1:0] beam_mul_a;
  logic signed [MulBWidth-1:0] beam_mul_b;

  logic signed [MulAWidth-1:0] summed;
  sample_t summed_sat;
  sample_t summed_q;
  logic preemph_valid;
  sample_t preemph_result;
  sample_t emphasized;
  logic [SAMPLE_W-1:0] magnitude;
  logic [16:0] gain;

  logic mul_valid;
  logic signed [MulAWidth-1:0] mul_a;
  logic signed [MulBWidth-1:0] mul_b;
  logic product_valid;
  logic signed [ProductW-1:0] product;
  logic signed [ProductW-1:0] gained;

  sample_t out_q;
  logic above_q;
  logic out_valid_q;

  // schedule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      step_q    <= '0;
    end else if (mic_i.valid) begin
      running_q <= 1'b1;
      step_q    <= '0;
    end else if (running_q) begin
      step_q    <= step_q + 1'b1;
      running_q <= step_q != StepLast;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mic_i.valid) begin
      front_q     <= mic_i.mic[0];
      back_q      <= mic_i.mic[MIC_COUNT-1];
      accessory_q <= mic_i.accessory;
    end
  end

  // beamformer
  if (HAS_BEAMFORMER) begin : g_beam
    logic [1:0] mode_bits;
    wci_beam_mode_e mode;

    assign mode_bits = cfg_i.beam_mode[{strategy_i.active, 1'b0}+:2];
    assign mode = (mode_bits == 2'd3) ? BEAM_OMNI : wci_beam_mode_e'(mode_bits);

    wci_fe_beam #(
        .A_WIDTH(MulAWidth),
        .B_WIDTH(MulBWidth)
    ) u_beam (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .step_i      (step_q),
        .running_i   (running_q),
        .front_i     (front_q),
        .back_i      (back_q),
        .mode_i      (mode),
        .delay_i     (cfg_i.beam_delay),
        .nlms_shift_i(cfg_i.nlms_shift),
        .product_i   (product),
        .mul_valid_o (beam_mul_valid),
        .mul_a_o     (beam_mul_a),
        .mul_b_o     (beam_mul_b),
        .beam_o      (beam)
    );
  end else begin : g_omni
    // the small build has one microphone and always works as omni
    logic unused_beam;
    assign unused_beam = ^{cfg_i.beam_mode, cfg_i.beam_delay, cfg_i.nlms_shift, strategy_i.active,
                           back_q};
    assign beam = MulAWidth'(front_q);
    assign beam_mul_valid = 1'b0;
    assign beam_mul_a = '0;
    assign beam_mul_b = '0;
  end

  // accessory sum
  assign summed = beam + MulAWidth'(accessory_q);
  assign summed_sat = clamp_sample(summed);

  always_ff @(posedge clk_i) begin
    if (running_q && step_q == StepSum) begin
      summed_q <= summed_sat;
    end
  end

  // acoustic sample: the front microphone without the beamformer, plus the accessory term
  if (HAS_ACOUSTIC) begin : g_acoustic
    logic signed [MulAWidth-1:0] acoustic_sum;
    sample_t acoustic_q;
    logic acoustic_valid_q;

    assign acoustic_sum = MulAWidth'(front_q) + MulAWidth'(accessory_q);

    always_ff @(posedge clk_i) begin
      if (running_q && step_q == StepSum) begin
        acoustic_q <= clamp_sample(acoustic_sum);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acoustic_valid_q <= 1'b0;
      end else begin
        acoustic_valid_q <= running_q && step_q == StepSum;
      end
    end

    assign acoustic_o.valid = acoustic_valid_q;
    assign acoustic_o.value = acoustic_q;
  end else begin : g_no_acoustic
    assign acoustic_o = '0;
  end

  // pre-emphasis
  wci_fe_preemph u_preemph (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (running_q && step_q == StepSum),
      .sample_i(summed_sat),
      .valid_o (preemph_valid),
      .result_o(preemph_result)
  );

  assign emphasized = cfg_i.preemph_enable ? preemph_result : summed_q;
  assign magnitude  = emphasized[SAMPLE_W-1] ? SAMPLE_W'(-emphasized) : SAMPLE_W'(emphasized);

  // agc
  wci_fe_agc u_agc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .measure_i      (running_q && step_q == StepLevel),
      .update_i       (running_q && step_q == StepEnvelope),
      .load_gain_i    (running_q && step_q == StepGain),
      .sample_i       (emphasized),
      .attack_shift_i (cfg_i.agc_attack_shift),
      .release_shift_i(cfg_i.agc_release_shift),
      .slow_shift_i   (cfg_i.agc_slow_shift),
      .target_i       (cfg_i.agc_target),
      .gain_o         (gain)
  );

  // shared multiplier
  always_comb begin
    mul_valid = beam_mul_valid;
    mul_a     = beam_mul_a;
    mul_b     = beam_mul_b;
    if (running_q && step_q == StepApply) begin
      mul_valid = cfg_i.agc_enable;
      mul_a     = MulAWidth'(emphasized);
      mul_b     = MulBWidth'(gain);
    end
  end

  wci_mul #(
      .A_WIDTH(MulAWidth),
      .B_WIDTH(MulBWidth)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (mul_valid),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .valid_o  (product_valid),
      .product_o(product)
  );

  assign gained = (product + GainHalf) >>> 16;

  // output sample and wake flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      above_q     <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= running_q && step_q == StepLast;
      if (running_q && step_q == StepLevel) begin
        above_q <= magnitude > cfg_i.wake_threshold;
      end
      if (running_q && step_q == StepLast) begin
        if (!cfg_i.agc_enable) begin
          out_q <= emphasized;
        end else if (gained > ProductW'(SampleMax)) begin
          out_q <= SampleMax[SAMPLE_W-1:0];
        end else if (gained < ProductW'(SampleMin)) begin
          out_q <= SampleMin[SAMPLE_W-1:0];
        end else begin
          out_q <= gained[SAMPLE_W-1:0];
        end
      end
    end
  end

  assign sample_o.valid = out_valid_q;
  assign sample_o.value = out_q;
  assign wake_o.valid = out_valid_q;
  assign wake_o.above = above_q;

  assign busy_o = mic_i.valid || running_q || out_valid_q;

  // ticks are not needed, the set itself starts the schedule
  logic unused_inputs;
  assign unused_inputs = ^{tick_i, strategy_i.previous, strategy_i.fading, strategy_i.blend,
                           cfg_i.reserved_w0, cfg_i.reserved_w1, cfg_i.reserved_w2,
                           cfg_i.reserved_w2b};

  `WCI_ASSERT_NEVER(set_while_running_a, mic_i.valid && running_q, clk_i, rst_ni)
  `WCI_ASSERT(preemph_on_time_a, !(running_q && step_q == StepLevel) || preemph_valid, clk_i,
              rst_ni)
  `WCI_ASSERT(product_on_time_a,
              !(running_q && step_q == StepLast && cfg_i.agc_enable) || product_valid, clk_i,
              rst_ni)
  `WCI_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `WCI_COVER(wake_above_c, out_valid_q && above_q, clk_i, rst_ni)

endmodule
