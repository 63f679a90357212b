`include "wci_assert.svh"

module wci_aco
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                       clk_i,
    // the assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t                  tick_i,
    input  wci_aco_cfg_t               cfg_i,
    input  wci_aco_section_cfg_t [1:0] section_i,
    input  wci_sample_t                sample_i,
    input  wci_cfg_req_t               cfg_req_i,
    output wci_cfg_rsp_t               cfg_rsp_o,
    output wci_aco_status_t            status_o,
    output logic                       rcv_data_o,
    output logic                       rcv_en_o,
    output logic                       busy_o
);

  localparam int unsigned MulAWidth = 20;
  localparam int unsigned MulBWidth = 18;
  localparam int unsigned ProductW = MulAWidth + MulBWidth;
  localparam int unsigned AccW = ProductW + 2;
  localparam int unsigned SectionW = AccW - 16;
  localparam int unsigned SectionCount = 2;
  localparam int unsigned CoefCount = 5;
  localparam int unsigned AddrW = $clog2(ACO_DELAY_DEPTH);
  localparam int unsigned IndexW = $clog2(ACO_GAIN_ENTRIES);
  localparam int unsigned FractionW = 5;
  localparam int unsigned LevelW = IndexW + FractionW;
  localparam int unsigned PhiW = 13;
  localparam int unsigned RoundedW = ProductW - 12;
  localparam int unsigned StepW = 5;

  localparam logic signed [SectionW-1:0] SampleMax = SectionW'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SectionW-1:0] SampleMin = -(SectionW'(1) <<< (SAMPLE_W - 1));
  localparam logic signed [SAMPLE_W-4:0] WordMax = (SAMPLE_W - 3)'((1 << (ACO_WORD_W - 1)) - 1);
  localparam logic signed [AccW-1:0] SectionHalf = AccW'(1) <<< 15;
  localparam logic signed [ProductW-1:0] FractionHalf = ProductW'(16);
  localparam logic signed [ProductW-1:0] GainHalf = ProductW'(2048);

  // coefficient positions
  localparam int unsigned CoefB0 = 0;
  localparam int unsigned CoefB1 = 1;
  localparam int unsigned CoefB2 = 2;
  localparam int unsigned CoefA1 = 3;
  localparam int unsigned CoefA2 = 4;

  // schedule steps, counted from the cycle after the handover
  localparam logic [StepW-1:0] StepSection1B0 = 5'd0;
  localparam logic [StepW-1:0] StepSection1B1 = 5'd1;
  localparam logic [StepW-1:0] StepSection1B2 = 5'd2;
  localparam logic [StepW-1:0] StepSection1A1 = 5'd3;
  localparam logic [StepW-1:0] StepSection1A2 = 5'd4;
  localparam logic [StepW-1:0] StepSection2B1 = 5'd5;
  localparam logic [StepW-1:0] StepSection2B2 = 5'd6;
  localparam logic [StepW-1:0] StepSection2A1 = 5'd7;
  localparam logic [StepW-1:0] StepSection2A2 = 5'd8;
  localparam logic [StepW-1:0] StepSection2B0 = 5'd9;
  localparam logic [StepW-1:0] StepCrossLast = StepSection2B0;

  // a product is accumulated two steps after its issue
  localparam logic [StepW-1:0] ProductLatency = 5'd2;
  localparam logic [StepW-1:0] StepSection1First = StepSection1B0 + ProductLatency;
  localparam logic [StepW-1:0] StepSection2First = StepSection2B1 + ProductLatency;
  localparam logic [StepW-1:0] StepSection1Done = 5'd7;
  localparam logic [StepW-1:0] StepSection2Done = 5'd12;
  localparam logic [StepW-1:0] StepWrite = 5'd12;
  localparam logic [StepW-1:0] StepRead = 5'd13;
  localparam logic [StepW-1:0] StepDelayed = 5'd14;
  localparam logic [StepW-1:0] StepEnvelope = 5'd15;
  localparam logic [StepW-1:0] StepLevel = 5'd16;
  localparam logic [StepW-1:0] StepLookup = 5'd17;
  localparam logic [StepW-1:0] StepInterpolate = 5'd18;
  localparam logic [StepW-1:0] StepGain = 5'd20;
  localparam logic [StepW-1:0] StepFade = 5'd22;
  localparam logic [StepW-1:0] StepLast = 5'd24;

  logic running_q;
  logic [StepW-1:0] step_q;
  logic await_q;
  logic take;

  wci_aco_state_e state;
  logic [PhiW-1:0] phi;
  logic [7:0] delay;
  logic load;
  logic clear;
  logic start;
  logic blank;
  logic output_on;
  logic output_on_next;
  logic stepping;
  logic settled;
  logic change;

  // settings of this sample
  logic [3:0] attack_shift_q;
  logic [3:0] release_shift_q;
  logic [14:0] ceiling_q;
  sample_t input_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      input_q         <= sample_i.value;
      attack_shift_q  <= cfg_i.attack_shift;
      release_shift_q <= cfg_i.release_shift;
      ceiling_q       <= cfg_i.ceiling;
    end
  end

  // applied coefficients, clocked only by a load
  logic [SectionCount-1:0][CoefCount-1:0][ACO_COEF_W-1:0] committed;
  logic [SectionCount-1:0][CoefCount-1:0][ACO_COEF_W-1:0] applied_q;
  logic coef_clk;

  for (genvar section = 0; section < SectionCount; section++) begin : g_committed
    assign committed[section][CoefB0] = section_i[section].b0;
    assign committed[section][CoefB1] = section_i[section].b1;
    assign committed[section][CoefB2] = section_i[section].b2;
    assign committed[section][CoefA1] = section_i[section].a1;
    assign committed[section][CoefA2] = section_i[section].a2;
  end

  wci_clock_gate u_coef_gate (
      .clk_i        (clk_i),
      .enable_i     (load),
      .test_enable_i(1'b0),
      .gated_clk_o  (coef_clk)
  );

  always_ff @(posedge coef_clk) begin
    applied_q <= committed;
  end

  // gain table
  logic [IndexW-1:0] low_index;
  logic [IndexW-1:0] high_index;
  logic [ACO_GAIN_W-1:0] gain_low;
  logic [ACO_GAIN_W-1:0] gain_high;
  logic swap_pending;

  wci_aco_table u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_i      (tick_i.commit),
      .load_i        (load),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .low_index_i   (low_index),
      .high_index_i  (high_index),
      .low_o         (gain_low),
      .high_o        (gain_high),
      .swap_pending_o(swap_pending)
  );

  // The committed blocks change only in a commit cycle, so their comparison with the applied copies
  // is registered there and cleared by a load. This keeps the wide compare off the paths to the
  // handover decision and to status_o.
  logic differs;
  logic differs_q;

  assign differs = committed != applied_q || cfg_i.delay != delay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differs_q <= 1'b0;
    end else if (load) begin
      differs_q <= 1'b0;
    end else if (tick_i.commit) begin
      differs_q <= differs;
    end
  end

  assign change = differs_q || swap_pending;

  // state and fade gain
  wci_aco_fade u_fade (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sample_i        (sample_i.valid),
      .take_i          (take),
      .enable_i        (cfg_i.enable),
      .delay_i         (cfg_i.delay),
      .change_i        (change),
      .fade_shift_i    (cfg_i.fade_shift),
      .state_o         (state),
      .phi_o           (phi),
      .delay_o         (delay),
      .load_o          (load),
      .clear_o         (clear),
      .start_o         (start),
      .blank_o         (blank),
      .output_on_o     (output_on),
      .output_on_next_o(output_on_next),
      .stepping_o      (stepping),
      .settled_o       (settled)
  );

  // schedule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      step_q    <= '0;
      await_q   <= 1'b0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
        step_q    <= '0;
      end else if (running_q) begin
        step_q    <= step_q + 1'b1;
        running_q <= step_q != StepLast;
      end
      if (running_q && step_q == StepLast) begin
        await_q <= 1'b1;
      end else if (take) begin
        await_q <= 1'b0;
      end
    end
  end

  assign take = tick_i.pdm && await_q;

  // crossover states
  sample_t section1_in1_q;
  sample_t section1_in2_q;
  sample_t section1_out1_q;
  sample_t section1_out2_q;
  sample_t section2_out1_q;
  sample_t section2_out2_q;

  // rounding residues of each section, fed back as 2 e1 - e2
  logic [SectionCount-1:0][15:0] residue1_q;
  logic [SectionCount-1:0][15:0] residue2_q;

  // shared multiplier
  logic mul_valid;
  logic signed [MulAWidth-1:0] mul_a;
  logic signed [MulBWidth-1:0] mul_b;
  logic product_valid;
  logic signed [ProductW-1:0] product;

  sample_t cross_sample;
  logic [ACO_COEF_W-1:0] cross_coef;

  always_comb begin
    cross_sample = '0;
    cross_coef   = '0;
    unique case (step_q)
      StepSection1B0: begin
        cross_sample = input_q;
        cross_coef   = applied_q[0][CoefB0];
      end
      StepSection1B1: begin
        cross_sample = section1_in1_q;
        cross_coef   = applied_q[0][CoefB1];
      end
      StepSection1B2: begin
        cross_sample = section1_in2_q;
        cross_coef   = applied_q[0][CoefB2];
      end
      StepSection1A1: begin
        cross_sample = section1_out1_q;
        cross_coef   = applied_q[0][CoefA1];
      end
      StepSection1A2: begin
        cross_sample = section1_out2_q;
        cross_coef   = applied_q[0][CoefA2];
      end
      StepSection2B1: begin
        cross_sample = section1_out1_q;
        cross_coef   = applied_q[1][CoefB1];
      end
      StepSection2B2: begin
        cross_sample = section1_out2_q;
        cross_coef   = applied_q[1][CoefB2];
      end
      StepSection2A1: begin
        cross_sample = section2_out1_q;
        cross_coef   = applied_q[1][CoefA1];
      end
      StepSection2A2: begin
        cross_sample = section2_out2_q;
        cross_coef   = applied_q[1][CoefA2];
      end
      // w, taken into the section 1 state at the end of StepSection1Done
      StepSection2B0: begin
        cross_sample = section1_out1_q;
        cross_coef   = applied_q[1][CoefB0];
      end
      default: ;
    endcase
  end

  // gain, ceiling and fade operands
  logic signed [ACO_WORD_W-1:0] delayed_q;
  logic [LevelW-1:0] level;
  logic [ACO_GAIN_W-1:0] gain_low_q;
  logic [ACO_GAIN_W-1:0] gain_high_q;
  logic signed [ACO_GAIN_W:0] gain_difference;
  logic [ACO_GAIN_W-1:0] interpolated;
  logic [ACO_GAIN_W-1:0] gain;
  logic signed [RoundedW-1:0] rounded;
  logic signed [RoundedW-1:0] ceiling;
  logic signed [ACO_WORD_W-1:0] limited;
  logic clip;

  assign low_index = level[LevelW-1-:IndexW];
  assign high_index = (low_index == '1) ? low_index : low_index + 1'b1;
  assign gain_difference = (ACO_GAIN_W + 1)'(gain_high_q) - (ACO_GAIN_W + 1)'(gain_low_q);

  // the interpolated gain lies between two entries, so the sum can wrap in 16 bits
  assign interpolated = ACO_GAIN_W'((product + FractionHalf) >>> FractionW);
  assign gain = gain_low_q + interpolated;

  // the gain product at StepFade and the fade product at StepLast
  assign rounded = RoundedW'((product + GainHalf) >>> 12);
  assign ceiling = RoundedW'(ceiling_q);
  assign clip = rounded > ceiling || rounded < -ceiling;
  assign limited = (rounded > ceiling) ? ACO_WORD_W'(ceiling) :
                   (rounded < -ceiling) ? ACO_WORD_W'(-ceiling) : rounded[ACO_WORD_W-1:0];

  always_comb begin
    mul_valid = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    if (running_q && step_q <= StepCrossLast) begin
      mul_valid = 1'b1;
      mul_a     = cross_sample;
      mul_b     = cross_coef;
    end else if (running_q && step_q == StepInterpolate) begin
      mul_valid = 1'b1;
      mul_a     = MulAWidth'(gain_difference);
      mul_b     = MulBWidth'(level[FractionW-1:0]);
    end else if (running_q && step_q == StepGain) begin
      mul_valid = 1'b1;
      mul_a     = MulAWidth'(delayed_q);
      mul_b     = MulBWidth'(gain);
    end else if (running_q && step_q == StepFade) begin
      mul_valid = 1'b1;
      mul_a     = MulAWidth'(limited);
      mul_b     = MulBWidth'(phi);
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

  // crossover accumulation, two cycles after each issue
  logic signed [AccW-1:0] acc_q;
  logic signed [AccW-1:0] term;
  logic signed [AccW-1:0] feedback;
  logic signed [15:0] residue;
  logic accumulate;
  logic first_term;
  logic negate;
  logic signed [SectionW-1:0] section_full;
  sample_t section_out;
  logic section_overflow;

  assign accumulate = running_q && step_q >= StepSection1First &&
                      step_q <= StepCrossLast + ProductLatency;
  assign first_term = step_q == StepSection1First || step_q == StepSection2First;
  assign negate = step_q inside {StepSection1A1 + ProductLatency, StepSection1A2 + ProductLatency,
                                 StepSection2A1 + ProductLatency, StepSection2A2 + ProductLatency};
  assign term = negate ? -AccW'(product) : AccW'(product);

  // The poles of a low crossover lie close to z = 1, where plain rounding of a direct-form-I
  // section costs tenths of a dB at -60 dB. Second-order error feedback shapes that noise away
  // from the passband without a product.
  always_comb begin
    if (step_q == StepSection1First) begin
      feedback = (AccW'($signed(residue1_q[0])) <<< 1) - AccW'($signed(residue2_q[0]));
    end else begin
      feedback = (AccW'($signed(residue1_q[1])) <<< 1) - AccW'($signed(residue2_q[1]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (accumulate) begin
      acc_q <= first_term ? term + feedback : acc_q + term;
    end
  end

  assign residue = acc_q[15:0];

  assign section_full = SectionW'((acc_q + SectionHalf) >>> 16);
  assign section_overflow = section_full > SampleMax || section_full < SampleMin;
  assign section_out = (section_full > SampleMax) ? SampleMax[SAMPLE_W-1:0] :
                       (section_full < SampleMin) ? SampleMin[SAMPLE_W-1:0] :
                       section_full[SAMPLE_W-1:0];

  always_ff @(posedge clk_i) begin
    if (clear) begin
      section1_in1_q  <= '0;
      section1_in2_q  <= '0;
      section1_out1_q <= '0;
      section1_out2_q <= '0;
      section2_out1_q <= '0;
      section2_out2_q <= '0;
      residue1_q      <= '0;
      residue2_q      <= '0;
    end else if (running_q && step_q == StepSection1Done) begin
      section1_in1_q  <= input_q;
      section1_in2_q  <= section1_in1_q;
      section1_out1_q <= section_out;
      section1_out2_q <= section1_out1_q;
      residue1_q[0]   <= residue;
      residue2_q[0]   <= residue1_q[0];
    end else if (running_q && step_q == StepSection2Done) begin
      section2_out1_q <= section_out;
      section2_out2_q <= section2_out1_q;
      residue1_q[1]   <= residue;
      residue2_q[1]   <= residue1_q[1];
    end
  end

  // delay line
  logic [AddrW-1:0] write_addr_q;
  logic ram_enable;
  logic ram_write;
  logic [AddrW-1:0] ram_addr;
  logic signed [SAMPLE_W-4:0] word_full;
  logic [ACO_WORD_W-1:0] word;
  logic [ACO_WORD_W-1:0] ram_rdata;

  // written straight from the section 2 output, in the cycle it is formed
  assign word_full = (SAMPLE_W - 3)'(((SAMPLE_W + 1)'(section_out) + (SAMPLE_W + 1)'(8)) >>> 4);
  assign word = (word_full > WordMax) ? WordMax[ACO_WORD_W-1:0] : word_full[ACO_WORD_W-1:0];
  assign ram_enable = running_q && (step_q == StepWrite || step_q == StepRead);
  assign ram_write = step_q == StepWrite;
  assign ram_addr = ram_write ? write_addr_q : write_addr_q - delay;

  wci_ram_1p #(
      .WIDTH(ACO_WORD_W),
      .DEPTH(ACO_DELAY_DEPTH)
  ) u_delay (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(ram_enable),
      .write_i (ram_write),
      .addr_i  (ram_addr),
      .wdata_i (word),
      .rdata_o (ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else if (running_q && step_q == StepRead) begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  // a word not yet written in this fill reads as zero
  logic signed [ACO_WORD_W-1:0] delayed;

  assign delayed = blank ? '0 : ram_rdata;

  always_ff @(posedge clk_i) begin
    if (running_q && step_q == StepDelayed) begin
      delayed_q <= delayed;
    end
  end

  // level detector
  wci_aco_level u_level (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .capture_i      (running_q && step_q == StepDelayed),
      .update_i       (running_q && step_q == StepEnvelope),
      .convert_i      (running_q && step_q == StepLevel),
      .sample_i       (delayed),
      .attack_shift_i (attack_shift_q),
      .release_shift_i(release_shift_q),
      .level_o        (level)
  );

  always_ff @(posedge clk_i) begin
    if (running_q && step_q == StepLookup) begin
      gain_low_q  <= gain_low;
      gain_high_q <= gain_high;
    end
  end

  // output sample
  logic signed [ACO_WORD_W-1:0] out_q;

  always_ff @(posedge clk_i) begin
    if (running_q && step_q == StepLast) begin
      out_q <= rounded[ACO_WORD_W-1:0];
    end
  end

  // events
  logic overflow_q;
  logic clip_q;
  logic overload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      clip_q     <= 1'b0;
    end else begin
      overflow_q <= running_q && (step_q == StepSection1Done || step_q == StepSection2Done) &&
                    section_overflow;
      clip_q <= running_q && step_q == StepFade && clip;
    end
  end

  // interpolator and modulator
  wci_aco_output u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .step_i     (tick_i.pdm && stepping),
      .take_i     (take),
      .clear_i    (clear),
      .sample_i   (out_q),
      .output_on_i(output_on_next),
      .data_o     (rcv_data_o),
      .overload_o (overload)
  );

  assign rcv_en_o = output_on;

  always_comb begin
    status_o                = '0;
    status_o.output_on      = output_on;
    status_o.settled        = settled;
    status_o.overflow_event = overflow_q;
    status_o.overload_event = overload;
    status_o.clip_event     = clip_q;
  end

  // the cycle after an event ends its pulse
  assign busy_o = (sample_i.valid && (state != ACO_OFF || cfg_i.enable)) || running_q ||
                  (state != ACO_OFF && (tick_i.pdm || tick_i.commit)) ||
                  overflow_q || clip_q || overload;

  logic unused_inputs;
  assign unused_inputs = ^{tick_i, cfg_i.reserved_w0, cfg_i.reserved_w0b, cfg_i.reserved_w1,
                           section_i[0].reserved_w0, section_i[0].reserved_w1,
                           section_i[0].reserved_w2, section_i[0].reserved_w3,
                           section_i[0].reserved_w4, section_i[1].reserved_w0,
                           section_i[1].reserved_w1, section_i[1].reserved_w2,
                           section_i[1].reserved_w3, section_i[1].reserved_w4};

  // schedule
  `WCI_ASSERT_NEVER(sample_while_running_a, sample_i.valid && running_q, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(sample_before_take_a, sample_i.valid && await_q, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(commit_while_running_a, tick_i.commit && running_q, clk_i, rst_ni)
  `WCI_ASSERT(product_on_time_a, !accumulate || product_valid, clk_i, rst_ni)
  `WCI_ASSERT(take_after_schedule_a, !take || !running_q, clk_i, rst_ni)

  // one write, then one read, per sample
  `WCI_ASSERT(read_after_write_a, ram_enable && ram_write |=> ram_enable && !ram_write, clk_i,
              rst_ni)
  `WCI_ASSERT(write_before_read_a, !(ram_enable && !ram_write) || $past(ram_enable && ram_write),
              clk_i, rst_ni)

  // change detection, exact outside the commit cycle while the applied copies are in use
  `WCI_ASSERT(differs_current_a, state == ACO_OFF || tick_i.commit || differs_q == differs, clk_i,
              rst_ni)

  // pins and status
  `WCI_ASSERT_NEVER(data_without_enable_a, rcv_data_o && !rcv_en_o, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(busy_while_off_a, busy_o && state == ACO_OFF && !sample_i.valid && !overload,
                    clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(outputs_known_a, {rcv_data_o, rcv_en_o, busy_o, status_o, cfg_rsp_o}, clk_i,
                    rst_ni)
  `WCI_COVER(clip_c, clip_q, clk_i, rst_ni)
  `WCI_COVER(overflow_c, overflow_q, clk_i, rst_ni)

endmodule
