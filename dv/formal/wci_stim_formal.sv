module wci_stim_formal
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             slot_i,
    input logic                             slot_frame_i,
    input logic                             link_bit_i,
    input logic                             commit_i,
    input logic            [     HOP_W-1:0] hop_i,
    input logic            [     HOP_W-1:0] coarse_i,
    input logic            [   CYCLE_W-1:0] cycle_i,
    input logic            [FRAME_ID_W-1:0] frame_id_i,
    input wci_stim_cfg_t                    cfg_i,
    input wci_strategy_t                    strategy_i,
    input wci_command_t                     command_i,
    input wci_cfg_req_t                     cfg_req_i,
    input electrode_mask_t                  electrode_fault_i,
    input wci_map_rec_t                     map_i,
    input logic                             pulse_ready_i
);

  localparam int unsigned Depth = STIM_OUTPUT_DEPTH;

  wci_tick_t tick;
  wci_timebase_t timebase;
  wci_stim_cfg_t cfg_q;
  wci_stim_cfg_t cfg;
  wci_cfg_rsp_t cfg_rsp;
  logic map_ready;
  wci_link_req_t link_req;
  wci_stim_frame_t frame;
  wci_pulse_rec_t pulse;
  wci_stim_status_t status;
  logic busy;

  always_comb begin
    tick = '0;
    tick.link_bit = link_bit_i;
    tick.slot = slot_i;
    tick.slot_frame = slot_frame_i;
    tick.commit = commit_i;
    tick.hop = hop_i;
    tick.frame_id = frame_id_i;
  end

  assign timebase = '{cycle: cycle_i, coarse: coarse_i};

  // committed configuration moves only at a commit
  assign cfg = commit_i ? cfg_i : cfg_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg;
  end

  wci_stim u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tick_i           (tick),
      .timebase_i       (timebase),
      .cfg_i            (cfg),
      .strategy_i       (strategy_i),
      .command_i        (command_i),
      .cfg_req_i        (cfg_req_i),
      .cfg_rsp_o        (cfg_rsp),
      .electrode_fault_i(electrode_fault_i),
      .map_i            (map_i),
      .map_ready_o      (map_ready),
      .link_req_i       (link_req),
      .frame_o          (frame),
      .pulse_o          (pulse),
      .pulse_ready_i    (pulse_ready_i),
      .status_o         (status),
      .busy_o           (busy)
  );

  // start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // slot decision as wci_link makes it, and the frame it opens
  logic take_q;
  logic drop_q;
  logic open_q;
  logic handover;
  logic closing;

  assign link_req = '{take: take_q, drop: drop_q};
  assign handover = pulse.valid && pulse_ready_i;
  assign closing  = handover && pulse.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      drop_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      take_q <= slot_i && slot_frame_i && frame.ready && frame.frame_id == frame_id_i;
      drop_q <= slot_i && slot_frame_i && !(frame.ready && frame.frame_id == frame_id_i);
      if (take_q) open_q <= 1'b1;
      else if (closing) open_q <= 1'b0;
    end
  end

  // handshakes of the environment
  logic map_wait_q;
  wci_map_rec_t map_q;
  logic request_wait_q;
  wci_cfg_req_t request_q;

  always_ff @(posedge clk_i) begin
    map_wait_q     <= rst_ni && map_i.valid && !map_ready;
    map_q          <= map_i;
    request_wait_q <= rst_ni && cfg_req_i.valid && !cfg_rsp.ack;
    request_q      <= cfg_req_i;
  end

  // a frame is handed over before the next slot and the next commit
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (slot_frame_i) assume (slot_i);
    assume (hop_i >= HOP_W'(HOP_MIN) && hop_i <= HOP_W'(HOP_MAX));
    if (slot_i) assume (coarse_i <= HOP_W'(STIM_COARSE_MAX));
    if (slot_i) assume (!commit_i && !open_q && !take_q);
    if (commit_i) assume (!open_q && !take_q);
    if (map_wait_q) assume (map_i == map_q);
    if (request_wait_q) assume (cfg_req_i == request_q);
  end

  // shadow of the previous pulse, and the rules on the output register
  logic [7:0] spacing;
  wci_pulse_rec_t [Depth-1:0] queued;
  logic [Depth-1:0] queued_used;
  logic slotted;
  logic signed [15:0] shadow_step;

  assign spacing = cfg.spacing < 8'(SPACING_MIN_TICKS) ? 8'(SPACING_MIN_TICKS) : cfg.spacing;
  assign queued = u_dut.u_checker.u_output.entry_q;
  assign queued_used = u_dut.u_checker.u_output.used_q;

  wci_stim_shadow u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_i        (rst_ni && !init_q),
      .slot_i         (slot_i),
      .hop_i          (hop_i),
      .coarse_i       (coarse_i),
      .handover_i     (handover),
      .pulse_i        (pulse),
      .queued_i       (queued),
      .queued_used_i  (queued_used),
      .limit_i        (u_dut.limit_active_q),
      .min_gap_i      (cfg.min_gap),
      .spacing_i      (spacing),
      .window_i       (u_dut.window_q),
      .checker_ticks_i(u_dut.u_checker.window_ticks_q),
      .checker_step_i (u_dut.u_checker.step_ticks_q),
      .checker_valid_i(u_dut.u_checker.prev_valid_q),
      .checker_start_i(u_dut.u_checker.prev_start_q),
      .checker_end_i  (u_dut.u_checker.prev_end_q),
      .slotted_o      (slotted),
      .prev_valid_o   (),
      .prev_start_o   (),
      .step_ticks_o   (shadow_step)
  );

  // unit state, so that the proof is inductive
  logic [1:0] flight;
  wci_pulse_rec_t [1:0] staged;
  wci_pulse_rec_t [STIM_RECORD_DEPTH-1:0] stored;
  logic [STIM_RECORD_DEPTH-1:0] stored_used;
  logic clamping;
  logic scheduling;

  assign flight = u_dut.u_checker.flight_q;
  assign staged = u_dut.u_checker.stage_record_q;
  assign stored = u_dut.u_records.entry_q;
  assign stored_used = u_dut.u_records.used_q;
  assign clamping = u_dut.clamp_valid_q;
  assign scheduling = u_dut.u_sched.state_q != STIM_SCHED_IDLE;

  // a terminator has nothing behind it, from the output queue back to the scheduler
  logic [Depth-1:0] queued_last;
  logic [1:0] staged_last;
  logic [STIM_RECORD_DEPTH-1:0] stored_last;
  logic clamp_last;

  always_comb begin
    for (int i = 0; i < Depth; i++) queued_last[i] = queued_used[i] && queued[i].last;
    for (int i = 0; i < 2; i++) staged_last[i] = flight[i] && staged[i].last;
    for (int i = 0; i < STIM_RECORD_DEPTH; i++) stored_last[i] = stored_used[i] && stored[i].last;
    clamp_last = clamping && u_dut.clamp_last_q;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // record path sequencing
      assert (open_q == u_dut.frame_open_q);
      if (!open_q) begin
        assert (!scheduling && !clamping && stored_used == '0 && flight == '0);
        assert (queued_used == '0);
      end
      if (u_dut.window_q) assert (!scheduling);
      assert (u_dut.u_checker.u_mul.valid_q == flight);
      assert (((queued_used >> 1) & ~queued_used) == '0);
      assert (((stored_used >> 1) & ~stored_used) == '0);
      for (int i = 0; i < Depth; i++) begin
        if (queued_last[i]) begin
          assert ((queued_used >> (i + 1)) == '0 && flight == '0 && stored_used == '0);
          assert (!clamping && !scheduling);
        end
      end
      if (staged_last[1]) assert (!flight[0]);
      if (staged_last != '0) assert (stored_used == '0 && !clamping && !scheduling);
      for (int i = 0; i < STIM_RECORD_DEPTH; i++) begin
        if (stored_last[i]) begin
          assert ((stored_used >> (i + 1)) == '0 && !clamping && !scheduling);
        end
      end
      if (clamp_last) assert (!scheduling);
      if (open_q) assert (slotted);

      // the scheduler moves its epoch by the same step as the shadow
      if (slotted) begin
        assert ($signed({2'b0, u_dut.step_ticks_q}) == shadow_step);
        assert ($signed({4'b0, u_dut.window_ticks_q}) == u_shadow.window_ticks_q);
      end
    end
  end

  // reachability, an empty frame inside the hold-off
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      cover (closing && open_q);
    end
  end

  logic unused;
  assign unused = ^{map_ready, status, busy};

endmodule
