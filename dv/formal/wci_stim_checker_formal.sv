module wci_stim_checker_formal
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   slot_i,
    input logic                                                   commit_i,
    input logic           [          HOP_W-1:0]                   hop_i,
    input logic                                                   clear_i,
    input logic           [                7:0]                   ramp_frames_i,
    input logic           [                7:0]                   spacing_i,
    input logic           [                7:0]                   min_gap_i,
    input logic           [ELECTRODE_COUNT-1:0][STIM_LIMIT_W-1:0] limit_i,
    input logic                                                   record_valid_i,
    input wci_pulse_rec_t                                         record_i,
    input logic                                                   pulse_ready_i
);

  typedef logic signed [15:0] time_t;

  // largest min_gap or spacing
  localparam time_t RuleMax = time_t'(2 ** 8 - 1);
  typedef logic [ELECTRODE_COUNT-1:0][STIM_LIMIT_W-1:0] limit_table_t;

  localparam int unsigned ElectrodeIndexW = $clog2(ELECTRODE_COUNT);
  localparam int unsigned ChargeW = CODE_W + PHASE_W;
  localparam int unsigned Depth = STIM_OUTPUT_DEPTH;

  // committed values move only at a commit
  logic [7:0] spacing_q;
  logic [7:0] min_gap_q;
  limit_table_t limit_q;
  logic [7:0] spacing;
  logic [7:0] min_gap;
  limit_table_t limit;

  assign spacing = commit_i ? spacing_i : spacing_q;
  assign min_gap = commit_i ? min_gap_i : min_gap_q;
  assign limit   = commit_i ? limit_i : limit_q;

  always_ff @(posedge clk_i) begin
    spacing_q <= spacing;
    min_gap_q <= min_gap;
    limit_q   <= limit;
  end

  // limit of the record's electrode, as wci_stim looks it up
  function automatic logic [STIM_LIMIT_W-1:0] limit_of(limit_table_t limits,
                                                       logic [ELECTRODE_W-1:0] e);
    return e < ELECTRODE_W'(ELECTRODE_COUNT) ? limits[e[ElectrodeIndexW-1:0]] : '0;
  endfunction

  logic window_q;
  logic record_ready;
  wci_pulse_rec_t pulse;
  logic [CODE_W-1:0] ceiling;
  logic ceiling_busy;
  logic locked;
  logic lockout;
  logic violation;
  logic busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_q <= 1'b0;
    else window_q <= slot_i;
  end

  wci_stim_checker u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_i),
      .window_i      (window_q),
      .hop_i         (hop_i),
      .clear_i       (clear_i),
      .ramp_frames_i (ramp_frames_i),
      .spacing_i     (spacing),
      .min_gap_i     (min_gap),
      .record_valid_i(record_valid_i),
      .record_i      (record_i),
      .limit_i       (limit_of(limit, record_i.electrode)),
      .record_ready_o(record_ready),
      .pulse_o       (pulse),
      .pulse_ready_i (pulse_ready_i),
      .ceiling_o     (ceiling),
      .ceiling_busy_o(ceiling_busy),
      .locked_o      (locked),
      .lockout_o     (lockout),
      .violation_o   (violation),
      .busy_o        (busy)
  );

  // start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // records come as from the record FIFO, inside one window, and the checker is empty at a slot
  logic windowed_q;
  logic record_wait_q;
  wci_pulse_rec_t record_q;
  logic empty;

  assign empty = !record_valid_i && !pulse.valid && u_dut.flight_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windowed_q <= 1'b0;
    end else begin
      if (window_q) windowed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    record_wait_q <= rst_ni && record_valid_i && !record_ready;
    record_q      <= record_i;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (slot_i) assume (hop_i >= HOP_W'(HOP_MIN) && hop_i <= HOP_W'(HOP_MAX));
    if (slot_i || commit_i) assume (empty);
    if (record_valid_i) assume (windowed_q && !window_q);
    if (record_wait_q) assume (record_valid_i && record_i == record_q);
  end

  // previous pulse handed over, in ticks from the current epoch
  logic prev_valid_q;
  time_t prev_start_q;
  time_t prev_end_q;
  time_t window_ticks_q;
  time_t shifted_start;
  time_t shifted_end;
  logic handover;

  assign shifted_start = prev_start_q - time_t'(125 * int'(hop_i));
  assign shifted_end = prev_end_q - time_t'(125 * int'(hop_i));
  assign handover = pulse.valid && pulse_ready_i;

  function automatic time_t end_of(wci_pulse_rec_t record);
    return time_t'(record.offset) + time_t'(2 * int'(record.width) + int'(record.gap));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= 1'b0;
      prev_start_q   <= '0;
      prev_end_q     <= '0;
      window_ticks_q <= '0;
    end else if (slot_i) begin
      window_ticks_q <= time_t'(125 * int'(hop_i));
      prev_start_q   <= shifted_start;
      prev_end_q     <= shifted_end;
      // a pulse that ended this long ago cannot constrain a start at or after the epoch
      if (shifted_end + RuleMax < 0) prev_valid_q <= 1'b0;
    end else if (handover && pulse.present) begin
      prev_valid_q <= 1'b1;
      prev_start_q <= time_t'(pulse.offset);
      prev_end_q   <= end_of(pulse);
    end
  end

  // the previous pulse of every queued record, from the shadow through the queue
  wci_pulse_rec_t [Depth-1:0] queued;
  logic [Depth-1:0] queued_pulse;
  logic [Depth:0] chain_valid;
  time_t [Depth:0] chain_start;
  time_t [Depth:0] chain_end;

  always_comb begin
    chain_valid[0] = prev_valid_q;
    chain_start[0] = prev_start_q;
    chain_end[0]   = prev_end_q;
    for (int i = 0; i < Depth; i++) begin
      queued[i] = u_dut.u_output.entry_q[i];
      queued_pulse[i] = u_dut.u_output.used_q[i] && queued[i].present;
      chain_valid[i+1] = chain_valid[i] || queued_pulse[i];
      chain_start[i+1] = queued_pulse[i] ? time_t'(queued[i].offset) : chain_start[i];
      chain_end[i+1] = queued_pulse[i] ? end_of(queued[i]) : chain_end[i];
    end
  end

  // entry 0 is the record on offer, so the rules hold for every record handed over
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int i = 0; i < Depth; i++) begin
        if (queued_pulse[i]) begin
          assert (time_t'(queued[i].offset) < window_ticks_q);
          assert (queued[i].width >= PHASE_W'(STIM_WIDTH_MIN)
                  && queued[i].gap >= GAP_W'(STIM_GAP_MIN));
          assert (ChargeW'(queued[i].code) * ChargeW'(queued[i].width)
                  <= ChargeW'(limit_of(limit, queued[i].electrode)));
          if (chain_valid[i]) begin
            assert (time_t'(queued[i].offset) >= chain_end[i] + time_t'(min_gap));
            assert (time_t'(queued[i].offset) >= chain_start[i] + time_t'(spacing));
          end
        end
      end
    end
  end

  // checker state against the shadow, so that the proof is inductive
  localparam time_t WindowMin = time_t'(125 * HOP_MIN);
  localparam time_t WindowMax = time_t'(125 * HOP_MAX);
  localparam time_t LengthMax = time_t'(2 * (2 ** PHASE_W - 1) + 2 ** GAP_W - 1);
  localparam time_t EndMax = WindowMax + LengthMax;
  localparam int unsigned CheckTimeW = STIM_TIME_W;

  logic  slotted_q;
  time_t checker_start;
  time_t checker_end;
  time_t checker_window;

  assign checker_window = time_t'(u_dut.window_ticks_q);
  assign checker_start = window_q ? time_t'(u_dut.prev_start_q) - checker_window
                       : time_t'(u_dut.prev_start_q);
  assign checker_end = window_q ? time_t'(u_dut.prev_end_q) - checker_window
                     : time_t'(u_dut.prev_end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slotted_q <= 1'b0;
    else if (slot_i) slotted_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (windowed_q) assert (slotted_q);
      if (u_dut.u_output.used_q != '0 || u_dut.flight_q != '0) assert (windowed_q);
      if (slotted_q && !window_q) assert (windowed_q);
      if (slotted_q) begin
        assert (checker_window == window_ticks_q);
        assert (window_ticks_q >= WindowMin && window_ticks_q <= WindowMax);
      end
      assert (u_dut.u_mul.valid_q == u_dut.flight_q);
      assert (((u_dut.u_output.used_q >> 1) & ~u_dut.u_output.used_q) == '0);
      if (window_q) assert (u_dut.flight_q == '0 && !pulse.valid);
      if (chain_valid[Depth]) begin
        assert (u_dut.prev_valid_q);
        assert (CheckTimeW'(checker_start) == CheckTimeW'(chain_start[Depth]));
        assert (CheckTimeW'(checker_end) == CheckTimeW'(chain_end[Depth]));
      end
      if (prev_valid_q) begin
        assert (prev_end_q >= -RuleMax && prev_end_q <= EndMax);
        assert (prev_start_q <= prev_end_q && prev_start_q >= prev_end_q - LengthMax);
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      cover (handover && pulse.present && prev_valid_q && prev_start_q < 0 && pulse.code != '0);
      cover (u_dut.violation && !u_dut.stage_fail_q[1] && u_dut.prev_valid_q
             && u_dut.verdict_offset >= u_dut.after_end
             && u_dut.verdict_offset >= u_dut.after_start);
    end
  end

  logic unused;
  assign unused = ^{ceiling, ceiling_busy, locked, lockout, violation, busy};

endmodule
