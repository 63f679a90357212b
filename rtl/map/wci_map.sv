`include "wci_assert.svh"

module wci_map
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic            clk_i,
    // the assertions sample rst_ni through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t       tick_i,
    input  wci_map_cfg_t    cfg_i,
    input  wci_strategy_t   strategy_i,
    input  wci_cfg_req_t    cfg_req_i,
    output wci_cfg_rsp_t    cfg_rsp_o,
    input  electrode_mask_t electrode_fault_i,
    output channel_mask_t   channel_mask_o,
    input  wci_sel_rec_t    sel_i,
    output logic            sel_ready_o,
    output wci_map_rec_t    map_o,
    input  logic            map_ready_i,
    output logic            busy_o
);

  localparam int unsigned MulAW = 20;
  localparam int unsigned MulBW = 18;
  localparam int unsigned ProductW = MulAW + MulBW;
  localparam int unsigned StrategyIndexW = $clog2(STRATEGY_COUNT);
  localparam int unsigned SegmentW = $clog2(CURVE_POINTS);
  localparam int unsigned SegmentLast = CURVE_POINTS - 1;
  localparam int unsigned BlendUnity = 256;
  localparam int unsigned VolumeW = 9;
  localparam int unsigned RangeW = 18;
  localparam int unsigned CodeShift = 24;
  localparam int unsigned BlendShift = 8;

  // multiplier schedule, in cycles after the record leaves the intake register
  localparam int unsigned MulLatency = 2;
  localparam int unsigned FadeActiveStage = 0;
  localparam int unsigned PreviousStage = 1;
  localparam int unsigned PlainActiveStage = 2;
  localparam int unsigned RangeStage = 3;
  localparam int unsigned BlendStage = 4;
  localparam int unsigned FinalStage = 7;
  localparam int unsigned LastStage = FinalStage + MulLatency;
  localparam int unsigned SlotW = FinalStage + 1;
  localparam logic [SlotW-1:0] PlainSlots = SlotW'((1 << PlainActiveStage) | (1 << RangeStage) |
                                                   (1 << FinalStage));
  localparam logic [SlotW-1:0] FadeSlots = SlotW'((1 << FadeActiveStage) | (1 << PreviousStage) |
                                                  (1 << RangeStage) | (1 << BlendStage) |
                                                  (1 << FinalStage));
  localparam int unsigned PlainInterval = 3;
  localparam int unsigned FadeInterval = 5;
  localparam int unsigned IntervalW = 3;

  // result ring
  localparam int unsigned TagW = 2;
  localparam int unsigned RingDepth = 1 << TagW;

  typedef logic [MAGNITUDE_W-1:0] magnitude_t;

  // active tables
  logic [STRATEGY_COUNT-1:0][CURVE_POINTS-1:0][MAGNITUDE_W-1:0] curve;
  logic [ELECTRODE_COUNT-1:0][CODE_W-1:0] threshold;
  logic [ELECTRODE_COUNT-1:0][CODE_W-1:0] comfort;
  logic [CHANNEL_COUNT-1:0][ELECTRODE_W-1:0] electrode_map;
  logic table_busy;

  // channel mask
  logic [31:0] electrode_bad;

  // intake
  logic alive_q;
  logic take;
  logic signed [LEVEL_W+1:0] offset_level;
  level_t clamped_level;
  level_t curve_input;
  logic [LEVEL_W-CURVE_SEGMENT_W-1:0] coarse_segment;
  logic [ELECTRODE_W-1:0] electrode;
  logic pulse;
  wci_map_rec_t record_d;

  // intake register
  logic intake_valid_q;
  logic pulse_q;
  logic fading_q;
  logic [StrategyIndexW-1:0] active_q;
  logic [StrategyIndexW-1:0] previous_q;
  wci_map_rec_t record_q;
  logic [SegmentW-1:0] segment_q;
  logic [CURVE_SEGMENT_W-1:0] fraction_q;
  logic [BLEND_W-1:0] blend_q;
  logic [VolumeW-1:0] volume_q;

  // dispatch
  logic [SlotW-1:0] slots;
  logic [FinalStage-1:0] reserved_q;
  logic [IntervalW-1:0] spacing_q;
  logic dispatch;
  logic pulse_dispatch;

  // record stages and shared operands
  logic [LastStage:1] stage_valid_q;
  logic [LastStage:1] stage_fading_q;
  logic [LastStage:1][TagW-1:0] stage_tag_q;
  logic [StrategyIndexW-1:0] lookup_strategy_q;
  logic [SegmentW-1:0] lookup_segment_q;
  logic [CURVE_SEGMENT_W-1:0] lookup_fraction_q;
  logic [ELECTRODE_W-1:0] range_electrode_q;
  logic [VolumeW-1:0] range_volume_q;
  logic [BLEND_W-1:0] blend_weight_q;
  magnitude_t magnitude_q;
  magnitude_t previous_magnitude_q;
  logic signed [RangeW-1:0] range_q;
  logic [CODE_W-1:0] threshold_q;

  // curve read
  logic [StrategyIndexW-1:0] read_strategy;
  logic [SegmentW-1:0] read_segment;
  logic [CURVE_SEGMENT_W-1:0] read_fraction;
  logic [SegmentW-1:0] upper_segment;
  magnitude_t point_low;
  magnitude_t point_high;

  // products
  logic fade_active_issue;
  logic previous_issue;
  logic plain_active_issue;
  logic range_issue;
  logic blend_issue;
  logic final_issue;
  logic [5:0] issue_request;
  logic mul_valid;
  logic signed [MulAW-1:0] mul_a;
  logic signed [MulBW-1:0] mul_b;
  wci_map_op_e issue_op;
  magnitude_t issue_addend;
  logic product_valid;
  logic signed [ProductW-1:0] product;
  wci_map_op_e [1:0] op_q;
  magnitude_t [1:0] addend_q;
  logic signed [ProductW-1:0] product_rounded;
  magnitude_t landing_value;
  logic final_landing;

  // result ring and output
  wci_map_rec_t [RingDepth-1:0] entry_q;
  logic [RingDepth-1:0] done_q;
  logic [TagW-1:0] write_ptr_q;
  logic [TagW-1:0] read_ptr_q;
  logic [TagW:0] count_q;
  logic retire;
  wci_map_rec_t out_q;

  wci_map_table u_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .commit_i   (tick_i.commit),
      .cfg_req_i  (cfg_req_i),
      .cfg_rsp_o  (cfg_rsp_o),
      .curve_o    (curve),
      .threshold_o(threshold),
      .comfort_o  (comfort),
      .electrode_o(electrode_map),
      .busy_o     (table_busy)
  );

  // channel mask through the active map, no clock needed
  assign electrode_bad = {
    {(32 - ELECTRODE_COUNT) {1'b1}}, electrode_fault_i | cfg_i.electrode_mask
  };

  for (genvar channel = 0; channel < CHANNEL_COUNT; channel++) begin : g_mask
    assign channel_mask_o[channel] = electrode_bad[electrode_map[channel]];
  end

  // intake, offset level and curve segment
  assign sel_ready_o = alive_q && (!intake_valid_q || dispatch);
  assign take = sel_i.valid && sel_ready_o;
  assign offset_level = $signed({2'b00, sel_i.level}) + (LEVEL_W + 2)'(cfg_i.sensitivity);

  always_comb begin
    if (offset_level < 0) begin
      clamped_level = '0;
    end else if (offset_level > (LEVEL_W + 2)'((1 << LEVEL_W) - 1)) begin
      clamped_level = '1;
    end else begin
      clamped_level = offset_level[LEVEL_W-1:0];
    end
  end

  assign curve_input = clamped_level - cfg_i.base_level;
  assign coarse_segment = curve_input[LEVEL_W-1:CURVE_SEGMENT_W];
  assign electrode = electrode_map[sel_i.channel];
  assign pulse = sel_i.present && clamped_level >= cfg_i.base_level &&
      32'(electrode) < ELECTRODE_COUNT;

  // output record without its code
  always_comb begin
    record_d = '0;
    record_d.valid = 1'b1;
    record_d.last = sel_i.last;
    record_d.channel = sel_i.channel;
    if (pulse) begin
      record_d.present   = 1'b1;
      record_d.electrode = electrode;
      record_d.zc_valid  = sel_i.zc_valid;
      record_d.zc_offset = sel_i.zc_offset;
    end
  end

  // ready stays low in reset and for the first edge after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
      pulse_q        <= 1'b0;
      fading_q       <= 1'b0;
      active_q       <= '0;
      previous_q     <= '0;
    end else if (take) begin
      intake_valid_q <= 1'b1;
      pulse_q        <= pulse;
      fading_q       <= strategy_i.fading;
      active_q       <= strategy_i.active[StrategyIndexW-1:0];
      previous_q     <= strategy_i.previous[StrategyIndexW-1:0];
    end else if (dispatch) begin
      intake_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      record_q <= record_d;
      if (32'(coarse_segment) >= SegmentLast) begin
        segment_q  <= SegmentW'(SegmentLast);
        fraction_q <= '0;
      end else begin
        segment_q  <= SegmentW'(coarse_segment);
        fraction_q <= curve_input[CURVE_SEGMENT_W-1:0];
      end
      blend_q  <= 32'(strategy_i.blend) > BlendUnity ? BLEND_W'(BlendUnity) : strategy_i.blend;
      volume_q <= VolumeW'(cfg_i.volume) + VolumeW'(cfg_i.volume[7]);
    end
  end

  // dispatch into the schedule
  // A record with a pulse waits until all its multiplier slots are free, and for the interval of
  // the previous one, so that a stream of records of one kind issues a product every cycle.
  assign slots = fading_q ? FadeSlots : PlainSlots;
  assign dispatch = intake_valid_q && count_q != (TagW + 1)'(RingDepth) &&
      (!pulse_q || (spacing_q == '0 && (slots[FinalStage-1:0] & reserved_q) == '0));
  assign pulse_dispatch = dispatch && pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      spacing_q  <= '0;
    end else begin
      reserved_q <= FinalStage'(({1'b0, reserved_q} | (pulse_dispatch ? slots : '0)) >> 1);
      if (pulse_dispatch) begin
        spacing_q <= IntervalW'(fading_q ? FadeInterval - 1 : PlainInterval - 1);
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
    end
  end

  // record stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= '0;
      stage_fading_q <= '0;
      stage_tag_q    <= '0;
    end else begin
      stage_valid_q  <= {stage_valid_q[LastStage-1:1], pulse_dispatch};
      stage_fading_q <= {stage_fading_q[LastStage-1:1], fading_q};
      stage_tag_q    <= {stage_tag_q[LastStage-1:1], write_ptr_q};
    end
  end

  // Each operand register is loaded when its record is dispatched or its product lands, and is
  // read before the next record can overwrite it, because records with a pulse are dispatched at
  // least PlainInterval cycles apart and FadeInterval apart next to a crossfade record.
  always_ff @(posedge clk_i) begin
    if (pulse_dispatch) begin
      lookup_strategy_q <= fading_q ? previous_q : active_q;
      lookup_segment_q  <= segment_q;
      lookup_fraction_q <= fraction_q;
      range_electrode_q <= record_q.electrode;
      range_volume_q    <= volume_q;
      blend_weight_q    <= blend_q;
    end
  end

  // issue slot owners
  assign fade_active_issue = pulse_dispatch && fading_q;
  assign previous_issue = stage_valid_q[PreviousStage] && stage_fading_q[PreviousStage];
  assign plain_active_issue = stage_valid_q[PlainActiveStage] && !stage_fading_q[PlainActiveStage];
  assign range_issue = stage_valid_q[RangeStage];
  assign blend_issue = stage_valid_q[BlendStage] && stage_fading_q[BlendStage];
  assign final_issue = stage_valid_q[FinalStage];
  assign issue_request = {
    final_issue, blend_issue, range_issue, plain_active_issue, previous_issue, fade_active_issue
  };

  // curve points around the segment
  always_comb begin
    if (previous_issue || plain_active_issue) begin
      read_strategy = lookup_strategy_q;
      read_segment  = lookup_segment_q;
      read_fraction = lookup_fraction_q;
    end else begin
      read_strategy = active_q;
      read_segment  = segment_q;
      read_fraction = fraction_q;
    end
  end

  assign upper_segment = 32'(read_segment) == SegmentLast ? read_segment : read_segment + 1'b1;
  assign point_low = curve[read_strategy][read_segment];
  assign point_high = curve[read_strategy][upper_segment];

  // multiplier operands and addend
  always_comb begin
    mul_valid    = 1'b1;
    mul_a        = '0;
    mul_b        = '0;
    issue_op     = MAP_OP_ACTIVE;
    issue_addend = '0;
    if (fade_active_issue || previous_issue || plain_active_issue) begin
      mul_a        = MulAW'($signed({1'b0, point_high}) - $signed({1'b0, point_low}));
      mul_b        = MulBW'(read_fraction);
      issue_op     = previous_issue ? MAP_OP_PREVIOUS : MAP_OP_ACTIVE;
      issue_addend = point_low;
    end else if (range_issue) begin
      mul_a = MulAW'($signed({1'b0, comfort[range_electrode_q]}) -
                     $signed({1'b0, threshold[range_electrode_q]}));
      mul_b = MulBW'(range_volume_q);
      issue_op = MAP_OP_RANGE;
      issue_addend = MAGNITUDE_W'(threshold[range_electrode_q]);
    end else if (blend_issue) begin
      mul_a = MulAW'($signed({1'b0, magnitude_q}) - $signed({1'b0, previous_magnitude_q}));
      mul_b = MulBW'(blend_weight_q);
      issue_op = MAP_OP_BLEND;
      issue_addend = previous_magnitude_q;
    end else if (final_issue) begin
      mul_a        = MulAW'(magnitude_q);
      mul_b        = range_q;
      issue_op     = MAP_OP_FINAL;
      issue_addend = MAGNITUDE_W'(threshold_q);
    end else begin
      mul_valid = 1'b0;
    end
  end

  wci_mul #(
      .A_WIDTH(MulAW),
      .B_WIDTH(MulBW)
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
      op_q <= {MAP_OP_ACTIVE, MAP_OP_ACTIVE};
    end else begin
      if (mul_valid) begin
        op_q[0] <= issue_op;
      end
      op_q[1] <= op_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      addend_q[0] <= issue_addend;
    end
    addend_q[1] <= addend_q[0];
  end

  // round each product for its operation
  always_comb begin
    unique case (op_q[1])
      MAP_OP_ACTIVE, MAP_OP_PREVIOUS:
      product_rounded = (product + ProductW'(1 << (CURVE_SEGMENT_W - 1))) >>> CURVE_SEGMENT_W;
      MAP_OP_BLEND: product_rounded = (product + ProductW'(1 << (BlendShift - 1))) >>> BlendShift;
      MAP_OP_FINAL: product_rounded = (product + ProductW'(1 << (CodeShift - 1))) >>> CodeShift;
      default: product_rounded = product;
    endcase
  end

  assign landing_value = addend_q[1] + MAGNITUDE_W'(product_rounded);
  assign final_landing = product_valid && op_q[1] == MAP_OP_FINAL;

  // products land in the operand registers
  always_ff @(posedge clk_i) begin
    if (product_valid) begin
      unique case (op_q[1])
        MAP_OP_ACTIVE, MAP_OP_BLEND: magnitude_q <= landing_value;
        MAP_OP_PREVIOUS:             previous_magnitude_q <= landing_value;
        MAP_OP_RANGE: begin
          range_q     <= RangeW'(product);
          threshold_q <= addend_q[1][CODE_W-1:0];
        end
        default:                     ;
      endcase
    end
  end

  // result ring in dispatch order
  assign retire = count_q != '0 && done_q[read_ptr_q] && (!out_q.valid || map_ready_i);

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < RingDepth; entry++) begin
      if (dispatch && write_ptr_q == TagW'(entry)) begin
        entry_q[entry] <= record_q;
      end
      if (final_landing && stage_tag_q[LastStage] == TagW'(entry)) begin
        entry_q[entry].code <= landing_value[CODE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      for (int entry = 0; entry < RingDepth; entry++) begin
        if (dispatch && write_ptr_q == TagW'(entry)) begin
          done_q[entry] <= !pulse_q;
        end
        if (final_landing && stage_tag_q[LastStage] == TagW'(entry)) begin
          done_q[entry] <= 1'b1;
        end
      end
      if (dispatch) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (retire) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (TagW + 1)'(dispatch) - (TagW + 1)'(retire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (retire) begin
      out_q <= entry_q[read_ptr_q];
    end else if (map_ready_i) begin
      out_q.valid <= 1'b0;
    end
  end

  assign map_o = out_q;

  logic unused_bits;
  assign unused_bits = ^{
    tick_i.pdm,
    tick_i.tdm_bit,
    tick_i.link_bit,
    tick_i.sample,
    tick_i.boundary,
    tick_i.frame_start,
    tick_i.slot,
    tick_i.slot_frame,
    tick_i.wake,
    tick_i.asleep,
    tick_i.hop,
    tick_i.frame_id,
    cfg_i.reserved_w2,
    cfg_i.reserved_w1,
    cfg_i.reserved_w0,
    cfg_i.reserved_w0b
  };

  assign busy_o = !alive_q || sel_i.valid || intake_valid_q || stage_valid_q != '0 ||
      (count_q != '0 && !out_q.valid) || (out_q.valid && map_ready_i) || table_busy;

  `WCI_ASSERT_HANDSHAKE(sel_handshake_a, sel_i.valid, sel_ready_o, sel_i, clk_i, rst_ni)
  `WCI_ASSERT_HANDSHAKE(map_handshake_a, map_o.valid, map_ready_i, map_o, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(map_valid_known_a, {map_o.valid, sel_ready_o, busy_o, channel_mask_o}, clk_i,
                    rst_ni)
  `WCI_ASSERT(channel_in_range_a, !take || 32'(sel_i.channel) < CHANNEL_COUNT, clk_i, rst_ni)
  `WCI_ASSERT(one_product_per_slot_a, $onehot0(issue_request), clk_i, rst_ni)
  `WCI_ASSERT(slots_reserved_a, reserved_q[0] == |issue_request[5:1], clk_i, rst_ni)
  `WCI_ASSERT(final_in_order_a, final_landing == stage_valid_q[LastStage], clk_i, rst_ni)
  `WCI_ASSERT_NEVER(final_twice_a, final_landing && done_q[stage_tag_q[LastStage]], clk_i, rst_ni)
  `WCI_ASSERT(ring_count_a, count_q <= (TagW + 1)'(RingDepth), clk_i, rst_ni)
  `WCI_ASSERT(schedule_idle_a, stage_valid_q != '0 || (reserved_q == '0 && spacing_q == '0), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // shared operand registers and the code range
  logic operand_overlap;
  logic code_overflow;

  assign operand_overlap = pulse_dispatch && (stage_valid_q[PlainActiveStage:1] != '0 ||
      (fading_q && stage_valid_q[BlendStage:RangeStage] != '0) ||
      (stage_valid_q[BlendStage:RangeStage] & stage_fading_q[BlendStage:RangeStage]) != '0);
  assign code_overflow = final_landing &&
      (product_rounded > ProductW'(255) || product_rounded < -ProductW'(255));

  `WCI_ASSERT_NEVER(operand_overlap_a, operand_overlap, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(code_overflow_a, code_overflow, clk_i, rst_ni)
`endif

endmodule
