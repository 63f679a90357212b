`include "wci_assert.svh"

module wci_tree
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic             clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t        tick_i,
    input  wci_tree_cfg_t    cfg_i,
    input  wci_command_t     command_i,
    input  wci_cfg_req_t     cfg_req_i,
    output wci_cfg_rsp_t     cfg_rsp_o,
    input  wci_plane_t       plane_i,
    output logic             plane_ready_o,
    output wci_vote_t        vote_o,
    input  logic             vote_ready_i,
    output wci_tree_status_t status_o,
    output logic             busy_o
);

  localparam int unsigned TreeIndexW = 3;
  localparam int unsigned HostNodeW = 8;
  localparam int unsigned TreeSelectW = $clog2(TREE_COUNT);
  localparam int unsigned StrategySelectW = $clog2(STRATEGY_COUNT);
  localparam int unsigned ParityBit = TREE_WORD_W - 1;
  localparam int unsigned LeafBit = TREE_WORD_W - 2;
  localparam int unsigned ThresholdLsb = NODE_INDEX_W;
  localparam int unsigned FeatureLsb = NODE_INDEX_W + FEATURE_W;
  localparam int unsigned ScoresW = SCORE_W * STRATEGY_COUNT;

  wci_tree_state_e state_d, state_q;
  feature_t [FEATURE_COUNT-1:0] feature_q;

  logic plane_take;
  logic start;

  // engines
  logic [TREE_COUNT-1:0] engine_host_enable;
  logic [TREE_COUNT-1:0] engine_traversing;
  logic [TREE_COUNT-1:0] engine_done;
  logic [TREE_COUNT-1:0] engine_error;
  wci_tree_scores_t [TREE_COUNT-1:0] engine_scores;
  logic [TREE_COUNT-1:0][BUCKET_W-1:0] engine_bucket;
  logic [TREE_COUNT-1:0][TREE_WORD_W-1:0] engine_rdata;

  // host access decode
  logic [TreeIndexW-1:0] req_tree;
  logic req_image;
  logic [HostNodeW-1:0] req_node;
  logic [TreeSelectW-1:0] req_select;
  logic req_tree_exists;
  logic req_node_exists;
  logic req_blocked;
  logic req_decide;
  logic req_error;
  logic [NODE_INDEX_W:0] host_addr;
  logic [TREE_WORD_W-1:0] host_wdata;
  logic ack_q;
  logic ack_error_q;
  logic ack_read_q;
  logic [TreeSelectW-1:0] ack_select_q;
  logic [TREE_WORD_W-1:0] read_word;

  // vote
  logic [STRATEGY_COUNT-1:0][SCORE_SUM_W-1:0] sum_d, sum_q;
  logic error_any_q;
  strategy_t winner_d, winner_q;
  logic [TreeSelectW-1:0] decider;
  logic [BUCKET_W-1:0] bucket_q;

  // status
  logic active_image_d, active_image_q;
  logic swap_pending_d, swap_pending_q;
  logic swap_now;
  logic image_error_d, image_error_q;
  logic error_event_q;

  // feature planes
  assign plane_ready_o = rst_ni && state_q == TREE_COLLECT;
  assign plane_take = plane_i.valid && plane_ready_o;
  assign start = plane_take && plane_i.last;

  always_ff @(posedge clk_i) begin
    if (plane_take) begin
      for (int i = 0; i < FEATURE_COUNT; i++) begin
        feature_q[i] <= {feature_q[i][FEATURE_W-2:0], plane_i.bits[i]};
      end
    end
  end

  // host request decode
  assign req_tree = cfg_req_i.addr[CFG_ADDR_W-1-:TreeIndexW];
  assign req_image = cfg_req_i.addr[HostNodeW];
  assign req_node = cfg_req_i.addr[HostNodeW-1:0];
  assign req_select = req_tree[TreeSelectW-1:0];
  assign req_tree_exists = 32'(req_tree) < TREE_COUNT;
  assign req_node_exists = 32'(req_node) < TREE_NODES;
  assign req_blocked = req_tree_exists && engine_traversing[req_select];
  assign req_decide = cfg_req_i.valid && !ack_q && !req_blocked;
  assign req_error = !req_tree_exists || !req_node_exists
      || (cfg_req_i.write && req_image == active_image_q);
  assign host_addr = {req_image, req_node[NODE_INDEX_W-1:0]};
  assign host_wdata = to_stored(cfg_req_i.wdata);

  always_comb begin
    engine_host_enable = '0;
    if (req_decide && !req_error) begin
      engine_host_enable[req_select] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      ack_error_q <= 1'b0;
      ack_read_q <= 1'b0;
      ack_select_q <= '0;
    end else begin
      ack_q <= req_decide;
      ack_error_q <= req_decide && req_error;
      ack_read_q <= req_decide && !req_error && !cfg_req_i.write;
      if (req_decide) begin
        ack_select_q <= req_select;
      end
    end
  end

  assign read_word = engine_rdata[ack_select_q];
  assign cfg_rsp_o.ack = ack_q;
  assign cfg_rsp_o.error = ack_error_q;
  assign cfg_rsp_o.rdata = ack_read_q ? to_host(read_word) : '0;

  // host word to stored word, parity generated here
  function automatic logic [TREE_WORD_W-1:0] to_stored(logic [APB_DATA_W-1:0] word);
    logic [TREE_WORD_W-1:0] stored;
    stored = '0;
    stored[LeafBit] = word[TREE_HOST_LEAF];
    if (word[TREE_HOST_LEAF]) begin
      stored[ScoresW-1:0] = word[ScoresW-1:0];
      stored[ScoresW+:BUCKET_W] = word[TREE_HOST_BUCKET_LSB+:BUCKET_W];
    end else begin
      stored[NODE_INDEX_W-1:0] = word[NODE_INDEX_W-1:0];
      stored[ThresholdLsb+:FEATURE_W] = word[TREE_HOST_THRESHOLD_LSB+:FEATURE_W];
      stored[FeatureLsb+:FEATURE_INDEX_W] = word[TREE_HOST_FEATURE_LSB+:FEATURE_INDEX_W];
    end
    stored[ParityBit] = ^stored[ParityBit-1:0];
    return stored;
  endfunction

  function automatic logic [APB_DATA_W-1:0] to_host(logic [TREE_WORD_W-1:0] stored);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[TREE_HOST_PARITY] = stored[ParityBit];
    word[TREE_HOST_LEAF] = stored[LeafBit];
    if (stored[LeafBit]) begin
      word[ScoresW-1:0] = stored[ScoresW-1:0];
      word[TREE_HOST_BUCKET_LSB+:BUCKET_W] = stored[ScoresW+:BUCKET_W];
    end else begin
      word[NODE_INDEX_W-1:0] = stored[NODE_INDEX_W-1:0];
      word[TREE_HOST_THRESHOLD_LSB+:FEATURE_W] = stored[ThresholdLsb+:FEATURE_W];
      word[TREE_HOST_FEATURE_LSB+:FEATURE_INDEX_W] = stored[FeatureLsb+:FEATURE_INDEX_W];
    end
    return word;
  endfunction

  for (genvar tree = 0; tree < TREE_COUNT; tree++) begin : g_engine
    wci_tree_engine u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start),
        .enable_i     (cfg_i.tree_enable[tree]),
        .image_i      (active_image_q),
        .features_i   (feature_q),
        .host_enable_i(engine_host_enable[tree]),
        .host_write_i (cfg_req_i.write),
        .host_addr_i  (host_addr),
        .host_wdata_i (host_wdata),
        .host_rdata_o (engine_rdata[tree]),
        .traversing_o (engine_traversing[tree]),
        .done_o       (engine_done[tree]),
        .error_o      (engine_error[tree]),
        .scores_o     (engine_scores[tree]),
        .bucket_o     (engine_bucket[tree])
    );
  end

  // per-strategy sums
  always_comb begin
    sum_d = '0;
    for (int s = 0; s < STRATEGY_COUNT; s++) begin
      for (int t = 0; t < TREE_COUNT; t++) begin
        sum_d[s] = sum_d[s] + SCORE_SUM_W'(engine_scores[t][s]);
      end
    end
  end

  // winner, ties to the lower strategy
  always_comb begin
    logic [SCORE_SUM_W-1:0] value[1:2*STRATEGY_COUNT-1];
    strategy_t index[1:2*STRATEGY_COUNT-1];
    for (int s = 0; s < STRATEGY_COUNT; s++) begin
      value[STRATEGY_COUNT+s] = sum_q[s];
      index[STRATEGY_COUNT+s] = strategy_t'(s);
    end
    for (int n = STRATEGY_COUNT - 1; n >= 1; n--) begin
      if (value[2*n+1] > value[2*n]) begin
        value[n] = value[2*n+1];
        index[n] = index[2*n+1];
      end else begin
        value[n] = value[2*n];
        index[n] = index[2*n];
      end
    end
    winner_d = index[1];
  end

  // deciding tree, ties to the lower tree
  always_comb begin
    logic [SCORE_W-1:0] value[1:2*TREE_COUNT-1];
    logic [TreeSelectW-1:0] index[1:2*TREE_COUNT-1];
    for (int t = 0; t < TREE_COUNT; t++) begin
      value[TREE_COUNT+t] = engine_scores[t][winner_q[StrategySelectW-1:0]];
      index[TREE_COUNT+t] = TreeSelectW'(t);
    end
    for (int n = TREE_COUNT - 1; n >= 1; n--) begin
      if (value[2*n+1] > value[2*n]) begin
        value[n] = value[2*n+1];
        index[n] = index[2*n+1];
      end else begin
        value[n] = value[2*n];
        index[n] = index[2*n];
      end
    end
    decider = index[1];
  end

  // frame sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TREE_COLLECT: if (start) state_d = TREE_RUN;
      TREE_RUN: if (&engine_done) state_d = TREE_SUM;
      TREE_SUM: state_d = TREE_RANK;
      TREE_RANK: state_d = TREE_VOTE;
      TREE_VOTE: if (vote_ready_i) state_d = TREE_COLLECT;
      default: state_d = TREE_COLLECT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TREE_COLLECT;
      sum_q <= '0;
      error_any_q <= 1'b0;
      winner_q <= '0;
      bucket_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == TREE_RUN && &engine_done) begin
        sum_q <= sum_d;
        error_any_q <= |engine_error;
      end
      if (state_q == TREE_SUM) begin
        winner_q <= winner_d;
      end
      if (state_q == TREE_RANK) begin
        bucket_q <= engine_bucket[decider];
      end
    end
  end

  assign vote_o.valid = state_q == TREE_VOTE;
  assign vote_o.error = error_any_q;
  assign vote_o.winner = winner_q;
  assign vote_o.sum = sum_q;
  assign vote_o.bucket = bucket_q;

  // image swap and error status
  assign swap_now = swap_pending_q && (tick_i.frame_start || tick_i.boundary)
      && state_q == TREE_COLLECT;
  assign swap_pending_d = !swap_now && (swap_pending_q || command_i.swap_request);
  assign active_image_d = active_image_q ^ swap_now;
  assign image_error_d = (state_q == TREE_RANK && error_any_q)
      || (image_error_q && !command_i.clear_image_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_image_q <= 1'b0;
      swap_pending_q <= 1'b0;
      image_error_q  <= 1'b0;
      error_event_q  <= 1'b0;
    end else begin
      active_image_q <= active_image_d;
      swap_pending_q <= swap_pending_d;
      image_error_q  <= image_error_d;
      error_event_q  <= state_q == TREE_RANK && error_any_q;
    end
  end

  assign status_o.image_error = image_error_q;
  assign status_o.error_event = error_event_q;
  assign status_o.active_image = active_image_q;
  assign status_o.swap_pending = swap_pending_q;

  assign busy_o = plane_take
      || state_q inside {TREE_RUN, TREE_SUM, TREE_RANK}
      || (state_q == TREE_VOTE && vote_ready_i)
      || cfg_req_i.valid || ack_q || error_event_q
      || command_i.swap_request
      || (command_i.clear_image_error && image_error_q)
      || (swap_pending_q && (tick_i.frame_start || tick_i.boundary));

  // the plane index and most ticks and commands are not used
  logic unused_inputs;
  assign unused_inputs = ^{
    plane_i.plane,
    tick_i.pdm,
    tick_i.tdm_bit,
    tick_i.link_bit,
    tick_i.sample,
    tick_i.slot,
    tick_i.slot_frame,
    tick_i.commit,
    tick_i.wake,
    tick_i.asleep,
    tick_i.hop,
    tick_i.frame_id,
    command_i.clear_lockout,
    command_i.clear_overflow,
    command_i.clear_faults,
    command_i.clear_compliance,
    command_i.clear_telemetry,
    command_i.telemetry_request,
    command_i.telemetry_electrode,
    cfg_i.reserved_w0
  };

  `WCI_ASSERT_HANDSHAKE(vote_handshake_a, vote_o.valid, vote_ready_i, vote_o, clk_i, rst_ni)
`ifndef SYNTHESIS
  // image and state at the previous edge
  logic image_last_q;
  logic collect_last_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_last_q   <= 1'b0;
      collect_last_q <= 1'b1;
    end else begin
      image_last_q   <= active_image_q;
      collect_last_q <= state_q == TREE_COLLECT;
    end
  end

  `WCI_ASSERT(swap_outside_traversal_a, active_image_q == image_last_q || collect_last_q, clk_i,
              rst_ni)
`endif
  `WCI_ASSERT(engines_idle_in_collect_a, state_q != TREE_COLLECT || engine_traversing == '0, clk_i,
              rst_ni)
  `WCI_ASSERT_KNOWN(outputs_known_a, {vote_o.valid, plane_ready_o, cfg_rsp_o.ack, status_o}, clk_i,
                    rst_ni)

endmodule
