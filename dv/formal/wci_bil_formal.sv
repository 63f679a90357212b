module wci_bil_formal
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input wci_tick_t        tick_i,
    input wci_timebase_t    timebase_i,
    input wci_bil_cfg_t     cfg_i,
    input wci_stim_status_t stim_status_i,
    input wci_bt_bit_t      bin_bit_i
);

  localparam int WordLimit = 1 << BIL_FREQ_FRAC;
  localparam int CoarseLimit = BIL_COARSE_LIMIT;
  localparam int ArrivalCycles = BIL_ARRIVAL_TICKS * LINK_BIT_PERIOD;
  localparam int PositionLimit = 1 << BIL_POSITION_W;
  localparam int LatencyLimit = (1 << 16) - 1;
  localparam logic [CYCLE_W-1:0] LastCycle = CYCLE_W'(CYCLES_PER_SAMPLE - 1);
  localparam logic [CYCLE_W-1:0] Correction = CYCLE_W'(CORRECTION_CYCLE);

  // The synchronized radio strobe rises at most once per 200 ns (12.8 cycles). Sampling and a late
  // resolving synchronizer flop can bring two received bits within 11 cycles, but no closer.
  localparam int unsigned BitSpacing = 11;

  logic bin_tx;
  logic bin_active;
  wci_steer_t steer;
  wci_bil_status_t status;
  logic busy;

  wci_bil u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick_i),
      .timebase_i   (timebase_i),
      .cfg_i        (cfg_i),
      .stim_status_i(stim_status_i),
      .bin_bit_i    (bin_bit_i),
      .bin_tx_o     (bin_tx),
      .bin_active_o (bin_active),
      .steer_o      (steer),
      .status_o     (status),
      .busy_o       (busy)
  );

  // start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The covers start from any state that meets the properties and helpers, because a steering
  // message ends more than 3,000 cycles after reset.
`ifdef COVER
  `define CHECK(name, condition) name: assume (condition)
