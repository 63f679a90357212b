`include "wci_assert.svh"

module wci_stim_checker
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // timeline
    input logic             slot_i,
    input logic             window_i,
    input logic [HOP_W-1:0] hop_i,
    input logic [HOP_W-1:0] coarse_i,
    input logic             clear_i,
    input logic [      7:0] ramp_frames_i,
    input logic [      7:0] spacing_i,
    input logic [      7:0] min_gap_i,

    // records from the record FIFO
    input  logic                              record_valid_i,
    input  wci_pulse_rec_t                    record_i,
    input  logic           [STIM_LIMIT_W-1:0] limit_i,
    output logic                              record_ready_o,

    // records to wci_link
    output wci_pulse_rec_t pulse_o,
    input  logic           pulse_ready_i,

    // guard
    output logic [CODE_W-1:0] ceiling_o,
    output logic              ceiling_busy_o,
    output logic              locked_o,
    output logic              lockout_o,
    output logic              violation_o,
    output logic              busy_o
);

  localparam int unsigned OutputCountW = $clog2(STIM_OUTPUT_DEPTH + 1);
  localparam int unsigned CreditW = OutputCountW + 1;
  localparam wci_pulse_rec_t Suppressed = '{valid: 1'b1, default: '0};

  typedef logic signed [STIM_TIME_W-1:0] time_t;

  // own window length and epoch step, from the hop and the coarse step at the slot
  logic [OFFSET_W-1:0] window_ticks_q;
  logic [STIM_STEP_W-1:0] step_ticks_q;
  logic [OFFSET_W-1:0] hop_ticks;
  logic [HOP_W:0] step_samples;
  logic [STIM_STEP_W-1:0] step_ticks;
  assign hop_ticks = OFFSET_W'({hop_i, 7'b0} - {5'b0, hop_i, 2'b0} + {7'b0, hop_i});
  assign step_samples = {1'b0, hop_i} + {1'b0, coarse_i};
  assign step_ticks = {step_samples, 7'b0} - {5'b0, step_samples, 2'b0} + {7'b0, step_samples};

  // a record enters only when the output queue will have room for everything in flight
  logic [1:0] flight_q;
  logic [OutputCountW-1:0] output_count;
  logic output_full;
  logic handover;
  logic issue;

  assign handover = pulse_o.valid && pulse_ready_i;
  assign record_ready_o = CreditW'(output_count) + CreditW'(flight_q[0]) + CreditW'(flight_q[1])
                        < CreditW'(STIM_OUTPUT_DEPTH) + CreditW'(handover);
  assign issue = record_valid_i && record_ready_o;

  // checks that need no previous pulse, in the issue cycle
  logic  static_fail;
  time_t offset;

  assign offset = time_t'(record_i.offset);
  assign static_fail = record_i.offset >= window_ticks_q
                     || record_i.width < PHASE_W'(STIM_WIDTH_MIN)
                     || record_i.gap < GAP_W'(STIM_GAP_MIN);

  // charge through the multiplier, records follow it in two stages
  logic mul_valid;
  logic signed [CODE_W+PHASE_W+1:0] charge;

  wci_mul #(
      .A_WIDTH(CODE_W + 1),
      .B_WIDTH(PHASE_W + 1)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (issue),
      .a_i      ({1'b0, record_i.code}),
      .b_i      ({1'b0, record_i.width}),
      .valid_o  (mul_valid),
      .product_o(charge)
  );

  wci_pulse_rec_t [1:0] stage_record_q;
  logic [1:0] stage_fail_q;
  logic [1:0][STIM_LIMIT_W-1:0] stage_limit_q;
  time_t [1:0] stage_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage_record_q[0] <= record_i;
      stage_fail_q[0] <= static_fail;
      stage_limit_q[0] <= limit_i;
      stage_end_q[0] <= offset + time_t'({record_i.width, 1'b0}) + time_t'(record_i.gap);
    end
    if (flight_q[0]) begin
      stage_record_q[1] <= stage_record_q[0];
      stage_fail_q[1]   <= stage_fail_q[0];
      stage_limit_q[1]  <= stage_limit_q[0];
      stage_end_q[1]    <= stage_end_q[0];
    end
  end

  // verdict against the previous passed pulse, one record per cycle
  logic  prev_valid_q;
  time_t prev_start_q;
  time_t prev_end_q;
  time_t shifted_end;
  time_t verdict_offset;
  time_t after_end;
  time_t after_start;
  logic  verdict_present;
  logic  violation;
  logic  pass;

  assign verdict_present = flight_q[1] && stage_record_q[1].present;
  assign verdict_offset = time_t'(stage_record_q[1].offset);
  assign after_end = prev_end_q + time_t'(min_gap_i);
  assign after_start = prev_start_q + time_t'(spacing_i);
  assign violation = verdict_present && (stage_fail_q[1] || charge > $signed(
      {2'b0, stage_limit_q[1]}
  ) || (prev_valid_q && (verdict_offset < after_end || verdict_offset < after_start)));
  assign pass = verdict_present && !violation;
  assign shifted_end = prev_end_q - time_t'(step_ticks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else if (window_i) begin
      prev_valid_q <= prev_valid_q && shifted_end >= -time_t'(STIM_FORGET_TICKS);
    end else if (pass) begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_i) window_ticks_q <= hop_ticks;
    if (slot_i) step_ticks_q <= step_ticks;
    if (window_i) begin
      prev_start_q <= prev_start_q - time_t'(step_ticks_q);
      prev_end_q   <= shifted_end;
    end else if (pass) begin
      prev_start_q <= verdict_offset;
      prev_end_q   <= stage_end_q[1];
    end
  end

  // output register on pulse_o, a one-entry queue
  logic output_valid;
  wci_pulse_rec_t output_head;

  wci_stim_fifo #(
      .DEPTH(STIM_OUTPUT_DEPTH),
      .WIDTH($bits(wci_pulse_rec_t))
  ) u_output (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (flight_q[1]),
      .data_i (violation ? Suppressed : stage_record_q[1]),
      .pop_i  (handover),
      .valid_o(output_valid),
      .data_o (output_head),
      .full_o (output_full),
      .count_o(output_count)
  );

  always_comb begin
    pulse_o = output_head;
    pulse_o.valid = output_valid;
  end

  // ramp down and lockout
  wci_stim_guard_e guard_q;
  logic [7:0] ramp_step_q;
  logic [CODE_W-1:0] ceiling_q;
  logic violation_q;

  logic [7:0] ramp_next;
  logic [7:0] ramp_left;
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [15:0] quotient;

  assign ramp_next = ramp_step_q + 8'd1;
  assign ramp_left = ramp_frames_i - ramp_next;
  assign divide_start = slot_i && guard_q == STIM_GUARD_RAMP && ramp_next < ramp_frames_i;

  wci_stim_divider #(
      .NUM_W(16),
      .DEN_W(8)
  ) u_ceiling_divider (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (divide_start),
      .numerator_i  ({ramp_left, 8'b0} - {8'b0, ramp_left}),
      .denominator_i(ramp_frames_i),
      .busy_o       (divide_busy),
      .done_o       (divide_done),
      .quotient_o   (quotient)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q     <= STIM_GUARD_NORMAL;
      ramp_step_q <= '0;
      ceiling_q   <= '1;
      violation_q <= 1'b0;
    end else begin
      violation_q <= violation;
      if (clear_i) begin
        guard_q   <= STIM_GUARD_NORMAL;
        ceiling_q <= '1;
      end else begin
        unique case (guard_q)
          STIM_GUARD_NORMAL: begin
            if (violation) begin
              guard_q     <= STIM_GUARD_RAMP;
              ramp_step_q <= '0;
            end
          end
          STIM_GUARD_RAMP: begin
            if (slot_i) begin
              ramp_step_q <= ramp_next;
              if (ramp_next >= ramp_frames_i || ramp_next == '0) begin
                guard_q   <= STIM_GUARD_LOCKED;
                ceiling_q <= '0;
              end
            end else if (divide_done) begin
              ceiling_q <= quotient[CODE_W-1:0];
            end
          end
          STIM_GUARD_LOCKED: ;
          default: guard_q <= STIM_GUARD_NORMAL;
        endcase
      end
    end
  end

  assign ceiling_o = ceiling_q;
  assign ceiling_busy_o = divide_busy;
  assign locked_o = guard_q == STIM_GUARD_LOCKED;
  assign lockout_o = guard_q != STIM_GUARD_NORMAL;
  assign violation_o = violation_q;
  assign busy_o = slot_i || window_i || clear_i || issue || flight_q != '0 || handover
               || divide_busy || violation_q;

  // the quotient never exceeds 255
  logic [7:0] unused_quotient;
  assign unused_quotient = quotient[15:8];

  `WCI_ASSERT_NEVER(issue_without_record_a, issue && !record_valid_i, clk_i, rst_ni)
  `WCI_ASSERT(multiplier_aligned_a, mul_valid == flight_q[1], clk_i, rst_ni)
  `WCI_ASSERT_NEVER(verdict_into_full_queue_a, flight_q[1] && output_full && !handover, clk_i,
                    rst_ni)
  `WCI_ASSERT_NEVER(window_with_records_a, window_i && (flight_q != '0 || output_valid), clk_i,
                    rst_ni)
  `WCI_ASSERT_HANDSHAKE(pulse_held_a, pulse_o.valid, pulse_ready_i, pulse_o, clk_i, rst_ni)
  `WCI_ASSERT(ceiling_in_ramp_a, guard_q != STIM_GUARD_NORMAL || ceiling_q == '1, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(guard_known_a, guard_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // the step is the window plus 125 ticks for every sample of the coarse step
  logic [HOP_W-1:0] coarse_q;

  always_ff @(posedge clk_i) begin
    if (slot_i) coarse_q <= coarse_i;
  end

  `WCI_ASSERT(
      epoch_step_a,
      !window_i || int'(step_ticks_q) == int'(window_ticks_q) + TICKS_PER_SAMPLE * int'(coarse_q),
      clk_i, rst_ni)
  `WCI_ASSERT(
      offset_before_gap_a,
      !pass || int'(verdict_offset) + TICKS_PER_SAMPLE * int'(coarse_q) < int'(step_ticks_q),
      clk_i, rst_ni)
`endif

endmodule
