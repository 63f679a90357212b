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
    input  wci_timebase_t    timebase_i,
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
  logic [STIM_PERIOD_W-1:0] period_q;
  logic [9:0] pulse_length;

  assign spacing = cfg_i.spacing < 8'(SPACING_MIN_TICKS) ? 8'(SPACING_MIN_TICKS) : cfg_i.spacing;
  assign period_floor = {4'b0, spacing, 4'b0};
  assign period = cfg_i.period[strategy_i.active] < period_floor ? period_floor
                : cfg_i.period[strategy_i.active];
  assign pulse_length = {1'b0, cfg_i.width, 1'b0} + {4'b0, cfg_i.gap};

  // The period is registered to take strategy_i off the catch-up path. The scheduler reads it only
  // between a take and the next frame boundary, when neither strategy_i nor cfg_i can change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= STIM_CFG_RESET.period[0];
    end else begin
      period_q <= period;
    end
  end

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

  // from the take until the terminator is handed over
  logic frame_open_q;
  logic window_q;

  assign map_ready_o = rst_ni && !frame_open_q && !window_q;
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

  // epoch step, the new window plus the samples of a coarse step
  logic [STIM_STEP_W-1:0] coarse_ticks;
  logic [STIM_STEP_W-1:0] step_ticks;
  logic [STIM_STEP_W-1:0] step_ticks_q;

  assign coarse_ticks = {1'b0, timebase_i.coarse, 7'b0} - {6'b0, timebase_i.coarse, 2'b0}
                      + {8'b0, timebase_i.coarse};
  assign step_ticks = STIM_STEP_W'(window_ticks) + coarse_ticks;

  // scheduler
  logic [OFFSET_W-1:0] window_ticks_q;
  logic ceiling_busy;
  logic record_full;
  logic sched_launch;
  logic sched_emit;
  logic sched_last;
  logic [CHANNEL_W-1:0] sched_channel;
  logic [OFFSET_W-1:0] sched_start;
  logic sched_busy;

  always_ff @(posedge clk_i) begin
    if (tick_i.slot) begin
      window_ticks_q <= window_ticks;
      step_ticks_q   <= step_ticks;
    end
  end

  wci_stim_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_i      (window_q),
      .take_i        (link_req_i.take),
      .active_i      (active),
      .window_ticks_i(window_ticks_q),
      .step_ticks_i  (step_ticks_q),
      .selected_i    (selected_q),
      .zc_valid_i    (zc_valid_q),
      .zc_offset_i   (zc_offset_q),
      .period_i      (period_q),
      .spacing_i     (spacing),
      .min_gap_i     (cfg_i.min_gap),
      .length_i      (pulse_length),
      .hold_i        (limits_busy || ceiling_busy),
      .room_i        (!record_full),
      .launch_o      (sched_launch),
      .emit_o        (sched_emit),
      .last_o        (sched_last),
      .channel_o     (sched_channel),
      .start_o       (sched_start),
      .busy_o        (sched_busy)
  );

  // channel lookup, then code limit and clamp, in separate cycles
  localparam wci_pulse_rec_t Terminator = '{valid: 1'b1, last: 1'b1, default: '0};

  logic clamp_valid_q;
  logic clamp_last_q;
  logic [ELECTRODE_W-1:0] lookup_electrode_q;
  logic [CODE_W-1:0] lookup_code_q;
  logic [OFFSET_W-1:0] lookup_start_q;
  logic [CODE_W-1:0] ceiling;
  logic [CODE_W-1:0] frame_ceiling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_valid_q   <= 1'b0;
      frame_ceiling_q <= '1;
    end else begin
      clamp_valid_q <= sched_emit;
      if (sched_launch) frame_ceiling_q <= ceiling;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_emit) begin
      clamp_last_q       <= sched_last;
      lookup_electrode_q <= electrode_q[sched_channel];
      lookup_code_q      <= code_q[sched_channel];
      lookup_start_q     <= sched_start;
    end
  end

  wci_pulse_rec_t sched_rec;
  wci_pulse_rec_t record_in;
  logic [CODE_W-1:0] sched_code;
  logic [CODE_W-1:0] electrode_code_limit;

  assign electrode_code_limit = lookup_electrode_q < ELECTRODE_W'(ELECTRODE_COUNT)
                              ? code_limit_q[lookup_electrode_q[ElectrodeIndexW-1:0]] : '0;

  always_comb begin
    sched_code = lookup_code_q;
    if (electrode_code_limit < sched_code) sched_code = electrode_code_limit;
    if (frame_ceiling_q < sched_code) sched_code = frame_ceiling_q;
  end

  assign sched_rec = '{
          valid: 1'b1,
          last: 1'b0,
          present: 1'b1,
          electrode: lookup_electrode_q,
          width: cfg_i.width,
          gap: cfg_i.gap,
          code: sched_code,
          offset: lookup_start_q
      };

  assign record_in = clamp_last_q ? Terminator : sched_rec;

  // record FIFO
  localparam int unsigned RecordCountW = $clog2(STIM_RECORD_DEPTH + 1);

  logic record_pop;
  logic record_valid;
  wci_pulse_rec_t record_head;
  logic [RecordCountW-1:0] record_count;

  wci_stim_fifo #(
      .DEPTH(STIM_RECORD_DEPTH),
      .WIDTH($bits(wci_pulse_rec_t))
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (clamp_valid_q),
      .data_i (record_in),
      .pop_i  (record_pop),
      .valid_o(record_valid),
      .data_o (record_head),
      .full_o (record_full),
      .count_o(record_count)
  );

  // independent checker on the handoff
  limit_t electrode_limit;
  logic   record_ready;
  logic   guard_lockout;
  logic   violation_event;
  logic   checker_busy;

  assign electrode_limit = record_head.electrode < ELECTRODE_W'(ELECTRODE_COUNT)
                         ? limit_active_q[record_head.electrode[ElectrodeIndexW-1:0]] : '0;
  assign record_pop = record_valid && record_ready;

  wci_stim_checker u_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (tick_i.slot),
      .window_i      (window_q),
      .hop_i         (tick_i.hop),
      .coarse_i      (timebase_i.coarse),
      .clear_i       (command_i.clear_lockout),
      .ramp_frames_i (cfg_i.ramp_frames),
      .spacing_i     (spacing),
      .min_gap_i     (cfg_i.min_gap),
      .record_valid_i(record_valid),
      .record_i      (record_head),
      .limit_i       (electrode_limit),
      .record_ready_o(record_ready),
      .pulse_o       (pulse_o),
      .pulse_ready_i (pulse_ready_i),
      .ceiling_o     (ceiling),
      .ceiling_busy_o(ceiling_busy),
      .locked_o      (guard_locked),
      .lockout_o     (guard_lockout),
      .violation_o   (violation_event),
      .busy_o        (checker_busy)
  );

  logic handover_last;
  assign handover_last = pulse_o.valid && pulse_ready_i && pulse_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
    end else if (window_q && link_req_i.take) begin
      frame_open_q <= 1'b1;
    end else if (handover_last) begin
      frame_open_q <= 1'b0;
    end
  end

  // status
  assign status_o = '{
          stimulating: cfg_i.enable && holdoff_done_q && !guard_lockout,
          lockout: guard_lockout,
          violation_event: violation_event
      };

  assign busy_o = tick_i.slot || tick_i.commit || window_q || (tick_i.link_bit && !holdoff_done_q)
               || map_accept || link_req_i.take || link_req_i.drop || cfg_req_i.valid || cfg_ack_q
               || limits_busy || divide_busy || sched_busy || clamp_valid_q || record_pop
               || checker_busy;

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
                           cfg_i.reserved_w1, cfg_req_i.wdata[31:16], timebase_i.cycle};

  // handshakes
  `WCI_ASSERT_HANDSHAKE(pulse_handshake_a, pulse_o.valid, pulse_ready_i, pulse_o, clk_i, rst_ni)
  `WCI_ASSERT_HANDSHAKE(cfg_request_held_a, cfg_req_i.valid, cfg_rsp_o.ack, cfg_req_i, clk_i,
                        rst_ni)
  `WCI_ASSERT_NEVER(cfg_ack_without_request_a, cfg_rsp_o.ack && !cfg_req_i.valid, clk_i, rst_ni)
  `WCI_ASSERT(cfg_ack_single_a, cfg_rsp_o.ack |=> !cfg_rsp_o.ack, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_and_drop_a, link_req_i.take && link_req_i.drop, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_in_open_frame_a, link_req_i.take && frame_open_q, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_outside_window_a, link_req_i.take && !window_q, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(record_outside_frame_a,
                    (clamp_valid_q || record_valid || pulse_o.valid) && !frame_open_q, clk_i,
                    rst_ni)
  `WCI_ASSERT(record_count_a, record_count <= RecordCountW'(STIM_RECORD_DEPTH), clk_i, rst_ni)
  `WCI_ASSERT(period_settled_a, !sched_busy || period_q == period, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(pulse_valid_known_a, pulse_o.valid, clk_i, rst_ni)

`ifndef SYNTHESIS
  // pulse invariants on every present record handed over
  typedef logic signed [STIM_TIME_W-1:0] time_t;
  time_t emitted_start_q;
  time_t emitted_end_q;
  logic  emitted_valid_q;
  logic  handover;
  time_t epoch_time;
  time_t handover_start;

  assign handover = pulse_o.valid && pulse_ready_i && pulse_o.present;
  assign epoch_time = time_t'(step_ticks_q);
  assign handover_start = time_t'(pulse_o.offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_valid_q <= 1'b0;
    end else if (window_q) begin
      emitted_valid_q <= emitted_valid_q
                      && emitted_end_q - epoch_time >= -time_t'(STIM_FORGET_TICKS);
    end else if (handover) begin
      emitted_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_q) begin
      emitted_start_q <= emitted_start_q - epoch_time;
      emitted_end_q   <= emitted_end_q - epoch_time;
    end else if (handover) begin
      emitted_start_q <= handover_start;
      emitted_end_q   <= handover_start + time_t'({pulse_o.width, 1'b0}) + time_t'(pulse_o.gap);
    end
  end

  // hop and coarse step of the last slot, for the step rule
  logic [HOP_W-1:0] slot_hop_q;
  logic [HOP_W-1:0] slot_coarse_q;
  int slot_window;
  int slot_step;

  always_ff @(posedge clk_i) begin
    if (tick_i.slot) begin
      slot_hop_q    <= tick_i.hop;
      slot_coarse_q <= timebase_i.coarse;
    end
  end

  assign slot_window = TICKS_PER_SAMPLE * int'(slot_hop_q);
  assign slot_step   = TICKS_PER_SAMPLE * (int'(slot_hop_q) + int'(slot_coarse_q));

  `WCI_ASSERT(coarse_range_a, !tick_i.slot || timebase_i.coarse <= HOP_W'(STIM_COARSE_MAX), clk_i,
              rst_ni)
  `WCI_ASSERT(epoch_step_a, !window_q || int'(step_ticks_q) == slot_step, clk_i, rst_ni)
  `WCI_ASSERT(window_in_step_a, !window_q || int'(window_ticks_q) == slot_window, clk_i, rst_ni)

  `WCI_ASSERT(offset_in_window_a, !handover || pulse_o.offset < window_ticks_q, clk_i, rst_ni)
  `WCI_ASSERT(
      no_overlap_a,
      !handover || !emitted_valid_q || handover_start >= emitted_end_q + time_t'(cfg_i.min_gap),
      clk_i, rst_ni)
  `WCI_ASSERT(budget_spacing_a,
              !handover || !emitted_valid_q || handover_start >= emitted_start_q + time_t'(spacing),
              clk_i, rst_ni)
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
