`include "wci_assert.svh"

module wci_stim
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic             clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t        tick_i,
    input  wci_stim_cfg_t    cfg_i,
    input  wci_strategy_t    strategy_i,
    input  wci_command_t     command_i,
    input  wci_cfg_req_t     cfg_req_i,
    output wci_cfg_rsp_t     cfg_rsp_o,
    input  electrode_mask_t  electrode_fault_i,
    input  wci_map_rec_t     map_i,
    output logic             map_ready_o,
    input  wci_link_req_t    link_req_i,
    output wci_stim_frame_t  frame_o,
    output wci_pulse_rec_t   pulse_o,
    input  logic             pulse_ready_i,
    output wci_stim_status_t status_o,
    output logic             busy_o
);

  localparam int unsigned HoldoffW = $clog2(HOLDOFF_TICKS + 1);
  localparam int unsigned ElectrodeIndexW = $clog2(ELECTRODE_COUNT);
  localparam int unsigned ChannelIndexW = $clog2(CHANNEL_COUNT);

  typedef logic [STIM_LIMIT_W-1:0] limit_t;

  // effective spacing and period
  logic [7:0] spacing;
  logic [STIM_PERIOD_W-1:0] period;
  logic [STIM_PERIOD_W-1:0] period_floor;
  logic [9:0] pulse_length;

  assign spacing = cfg_i.spacing < 8'(SPACING_MIN_TICKS) ? 8'(SPACING_MIN_TICKS) : cfg_i.spacing;
  assign period_floor = {4'b0, spacing, 4'b0};
  assign period = cfg_i.period[strategy_i.active] < period_floor ? period_floor
                : cfg_i.period[strategy_i.active];
  assign pulse_length = {1'b0, cfg_i.width, 1'b0} + {4'b0, cfg_i.gap};

  // charge limit table
  limit_t [ELECTRODE_COUNT-1:0] limit_pending_q;
  limit_t [ELECTRODE_COUNT-1:0] limit_active_q;
  logic cfg_ack_q;
  logic cfg_error_q;
  logic [APB_DATA_W-1:0] cfg_rdata_q;
  logic cfg_hit;
  logic cfg_accept;
  logic cfg_write;

  assign cfg_hit = cfg_req_i.addr < CFG_ADDR_W'(ELECTRODE_COUNT);
  assign cfg_accept = cfg_req_i.valid && !cfg_ack_q;

  // write in the ack cycle, so a commit in that cycle still copies the old limit
  assign cfg_write = cfg_ack_q && cfg_req_i.valid && cfg_req_i.write && cfg_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_pending_q <= '0;
      limit_active_q  <= '0;
      cfg_ack_q       <= 1'b0;
      cfg_error_q     <= 1'b0;
      cfg_rdata_q     <= '0;
    end else begin
      cfg_ack_q <= cfg_accept;
      if (cfg_accept) begin
        cfg_error_q <= !cfg_hit;
        cfg_rdata_q <= '0;
        if (cfg_hit) begin
          cfg_rdata_q <= {16'b0, limit_pending_q[cfg_req_i.addr[ElectrodeIndexW-1:0]]};
        end
      end
      if (cfg_write) begin
        limit_pending_q[cfg_req_i.addr[ElectrodeIndexW-1:0]] <= cfg_req_i.wdata[15:0];
      end
      if (tick_i.commit) limit_active_q <= limit_pending_q;
    end
  end

  assign cfg_rsp_o = '{ack: cfg_ack_q, error: cfg_error_q, rdata: cfg_rdata_q};

  // code limits, rebuilt after reset and every commit
  logic [ELECTRODE_COUNT-1:0][CODE_W-1:0] code_limit_q;
  logic rebuild_request_q;
  logic rebuild_active_q;
  logic [ElectrodeIndexW-1:0] rebuild_index_q;
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [STIM_LIMIT_W-1:0] quotient;
  logic limits_busy;
  logic [ElectrodeIndexW-1:0] rebuild_next;

  assign rebuild_next = rebuild_index_q == ElectrodeIndexW'(ELECTRODE_COUNT - 1) ? '0
                      : rebuild_index_q + 1'b1;

  assign divide_start = (rebuild_request_q && !divide_busy)
                     || (divide_done && !tick_i.commit && !rebuild_request_q
                         && rebuild_index_q != ElectrodeIndexW'(ELECTRODE_COUNT - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_request_q <= 1'b1;
      rebuild_active_q  <= 1'b0;
      rebuild_index_q   <= '0;
    end else begin
      if (tick_i.commit) begin
        rebuild_request_q <= 1'b1;
      end else if (rebuild_request_q && !divide_busy) begin
        rebuild_request_q <= 1'b0;
        rebuild_active_q  <= 1'b1;
        rebuild_index_q   <= '0;
      end else if (divide_done && !rebuild_request_q) begin
        if (rebuild_index_q == ElectrodeIndexW'(ELECTRODE_COUNT - 1)) begin
          rebuild_active_q <= 1'b0;
        end else begin
          rebuild_index_q <= rebuild_index_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (divide_done && !rebuild_request_q) begin
      code_limit_q[rebuild_index_q] <= quotient > STIM_LIMIT_W'(255) ? '1 : quotient[CODE_W-1:0];
    end
  end

  wci_stim_divider #(
      .NUM_W(STIM_LIMIT_W),
      .DEN_W(PHASE_W)
  ) u_limit_divider (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (divide_start),
      .numerator_i  (rebuild_request_q ? limit_active_q[0] : limit_active_q[rebuild_next]),
      .denominator_i(cfg_i.width),
      .busy_o       (divide_busy),
      .done_o       (divide_done),
      .quotient_o   (quotient)
  );

  assign limits_busy = rebuild_request_q || rebuild_active_q;

  // reset hold-off, in link ticks since release
  logic [HoldoffW-1:0] holdoff_count_q;
  logic holdoff_done_q;
  logic [OFFSET_W-1:0] window_ticks;
  logic [HoldoffW:0] holdoff_epoch;

  assign window_ticks = OFFSET_W'({tick_i.hop, 7'b0} - {5'b0, tick_i.hop, 2'b0} + {7'b0, tick_i.hop});
  assign holdoff_epoch = {1'b0, holdoff_count_q} + (HoldoffW + 1)'(window_ticks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_count_q <= '0;
      holdoff_done_q  <= 1'b0;
    end else begin
      if (tick_i.link_bit && !holdoff_done_q) begin
        holdoff_count_q <= holdoff_count_q + 1'b1;
      end
      if (tick_i.slot && holdoff_epoch >= (HoldoffW + 1)'(HOLDOFF_TICKS)) begin
        holdoff_done_q <= 1'b1;
      end
    end
  end

  // frame collection
  logic [CHANNEL_COUNT-1:0] selected_q;
  logic [CHANNEL_COUNT-1:0] zc_valid_q;
  logic [CHANNEL_COUNT-1:0][OFFSET_W-1:0] zc_offset_q;
  logic [CHANNEL_COUNT-1:0][ELECTRODE_W-1:0] electrode_q;
  logic [CHANNEL_COUNT-1:0][CODE_W-1:0] code_q;
  logic collecting_q;
  logic frame_ready_q;
  logic [FRAME_ID_W-1:0] frame_id_q;
  logic dropped_valid_q;
  logic [FRAME_ID_W-1:0] dropped_id_q;
  logic map_accept;
  logic [ChannelIndexW-1:0] map_channel;
  logic map_selects;
  logic [FRAME_ID_W-1:0] collect_id;
  logic dropped_now;

  wci_stim_out_e out_q;
  logic window_q;

  assign map_ready_o = rst_ni && out_q == STIM_OUT_IDLE && !window_q;
  assign map_accept = map_i.valid && map_ready_o;
  assign map_channel = map_i.channel[ChannelIndexW-1:0];
  assign map_selects = map_i.present && map_i.channel < CHANNEL_W'(CHANNEL_COUNT);
  assign collect_id = collecting_q ? frame_id_q : tick_i.frame_id;
  assign dropped_now = link_req_i.drop ? tick_i.frame_id == collect_id
                     : dropped_valid_q && dropped_id_q == collect_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selected_q      <= '0;
      collecting_q    <= 1'b0;
      frame_ready_q   <= 1'b0;
      frame_id_q      <= '0;
      dropped_valid_q <= 1'b0;
      dropped_id_q    <= '0;
    end else begin
      if (link_req_i.take || link_req_i.drop) frame_ready_q <= 1'b0;
      if (link_req_i.take) dropped_valid_q <= 1'b0;
      if (map_accept) begin
        collecting_q <= !map_i.last;
        frame_id_q   <= collect_id;
        if (!collecting_q) selected_q <= '0;
        if (map_selects) selected_q[map_channel] <= 1'b1;
        if (map_i.last) frame_ready_q <= !dropped_now;

        // a newer frame or a discarded one retires the dropped id
        if ((!collecting_q && dropped_id_q != collect_id) || (map_i.last && dropped_now)) begin
          dropped_valid_q <= 1'b0;
        end
      end
      if (link_req_i.drop) begin
        dropped_valid_q <= 1'b1;
        dropped_id_q    <= tick_i.frame_id;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_accept && map_selects) begin
      zc_valid_q[map_channel]  <= map_i.zc_valid;
      zc_offset_q[map_channel] <= map_i.zc_offset;
      electrode_q[map_channel] <= map_i.electrode;
      code_q[map_channel]      <= map_i.code;
    end
  end

  assign frame_o = '{ready: frame_ready_q, frame_id: frame_id_q};

  // window at the cycle after each slot, when take or drop is known
  logic active;
  logic guard_locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
    end else begin
      window_q <= tick_i.slot;
    end
  end

  assign active = link_req_i.take && cfg_i.enable && !guard_locked && holdoff_done_q;

  // scheduler
  logic sched_next;
  logic sched_done;
  logic sched_end;
  logic [CHANNEL_W-1:0] sched_channel;
  logic [OFFSET_W-1:0] sched_start;
  logic sched_busy;
  logic [OFFSET_W-1:0] window_ticks_q;

  always_ff @(posedge clk_i) begin
    if (tick_i.slot) window_ticks_q <= window_ticks;
  end

  wci_stim_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_i      (window_q),
      .active_i      (active),
      .window_ticks_i(window_ticks_q),
      .selected_i    (selected_q),
      .zc_valid_i    (zc_valid_q),
      .zc_offset_i   (zc_offset_q),
      .period_i      (period),
      .spacing_i     (spacing),
      .min_gap_i     (cfg_i.min_gap),
      .length_i      (pulse_length),
      .next_i        (sched_next),
      .done_o        (sched_done),
      .end_o         (sched_end),
      .channel_o     (sched_channel),
      .start_o       (sched_start),
      .busy_o        (sched_busy)
  );

  // record under check
  wci_pulse_rec_t sched_rec;
  logic sched_record;
  logic lookup_valid_q;
  logic [ELECTRODE_W-1:0] lookup_electrode_q;
  logic [CODE_W-1:0] lookup_code_q;
  logic [CODE_W-1:0] sched_code;
  logic [CODE_W-1:0] electrode_code_limit;
  limit_t electrode_limit;
  logic [CODE_W-1:0] ceiling;

  assign sched_record = sched_done && !sched_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= sched_record;
    end
  end

  // the channel lookup is registered to keep the two table lookups in separate cycles
  always_ff @(posedge clk_i) begin
    if (sched_record) begin
      lookup_electrode_q <= electrode_q[sched_channel];
      lookup_code_q <= code_q[sched_channel];
    end
  end

  assign electrode_code_limit = lookup_electrode_q < ELECTRODE_W'(ELECTRODE_COUNT)
                              ? code_limit_q[lookup_electrode_q[ElectrodeIndexW-1:0]] : '0;
  assign electrode_limit = lookup_electrode_q < ELECTRODE_W'(ELECTRODE_COUNT)
                         ? limit_active_q[lookup_electrode_q[ElectrodeIndexW-1:0]] : '0;

  always_comb begin
    sched_code = lookup_code_q;
    if (electrode_code_limit < sched_code) sched_code = electrode_code_limit;
    if (ceiling < sched_code) sched_code = ceiling;
  end

  assign sched_rec = '{
          valid: 1'b1,
          last: 1'b0,
          present: 1'b1,
          electrode: lookup_electrode_q,
          width: cfg_i.width,
          gap: cfg_i.gap,
          code: sched_code,
          offset: sched_start
      };

  // independent checker
  logic check_result;
  logic check_pass;
  logic ceiling_busy;
  logic guard_lockout;
  logic violation_event;
  logic checker_busy;

  wci_stim_checker u_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (tick_i.slot),
      .window_i      (window_q),
      .hop_i         (tick_i.hop),
      .clear_i       (command_i.clear_lockout),
      .ramp_frames_i (cfg_i.ramp_frames),
      .spacing_i     (spacing),
      .min_gap_i     (cfg_i.min_gap),
      .check_i       (lookup_valid_q),
      .record_i      (sched_rec),
      .limit_i       (electrode_limit),
      .result_o      (check_result),
      .pass_o        (check_pass),
      .ceiling_o     (ceiling),
      .ceiling_busy_o(ceiling_busy),
      .locked_o      (guard_locked),
      .lockout_o     (guard_lockout),
      .violation_o   (violation_event),
      .busy_o        (checker_busy)
  );

  // record output
  wci_stim_out_e out_d;
  wci_pulse_rec_t pulse_q, pulse_d;
  wci_pulse_rec_t checked_q;

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) checked_q <= sched_rec;
  end

  always_comb begin
    out_d      = out_q;
    pulse_d    = pulse_q;
    sched_next = 1'b0;

    unique case (out_q)
      STIM_OUT_IDLE: begin
        if (window_q && active) begin
          out_d = STIM_OUT_START;
        end else if (window_q && link_req_i.take) begin
          pulse_d = '{valid: 1'b1, last: 1'b1, default: '0};
          out_d   = STIM_OUT_HOLD;
        end
      end

      STIM_OUT_START: begin
        if (!limits_busy && !ceiling_busy) begin
          sched_next = 1'b1;
          out_d = STIM_OUT_SCHED;
        end
      end

      STIM_OUT_SCHED: begin
        if (sched_done && sched_end) begin
          pulse_d = '{valid: 1'b1, last: 1'b1, default: '0};
          out_d   = STIM_OUT_HOLD;
        end else if (sched_done) begin
          out_d = STIM_OUT_CHECK;
        end
      end

      STIM_OUT_CHECK: begin
        if (check_result) begin
          pulse_d = check_pass ? checked_q : '{valid: 1'b1, default: '0};
          out_d   = STIM_OUT_HOLD;
        end
      end

      STIM_OUT_HOLD: begin
        if (pulse_ready_i) begin
          pulse_d.valid = 1'b0;
          out_d = pulse_q.last ? STIM_OUT_IDLE : STIM_OUT_START;
        end
      end

      default: out_d = STIM_OUT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= STIM_OUT_IDLE;
      pulse_q <= '0;
    end else begin
      out_q   <= out_d;
      pulse_q <= pulse_d;
    end
  end

  assign pulse_o = pulse_q;

  // status
  assign status_o = '{
          stimulating: cfg_i.enable && holdoff_done_q && !guard_lockout,
          lockout: guard_lockout,
          violation_event: violation_event
      };

  assign busy_o = tick_i.slot || tick_i.commit || window_q || (tick_i.link_bit && !holdoff_done_q)
               || map_accept || link_req_i.take || link_req_i.drop || cfg_req_i.valid || cfg_ack_q
               || limits_busy || divide_busy || sched_busy || checker_busy
               || (out_q != STIM_OUT_IDLE && out_q != STIM_OUT_HOLD)
               || (out_q == STIM_OUT_HOLD && pulse_ready_i);

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{electrode_fault_i, tick_i.pdm, tick_i.tdm_bit, tick_i.sample,
                           tick_i.boundary, tick_i.frame_start, tick_i.slot_frame, tick_i.wake,
                           tick_i.asleep, strategy_i.previous, strategy_i.fading,
                           strategy_i.blend, command_i.swap_request, command_i.clear_image_error,
                           command_i.clear_overflow, command_i.clear_faults,
                           command_i.clear_compliance, command_i.clear_telemetry,
                           command_i.telemetry_request, command_i.telemetry_electrode,
                           cfg_i.reserved_w0, cfg_i.reserved_w0b,
                           cfg_i.reserved_w1, cfg_req_i.wdata[31:16]};

  // handshakes
  `WCI_ASSERT_HANDSHAKE(pulse_handshake_a, pulse_o.valid, pulse_ready_i, pulse_o, clk_i, rst_ni)
  `WCI_ASSERT_HANDSHAKE(cfg_request_held_a, cfg_req_i.valid, cfg_rsp_o.ack, cfg_req_i, clk_i,
                        rst_ni)
  `WCI_ASSERT_NEVER(cfg_ack_without_request_a, cfg_rsp_o.ack && !cfg_req_i.valid, clk_i, rst_ni)
  `WCI_ASSERT(cfg_ack_single_a, cfg_rsp_o.ack |=> !cfg_rsp_o.ack, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_and_drop_a, link_req_i.take && link_req_i.drop, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_idle_only_a, link_req_i.take && out_q != STIM_OUT_IDLE, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(pulse_valid_known_a, pulse_o.valid, clk_i, rst_ni)

`ifndef SYNTHESIS
  // pulse invariants on every present record handed over
  typedef logic signed [STIM_TIME_W-1:0] time_t;
  time_t emitted_start_q;
  time_t emitted_end_q;
  logic  emitted_valid_q;
  logic  handover;
  time_t window_time;
  time_t handover_start;

  assign handover = pulse_o.valid && pulse_ready_i && pulse_o.present;
  assign window_time = $signed({2'b0, window_ticks_q});
  assign handover_start = $signed({2'b0, pulse_o.offset});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_valid_q <= 1'b0;
    end else if (window_q) begin
      emitted_valid_q <= emitted_valid_q
                      && emitted_end_q - window_time >= -time_t'(STIM_FORGET_TICKS);
    end else if (handover) begin
      emitted_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_q) begin
      emitted_start_q <= emitted_start_q - window_time;
      emitted_end_q   <= emitted_end_q - window_time;
    end else if (handover) begin
      emitted_start_q <= handover_start;
      emitted_end_q <= handover_start + $signed(
          {5'b0, pulse_o.width, 1'b0}
      ) + $signed(
          {8'b0, pulse_o.gap}
      );
    end
  end

  `WCI_ASSERT(offset_in_window_a, !handover || pulse_o.offset < window_ticks_q, clk_i, rst_ni)
  `WCI_ASSERT(no_overlap_a,
              !handover || !emitted_valid_q || handover_start >= emitted_end_q + $signed
              ({6'b0, cfg_i.min_gap}), clk_i, rst_ni)
  `WCI_ASSERT(budget_spacing_a,
              !handover || !emitted_valid_q || handover_start >= emitted_start_q + $signed
              ({6'b0, spacing}), clk_i, rst_ni)
  `WCI_ASSERT(
      biphasic_a,
      !handover || (pulse_o.width >= PHASE_W'(STIM_WIDTH_MIN) && pulse_o.gap >= GAP_W'(STIM_GAP_MIN)),
      clk_i, rst_ni)
  `WCI_ASSERT(
      charge_limit_a,
      !handover || pulse_o.electrode < ELECTRODE_W'(ELECTRODE_COUNT) && {8'b0, pulse_o.code} * {8'b0, pulse_o.width} <= limit_active_q[pulse_o.electrode[ElectrodeIndexW-1:0]],
      clk_i, rst_ni)
`endif

endmodule