`else
  `define CHECK(name, condition) name: assert (condition)
  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

  // previous cycle of the environment
  logic [CYCLE_W-1:0] c;
  logic rst_q;
  logic [CYCLE_W-1:0] c_q;
  logic held_q;
  logic boundary_seen_q;
  logic [3:0] bit_gap_q;
  wci_bil_cfg_t cfg_q;
  logic [HOP_W-1:0] hop_q;

  assign c = timebase_i.cycle;

  always_ff @(posedge clk_i) begin
    rst_q           <= rst_ni;
    c_q             <= c;
    held_q          <= c == Correction && c_q == Correction;
    boundary_seen_q <= tick_i.boundary || (boundary_seen_q && !tick_i.sample);
    bit_gap_q       <= bin_bit_i.valid ? '0 : bit_gap_q == '1 ? bit_gap_q : bit_gap_q + 1'b1;
    cfg_q           <= cfg_i;
    hop_q           <= tick_i.hop;
  end

  // timebase, commit and radio rules
  always_comb begin
    assume (c < CYCLE_W'(CYCLES_PER_SAMPLE));
    if (!rst_ni || (!rst_q && !init_q)) begin
      assume (c == '0);
    end else if (!init_q) begin
      assume (c == (c_q == LastCycle ? '0 : c_q + 1'b1) || (c == c_q && c == Correction && !held_q)
              || (c == Correction + 1'b1 && c_q == Correction - 1'b1));
    end
    assume (tick_i.sample == (c == '0));
    assume (tick_i.link_bit == (c % CYCLE_W'(LINK_BIT_PERIOD) == '0));
    if (tick_i.boundary) assume (rst_ni && c == CYCLE_W'(BOUNDARY_PHASE));
    assume (tick_i.slot == (rst_ni && boundary_seen_q && c == CYCLE_W'(SLOT_PHASE)));
    if (tick_i.commit) assume (tick_i.boundary);
    if (timebase_i.coarse != '0) assume (tick_i.slot);
    assume (tick_i.hop >= HOP_W'(HOP_MIN) && tick_i.hop <= HOP_W'(HOP_MAX));
    if (!rst_ni) begin
      assume (cfg_i == BIL_CFG_RESET && tick_i.hop == CTL_CFG_RESET.hop);
    end else if (!init_q && !tick_i.commit) begin
      assume (cfg_i == cfg_q && tick_i.hop == hop_q);
    end
    if (bin_bit_i.valid && !init_q) assume (bit_gap_q >= 4'(BitSpacing - 1));
  end

  // committed role, and the previous cycle of the outputs
  wci_bil_role_e role;
  wci_bil_role_e role_q;
  logic restart;

  assign role = cfg_i.role == BIL_ROLE_LEADER ? BIL_ROLE_LEADER
              : cfg_i.role == BIL_ROLE_FOLLOWER ? BIL_ROLE_FOLLOWER : BIL_ROLE_OFF;
  assign restart = role != role_q;

  // loop saturation from the status outputs, at full width
  logic signed [33:0] proportional;
  logic signed [35:0] loop_sum;
  logic saturated;

  assign proportional = $signed({status.phase_error, 16'h0000}) >>> cfg_i.kp_shift;
  assign loop_sum = 36'(proportional) + 36'($signed(u_dut.loop_q.integral));
  assign saturated = loop_sum > 36'sd65536 || loop_sum < -36'sd65536;

  logic sample_q;
  logic fine_q;
  logic coarse_q;
  logic restart_q;
  logic saturated_q;
  logic signed [BIL_FREQ_W-1:0] integral_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q      <= BIL_ROLE_OFF;
      sample_q    <= 1'b0;
      fine_q      <= 1'b0;
      coarse_q    <= 1'b0;
      restart_q   <= 1'b0;
      saturated_q <= 1'b0;
      integral_q  <= '0;
    end else begin
      role_q      <= role;
      sample_q    <= tick_i.sample;
      fine_q      <= steer.fine;
      coarse_q    <= steer.coarse;
      restart_q   <= restart;
      saturated_q <= saturated;
      integral_q  <= u_dut.loop_q.integral;
    end
  end

  // phase error of the request, and its value in 0..Pc-1
  int period;
  int error;
  int error_wrapped;
  logic [4:0] events;

  assign period = int'(tick_i.hop) * CYCLES_PER_SAMPLE;
  assign error = int'($signed(status.phase_error));
  assign error_wrapped = error < 0 ? error + period : error;
  assign events = {
    status.lock_event,
    status.unlock_event,
    status.conflict_event,
    status.mismatch_event,
    status.discard_event
  };

  // port properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // requests
      `CHECK(one_request_a, !(steer.fine && steer.coarse));
      if (steer.fine) begin
        `CHECK(fine_after_sample_a, sample_q && !fine_q);
        `CHECK(fine_follower_a, role_q == BIL_ROLE_FOLLOWER);
      end
      if (steer.coarse) begin
        `CHECK(coarse_width_a, !coarse_q);
        `CHECK(coarse_unlocked_a, role_q == BIL_ROLE_FOLLOWER && !status.locked);
        `CHECK(coarse_range_a, steer.samples != '0 && steer.samples < tick_i.hop);
        `CHECK(coarse_error_a,
               error >= -(period / 2) && error < period / 2
               && (error > CoarseLimit || error < -CoarseLimit));
        `CHECK(coarse_value_a,
               int'(steer.samples) * CYCLES_PER_SAMPLE <= error_wrapped + CoarseLimit
               && error_wrapped + CoarseLimit < (int'(steer.samples) + 1) * CYCLES_PER_SAMPLE);
      end

      // loop
      `CHECK(freq_clamp_a,
             status.freq <= BIL_FREQ_W'(WordLimit) && status.freq >= -BIL_FREQ_W'(WordLimit));
      if (role_q != BIL_ROLE_FOLLOWER) `CHECK(leader_idle_a, status.freq == '0 && !status.locked);
      if (u_dut.loop_q.integral != integral_q && !restart_q)
        `CHECK(integral_frozen_a, !saturated_q);

      // role off, and the cycle after a role change
      if (role_q == BIL_ROLE_OFF) begin
        `CHECK(off_outputs_a,
               !bin_tx && !bin_active && !steer.fine && !steer.coarse && events == '0
               && !status.locked && status.freq == '0 && status.peer == '0);
        `CHECK(off_busy_a, busy == (tick_i.commit && role != BIL_ROLE_OFF));
      end
      if (restart_q) begin
        `CHECK(restart_outputs_a,
               !bin_tx && !bin_active && !steer.fine && !steer.coarse
               && events == '0 && !status.locked && status.freq == '0 && status.peer == '0);
      end
    end
  end

  // helper invariants
  function automatic logic [4:0] decision_cycle(wci_bil_step_e step, logic [2:0] shift);
    unique case (step)
      BIL_STEP_OFFSET:       return 5'd1;
      BIL_STEP_WRAP:         return 5'd8 - 5'(shift);
      BIL_STEP_FOLD:         return 5'd9;
      BIL_STEP_ERROR:        return 5'd10;
      BIL_STEP_DIVIDE:       return 5'd15 - 5'(shift);
      BIL_STEP_PROPORTIONAL: return 5'd11;
      BIL_STEP_INTEGRAL:     return 5'd12;
      default:               return 5'd0;
    endcase
  endfunction

  // error and settle window of the decision before the last one
  logic decided_q;
  logic signed [BIL_FREQ_W-1:0] phase_before_q;
  logic [7:0] settle_q;
  int swing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q      <= 1'b0;
      phase_before_q <= '0;
      settle_q       <= '0;
    end else if (restart) begin
      decided_q <= 1'b0;
    end else if (u_dut.loop_q.step == BIL_STEP_ERROR) begin
      decided_q      <= 1'b1;
      phase_before_q <= u_dut.loop_q.phase;
      settle_q       <= cfg_i.settle_window;
    end
  end

  assign swing = int'($signed(u_dut.loop_q.phase)) - int'(phase_before_q);

  // a decision inside the lock window that fails the settle test
  logic settle_reject;

  assign settle_reject = u_dut.loop_q.step == BIL_STEP_PROPORTIONAL && decided_q
                      && !u_dut.loop_q.settled && u_dut.in_window;

  wci_bil_step_e step;
  logic [2:0] shift;
  logic [4:0] phase;
  int acc;
  int divide_unit;

  assign step = u_dut.loop_q.step;
  assign shift = u_dut.loop_q.shift;
  assign phase = c[4:0];
  assign acc = int'($signed(u_dut.acc_q));
  assign divide_unit = CYCLES_PER_SAMPLE << (int'(shift) + 1);

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      `CHECK(role_a, u_dut.role_q == role_q);
      `CHECK(integral_clamp_a,
             u_dut.loop_q.integral <= BIL_FREQ_W'(WordLimit)
             && u_dut.loop_q.integral >= -BIL_FREQ_W'(WordLimit));
      if (role_q == BIL_ROLE_OFF) begin
        `CHECK(off_idle_a,
               step == BIL_STEP_IDLE && !u_dut.burst_q.open && !u_dut.tx_q.waiting && !u_dut.tx_q.active);
      end

      // decision, between two link ticks
      if (steer.fine) `CHECK(fine_cycle_a, c == CYCLE_W'(1));
      if (steer.coarse) `CHECK(coarse_cycle_a, phase == 5'd16 && step == BIL_STEP_IDLE);
      if (step != BIL_STEP_IDLE) begin
        `CHECK(decision_role_a, role_q == BIL_ROLE_FOLLOWER);
        `CHECK(decision_cycle_a, phase == decision_cycle(step, shift));
      end
      if (step == BIL_STEP_WRAP) `CHECK(wrap_shift_a, shift < 3'(BIL_WRAP_STEPS));
      if (step == BIL_STEP_DIVIDE) `CHECK(divide_shift_a, shift < 3'(BIL_DIVIDE_STEPS));

      // accumulator at each step
      if (step == BIL_STEP_OFFSET) begin
        `CHECK(offset_acc_a,
               acc >= -(LatencyLimit + ArrivalCycles) && acc < PositionLimit - ArrivalCycles);
      end
      if (step == BIL_STEP_WRAP) begin
        `CHECK(wrap_acc_a,
               acc >= -(period << (int'(shift) + 1)) && acc < (period << (int'(shift) + 1)));
      end
      if (step == BIL_STEP_FOLD) `CHECK(fold_acc_a, acc >= -period && acc < period);
      if (step == BIL_STEP_ERROR) `CHECK(error_acc_a, acc >= 0 && acc < period);
      if (step == BIL_STEP_DIVIDE) begin
        `CHECK(divide_error_a,
               !status.locked && error >= -(period / 2) && error < period / 2
               && (error > CoarseLimit || error < -CoarseLimit));
        `CHECK(divide_acc_a, acc >= 0 && acc < divide_unit);
        `CHECK(divide_quotient_a,
               int'(u_dut.loop_q.samples) * divide_unit + acc == error_wrapped + CoarseLimit);
      end
      if (step == BIL_STEP_INTEGRAL) `CHECK(saturation_a, u_dut.saturated_q == saturated);

      // settle test against the error of the decision before
      if (decided_q) begin
        `CHECK(settled_a,
               u_dut.loop_q.settled == (swing <= int'(settle_q) && swing >= -int'(settle_q)));
      end else begin
        `CHECK(unsettled_a, !u_dut.loop_q.settled);
      end
      if (u_dut.loop_q.run != '0 && step < BIL_STEP_PROPORTIONAL) begin
        `CHECK(run_settled_a, u_dut.loop_q.settled);
      end
      if (status.lock_event) begin
        `CHECK(lock_rule_a,
               u_dut.loop_q.settled && error <= int'(cfg_i.lock_window)
               && error >= -int'(cfg_i.lock_window));
      end

      // receiver around a decision
      if (u_dut.burst_q.open) `CHECK(rx_count_a, u_dut.burst_q.count != '0);
      if (u_dut.burst_q.open && u_dut.burst_q.count >= 6'(BIL_SYNC_BITS)) begin
        `CHECK(timestamp_a, step == BIL_STEP_IDLE && acc >= 0 && acc < PositionLimit);
      end
      if (step != BIL_STEP_IDLE && u_dut.burst_q.open) begin
        `CHECK(rx_decision_a, u_dut.burst_q.count <= 6'd2);
        if (u_dut.burst_q.count == 6'd1) `CHECK(rx_first_a, 5'(bit_gap_q) + 5'd2 <= phase);
        if (u_dut.burst_q.count == 6'd2) begin
          `CHECK(rx_second_a, 5'(bit_gap_q) + 5'(BitSpacing + 2) <= phase);
        end
      end
    end
  end

  // reachability of both requests and of a saturated decision
`ifdef COVER
  always_comb begin
    if (init_q) assume (step == BIL_STEP_IDLE && !steer.fine && !steer.coarse);
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      coarse_c : cover (steer.coarse);
      lengthen_c : cover (steer.fine && steer.lengthen);
      shorten_c : cover (steer.fine && !steer.lengthen);
      saturated_c : cover (step == BIL_STEP_INTEGRAL && saturated);
      settle_reject_c : cover (settle_reject);
    end
  end

endmodule
