`include "wci_assert.svh"

module wci_arb
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic             clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t        tick_i,
    input  wci_arb_cfg_t     cfg_i,
    input  wci_tree_status_t tree_status_i,
    input  wci_vote_t        vote_i,
    output logic             vote_ready_o,
    output wci_strategy_t    strategy_o,
    output logic             busy_o
);

  localparam int unsigned FadeW = 8;
  localparam int unsigned StrategySelectW = $clog2(STRATEGY_COUNT);
  localparam int unsigned SumW = SCORE_SUM_W + 1;
  localparam int unsigned RemainderW = FadeW + 1;
  localparam int unsigned ShiftedW = FadeW + 2;
  localparam int unsigned DividerStepW = 4;
  localparam logic [BLEND_W-1:0] BlendFull = BLEND_W'(BLEND_FULL);
  localparam logic [ARB_FRAME_W-1:0] HeldMax = '1;
  localparam logic [ARB_CONFIRM_W-1:0] ConfirmMax = '1;
  localparam strategy_t StrategyMask = strategy_t'(STRATEGY_COUNT - 1);

  // strategy output
  strategy_t active_d, active_q;
  strategy_t previous_d, previous_q;
  logic fading_d, fading_q;
  logic [BLEND_W-1:0] blend_d, blend_q;

  // crossfade sequencer
  logic [ARB_FRAME_W-1:0] held_d, held_q;
  logic [FadeW-1:0] fade_k_d, fade_k_q;
  logic [RemainderW-1:0] fade_next_k;
  logic fade_end_d, fade_end_q;
  logic [BLEND_W-1:0] blend_next_d, blend_next_q;
  logic [DividerStepW-1:0] divider_step_d, divider_step_q;
  logic [RemainderW-1:0] divider_rem_d, divider_rem_q;
  logic [FadeW-1:0] divider_divisor_d, divider_divisor_q;
  logic [ShiftedW-1:0] divider_shifted;

  // request tracking and pending switch
  logic pending_d, pending_q;
  strategy_t target_d, target_q;
  logic fade_on_d, fade_on_q;
  logic request_valid_d, request_valid_q;
  strategy_t request_d, request_q;
  logic [ARB_CONFIRM_W-1:0] confirm_d, confirm_q;
  logic voted_d, voted_q;

  // token buckets
  logic [ARB_FRAME_W-1:0] refill_d, refill_q;
  logic [BUCKET_COUNT-1:0][ARB_TOKEN_W-1:0] tokens_d, tokens_q;

  // vote evaluation
  logic vote_take;
  wci_arb_request_e kind;
  strategy_t wanted;
  logic [StrategySelectW-1:0] active_select;
  logic [StrategySelectW-1:0] winner_select;
  logic [STRATEGY_COUNT-1:0][SCORE_SUM_W-1:0] vote_sum;
  logic [SCORE_SUM_W:0] active_sum;
  logic [SCORE_SUM_W:0] winner_sum;
  logic [ARB_CONFIRM_W-1:0] confirm_next;
  logic [ARB_FRAME_W-1:0] dwell_required;
  logic dwell_ok;
  logic token_ok;
  logic switch_now;

  assign vote_ready_o = rst_ni && !voted_q && !tick_i.frame_start;
  assign vote_take = vote_i.valid && vote_ready_o;

  // request
  assign active_select = active_q[StrategySelectW-1:0];
  assign winner_select = vote_i.winner[StrategySelectW-1:0];
  assign vote_sum = vote_i.sum;
  assign active_sum = SumW'(vote_sum[active_select]) + SumW'(cfg_i.margin);
  assign winner_sum = SumW'(vote_sum[winner_select]);

  always_comb begin
    kind   = ARB_REQUEST_NONE;
    wanted = active_q;
    if (cfg_i.override_enable) begin
      kind   = ARB_REQUEST_OVERRIDE;
      wanted = cfg_i.override_strategy & StrategyMask;
    end else if (tree_status_i.image_error || vote_i.error) begin
      kind   = ARB_REQUEST_FALLBACK;
      wanted = cfg_i.fallback & StrategyMask;
    end else if (vote_i.winner != active_q && winner_sum >= active_sum) begin
      kind   = ARB_REQUEST_TREE;
      wanted = vote_i.winner;
    end
    if (wanted == active_q) begin
      kind = ARB_REQUEST_NONE;
    end
  end

  // confirmation, dwell and token
  always_comb begin
    if (kind == ARB_REQUEST_NONE) begin
      confirm_next = '0;
    end else if (request_valid_q && request_q == wanted) begin
      confirm_next = (confirm_q == ConfirmMax) ? confirm_q : confirm_q + 1'b1;
    end else begin
      confirm_next = ARB_CONFIRM_W'(1);
    end
  end

  assign dwell_required = (cfg_i.dwell_frames > ARB_FRAME_W'(cfg_i.crossfade_frames)) ?
      cfg_i.dwell_frames : ARB_FRAME_W'(cfg_i.crossfade_frames);
  assign dwell_ok = held_q >= dwell_required;
  assign token_ok = tokens_q[vote_i.bucket] != '0;

  always_comb begin
    unique case (kind)
      ARB_REQUEST_TREE: switch_now = dwell_ok && confirm_next >= cfg_i.confirm_frames && token_ok;
      ARB_REQUEST_FALLBACK, ARB_REQUEST_OVERRIDE: switch_now = dwell_ok;
      default: switch_now = 1'b0;
    endcase
  end

  // vote and frame start updates
  assign divider_shifted = {divider_rem_q, 1'b0};

  always_comb begin
    active_d = active_q;
    previous_d = previous_q;
    fading_d = fading_q;
    blend_d = blend_q;
    held_d = held_q;
    fade_k_d = fade_k_q;
    fade_end_d = fade_end_q;
    blend_next_d = blend_next_q;
    divider_step_d = divider_step_q;
    divider_rem_d = divider_rem_q;
    divider_divisor_d = divider_divisor_q;
    pending_d = pending_q;
    target_d = target_q;
    fade_on_d = fade_on_q;
    request_valid_d = request_valid_q;
    request_d = request_q;
    confirm_d = confirm_q;
    voted_d = voted_q;
    refill_d = refill_q;
    tokens_d = tokens_q;
    fade_next_k = '0;

    // fraction divider, one quotient bit per cycle
    if (divider_step_q != '0) begin
      divider_step_d = divider_step_q - 1'b1;
      if (divider_shifted >= ShiftedW'(divider_divisor_q)) begin
        divider_rem_d = RemainderW'(divider_shifted - ShiftedW'(divider_divisor_q));
        blend_next_d  = {blend_next_q[BLEND_W-2:0], 1'b1};
      end else begin
        divider_rem_d = RemainderW'(divider_shifted);
        blend_next_d  = {blend_next_q[BLEND_W-2:0], 1'b0};
      end
    end

    if (vote_take) begin
      voted_d = 1'b1;
      if (switch_now) begin
        pending_d = 1'b1;
        target_d = wanted;
        fade_on_d = cfg_i.crossfade_frames != '0;
        request_valid_d = 1'b0;
        confirm_d = '0;
        if (kind == ARB_REQUEST_TREE) begin
          tokens_d[vote_i.bucket] = tokens_q[vote_i.bucket] - 1'b1;
        end
      end else begin
        request_valid_d = kind != ARB_REQUEST_NONE;
        request_d = wanted;
        confirm_d = confirm_next;
      end
    end

    if (tick_i.frame_start) begin
      // strategy
      if (pending_q) begin
        previous_d = active_q;
        active_d = target_q;
        held_d = ARB_FRAME_W'(1);
        fade_k_d = '0;
        fading_d = fade_on_q;
        blend_d = fade_on_q ? '0 : BlendFull;
      end else begin
        held_d = (held_q == HeldMax) ? held_q : held_q + 1'b1;
        if (fading_q) begin
          fade_k_d = fade_k_q + 1'b1;
          if (fade_end_q) begin
            fading_d = 1'b0;
            blend_d  = BlendFull;
          end else begin
            blend_d = blend_next_q;
          end
        end
      end
      pending_d = 1'b0;

      // refill
      if ({1'b0, refill_q} + 1'b1 >= {1'b0, cfg_i.refill_frames}) begin
        refill_d = '0;
        for (int b = 0; b < BUCKET_COUNT; b++) begin
          if (tokens_q[b] < cfg_i.bucket_depth) begin
            tokens_d[b] = tokens_q[b] + 1'b1;
          end
        end
      end else begin
        refill_d = refill_q + 1'b1;
      end

      voted_d = 1'b0;

      // next blend
      fade_next_k = {1'b0, fade_k_d} + 1'b1;
      if (fading_d) begin
        fade_end_d = fade_next_k >= RemainderW'(cfg_i.crossfade_frames);
        divider_step_d = fade_end_d ? '0 : DividerStepW'(FadeW);
        divider_rem_d = fade_next_k;
        divider_divisor_d = cfg_i.crossfade_frames;
        blend_next_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      previous_q <= '0;
      fading_q <= 1'b0;
      blend_q <= BlendFull;
      held_q <= '0;
      fade_k_q <= '0;
      fade_end_q <= 1'b0;
      blend_next_q <= '0;
      divider_step_q <= '0;
      divider_rem_q <= '0;
      divider_divisor_q <= '0;
      pending_q <= 1'b0;
      target_q <= '0;
      fade_on_q <= 1'b0;
      request_valid_q <= 1'b0;
      request_q <= '0;
      confirm_q <= '0;
      voted_q <= 1'b0;
      refill_q <= '0;
      tokens_q <= '0;
    end else begin
      active_q <= active_d;
      previous_q <= previous_d;
      fading_q <= fading_d;
      blend_q <= blend_d;
      held_q <= held_d;
      fade_k_q <= fade_k_d;
      fade_end_q <= fade_end_d;
      blend_next_q <= blend_next_d;
      divider_step_q <= divider_step_d;
      divider_rem_q <= divider_rem_d;
      divider_divisor_q <= divider_divisor_d;
      pending_q <= pending_d;
      target_q <= target_d;
      fade_on_q <= fade_on_d;
      request_valid_q <= request_valid_d;
      request_q <= request_d;
      confirm_q <= confirm_d;
      voted_q <= voted_d;
      refill_q <= refill_d;
      tokens_q <= tokens_d;
    end
  end

  assign strategy_o.active = active_q;
  assign strategy_o.previous = previous_q;
  assign strategy_o.fading = fading_q;
  assign strategy_o.blend = blend_q;

  assign busy_o = tick_i.frame_start || vote_take || divider_step_q != '0;

  // the other ticks, status bits and reserved fields are not used
  logic unused_inputs;
  assign unused_inputs = ^{
    tick_i.pdm,
    tick_i.tdm_bit,
    tick_i.link_bit,
    tick_i.sample,
    tick_i.boundary,
    tick_i.slot,
    tick_i.slot_frame,
    tick_i.commit,
    tick_i.wake,
    tick_i.asleep,
    tick_i.hop,
    tick_i.frame_id,
    tree_status_i.error_event,
    tree_status_i.active_image,
    tree_status_i.swap_pending,
    cfg_i.reserved_w2,
    cfg_i.reserved_w2b,
    cfg_i.reserved_w2c,
    cfg_i.reserved_w2d,
    cfg_i.reserved_w0,
    cfg_i.reserved_w0b,
    cfg_i.reserved_w0c
  };

`ifndef SYNTHESIS
  // dwell of the decision that made the pending switch
  logic [ARB_FRAME_W-1:0] required_q;
  always_ff @(posedge clk_i) begin
    if (vote_take && switch_now) begin
      required_q <= dwell_required;
    end
  end

  `WCI_ASSERT(switch_after_dwell_a, !(tick_i.frame_start && pending_q) || held_q >= required_q,
              clk_i, rst_ni)
  `WCI_ASSERT(switch_after_crossfade_a,
              !(tick_i.frame_start && pending_q) || !fading_q || fade_end_q, clk_i, rst_ni)
  `WCI_ASSERT(
      switch_has_token_a,
      !(vote_take && switch_now && kind == ARB_REQUEST_TREE) || tokens_q[vote_i.bucket] != '0,
      clk_i, rst_ni)

  // strategy and frame start at the previous edge
  wci_strategy_t strategy_last_q;
  logic frame_start_last_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strategy_last_q <= '{active: '0, previous: '0, fading: 1'b0, blend: BlendFull};
      frame_start_last_q <= 1'b0;
    end else begin
      strategy_last_q <= strategy_o;
      frame_start_last_q <= tick_i.frame_start;
    end
  end

  `WCI_ASSERT(strategy_at_frame_start_a, strategy_o == strategy_last_q || frame_start_last_q,
              clk_i, rst_ni)
  `WCI_ASSERT(blend_in_range_a, blend_q <= BlendFull, clk_i, rst_ni)
  `WCI_ASSERT(divider_idle_at_frame_start_a, !tick_i.frame_start || divider_step_q == '0, clk_i,
              rst_ni)
  `WCI_ASSERT_KNOWN(strategy_known_a, strategy_o, clk_i, rst_ni)
`endif

endmodule
