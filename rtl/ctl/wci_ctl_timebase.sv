`include "wci_assert.svh"

module wci_ctl_timebase
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [HOP_W-1:0] hop_i,
    input logic       [     15:0] sleep_samples_i,
    input logic                   commit_pending_i,
    input wci_wake_t              wake_i,
    input wci_steer_t             steer_i,

    output logic          copy_o,
    output wci_tick_t     tick_o,
    output wci_timebase_t timebase_o,
    output logic          pdm_clk_o,
    output logic          tdm_bclk_o,
    output logic          tdm_fsync_o
);

  localparam int unsigned CycleW = CYCLE_W;
  localparam int unsigned PeriodsW = HOP_W + 1;
  localparam int unsigned PdmW = $clog2(PDM_PERIOD);
  localparam int unsigned TdmW = $clog2(TDM_BIT_PERIOD);
  localparam int unsigned LinkW = $clog2(LINK_BIT_PERIOD);
  localparam int unsigned PdmHigh = PDM_PERIOD / 2;
  localparam int unsigned TdmHigh = (TDM_BIT_PERIOD + 1) / 2;
  localparam logic [HOP_W-1:0] FirstBoundary = CTL_CFG_RESET.hop - 1'b1;

  logic [CycleW-1:0] cycle_q, cycle_d;
  logic [PdmW-1:0] pdm_phase_q, pdm_phase_d;
  logic [TdmW-1:0] tdm_phase_q, tdm_phase_d;
  logic [PeriodsW-1:0] periods_left_q, periods_left_d;
  logic fine_pending_q, fine_pending_d;
  logic fine_lengthen_q, fine_lengthen_d;
  logic [HOP_W-1:0] coarse_q, coarse_d;
  logic coarse_held_q, coarse_held_d;
  logic [15:0] silence_q, silence_d;
  logic asleep_q, asleep_d;
  logic framed_q, framed_d;
  logic [FRAME_ID_W-1:0] frame_id_q, frame_id_d;

  logic pdm_clk_q, tdm_bclk_q, tdm_fsync_q;
  logic pdm_q, tdm_bit_q, link_bit_q, sample_q;
  logic boundary_q, frame_start_q, slot_q, slot_frame_q, commit_q, wake_q;

  logic boundary_d, frame_start_d, slot_d, wake_d;
  logic quiet, loud;
  logic stall, skip;
  logic coarse_accept, coarse_now, coarse_last;
  logic boundary_decided, reload;
  logic [PeriodsW-1:0] periods_added;

  // fine correction at c = 2001
  // A shortening requested in the cycle with c = 2000 is taken straight from the input, so that it
  // still skips the next cycle and does not wait a sample.
  assign stall = fine_pending_q && fine_lengthen_q && cycle_q == CycleW'(CORRECTION_CYCLE);
  assign skip = (cycle_q == CycleW'(CORRECTION_CYCLE - 1)) &&
      (fine_pending_q ? !fine_lengthen_q : steer_i.fine && !steer_i.lengthen);

  always_comb begin
    fine_pending_d  = fine_pending_q;
    fine_lengthen_d = fine_lengthen_q;
    if (stall || skip) begin
      fine_pending_d = 1'b0;
    end else if (!fine_pending_q && steer_i.fine) begin
      fine_pending_d  = 1'b1;
      fine_lengthen_d = steer_i.lengthen;
    end
  end

  // coarse correction
  // A step goes into the period count while the next boundary is open. Once the boundary is decided
  // the step waits for the reload at the end of the boundary period.
  assign reload = (cycle_d == '0) && (periods_left_q == '0);
  assign boundary_decided = (periods_left_q == '0) && (cycle_q >= CycleW'(BOUNDARY_PHASE - 1));
  assign coarse_accept = steer_i.coarse && steer_i.samples != '0 && coarse_q == '0;
  assign coarse_now = coarse_accept && (!boundary_decided || reload);
  assign coarse_last = slot_q && !coarse_held_q;

  always_comb begin
    coarse_d = coarse_q;
    coarse_held_d = coarse_held_q && !reload;
    if (coarse_accept) begin
      coarse_d = steer_i.samples;
      coarse_held_d = !coarse_now;
    end else if (coarse_last) begin
      coarse_d = '0;
    end
  end

  // counters, one cycle ahead of the strobes
  always_comb begin
    cycle_d = (cycle_q == CycleW'(CYCLES_PER_SAMPLE - 1)) ? '0 : cycle_q + 1'b1;
    pdm_phase_d = (pdm_phase_q == PdmW'(PDM_PERIOD - 1)) ? '0 : pdm_phase_q + 1'b1;
    tdm_phase_d = (tdm_phase_q == TdmW'(TDM_BIT_PERIOD - 1)) ? '0 : tdm_phase_q + 1'b1;
    if (stall) begin
      cycle_d = cycle_q;
      pdm_phase_d = pdm_phase_q;
      tdm_phase_d = tdm_phase_q;
    end else if (skip) begin
      cycle_d = cycle_q + CycleW'(2);
      pdm_phase_d = pdm_phase_q + PdmW'(2);
      tdm_phase_d = tdm_phase_q + TdmW'(2);
    end
  end

  always_comb begin
    periods_left_d = periods_left_q;
    periods_added  = '0;
    if (coarse_now) begin
      periods_added = PeriodsW'(steer_i.samples);
    end else if (reload && coarse_held_q) begin
      periods_added = PeriodsW'(coarse_q);
    end
    if (reload) begin
      periods_left_d = PeriodsW'(hop_i) - 1'b1;
    end else if (cycle_d == '0) begin
      periods_left_d = periods_left_q - 1'b1;
    end
    periods_left_d = periods_left_d + periods_added;
  end

  // boundary and slot of the boundary period
  assign boundary_d = (periods_left_q == '0) && (cycle_q == CycleW'(BOUNDARY_PHASE - 1));
  assign slot_d = (periods_left_q == '0) && (cycle_q == CycleW'(SLOT_PHASE - 1));
  assign copy_o = boundary_d && commit_pending_i;

  // sleep on silence
  assign quiet = wake_i.valid && !wake_i.above;
  assign loud = wake_i.valid && wake_i.above;

  always_comb begin
    silence_d = silence_q;
    asleep_d  = asleep_q;
    wake_d    = 1'b0;
    if (loud) begin
      silence_d = '0;
      asleep_d  = 1'b0;
      wake_d    = asleep_q;
    end else if (quiet) begin
      if (silence_q != '1) begin
        silence_d = silence_q + 1'b1;
      end
      if (sleep_samples_i != '0 && silence_d >= sleep_samples_i) begin
        asleep_d = 1'b1;
      end
    end
  end

  // frames
  assign frame_start_d = boundary_d && !asleep_d;
  assign frame_id_d = frame_id_q + FRAME_ID_W'(frame_start_d);
  assign framed_d = boundary_d ? frame_start_d : framed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q         <= '0;
      pdm_phase_q     <= '0;
      tdm_phase_q     <= '0;
      periods_left_q  <= PeriodsW'(FirstBoundary);
      fine_pending_q  <= 1'b0;
      fine_lengthen_q <= 1'b0;
      coarse_q        <= '0;
      coarse_held_q   <= 1'b0;
      silence_q       <= '0;
      asleep_q        <= 1'b1;
      framed_q        <= 1'b0;
      frame_id_q      <= '1;
    end else begin
      cycle_q         <= cycle_d;
      pdm_phase_q     <= pdm_phase_d;
      tdm_phase_q     <= tdm_phase_d;
      periods_left_q  <= periods_left_d;
      fine_pending_q  <= fine_pending_d;
      fine_lengthen_q <= fine_lengthen_d;
      coarse_q        <= coarse_d;
      coarse_held_q   <= coarse_held_d;
      silence_q       <= silence_d;
      asleep_q        <= asleep_d;
      framed_q        <= framed_d;
      frame_id_q      <= frame_id_d;
    end
  end

  // strobes and pins, held at their c = 0 values in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pdm_clk_q     <= 1'b1;
      tdm_bclk_q    <= 1'b1;
      tdm_fsync_q   <= 1'b1;
      pdm_q         <= 1'b0;
      tdm_bit_q     <= 1'b0;
      link_bit_q    <= 1'b1;
      sample_q      <= 1'b1;
      boundary_q    <= 1'b0;
      frame_start_q <= 1'b0;
      slot_q        <= 1'b0;
      slot_frame_q  <= 1'b0;
      commit_q      <= 1'b0;
      wake_q        <= 1'b0;
    end else begin
      pdm_clk_q     <= pdm_phase_d < PdmW'(PdmHigh);
      tdm_bclk_q    <= tdm_phase_d < TdmW'(TdmHigh);
      tdm_fsync_q   <= cycle_d < CycleW'(TDM_BIT_PERIOD);
      pdm_q         <= pdm_phase_d == PdmW'(PdmHigh);
      tdm_bit_q     <= tdm_phase_d == TdmW'(TdmHigh);
      link_bit_q    <= cycle_d[LinkW-1:0] == '0;
      sample_q      <= cycle_d == '0;
      boundary_q    <= boundary_d;
      frame_start_q <= frame_start_d;
      slot_q        <= slot_d;
      slot_frame_q  <= slot_d && framed_q;
      commit_q      <= copy_o;
      wake_q        <= wake_d;
    end
  end

  always_comb begin
    tick_o             = '0;
    tick_o.pdm         = pdm_q;
    tick_o.tdm_bit     = tdm_bit_q;
    tick_o.link_bit    = link_bit_q;
    tick_o.sample      = sample_q;
    tick_o.boundary    = boundary_q;
    tick_o.frame_start = frame_start_q;
    tick_o.slot        = slot_q;
    tick_o.slot_frame  = slot_frame_q;
    tick_o.commit      = commit_q;
    tick_o.wake        = wake_q;
    tick_o.asleep      = asleep_q;
    tick_o.hop         = hop_i;
    tick_o.frame_id    = frame_id_q;
  end

  always_comb begin
    timebase_o        = '0;
    timebase_o.cycle  = cycle_q;
    timebase_o.coarse = coarse_last ? coarse_q : '0;
  end

  assign pdm_clk_o   = pdm_clk_q;
  assign tdm_bclk_o  = tdm_bclk_q;
  assign tdm_fsync_o = tdm_fsync_q;

  // strobe phases
  `WCI_ASSERT(sample_phase_a, sample_q == (cycle_q == '0), clk_i, rst_ni)
  `WCI_ASSERT(pdm_phase_a, pdm_q == (cycle_q % CycleW'(PDM_PERIOD) == CycleW'(PdmHigh)), clk_i,
              rst_ni)
  `WCI_ASSERT(tdm_phase_a, tdm_bit_q == (cycle_q % CycleW'(TDM_BIT_PERIOD) == CycleW'(TdmHigh)),
              clk_i, rst_ni)
  `WCI_ASSERT(boundary_phase_a, !boundary_q || cycle_q == CycleW'(BOUNDARY_PHASE), clk_i, rst_ni)
  `WCI_ASSERT(slot_phase_a, !slot_q || cycle_q == CycleW'(SLOT_PHASE), clk_i, rst_ni)
  `WCI_ASSERT(boundary_period_a, boundary_q |-> periods_left_q == '0, clk_i, rst_ni)

  // frame and commit rules
  `WCI_ASSERT(commit_at_boundary_a, !commit_q || boundary_q, clk_i, rst_ni)
  `WCI_ASSERT(frame_start_awake_a, frame_start_q == (boundary_q && !asleep_q), clk_i, rst_ni)
  `WCI_ASSERT(slot_frame_a, !slot_frame_q || slot_q, clk_i, rst_ni)
  `WCI_ASSERT(hop_range_a, hop_i >= HOP_W'(HOP_MIN) && hop_i <= HOP_W'(HOP_MAX), clk_i, rst_ni)
  `WCI_ASSERT(wake_from_sleep_a, wake_q |-> !asleep_q && $past(asleep_q), clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(tick_known_a, tick_o, clk_i, rst_ni)
  `WCI_COVER(commit_asleep_c, commit_q && asleep_q, clk_i, rst_ni)

  // corrections
  `WCI_ASSERT(coarse_range_a, coarse_q <= HOP_W'(2 * HOP_MAX - 2), clk_i, rst_ni)
  `WCI_ASSERT(held_has_step_a, !coarse_held_q || coarse_q != '0, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(timebase_known_a, timebase_o, clk_i, rst_ni)
  `WCI_COVER(stall_c, stall, clk_i, rst_ni)
  `WCI_COVER(skip_c, skip, clk_i, rst_ni)
  `WCI_COVER(coarse_held_c, coarse_accept && !coarse_now, clk_i, rst_ni)

`ifndef SYNTHESIS
  localparam int unsigned SlotTicksW = 14;

  // strobes of every sample period and link ticks of every slot interval
  logic [6:0] pdm_count_q;
  logic [5:0] tdm_count_q;
  logic [6:0] link_count_q;
  logic [SlotTicksW-1:0] slot_ticks_q;
  logic [HOP_W-1:0] slot_hop_q;
  logic period_seen_q, slot_seen_q, boundary_seen_q, fine_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pdm_count_q     <= '0;
      tdm_count_q     <= '0;
      link_count_q    <= '0;
      slot_ticks_q    <= '0;
      slot_hop_q      <= '0;
      period_seen_q   <= 1'b0;
      slot_seen_q     <= 1'b0;
      boundary_seen_q <= 1'b0;
      fine_seen_q     <= 1'b0;
    end else begin
      pdm_count_q     <= (sample_q ? '0 : pdm_count_q) + 7'(pdm_q);
      tdm_count_q     <= (sample_q ? '0 : tdm_count_q) + 6'(tdm_bit_q);
      link_count_q    <= (sample_q ? '0 : link_count_q) + 7'(link_bit_q);
      slot_ticks_q    <= (slot_q ? '0 : slot_ticks_q) + SlotTicksW'(link_bit_q);
      period_seen_q   <= period_seen_q || sample_q;
      slot_seen_q     <= slot_seen_q || slot_q;
      boundary_seen_q <= (boundary_seen_q && !sample_q) || boundary_q;
      fine_seen_q     <= (fine_seen_q && !sample_q) || stall || skip;
      if (slot_q) begin
        slot_hop_q <= hop_i;
      end
    end
  end

  `WCI_ASSERT(pdm_count_a,
              sample_q && period_seen_q |-> pdm_count_q == 7'(CYCLES_PER_SAMPLE / PDM_PERIOD),
              clk_i, rst_ni)
  `WCI_ASSERT(tdm_count_a,
              sample_q && period_seen_q |-> tdm_count_q == 6'(CYCLES_PER_SAMPLE / TDM_BIT_PERIOD),
              clk_i, rst_ni)
  `WCI_ASSERT(link_count_a, sample_q && period_seen_q |-> link_count_q == 7'(TICKS_PER_SAMPLE),
              clk_i, rst_ni)
  `WCI_ASSERT(
      slot_interval_a,
      slot_q && slot_seen_q |-> 32'(slot_ticks_q) == TICKS_PER_SAMPLE * (32'(slot_hop_q) + 32'(timebase_o.coarse)),
      clk_i, rst_ni)
  `WCI_ASSERT(one_fine_a, !((stall || skip) && fine_seen_q), clk_i, rst_ni)
  `WCI_ASSERT(slot_after_boundary_a, slot_q |-> boundary_seen_q, clk_i, rst_ni)
  `WCI_ASSERT(one_boundary_a, boundary_q |-> !boundary_seen_q, clk_i, rst_ni)
`endif

endmodule
