`include "wci_assert.svh"

module wci_sel_zc
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                                         clk_i,
    // the assertions sample rst_ni through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t                                    tick_i,
    input  logic         [ZC_CHANNELS-1:0]               zc_enable_i,
    input  wci_cfg_req_t                                 cfg_req_i,
    output wci_cfg_rsp_t                                 cfg_rsp_o,
    input  wci_sample_t                                  sample_i,
    output logic         [ZC_CHANNELS-1:0]               zc_valid_o,
    output logic         [ZC_CHANNELS-1:0][OFFSET_W-1:0] zc_offset_o,
    output logic                                         busy_o
);

  localparam int unsigned ProductW = SAMPLE_W + ZC_COEF_W;
  localparam int unsigned AccW = ProductW + 3;
  localparam int unsigned ChannelIndexW = $clog2(ZC_CHANNELS);
  localparam int unsigned TermIndexW = 3;
  localparam logic signed [SAMPLE_W-1:0] SampleMax = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SampleMin = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic [OFFSET_W-1:0] TicksPerSample = OFFSET_W'(TICKS_PER_SAMPLE);
  localparam int unsigned AccLowW = 21;
  localparam int unsigned AccHighW = AccW - AccLowW;
  localparam logic [AccLowW-1:0] RoundHalf = AccLowW'(1 << (ZC_COEF_FRAC - 1));

  typedef logic signed [ZC_COEF_W-1:0] coef_t;

  // configuration bus
  logic request;
  logic address_hit;
  logic [ChannelIndexW-1:0] address_channel;
  logic [TermIndexW-1:0] address_term;
  logic table_write;
  logic ack_q;
  logic error_q;
  logic [APB_DATA_W-1:0] rdata_q;
  logic dirty_q;

  // coefficient copies
  coef_t pending[ZC_CHANNELS][ZC_TERMS];
  coef_t active_q[ZC_CHANNELS][ZC_TERMS];
  logic [ZC_CHANNELS-1:0][ZC_TERMS-1:0] pending_clk;
  logic active_clk;
  logic swap;

  // filter state
  logic process_sample;
  logic clear_state;
  logic awake_boundary;
  logic signed [SAMPLE_W-1:0] x_q[3];
  logic signed [SAMPLE_W-1:0] y1_q[ZC_CHANNELS];
  logic signed [SAMPLE_W-1:0] y2_q[ZC_CHANNELS];

  // issue sequencer
  logic issuing_q;
  logic [ChannelIndexW-1:0] issue_channel_q;
  logic [TermIndexW-1:0] issue_term_q;
  logic issue_last;
  logic mul_valid;
  logic mul_pending_q;
  logic signed [SAMPLE_W-1:0] mul_a;
  coef_t mul_b;
  logic product_valid;
  logic signed [ProductW-1:0] product;
  logic [2:0][ChannelIndexW-1:0] tag_channel_q;
  logic [2:0][TermIndexW-1:0] tag_term_q;
  logic [ChannelIndexW-1:0] result_channel;
  logic [TermIndexW-1:0] result_term;

  // accumulation in two halves
  logic subtract;
  logic [AccW-1:0] addend;
  logic [AccLowW-1:0] low_base;
  logic [AccLowW:0] low_sum;
  logic [AccLowW-1:0] acc_low_q;
  logic carry_q;
  logic [AccHighW-1:0] addend_high_q;
  logic high_valid_q;
  logic [AccHighW-1:0] high_base;
  logic [AccHighW-1:0] high_sum;
  logic [AccHighW-1:0] acc_high_q;
  logic signed [AccW-1:0] acc_total;
  logic signed [AccW-ZC_COEF_FRAC-1:0] acc_scaled;
  logic [AccW-ZC_COEF_FRAC-SAMPLE_W:0] clamp_bits;
  logic acc_overflow;
  logic signed [SAMPLE_W-1:0] y_new;
  logic crossing;

  // hop timing
  logic [OFFSET_W-1:0] hop_ticks;
  logic stamp_in_hop;
  logic [OFFSET_W-1:0] hop_offset_q;
  logic [OFFSET_W-1:0] sample_offset_q;
  logic hop_full_q;
  logic [ZC_CHANNELS-1:0] found_q;
  logic [ZC_CHANNELS-1:0][OFFSET_W-1:0] found_offset_q;
  logic [ZC_CHANNELS-1:0] zc_valid_q;
  logic [ZC_CHANNELS-1:0][OFFSET_W-1:0] zc_offset_q;

  // configuration bus decode
  assign request = cfg_req_i.valid && !ack_q;
  assign address_hit = cfg_req_i.addr[CFG_ADDR_W-1:ChannelIndexW+TermIndexW] == '0 &&
      32'(cfg_req_i.addr[TermIndexW-1:0]) < ZC_TERMS;
  assign address_channel = cfg_req_i.addr[ChannelIndexW+TermIndexW-1:TermIndexW];
  assign address_term = cfg_req_i.addr[TermIndexW-1:0];
  // write in the ack cycle, so a commit in that cycle still copies the old coefficient
  assign table_write = ack_q && cfg_req_i.valid && cfg_req_i.write && address_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= request;
      if (request) begin
        error_q <= !address_hit;
        rdata_q <= '0;
        if (address_hit && !cfg_req_i.write) begin
          rdata_q <= APB_DATA_W'(pending[address_channel][address_term]);
        end
      end
    end
  end

  assign cfg_rsp_o = '{ack: ack_q, error: error_q, rdata: rdata_q};

  // pending copy, one gated row per coefficient
  for (genvar channel = 0; channel < ZC_CHANNELS; channel++) begin : g_channel
    for (genvar term = 0; term < ZC_TERMS; term++) begin : g_term
      wci_clock_gate u_row_gate (
          .clk_i(clk_i),
          .enable_i     (table_write && address_channel == ChannelIndexW'(channel) &&
                         address_term == TermIndexW'(term)),
          .test_enable_i(1'b0),
          .gated_clk_o(pending_clk[channel][term])
      );

      coef_t row_q;

      always_ff @(posedge pending_clk[channel][term] or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else begin
          row_q <= cfg_req_i.wdata[ZC_COEF_W-1:0];
        end
      end

      assign pending[channel][term] = row_q;
    end
  end

  // active copy, loaded at a commit that follows a write
  assign swap = tick_i.commit && dirty_q;

  wci_clock_gate u_active_gate (
      .clk_i        (clk_i),
      .enable_i     (swap),
      .test_enable_i(1'b0),
      .gated_clk_o  (active_clk)
  );

  always_ff @(posedge active_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int channel = 0; channel < ZC_CHANNELS; channel++) begin
        for (int term = 0; term < ZC_TERMS; term++) begin
          active_q[channel][term] <= '0;
        end
      end
    end else begin
      active_q <= pending;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= 1'b0;
    end else if (table_write) begin
      dirty_q <= 1'b1;
    end else if (tick_i.commit) begin
      dirty_q <= 1'b0;
    end
  end

  // sample intake
  assign process_sample = sample_i.valid && !tick_i.asleep && zc_enable_i != '0;
  assign clear_state = tick_i.commit || tick_i.wake;
  assign awake_boundary = tick_i.boundary && !tick_i.asleep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < 3; tap++) begin
        x_q[tap] <= '0;
      end
    end else if (clear_state) begin
      for (int tap = 0; tap < 3; tap++) begin
        x_q[tap] <= '0;
      end
    end else if (process_sample) begin
      x_q[0] <= sample_i.value;
      x_q[1] <= x_q[0];
      x_q[2] <= x_q[1];
    end
  end

  // issue sequencer, one product per cycle over every channel and term
  assign issue_last = issue_channel_q == ChannelIndexW'(ZC_CHANNELS - 1) &&
      issue_term_q == TermIndexW'(ZC_TERMS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q       <= 1'b0;
      issue_channel_q <= '0;
      issue_term_q    <= '0;
    end else if (process_sample) begin
      issuing_q       <= 1'b1;
      issue_channel_q <= '0;
      issue_term_q    <= '0;
    end else if (issuing_q) begin
      if (issue_last) begin
        issuing_q <= 1'b0;
      end
      if (issue_term_q == TermIndexW'(ZC_TERMS - 1)) begin
        issue_term_q    <= '0;
        issue_channel_q <= issue_channel_q + 1'b1;
      end else begin
        issue_term_q <= issue_term_q + 1'b1;
      end
    end
  end

  assign mul_valid = issuing_q && zc_enable_i[issue_channel_q];
  assign mul_b = active_q[issue_channel_q][issue_term_q];

  always_comb begin
    unique case (wci_zc_term_e'(issue_term_q))
      ZC_TERM_X0: mul_a = x_q[0];
      ZC_TERM_X1: mul_a = x_q[1];
      ZC_TERM_X2: mul_a = x_q[2];
      ZC_TERM_Y1: mul_a = y1_q[issue_channel_q];
      ZC_TERM_Y2: mul_a = y2_q[issue_channel_q];
      default:    mul_a = '0;
    endcase
  end

  wci_mul #(
      .A_WIDTH(SAMPLE_W),
      .B_WIDTH(ZC_COEF_W)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (mul_valid),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .valid_o  (product_valid),
      .product_o(product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_pending_q <= 1'b0;
    end else begin
      mul_pending_q <= mul_valid;
    end
  end

  // product tags, aligned with valid_o and then with the upper half
  always_ff @(posedge clk_i) begin
    tag_channel_q <= {tag_channel_q[1:0], issue_channel_q};
    tag_term_q    <= {tag_term_q[1:0], issue_term_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
    end else begin
      high_valid_q <= product_valid;
    end
  end

  assign result_channel = tag_channel_q[2];
  assign result_term = tag_term_q[2];

  // The sum is split into two halves with a registered carry, to keep the 41-bit add
  // out of a single cycle. The first term brings the rounding half.
  assign subtract = wci_zc_term_e'(tag_term_q[1]) == ZC_TERM_Y1 ||
      wci_zc_term_e'(tag_term_q[1]) == ZC_TERM_Y2;
  assign addend = AccW'(product) ^ {AccW{subtract}};
  assign low_base = wci_zc_term_e'(tag_term_q[1]) == ZC_TERM_X0 ? RoundHalf : acc_low_q;
  assign low_sum = {1'b0, low_base} + {1'b0, addend[AccLowW-1:0]} + (AccLowW + 1)'(subtract);

  always_ff @(posedge clk_i) begin
    if (product_valid) begin
      acc_low_q     <= low_sum[AccLowW-1:0];
      carry_q       <= low_sum[AccLowW];
      addend_high_q <= addend[AccW-1:AccLowW];
    end
  end

  // upper half, one cycle later
  assign high_base = wci_zc_term_e'(result_term) == ZC_TERM_X0 ? '0 : acc_high_q;
  assign high_sum  = high_base + addend_high_q + AccHighW'(carry_q);
  assign acc_total = {high_sum, acc_low_q};

  always_ff @(posedge clk_i) begin
    if (high_valid_q) begin
      acc_high_q <= high_sum;
    end
  end

  // clamp to the sample range
  assign acc_scaled   = acc_total[AccW-1:ZC_COEF_FRAC];
  assign clamp_bits   = acc_scaled[AccW-ZC_COEF_FRAC-1:SAMPLE_W-1];
  assign acc_overflow = !(&clamp_bits || !(|clamp_bits));

  always_comb begin
    if (acc_overflow) begin
      y_new = acc_total[AccW-1] ? SampleMin : SampleMax;
    end else begin
      y_new = acc_scaled[SAMPLE_W-1:0];
    end
  end

  assign crossing = y1_q[result_channel] < 0 && y_new >= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int channel = 0; channel < ZC_CHANNELS; channel++) begin
        y1_q[channel] <= '0;
        y2_q[channel] <= '0;
      end
    end else if (clear_state) begin
      for (int channel = 0; channel < ZC_CHANNELS; channel++) begin
        y1_q[channel] <= '0;
        y2_q[channel] <= '0;
      end
    end else if (high_valid_q && result_term == TermIndexW'(ZC_TERMS - 1)) begin
      y1_q[result_channel] <= y_new;
      y2_q[result_channel] <= y1_q[result_channel];
    end
  end

  // A coarse step lengthens the interval past hop samples. The stamp stops at the hop length, so
  // it never wraps, and a crossing in the added samples is not recorded.
  assign hop_ticks = OFFSET_W'({tick_i.hop, 7'b0} - {5'b0, tick_i.hop, 2'b0} + {7'b0, tick_i.hop});
  assign stamp_in_hop = sample_offset_q < hop_ticks;

  // crossings of the running hop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hop_offset_q    <= '0;
      sample_offset_q <= '0;
      hop_full_q      <= 1'b0;
      found_q         <= '0;
      found_offset_q  <= '0;
    end else begin
      if (process_sample) begin
        sample_offset_q <= hop_offset_q;
        if (hop_offset_q < hop_ticks) hop_offset_q <= hop_offset_q + TicksPerSample;
      end
      if (high_valid_q && result_term == TermIndexW'(ZC_TERMS - 1) && crossing && stamp_in_hop &&
          !found_q[result_channel]) begin
        found_q[result_channel]        <= 1'b1;
        found_offset_q[result_channel] <= sample_offset_q;
      end
      if (awake_boundary) begin
        hop_offset_q <= '0;
        found_q      <= '0;
      end
      if (awake_boundary || clear_state) begin
        hop_full_q <= awake_boundary && !clear_state;
      end
    end
  end

  // hand the finished hop to the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zc_valid_q  <= '0;
      zc_offset_q <= '0;
    end else if (awake_boundary) begin
      for (int channel = 0; channel < ZC_CHANNELS; channel++) begin
        zc_valid_q[channel]  <= found_q[channel] && hop_full_q;
        zc_offset_q[channel] <= found_q[channel] && hop_full_q ? found_offset_q[channel] : '0;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{
    tick_i.pdm,
    tick_i.tdm_bit,
    tick_i.link_bit,
    tick_i.sample,
    tick_i.frame_start,
    tick_i.slot,
    tick_i.slot_frame,
    tick_i.frame_id,
    acc_total[ZC_COEF_FRAC-1:0]
  };

  assign zc_valid_o = zc_valid_q;
  assign zc_offset_o = zc_offset_q;

  assign busy_o = cfg_req_i.valid || ack_q || swap || process_sample || issuing_q ||
      product_valid || high_valid_q || mul_pending_q || awake_boundary || tick_i.wake;

  `WCI_ASSERT_NEVER(sample_while_issuing_a, process_sample && issuing_q, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(boundary_while_filtering_a,
                    awake_boundary && (issuing_q || product_valid || high_valid_q), clk_i, rst_ni)
  `WCI_ASSERT(stamp_bounded_a, hop_offset_q <= OFFSET_W'(TICKS_PER_SAMPLE * HOP_MAX), clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(response_known_a, {ack_q, zc_valid_q}, clk_i, rst_ni)

endmodule
