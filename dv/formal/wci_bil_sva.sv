`include "wci_assert.svh"

module wci_bil_sva
  import wci_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             sample_i,
    input logic                             commit_i,
    input logic            [     HOP_W-1:0] hop_i,
    input logic            [           1:0] role_i,
    input logic            [           4:0] kp_shift_i,
    input logic            [           7:0] lock_window_i,
    input wci_steer_t                       steer_i,
    input wci_bil_status_t                  status_i,
    input logic                             bin_tx_i,
    input logic                             bin_active_i,
    input logic                             busy_i,
    input logic signed     [BIL_FREQ_W-1:0] integral_i
);

  localparam int WordLimit = 1 << BIL_FREQ_FRAC;
  localparam int CoarseLimit = BIL_COARSE_LIMIT;

  // committed role and the previous cycle of the outputs
  wci_bil_role_e role;
  wci_bil_role_e role_q;
  logic restart;

  assign role = role_i == BIL_ROLE_LEADER ? BIL_ROLE_LEADER
              : role_i == BIL_ROLE_FOLLOWER ? BIL_ROLE_FOLLOWER : BIL_ROLE_OFF;
  assign restart = role != role_q;

  // loop saturation from the status outputs, at full width
  logic signed [33:0] proportional;
  logic signed [35:0] loop_sum;
  logic saturated;

  assign proportional = $signed({status_i.phase_error, 16'h0000}) >>> kp_shift_i;
  assign loop_sum = 36'(proportional) + 36'(integral_i);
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
      sample_q    <= sample_i;
      fine_q      <= steer_i.fine;
      coarse_q    <= steer_i.coarse;
      restart_q   <= restart;
      saturated_q <= saturated;
      integral_q  <= integral_i;
    end
  end

  // phase error of a coarse request, and its value in 0..Pc-1
  int   period;
  int   error;
  int   error_wrapped;
  logic coarse_error;
  logic coarse_value;
  logic reset_outputs;

  assign period = int'(hop_i) * CYCLES_PER_SAMPLE;
  assign error = int'(status_i.phase_error);
  assign error_wrapped = error < 0 ? error + period : error;
  assign coarse_error = error >= -(period / 2) && error < period / 2
                     && (error > CoarseLimit || error < -CoarseLimit);
  assign coarse_value = int'(steer_i.samples) * CYCLES_PER_SAMPLE <= error_wrapped + CoarseLimit
                     && error_wrapped + CoarseLimit < (int'(steer_i.samples) + 1) * CYCLES_PER_SAMPLE;
  assign reset_outputs = !bin_tx_i && !bin_active_i && !steer_i.fine && !steer_i.coarse
                      && !status_i.lock_event && !status_i.unlock_event && !status_i.conflict_event
                      && !status_i.mismatch_event && !status_i.discard_event && !status_i.locked
                      && status_i.freq == '0 && status_i.peer == '0;

  // requests
  `WCI_ASSERT_NEVER(one_request_a, steer_i.fine && steer_i.coarse, clk_i, rst_ni)
  `WCI_ASSERT(fine_after_sample_a, !steer_i.fine || (sample_q && !fine_q), clk_i, rst_ni)
  `WCI_ASSERT(fine_follower_a, !steer_i.fine || role_q == BIL_ROLE_FOLLOWER, clk_i, rst_ni)
  `WCI_ASSERT(coarse_width_a, !steer_i.coarse || !coarse_q, clk_i, rst_ni)
  `WCI_ASSERT(coarse_unlocked_a,
              !steer_i.coarse || (role_q == BIL_ROLE_FOLLOWER && !status_i.locked), clk_i, rst_ni)
  `WCI_ASSERT(coarse_range_a,
              !steer_i.coarse || (steer_i.samples != '0 && steer_i.samples < hop_i), clk_i, rst_ni)
  `WCI_ASSERT(coarse_error_a, !steer_i.coarse || coarse_error, clk_i, rst_ni)
  `WCI_ASSERT(coarse_value_a, !steer_i.coarse || coarse_value, clk_i, rst_ni)

  // loop
  `WCI_ASSERT(freq_clamp_a,
              status_i.freq <= BIL_FREQ_W'(WordLimit) && status_i.freq >= -BIL_FREQ_W'(WordLimit),
              clk_i, rst_ni)
  `WCI_ASSERT(leader_idle_a,
              role_q == BIL_ROLE_FOLLOWER || (status_i.freq == '0 && !status_i.locked), clk_i,
              rst_ni)
  `WCI_ASSERT(
      lock_window_a,
      !status_i.lock_event || (error <= int'(lock_window_i) && error >= -int'(lock_window_i)),
      clk_i, rst_ni)
  `WCI_ASSERT(integral_frozen_a, integral_i == integral_q || restart_q || !saturated_q, clk_i,
              rst_ni)

  // role off, and the cycle after a role change
  `WCI_ASSERT(off_outputs_a, role_q != BIL_ROLE_OFF || reset_outputs, clk_i, rst_ni)
  `WCI_ASSERT(off_busy_a, role_q != BIL_ROLE_OFF || busy_i == (commit_i && role != BIL_ROLE_OFF),
              clk_i, rst_ni)
  `WCI_ASSERT(restart_outputs_a, !restart_q || reset_outputs, clk_i, rst_ni)

  `WCI_COVER(coarse_c, steer_i.coarse, clk_i, rst_ni)
  `WCI_COVER(lengthen_c, steer_i.fine && steer_i.lengthen, clk_i, rst_ni)
  `WCI_COVER(shorten_c, steer_i.fine && !steer_i.lengthen, clk_i, rst_ni)

endmodule

bind wci_bil wci_bil_sva u_bil_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sample_i     (tick_i.sample),
    .commit_i     (tick_i.commit),
    .hop_i        (tick_i.hop),
    .role_i       (cfg_i.role),
    .kp_shift_i   (cfg_i.kp_shift),
    .lock_window_i(cfg_i.lock_window),
    .steer_i      (steer_o),
    .status_i     (status_o),
    .bin_tx_i     (bin_tx_o),
    .bin_active_i (bin_active_o),
    .busy_i       (busy_o),
    .integral_i   (loop_q.integral)
);
