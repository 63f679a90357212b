module wci_stim_checker_formal
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   slot_i,
    input logic                                                   commit_i,
    input logic           [          HOP_W-1:0]                   hop_i,
    input logic           [          HOP_W-1:0]                   coarse_i,
    input logic                                                   clear_i,
    input logic           [                7:0]                   ramp_frames_i,
    input logic           [                7:0]                   spacing_i,
    input logic           [                7:0]                   min_gap_i,
    input logic           [ELECTRODE_COUNT-1:0][STIM_LIMIT_W-1:0] limit_i,
    input logic                                                   record_valid_i,
    input wci_pulse_rec_t                                         record_i,
    input logic                                                   pulse_ready_i
);

  typedef logic [ELECTRODE_COUNT-1:0][STIM_LIMIT_W-1:0] limit_table_t;

  localparam int unsigned ElectrodeIndexW = $clog2(ELECTRODE_COUNT);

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
      .coarse_i      (coarse_i),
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
    if (slot_i) assume (coarse_i <= HOP_W'(STIM_COARSE_MAX));
    if (slot_i || commit_i) assume (empty);
    if (record_valid_i) assume (windowed_q && !window_q);
    if (record_wait_q) assume (record_valid_i && record_i == record_q);
  end

  // shadow of the previous pulse, and the rules on the output register
  logic handover;
  logic slotted;
  logic shadow_valid;
  logic signed [15:0] shadow_start;

  assign handover = pulse.valid && pulse_ready_i;

  wci_stim_shadow u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_i        (rst_ni && !init_q),
      .slot_i         (slot_i),
      .hop_i          (hop_i),
      .coarse_i       (coarse_i),
      .handover_i     (handover),
      .pulse_i        (pulse),
      .queued_i       (u_dut.u_output.entry_q),
      .queued_used_i  (u_dut.u_output.used_q),
      .limit_i        (limit),
      .min_gap_i      (min_gap),
      .spacing_i      (spacing),
      .window_i       (window_q),
      .checker_ticks_i(u_dut.window_ticks_q),
      .checker_step_i (u_dut.step_ticks_q),
      .checker_valid_i(u_dut.prev_valid_q),
      .checker_start_i(u_dut.prev_start_q),
      .checker_end_i  (u_dut.prev_end_q),
      .slotted_o      (slotted),
      .prev_valid_o   (shadow_valid),
      .prev_start_o   (shadow_start),
      .step_ticks_o   ()
  );

  // checker state, so that the proof is inductive
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (windowed_q) assert (slotted);
      if (u_dut.u_output.used_q != '0 || u_dut.flight_q != '0) assert (windowed_q);
      if (slotted && !window_q) assert (windowed_q);
      assert (u_dut.u_mul.valid_q == u_dut.flight_q);
      assert (((u_dut.u_output.used_q >> 1) & ~u_dut.u_output.used_q) == '0);
      if (window_q) assert (u_dut.flight_q == '0 && !pulse.valid);
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      cover (handover && pulse.present && shadow_valid && shadow_start < 0 && pulse.code != '0);
      cover (handover && pulse.present && shadow_valid && shadow_start < 0
             && u_shadow.step_ticks_q > u_shadow.window_ticks_q);
      cover (u_dut.violation && !u_dut.stage_fail_q[1] && u_dut.prev_valid_q
             && u_dut.verdict_offset >= u_dut.after_end
             && u_dut.verdict_offset >= u_dut.after_start);
    end
  end

  logic unused;
  assign unused = ^{ceiling, ceiling_busy, locked, lockout, violation, busy};

endmodule
