module wci_ctl_timebase_formal
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic       [HOP_W-1:0] hop_request_i,
    input logic       [     15:0] sleep_samples_i,
    input logic                   commit_pending_i,
    input wci_wake_t              wake_i,
    input wci_steer_t             steer_i
);

  localparam int unsigned CountW = 14;
  localparam int unsigned SlotTick = SLOT_PHASE / LINK_BIT_PERIOD;
  localparam logic [CYCLE_W-1:0] LastCycle = CYCLE_W'(CYCLES_PER_SAMPLE - 1);
  localparam logic [CYCLE_W-1:0] Correction = CYCLE_W'(CORRECTION_CYCLE);

  // committed hop, loaded from a free value at every commit copy
  logic [HOP_W-1:0] hop_q;
  logic copy;
  wci_tick_t tick;
  wci_timebase_t timebase;
  logic pdm_clk, tdm_bclk, tdm_fsync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hop_q <= CTL_CFG_RESET.hop;
    end else if (copy) begin
      if (hop_request_i < HOP_W'(HOP_MIN)) hop_q <= HOP_W'(HOP_MIN);
      else if (hop_request_i > HOP_W'(HOP_MAX)) hop_q <= HOP_W'(HOP_MAX);
      else hop_q <= hop_request_i;
    end
  end

  wci_ctl_timebase u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hop_i           (hop_q),
      .sleep_samples_i (sleep_samples_i),
      .commit_pending_i(commit_pending_i),
      .wake_i          (wake_i),
      .steer_i         (steer_i),
      .copy_o          (copy),
      .tick_o          (tick),
      .timebase_o      (timebase),
      .pdm_clk_o       (pdm_clk),
      .tdm_bclk_o      (tdm_bclk),
      .tdm_fsync_o     (tdm_fsync)
  );

  // start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The covers start from any state that meets the properties and helpers, because a correction
  // lies thousands of cycles after reset and a coarse step tens of thousands.
`ifdef COVER
  `define CHECK(condition) assume (condition)
`else
  `define CHECK(condition) assert (condition)
  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

  logic [CYCLE_W-1:0] c;
  assign c = timebase.cycle;

  // shadow of the sample period: strobes and cycles since the last sample cycle, up to the cycle
  // before, and the fine correction that the rules expect next
  logic [ 6:0] pdm_count_q;
  logic [ 5:0] tdm_count_q;
  logic [ 6:0] link_count_q;
  logic [12:0] period_cycles_q;
  logic lengthened_q, shortened_q;
  logic fine_pending_q, fine_lengthen_q;
  logic [CYCLE_W-1:0] next_cycle_q;
  logic fine_stall, fine_skip;

  assign fine_skip = c == Correction - 1'b1 &&
      (fine_pending_q ? !fine_lengthen_q : steer_i.fine && !steer_i.lengthen);
  assign fine_stall = c == Correction && fine_pending_q && fine_lengthen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pdm_count_q     <= 7'(CYCLES_PER_SAMPLE / PDM_PERIOD);
      tdm_count_q     <= 6'(CYCLES_PER_SAMPLE / TDM_BIT_PERIOD);
      link_count_q    <= 7'(TICKS_PER_SAMPLE);
      period_cycles_q <= 13'(CYCLES_PER_SAMPLE);
      lengthened_q    <= 1'b0;
      shortened_q     <= 1'b0;
      fine_pending_q  <= 1'b0;
      fine_lengthen_q <= 1'b0;
      next_cycle_q    <= '0;
    end else begin
      pdm_count_q     <= (tick.sample ? '0 : pdm_count_q) + 7'(tick.pdm);
      tdm_count_q     <= (tick.sample ? '0 : tdm_count_q) + 6'(tick.tdm_bit);
      link_count_q    <= (tick.sample ? '0 : link_count_q) + 7'(tick.link_bit);
      period_cycles_q <= (tick.sample ? 13'd0 : period_cycles_q) + 1'b1;
      lengthened_q    <= (lengthened_q && !tick.sample) || fine_stall;
      shortened_q     <= (shortened_q && !tick.sample) || fine_skip;
      if (fine_stall || fine_skip) begin
        fine_pending_q <= 1'b0;
      end else if (!fine_pending_q && steer_i.fine) begin
        fine_pending_q  <= 1'b1;
        fine_lengthen_q <= steer_i.lengthen;
      end
      if (fine_stall) next_cycle_q <= c;
      else if (fine_skip) next_cycle_q <= c + CYCLE_W'(2);
      else next_cycle_q <= (c == LastCycle) ? '0 : c + 1'b1;
    end
  end

  // shadow of the slot interval: link ticks from the last slot cycle and sample cycles after it, up
  // to the cycle before, as if a slot had been at the reset hop one period before reset
  logic [CountW-1:0] slot_ticks_q;
  logic [HOP_W:0] slot_samples_q;
  logic [HOP_W-1:0] slot_hop_q;
  logic boundary_seen_q;
  logic boundary_seen;

  assign boundary_seen = (boundary_seen_q && c != '0) || tick.boundary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ticks_q    <= CountW'(TICKS_PER_SAMPLE - SlotTick);
      slot_samples_q  <= '0;
      slot_hop_q      <= CTL_CFG_RESET.hop;
      boundary_seen_q <= 1'b0;
    end else begin
      slot_ticks_q    <= (tick.slot ? '0 : slot_ticks_q) + CountW'(tick.link_bit);
      slot_samples_q  <= tick.slot ? '0 : slot_samples_q + (HOP_W + 1)'(tick.sample);
      boundary_seen_q <= boundary_seen;
      if (tick.slot) slot_hop_q <= tick.hop;
    end
  end

  // shadow of the coarse step: the accepted k, and whether the first slot after the request may
  // still pass without it
  logic [HOP_W-1:0] step_q;
  logic late_q, check_late_q, passed_q;
  logic accept;
  logic late;

  assign accept = steer_i.coarse && steer_i.samples != '0 && step_q == '0;
  assign late   = late_q || (check_late_q && tick.boundary);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      late_q       <= 1'b0;
      check_late_q <= 1'b0;
      passed_q     <= 1'b0;
    end else begin
      check_late_q <= 1'b0;
      if (accept) begin
        step_q       <= steer_i.samples;
        late_q       <= c >= CYCLE_W'(BOUNDARY_PHASE) && boundary_seen;
        check_late_q <= c == CYCLE_W'(BOUNDARY_PHASE - 1);
        passed_q     <= 1'b0;
      end else begin
        late_q <= late && c != '0;
        if (tick.slot && step_q != '0) begin
          if (timebase.coarse != '0) begin
            step_q   <= '0;
            passed_q <= 1'b0;
          end else begin
            passed_q <= 1'b1;
          end
        end
      end
    end
  end

  // port properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // sample period
      `CHECK(c < CYCLE_W'(CYCLES_PER_SAMPLE));
      `CHECK(c == next_cycle_q);
      `CHECK(tick.sample == (c == '0));
      if (tick.sample) begin
        `CHECK(pdm_count_q == 7'(CYCLES_PER_SAMPLE / PDM_PERIOD));
        `CHECK(tdm_count_q == 6'(CYCLES_PER_SAMPLE / TDM_BIT_PERIOD));
        `CHECK(link_count_q == 7'(TICKS_PER_SAMPLE));
        `CHECK(!(lengthened_q && shortened_q));
        `CHECK(period_cycles_q == 13'(CYCLES_PER_SAMPLE) + 13'(lengthened_q) - 13'(shortened_q));
      end
      `CHECK(!((fine_stall || fine_skip) && (lengthened_q || shortened_q) && c != '0));

      // boundary, slot and coarse step
      if (tick.boundary) `CHECK(c == CYCLE_W'(BOUNDARY_PHASE) && !boundary_seen_q);
      if (tick.slot) begin
        `CHECK(c == CYCLE_W'(SLOT_PHASE) && boundary_seen_q);
        `CHECK(32'(slot_ticks_q) == TICKS_PER_SAMPLE * (32'(slot_hop_q) + 32'(timebase.coarse)));
      end
      if (timebase.coarse != '0) `CHECK(tick.slot && timebase.coarse == step_q);
      if (tick.slot && step_q != '0 && timebase.coarse == '0) `CHECK(late_q && !passed_q);
    end
  end

  // helpers that tie the timebase state to the shadows
  logic in_progress;
  logic [31:0] interval_samples;
  logic boundary_period;

  assign in_progress = step_q != '0 && !u_dut.coarse_held_q;
  assign interval_samples = 32'(slot_hop_q) + (in_progress ? 32'(step_q) : '0);
  assign boundary_period = u_dut.periods_left_q == '0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      `CHECK(u_dut.pdm_phase_q == 6'(c % CYCLE_W'(PDM_PERIOD)));
      `CHECK(u_dut.tdm_phase_q == 7'(c % CYCLE_W'(TDM_BIT_PERIOD)));
      `CHECK(tick.pdm == (c % CYCLE_W'(PDM_PERIOD) == CYCLE_W'(PDM_PERIOD / 2)));
      `CHECK(tick.tdm_bit == (c % CYCLE_W'(TDM_BIT_PERIOD) == CYCLE_W'((TDM_BIT_PERIOD + 1) / 2)));
      `CHECK(tick.link_bit == (c % CYCLE_W'(LINK_BIT_PERIOD) == '0));
      if (c != '0) begin
        `CHECK(pdm_count_q == 7'((c + CYCLE_W'(PDM_PERIOD / 2 - 1)) / CYCLE_W'(PDM_PERIOD)));
        `CHECK(
            tdm_count_q == 6'((c + CYCLE_W'(TDM_BIT_PERIOD / 2 - 1)) / CYCLE_W'(TDM_BIT_PERIOD)));
        `CHECK(link_count_q == 7'((c + CYCLE_W'(LINK_BIT_PERIOD - 1)) / CYCLE_W'(LINK_BIT_PERIOD)));
        `CHECK(period_cycles_q == 13'(c) + 13'(lengthened_q) - 13'(shortened_q));
        `CHECK(boundary_seen_q == (boundary_period && c > CYCLE_W'(BOUNDARY_PHASE)));
      end
      if (c < Correction && c != '0) `CHECK(!lengthened_q && !shortened_q);
      `CHECK(!(lengthened_q && shortened_q));
      if (c == Correction && lengthened_q) `CHECK(!fine_pending_q);
      if (lengthened_q && c != '0) `CHECK(c >= Correction);
      if (shortened_q && c != '0) `CHECK(c > Correction);
      `CHECK(u_dut.fine_pending_q == fine_pending_q);
      if (fine_pending_q) `CHECK(u_dut.fine_lengthen_q == fine_lengthen_q);

      `CHECK(tick.boundary == (boundary_period && c == CYCLE_W'(BOUNDARY_PHASE)));
      `CHECK(tick.slot == (boundary_period && c == CYCLE_W'(SLOT_PHASE)));
      `CHECK(
          32'(slot_ticks_q) + SlotTick == TICKS_PER_SAMPLE * 32'(slot_samples_q) +
              32'(link_count_q));
      `CHECK(u_dut.coarse_q == step_q);
      if (c != '0) `CHECK(u_dut.coarse_held_q == (step_q != '0 && late));
      if (u_dut.coarse_held_q) `CHECK(boundary_period && c >= CYCLE_W'(BOUNDARY_PHASE));
      if (check_late_q) `CHECK(c == CYCLE_W'(BOUNDARY_PHASE));
      if (passed_q) `CHECK(step_q != '0);
      if (passed_q && u_dut.coarse_held_q) `CHECK(boundary_period && c > CYCLE_W'(SLOT_PHASE));
      if (boundary_period && c > CYCLE_W'(SLOT_PHASE)) begin
        `CHECK(slot_samples_q == '0 && !in_progress && slot_hop_q == hop_q);
      end else begin
        `CHECK(32'(slot_samples_q) + 32'(c == '0) + 32'(u_dut.periods_left_q) == interval_samples);
        if (!(boundary_period && c >= CYCLE_W'(BOUNDARY_PHASE))) `CHECK(slot_hop_q == hop_q);
      end
      `CHECK(hop_q >= HOP_W'(HOP_MIN) && hop_q <= HOP_W'(HOP_MAX));
    end
  end

  // reachability of every case of correction
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      cover (fine_stall);
      cover (fine_skip && !fine_pending_q);
      cover (fine_skip && fine_pending_q);
      cover (timebase.coarse != '0 && passed_q);
      cover (timebase.coarse != '0 && !passed_q);
    end
  end

  logic unused;
  assign unused = ^{pdm_clk, tdm_bclk, tdm_fsync, tick.frame_start, tick.slot_frame, tick.commit,
                    tick.wake, tick.asleep, tick.frame_id};

endmodule
