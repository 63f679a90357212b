`include "wci_assert.svh"

module wci_stim_sched
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // window start
    input logic                                   window_i,
    input logic                                   take_i,
    input logic                                   active_i,
    input logic [     OFFSET_W-1:0]               window_ticks_i,
    input logic [  STIM_STEP_W-1:0]               step_ticks_i,
    input logic [CHANNEL_COUNT-1:0]               selected_i,
    input logic [CHANNEL_COUNT-1:0]               zc_valid_i,
    input logic [CHANNEL_COUNT-1:0][OFFSET_W-1:0] zc_offset_i,

    // pulse rules
    input logic [STIM_PERIOD_W-1:0] period_i,
    input logic [              7:0] spacing_i,
    input logic [              7:0] min_gap_i,
    input logic [              9:0] length_i,

    // steps into the record path
    input  logic                 hold_i,
    input  logic                 room_i,
    output logic                 launch_o,
    output logic                 emit_o,
    output logic                 last_o,
    output logic [CHANNEL_W-1:0] channel_o,
    output logic [ OFFSET_W-1:0] start_o,
    output logic                 busy_o
);

  localparam int unsigned TreeSize = 32;
  localparam int unsigned TreeLevels = 5;
  localparam int unsigned StageLevel = 3;
  localparam int unsigned StageSize = TreeSize >> StageLevel;
  localparam int unsigned WideW = STIM_DUE_W + 2;
  localparam int unsigned ChannelIndexW = $clog2(CHANNEL_COUNT);

  typedef logic signed [STIM_DUE_W-1:0] due_t;
  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [STIM_TIME_W-1:0] time_t;

  wci_stim_sched_e state_q, state_d;

  due_t [CHANNEL_COUNT-1:0] due_q;
  due_t [CHANNEL_COUNT-1:0] due_d;
  logic [CHANNEL_COUNT-1:0] carried_q, carried_d;
  logic [CHANNEL_COUNT-1:0] zc_frame_q;
  logic active_q;
  logic prev_valid_q, prev_valid_d;
  time_t prev_start_q, prev_start_d;
  time_t prev_end_q, prev_end_d;
  time_t earliest_q, earliest_d;

  logic pick_valid_q;
  logic [CHANNEL_W-1:0] pick_channel_q;
  due_t pick_due_q;

  // window, epoch step and rules in the units of the timers
  wide_t window_due;
  time_t window_time;
  wide_t epoch_due;
  time_t epoch_time;
  time_t step_ticks;
  time_t after_end;
  time_t after_start;
  time_t first_earliest;

  assign window_due = wide_t'({window_ticks_i, 4'b0});
  assign window_time = time_t'({1'b0, window_ticks_i});
  assign epoch_due = wide_t'({step_ticks_i, 4'b0});
  assign epoch_time = time_t'({1'b0, step_ticks_i});
  assign step_ticks = time_t'({1'b0, length_i}) + time_t'({6'b0, min_gap_i}) < time_t'({6'b0, spacing_i})
                    ? time_t'({6'b0, spacing_i}) : time_t'({1'b0, length_i}) + time_t'({6'b0, min_gap_i});

  // earliest start of the first step, from the previous pulse
  always_comb begin
    after_end = prev_end_q + time_t'({6'b0, min_gap_i});
    after_start = prev_start_q + time_t'({6'b0, spacing_i});
    first_earliest = '0;
    if (prev_valid_q && after_end > first_earliest) first_earliest = after_end;
    if (prev_valid_q && after_start > first_earliest) first_earliest = after_start;
  end

  // One adder per channel serves the window update, the catch-up and the carried flags. It
  // subtracts the epoch step in the window update, adds the channel's period in a catch-up cycle
  // and subtracts the window otherwise.
  wide_t earliest_due;
  wide_t [CHANNEL_COUNT-1:0] channel_step;
  wide_t [CHANNEL_COUNT-1:0] moved;
  logic [CHANNEL_COUNT-1:0] behind;

  assign earliest_due = wide_t'({earliest_q, 4'b0});

  always_comb begin
    for (int c = 0; c < CHANNEL_COUNT; c++) begin
      if (state_q == STIM_SCHED_IDLE) channel_step[c] = -epoch_due;
      else if (state_q != STIM_SCHED_CATCH) channel_step[c] = -window_due;
      else if (zc_frame_q[c]) channel_step[c] = window_due;
      else channel_step[c] = wide_t'({1'b0, period_i});
      moved[c]  = wide_t'(due_q[c]) + channel_step[c];
      behind[c] = selected_i[c] && earliest_due >= moved[c];
    end
  end

  // ties go to the left, which holds the lower channel
  function automatic logic left_wins(logic left_valid, due_t left_due, logic right_valid,
                                     due_t right_due);
    return left_valid && (!right_valid || left_due <= right_due);
  endfunction

  // comparator tree over due times, registered after StageLevel levels
  logic [StageLevel:0][TreeSize-1:0] low_valid;
  due_t [StageLevel:0][TreeSize-1:0] low_due;
  logic [StageLevel:0][TreeSize-1:0][CHANNEL_W-1:0] low_channel;
  logic [StageSize-1:0] stage_valid_q;
  due_t [StageSize-1:0] stage_due_q;
  logic [StageSize-1:0][CHANNEL_W-1:0] stage_channel_q;
  logic [TreeLevels-StageLevel:0][StageSize-1:0] high_valid;
  due_t [TreeLevels-StageLevel:0][StageSize-1:0] high_due;
  logic [TreeLevels-StageLevel:0][StageSize-1:0][CHANNEL_W-1:0] high_channel;
  logic tree_valid;
  due_t tree_due;
  logic [CHANNEL_W-1:0] tree_channel;

  always_comb begin
    low_valid   = '0;
    low_due     = '0;
    low_channel = '0;
    for (int c = 0; c < CHANNEL_COUNT; c++) begin
      low_valid[0][c]   = selected_i[c];
      low_due[0][c]     = due_q[c];
      low_channel[0][c] = CHANNEL_W'(c);
    end
    for (int level = 0; level < StageLevel; level++) begin
      for (int i = 0; i < (TreeSize >> (level + 1)); i++) begin
        if (left_wins(
                low_valid[level][2*i],
                low_due[level][2*i],
                low_valid[level][2*i+1],
                low_due[level][2*i+1]
            )) begin
          low_valid[level+1][i]   = 1'b1;
          low_due[level+1][i]     = low_due[level][2*i];
          low_channel[level+1][i] = low_channel[level][2*i];
        end else begin
          low_valid[level+1][i]   = low_valid[level][2*i+1];
          low_due[level+1][i]     = low_due[level][2*i+1];
          low_channel[level+1][i] = low_channel[level][2*i+1];
        end
      end
    end
  end

  always_comb begin
    high_valid      = '0;
    high_due        = '0;
    high_channel    = '0;
    high_valid[0]   = stage_valid_q;
    high_due[0]     = stage_due_q;
    high_channel[0] = stage_channel_q;
    for (int level = 0; level < TreeLevels - StageLevel; level++) begin
      for (int i = 0; i < (StageSize >> (level + 1)); i++) begin
        if (left_wins(
                high_valid[level][2*i],
                high_due[level][2*i],
                high_valid[level][2*i+1],
                high_due[level][2*i+1]
            )) begin
          high_valid[level+1][i]   = 1'b1;
          high_due[level+1][i]     = high_due[level][2*i];
          high_channel[level+1][i] = high_channel[level][2*i];
        end else begin
          high_valid[level+1][i]   = high_valid[level][2*i+1];
          high_due[level+1][i]     = high_due[level][2*i+1];
          high_channel[level+1][i] = high_channel[level][2*i+1];
        end
      end
    end
  end

  assign tree_valid   = high_valid[TreeLevels-StageLevel][0];
  assign tree_due     = high_due[TreeLevels-StageLevel][0];
  assign tree_channel = high_channel[TreeLevels-StageLevel][0];

  // placement of the picked pulse
  time_t floor_ticks;
  time_t start;
  wide_t pick_period;
  wide_t next_due;
  logic  past_window;

  always_comb begin
    floor_ticks = time_t'(pick_due_q >>> 4);
    start = floor_ticks < earliest_q ? earliest_q : floor_ticks;
    pick_period = zc_frame_q[pick_channel_q[ChannelIndexW-1:0]] ? window_due
                : wide_t'({1'b0, period_i});
    next_due = wide_t'(pick_due_q) + pick_period;
    past_window = !pick_valid_q || start >= window_time;
  end

  // window update and steps
  wide_t shifted;

  always_comb begin
    state_d      = state_q;
    due_d        = due_q;
    carried_d    = carried_q;
    prev_valid_d = prev_valid_q;
    prev_start_d = prev_start_q;
    prev_end_d   = prev_end_q;
    earliest_d   = earliest_q;
    launch_o     = 1'b0;
    emit_o       = 1'b0;
    last_o       = 1'b0;
    shifted      = '0;

    unique case (state_q)
      STIM_SCHED_IDLE: begin
        if (window_i) begin
          for (int c = 0; c < CHANNEL_COUNT; c++) begin
            shifted = moved[c];
            if (shifted < 0 && !(carried_q[c] && active_i)) begin
              shifted = wide_t'(c << (STIM_STAGGER_SHIFT + 4));
            end
            if (active_i && selected_i[c] && zc_valid_i[c]) begin
              shifted = wide_t'({zc_offset_i[c], 4'b0});
            end
            due_d[c] = due_t'(shifted);
          end
          carried_d    = '0;
          prev_start_d = prev_start_q - epoch_time;
          prev_end_d   = prev_end_q - epoch_time;
          if (!prev_valid_q || prev_end_d < -time_t'(STIM_FORGET_TICKS)) prev_valid_d = 1'b0;
          if (take_i) state_d = STIM_SCHED_START;
        end
      end

      // an empty frame is only its terminator, and needs neither limits nor ceiling
      STIM_SCHED_START: begin
        if (!active_q) begin
          emit_o  = 1'b1;
          last_o  = 1'b1;
          state_d = STIM_SCHED_IDLE;
        end else if (!hold_i) begin
          launch_o   = 1'b1;
          earliest_d = first_earliest;
          state_d    = STIM_SCHED_CATCH;
        end
      end

      // one period per cycle for every channel behind, the tree stage loads once none is
      STIM_SCHED_CATCH: begin
        for (int c = 0; c < CHANNEL_COUNT; c++) begin
          if (behind[c]) due_d[c] = due_t'(moved[c]);
        end
        if (behind == '0) state_d = STIM_SCHED_PICK;
      end

      STIM_SCHED_PICK: state_d = STIM_SCHED_PLACE;

      STIM_SCHED_PLACE: begin
        if (room_i) begin
          emit_o = 1'b1;
          if (past_window) begin
            for (int c = 0; c < CHANNEL_COUNT; c++) begin
              carried_d[c] = selected_i[c] && moved[c] < 0;
            end
            last_o  = 1'b1;
            state_d = STIM_SCHED_IDLE;
          end else begin
            due_d[pick_channel_q[ChannelIndexW-1:0]] = due_t'(next_due);
            prev_valid_d = 1'b1;
            prev_start_d = start;
            prev_end_d = start + time_t'({4'b0, length_i});
            earliest_d = start + step_ticks;
            state_d = STIM_SCHED_CATCH;
          end
        end
      end

      default: state_d = STIM_SCHED_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= STIM_SCHED_IDLE;
      due_q        <= '0;
      carried_q    <= '0;
      zc_frame_q   <= '0;
      active_q     <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      due_q        <= due_d;
      carried_q    <= carried_d;
      prev_valid_q <= prev_valid_d;
      if (state_q == STIM_SCHED_IDLE && window_i) begin
        zc_frame_q <= active_i ? selected_i & zc_valid_i : '0;
        active_q   <= active_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prev_start_q <= prev_start_d;
    prev_end_q   <= prev_end_d;
    earliest_q   <= earliest_d;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == STIM_SCHED_CATCH && behind == '0) begin
      for (int i = 0; i < StageSize; i++) begin
        stage_valid_q[i]   <= low_valid[StageLevel][i];
        stage_due_q[i]     <= low_due[StageLevel][i];
        stage_channel_q[i] <= low_channel[StageLevel][i];
      end
    end
    if (state_q == STIM_SCHED_PICK) begin
      pick_valid_q   <= tree_valid;
      pick_channel_q <= tree_channel;
      pick_due_q     <= tree_due;
    end
  end

  assign channel_o = pick_channel_q;
  assign start_o = start[OFFSET_W-1:0];
  assign busy_o = window_i || (state_q != STIM_SCHED_IDLE && !(state_q == STIM_SCHED_PLACE && !room_i));

  // timers stay inside their width
  logic [CHANNEL_COUNT-1:0] advance_fits;
  logic [CHANNEL_COUNT-1:0] kept_fits;

  always_comb begin
    for (int c = 0; c < CHANNEL_COUNT; c++) begin
      advance_fits[c] = !behind[c] || wide_t'(due_t'(moved[c])) == moved[c];
      kept_fits[c] = !(carried_q[c] && active_i) || wide_t'(due_t'(moved[c])) == moved[c];
    end
  end

  `WCI_ASSERT_NEVER(window_while_busy_a, window_i && state_q != STIM_SCHED_IDLE, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(emit_without_room_a, emit_o && !room_i, clk_i, rst_ni)
  `WCI_ASSERT(emitted_in_window_a, !(emit_o && !last_o) || start < window_time, clk_i, rst_ni)
  `WCI_ASSERT(earliest_not_negative_a,
              !(state_q == STIM_SCHED_CATCH || state_q == STIM_SCHED_PLACE) || earliest_q >= 0,
              clk_i, rst_ni)
  `WCI_ASSERT(step_covers_window_a, !window_i || step_ticks_i >= STIM_STEP_W'(window_ticks_i),
              clk_i, rst_ni)
  `WCI_ASSERT(window_update_fits_a, !(state_q == STIM_SCHED_IDLE && window_i) || kept_fits == '1,
              clk_i, rst_ni)
  `WCI_ASSERT(catch_up_fits_a, state_q != STIM_SCHED_CATCH || advance_fits == '1, clk_i, rst_ni)
  `WCI_ASSERT(next_due_fits_a, !(emit_o && !last_o) || wide_t'(due_t'(next_due)) == next_due,
              clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
