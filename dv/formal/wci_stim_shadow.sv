module wci_stim_shadow
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     check_i,
    input  logic                                                     slot_i,
    input  logic           [            HOP_W-1:0]                   hop_i,
    input  logic           [            HOP_W-1:0]                   coarse_i,
    input  logic                                                     handover_i,
    input  wci_pulse_rec_t                                           pulse_i,
    input  wci_pulse_rec_t [STIM_OUTPUT_DEPTH-1:0]                   queued_i,
    input  logic           [STIM_OUTPUT_DEPTH-1:0]                   queued_used_i,
    input  logic           [  ELECTRODE_COUNT-1:0][STIM_LIMIT_W-1:0] limit_i,
    input  logic           [                  7:0]                   min_gap_i,
    input  logic           [                  7:0]                   spacing_i,
    input  logic                                                     window_i,
    input  logic           [         OFFSET_W-1:0]                   checker_ticks_i,
    input  logic           [      STIM_STEP_W-1:0]                   checker_step_i,
    input  logic                                                     checker_valid_i,
    input  logic signed    [      STIM_TIME_W-1:0]                   checker_start_i,
    input  logic signed    [      STIM_TIME_W-1:0]                   checker_end_i,
    output logic                                                     slotted_o,
    output logic                                                     prev_valid_o,
    output logic signed    [                 15:0]                   prev_start_o,
    output logic signed    [                 15:0]                   step_ticks_o
);

  typedef logic signed [15:0] time_t;

  // largest min_gap or spacing
  localparam time_t RuleMax = time_t'(2 ** 8 - 1);

  localparam int unsigned ElectrodeIndexW = $clog2(ELECTRODE_COUNT);
  localparam int unsigned ChargeW = CODE_W + PHASE_W;
  localparam int unsigned Depth = STIM_OUTPUT_DEPTH;

  function automatic time_t end_of(wci_pulse_rec_t record);
    return time_t'(record.offset) + time_t'(2 * int'(record.width) + int'(record.gap));
  endfunction

  function automatic logic [STIM_LIMIT_W-1:0] limit_of(logic [ELECTRODE_W-1:0] e);
    return e < ELECTRODE_W'(ELECTRODE_COUNT) ? limit_i[e[ElectrodeIndexW-1:0]] : '0;
  endfunction

  // previous pulse handed over, in ticks from the current epoch, which moves by the new window and
  // the samples of a coarse step
  logic  prev_valid_q;
  time_t prev_start_q;
  time_t prev_end_q;
  time_t window_ticks_q;
  time_t step_ticks_q;
  time_t step;
  time_t shifted_start;
  time_t shifted_end;

  assign step          = time_t'(125 * (int'(hop_i) + int'(coarse_i)));
  assign shifted_start = prev_start_q - step;
  assign shifted_end   = prev_end_q - step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= 1'b0;
      prev_start_q   <= '0;
      prev_end_q     <= '0;
      window_ticks_q <= '0;
      step_ticks_q   <= '0;
    end else if (slot_i) begin
      window_ticks_q <= time_t'(125 * int'(hop_i));
      step_ticks_q   <= step;
      prev_start_q   <= shifted_start;
      prev_end_q     <= shifted_end;
      // a pulse that ended this long ago cannot constrain a start at or after the epoch
      if (shifted_end + RuleMax < 0) prev_valid_q <= 1'b0;
    end else if (handover_i && pulse_i.present) begin
      prev_valid_q <= 1'b1;
      prev_start_q <= time_t'(pulse_i.offset);
      prev_end_q   <= end_of(pulse_i);
    end
  end

  assign prev_valid_o = prev_valid_q;
  assign prev_start_o = prev_start_q;
  assign step_ticks_o = step_ticks_q;

  // the previous pulse of every queued record, from the shadow through the output register
  logic  [Depth-1:0] queued_pulse;
  logic  [  Depth:0] chain_valid;
  time_t [  Depth:0] chain_start;
  time_t [  Depth:0] chain_end;

  always_comb begin
    chain_valid[0] = prev_valid_q;
    chain_start[0] = prev_start_q;
    chain_end[0]   = prev_end_q;
    for (int i = 0; i < Depth; i++) begin
      queued_pulse[i]  = queued_used_i[i] && queued_i[i].present;
      chain_valid[i+1] = chain_valid[i] || queued_pulse[i];
      chain_start[i+1] = queued_pulse[i] ? time_t'(queued_i[i].offset) : chain_start[i];
      chain_end[i+1]   = queued_pulse[i] ? end_of(queued_i[i]) : chain_end[i];
    end
  end

  // entry 0 is the record on offer, so the rules hold for every record handed over
  always_ff @(posedge clk_i) begin
    if (check_i) begin
      for (int i = 0; i < Depth; i++) begin
        if (queued_pulse[i]) begin
          assert (time_t'(queued_i[i].offset) < window_ticks_q);
          assert (queued_i[i].width >= PHASE_W'(STIM_WIDTH_MIN)
                  && queued_i[i].gap >= GAP_W'(STIM_GAP_MIN));
          assert (ChargeW'(queued_i[i].code) * ChargeW'(queued_i[i].width)
                  <= ChargeW'(limit_of(queued_i[i].electrode)));
          if (chain_valid[i]) begin
            assert (time_t'(queued_i[i].offset) >= chain_end[i] + time_t'(min_gap_i));
            assert (time_t'(queued_i[i].offset) >= chain_start[i] + time_t'(spacing_i));
          end
        end
      end
    end
  end

  // checker state against the shadow, so that the proof is inductive
  localparam time_t WindowMin = time_t'(125 * HOP_MIN);
  localparam time_t WindowMax = time_t'(125 * HOP_MAX);
  localparam time_t CoarseMax = time_t'(125 * STIM_COARSE_MAX);
  localparam time_t LengthMax = time_t'(2 * (2 ** PHASE_W - 1) + 2 ** GAP_W - 1);
  localparam time_t EndMax = WindowMax + LengthMax;
  localparam int unsigned CheckTimeW = STIM_TIME_W;

  logic  slotted_q;
  time_t checker_start;
  time_t checker_end;
  time_t checker_window;
  time_t checker_step;

  assign checker_window = time_t'(checker_ticks_i);
  assign checker_step = time_t'(checker_step_i);
  assign checker_start = window_i ? time_t'(checker_start_i) - checker_step
                       : time_t'(checker_start_i);
  assign checker_end = window_i ? time_t'(checker_end_i) - checker_step
                     : time_t'(checker_end_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slotted_q <= 1'b0;
    else if (slot_i) slotted_q <= 1'b1;
  end

  assign slotted_o = slotted_q;

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      // window length and epoch step
      if (slotted_q) begin
        assert (checker_window == window_ticks_q);
        assert (window_ticks_q >= WindowMin && window_ticks_q <= WindowMax);
        assert (checker_step == step_ticks_q);
        assert (step_ticks_q >= window_ticks_q && step_ticks_q <= window_ticks_q + CoarseMax);
      end

      // previous pulse, in the checker and in the shadow
      if (chain_valid[Depth]) begin
        assert (checker_valid_i);
        assert (CheckTimeW'(checker_start) == CheckTimeW'(chain_start[Depth]));
        assert (CheckTimeW'(checker_end) == CheckTimeW'(chain_end[Depth]));
      end
      if (prev_valid_q) begin
        assert (prev_end_q >= -RuleMax && prev_end_q <= EndMax);
        assert (prev_start_q <= prev_end_q && prev_start_q >= prev_end_q - LengthMax);
      end
    end
  end

endmodule
