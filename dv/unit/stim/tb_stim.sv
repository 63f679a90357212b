`timescale 1ns / 1ps

module tb_stim;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned FirstBoundary = 7 * 4000 + 512;
  localparam int unsigned SlotDelay = 2400;
  localparam longint unsigned WatchdogCycles = 64'd20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #7.8125 clk = ~clk;

  wci_tick_t tick;
  wci_timebase_t timebase;
  wci_stim_cfg_t cfg;
  wci_strategy_t strategy;
  wci_command_t command;
  wci_command_t unit_command;
  wci_cfg_req_t cfg_req;
  wci_cfg_rsp_t cfg_rsp;
  wci_map_rec_t map_rec;
  logic map_ready;
  wci_link_req_t link_req;
  wci_stim_frame_t stim_frame;
  wci_pulse_rec_t pulse;
  logic pulse_ready;
  wci_stim_status_t status;
  logic busy;
  logic unit_clk;

  // gated like the top level, so a wrong busy shows up as a mismatch
  wci_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (busy || cfg_req.valid || !rst_n),
      .test_enable_i(1'b0),
      .gated_clk_o  (unit_clk)
  );

  wci_stim dut (
      .clk_i            (unit_clk),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .timebase_i       (timebase),
      .cfg_i            (cfg),
      .strategy_i       (strategy),
      .command_i        (unit_command),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (cfg_rsp),
      .electrode_fault_i('0),
      .map_i            (map_rec),
      .map_ready_o      (map_ready),
      .link_req_i       (link_req),
      .frame_o          (stim_frame),
      .pulse_o          (pulse),
      .pulse_ready_i    (pulse_ready),
      .status_o         (status),
      .busy_o           (busy)
  );

  // scenario
  typedef struct {
    int hop;
    int awake;
    int commit;
    int delay;
    int force_field;
    int clear;
    int strategy;
    int reset;
    int commit_write;
    int pace;
    int hold;
    int clear_after;
    int coarse;
    int fine;
    int commit_e;
    int commit_v;
    logic [191:0] cfg;
    int limit_e[$];
    int limit_v[$];
    wci_map_rec_t records[$];
  } frame_t;

  frame_t frames[$];
  int out_fd;
  logic [15:0] force_value;
  longint unsigned cycle;

  task automatic read_scenario(string path);
    int fd, n, code;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "N %d\n", n);
    for (int f = 0; f < n; f++) begin
      frame_t fr;
      int nlim, nrec;
      code = $fscanf(
          fd,
          "B %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          fr.hop,
          fr.awake,
          fr.commit,
          fr.delay,
          fr.force_field,
          fr.clear,
          fr.strategy,
          nlim,
          nrec,
          fr.reset,
          fr.commit_write,
          fr.pace,
          fr.hold,
          fr.clear_after,
          fr.coarse,
          fr.fine
      );
      if (code != 16) $fatal(1, "bad frame line %0d", f);
      fr.cfg = '0;
      if (fr.commit != 0) begin
        int unsigned w[6];
        code = $fscanf(fd, "C %d %d %d %d %d %d\n", w[0], w[1], w[2], w[3], w[4], w[5]);
        for (int k = 0; k < 6; k++) fr.cfg[32*k+:32] = w[k];
      end
      for (int k = 0; k < nlim; k++) begin
        int e, v;
        code = $fscanf(fd, "L %d %d\n", e, v);
        fr.limit_e.push_back(e);
        fr.limit_v.push_back(v);
      end
      if (fr.commit_write != 0) code = $fscanf(fd, "M %d %d\n", fr.commit_e, fr.commit_v);
      for (int k = 0; k < nrec; k++) begin
        int c, e, cd, pr, zv, zo, la;
        wci_map_rec_t r;
        code = $fscanf(fd, "R %d %d %d %d %d %d %d\n", c, e, cd, pr, zv, zo, la);
        if (code != 7) $fatal(1, "bad record line in frame %0d", f);
        r = '{
            valid: 1'b1,
            last: la[0],
            present: pr[0],
            channel: c[CHANNEL_W-1:0],
            electrode: e[ELECTRODE_W-1:0],
            code: cd[CODE_W-1:0],
            zc_valid: zv[0],
            zc_offset: zo[OFFSET_W-1:0]
        };
        fr.records.push_back(r);
      end
      frames.push_back(fr);
    end
    $fclose(fd);
  endtask

  // nominal timebase: the sample count and the cycle number c of the sample period
  localparam int FineNone = 0;
  localparam int FineLengthen = 1;
  localparam int FineShorten = 2;
  localparam int FineAlternate = 3;

  longint unsigned sample_count;
  longint unsigned position;
  int unsigned phase;
  logic stretch;
  int frame_fine;
  int lengthened;
  int shortened;

  function automatic int correction(int mode, longint unsigned sample_index);
    case (mode)
      FineLengthen: return 1;
      FineShorten: return -1;
      FineAlternate: return sample_index % 2 == 0 ? 1 : -1;
      default: return 0;
    endcase
  endfunction

  task automatic restart_timebase();
    cycle = 0;
    sample_count = 0;
    phase = 0;
    position = 0;
    stretch = 1'b0;
    timebase = '0;
  endtask

  // one cycle of the free-running clock, with the timebase strobes
  task automatic step();
    int direction;
    @(posedge clk);
    #1;
    cycle++;

    // a lengthened sample period holds c = 2001 for two cycles, a shortened one skips it
    if (stretch) begin
      stretch = 1'b0;
    end else begin
      phase++;
      if (phase == CYCLES_PER_SAMPLE) begin
        phase = 0;
        sample_count++;
      end
      if (phase == CORRECTION_CYCLE) begin
        direction = correction(frame_fine, sample_count);
        case (direction)
          1: begin
            stretch = 1'b1;
            lengthened++;
          end
          -1: begin
            phase++;
            shortened++;
          end
          default: ;
        endcase
      end
    end
    position = sample_count * CYCLES_PER_SAMPLE + 64'(phase);
    timebase.cycle = phase[CYCLE_W-1:0];
    timebase.coarse = '0;
    tick.link_bit = (phase % LINK_BIT_PERIOD) == 0;
    tick.sample = phase == 0;
    tick.boundary = 1'b0;
    tick.frame_start = 1'b0;
    tick.slot = 1'b0;
    tick.slot_frame = 1'b0;
    tick.commit = 1'b0;
    command = '0;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  endtask

  // configuration bus write, held through the ack cycle as wci_ctl does
  task automatic cfg_write(int addr, int value);
    cfg_req = '{valid: 1'b1, write: 1'b1, addr: addr[CFG_ADDR_W-1:0], wdata: value};
    do step(); while (!cfg_rsp.ack);
    if (cfg_rsp.error) $fatal(1, "limit write to %0d answered with an error", addr);
    step();
    cfg_req = '0;
  endtask

  task automatic cfg_read_check(int addr, int value);
    cfg_req = '{valid: 1'b1, write: 1'b0, addr: addr[CFG_ADDR_W-1:0], wdata: '0};
    do step(); while (!cfg_rsp.ack);
    if (cfg_rsp.error || cfg_rsp.rdata != value) begin
      $fatal(1, "limit %0d reads %0d, expected %0d", addr, cfg_rsp.rdata, value);
    end
    step();
    cfg_req = '0;
  endtask

  // link side: decide at the slot, then pull records at the frame's pace
  localparam int PaceEveryCycle = 0;
  localparam int PaceShort = 1;
  localparam int PaceLong = 2;
  localparam int PaceHold = 3;

  int   current_frame;
  int   frame_hop;
  int   frame_pace;
  int   frame_hold;
  int   frame_clear_after;
  int   pulling;
  int   pull_wait;
  int   long_stalls;
  int   handoffs;
  int   clear_step;
  int   take_age;
  int   slot_age;

  logic clear_pending;
  logic clear_hold;
  logic mid_clear;

  function automatic int stall(int pace);
    case (pace)
      PaceShort: return $urandom_range(3, 0);
      PaceLong: begin
        // a few long stalls per frame, so the frame still ends before the next boundary
        if (long_stalls < 4 && $urandom_range(7, 0) == 0) begin
          long_stalls++;
          return $urandom_range(frame_hop * 400, frame_hop * 50);
        end
        return $urandom_range(40, 0);
      end
      default:   return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      link_req      <= '0;
      pulling       <= 0;
      pull_wait     <= 0;
      handoffs      <= 0;
      clear_pending <= 1'b0;
      clear_step    <= 0;
      mid_clear     <= 1'b0;
      take_age      <= 0;
      slot_age      <= 0;
    end else begin
      link_req  <= '0;
      mid_clear <= 1'b0;
      take_age  <= link_req.take ? 1 : take_age + 1;
      if (tick.slot) slot_age <= 1;
      else if (slot_age > 0 && slot_age < 3) slot_age <= slot_age + 1;

      // the checker's previous pulse, after the window update and before the first verdict
      if (slot_age == 2) begin
        $fdisplay(out_fd, "Q %0d %0d %0d %0d", current_frame, dut.u_checker.prev_valid_q,
                  $signed(dut.u_checker.prev_start_q), $signed(dut.u_checker.prev_end_q));
      end
      if (tick.slot && tick.slot_frame) begin
        if (stim_frame.ready && stim_frame.frame_id == tick.frame_id) begin
          link_req.take <= 1'b1;
          $fdisplay(out_fd, "S %0d take", current_frame);
          pulling       <= 1;
          handoffs      <= 0;
          clear_pending <= frame_clear_after >= 0;
          clear_step    <= 0;
          long_stalls = 0;
          if (frame_hold > 0) pull_wait <= frame_hold;
          else if (frame_pace == PaceHold)
            pull_wait <= $urandom_range(frame_hop * 1000, frame_hop * 250);
          else pull_wait <= 0;
        end else begin
          link_req.drop <= 1'b1;
          $fdisplay(out_fd, "S %0d drop", current_frame);
        end
      end
      if (pulse.valid && pulse_ready) begin
        $fdisplay(out_fd, "P %0d %0d %0d %0d %0d %0d %0d %0d", current_frame, pulse.present,
                  pulse.last, pulse.electrode, pulse.width, pulse.gap, pulse.code, pulse.offset);
        $fdisplay(out_fd, "H %0d %0d", current_frame, take_age);
        if (pulse.last) pulling <= 0;
        handoffs  <= handoffs + 1;
        pull_wait <= stall(frame_pace);
      end else if (pull_wait > 0) begin
        pull_wait <= pull_wait - 1;
      end
      if (status.violation_event) $fdisplay(out_fd, "V %0d", current_frame);

      // mid-frame clear with the link stalled and a record waiting, and the status shortly after it
      if (clear_hold && (pulse.valid || clear_step > 0)) begin
        clear_step <= clear_step + 1;
        if (clear_step == 4) mid_clear <= 1'b1;
        if (clear_step == 10) begin
          $fdisplay(out_fd, "K %0d %0d %0d", current_frame, status.stimulating, status.lockout);
          clear_pending <= 1'b0;
        end
      end
    end
  end

  assign clear_hold  = clear_pending && pulling != 0 && handoffs == frame_clear_after;
  assign pulse_ready = pulling != 0 && pull_wait == 0 && !clear_hold;

  always_comb begin
    unit_command = command;
    unit_command.clear_lockout = command.clear_lockout || mid_clear;
  end

  // valid/ready rule at the record output
  wci_pulse_rec_t offered;
  logic offered_held;
  longint unsigned busy_cycles = 0;
  longint unsigned stall_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      offered_held <= 1'b0;
    end else begin
      if (offered_held && pulse != offered) begin
        $fatal(1, "record of frame %0d changed while it waited for pulse_ready", current_frame);
      end
      if (pulse.valid && pulling == 0) begin
        $fatal(1, "record offered outside a frame after frame %0d", current_frame);
      end
      offered_held <= pulse.valid && !pulse_ready;
      offered <= pulse;
    end
  end

  // busy_o may stay high while the link side stalls a frame, so those cycles are left out
  always @(posedge clk) begin
    if (busy && !(pulling != 0 && !pulse_ready)) busy_cycles++;
    if (pulling != 0 && !pulse_ready) stall_cycles++;
  end

  // map side
  wci_map_rec_t map_queue[$];
  int map_head = 0;
  always @(posedge clk) begin
    if (!rst_n) map_head <= map_queue.size();
    else if (map_rec.valid && map_ready) map_head <= map_head + 1;
  end
  always_comb map_rec = map_head < map_queue.size() ? map_queue[map_head] : '0;

  initial begin
    string scenario, out;
    longint unsigned boundary;
    int hop;

    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "no +scenario");
    if (!$value$plusargs("out=%s", out)) $fatal(1, "no +out");
    void'($urandom(7));
    read_scenario(scenario);
    out_fd = $fopen(out, "w");

    tick = '0;
    tick.hop = 6'd8;
    tick.frame_id = 8'hFF;
    tick.asleep = 1'b1;
    timebase = '0;
    cfg = STIM_CFG_RESET;
    strategy = '0;
    command = '0;
    cfg_req = '0;
    current_frame = 0;
    frame_hop = 8;
    frame_pace = PaceEveryCycle;
    frame_hold = 0;
    frame_clear_after = -1;
    frame_fine = FineNone;
    lengthened = 0;
    shortened = 0;

    // a falling edge, so the asynchronous reset acts without a clock
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    restart_timebase();
    tick.link_bit = 1'b1;
    tick.sample = 1'b1;

    // words past the table answer with an error
    cfg_req = '{valid: 1'b1, write: 1'b1, addr: CFG_ADDR_W'(ELECTRODE_COUNT), wdata: 32'hFFFF};
    do step(); while (!cfg_rsp.ack);
    if (!cfg_rsp.error) $fatal(1, "write past the limit table gave no error");
    step();
    cfg_req = '0;

    boundary = FirstBoundary;
    hop = 8;
    foreach (frames[f]) begin
      frame_t fr;
      logic cleared, queued;
      fr = frames[f];

      // a coarse step moves the boundary and the slot by whole samples
      boundary += 64'(fr.coarse) * CYCLES_PER_SAMPLE;

      // status at the end of the previous frame
      while (position + 400 < boundary) step();
      if (f > 0) begin
        if (frame_fine != FineNone) begin
          $fdisplay(out_fd, "F %0d %0d %0d", f - 1, lengthened, shortened);
        end
        $fdisplay(out_fd, "T %0d %0d %0d", f - 1, status.stimulating, status.lockout);
      end

      // limits go to the pending copy during the previous frame
      foreach (fr.limit_e[k]) cfg_write(fr.limit_e[k], fr.limit_v[k]);
      foreach (fr.limit_e[k]) cfg_read_check(fr.limit_e[k], fr.limit_v[k] & 16'hFFFF);
      while (position + 1 < boundary) step();
      if (pulling != 0) $fatal(1, "frame %0d still being pulled at the next boundary", f - 1);

      // a limit write whose ack falls in the commit cycle
      if (fr.commit_write != 0) begin
        cfg_req = '{
            valid: 1'b1,
            write: 1'b1,
            addr: fr.commit_e[CFG_ADDR_W-1:0],
            wdata: fr.commit_v
        };
      end

      // boundary, commit and frame start
      step();
      if (position != boundary) $fatal(1, "boundary of frame %0d missed", f);
      frame_fine = fr.fine;
      lengthened = 0;
      shortened = 0;
      current_frame = f;
      frame_hop = fr.hop;
      frame_pace = fr.pace >= 0 ? fr.pace : f % 4;
      frame_hold = fr.hold;
      frame_clear_after = fr.clear_after;
      tick.boundary = 1'b1;
      tick.asleep = fr.awake == 0;
      if (fr.commit != 0) begin
        tick.commit = 1'b1;
        cfg = wci_stim_cfg_t'(fr.cfg);
      end
      tick.hop = fr.hop[HOP_W-1:0];
      if (fr.commit_write != 0 && !(cfg_rsp.ack && tick.commit)) begin
        $fatal(1, "limit write of frame %0d not acknowledged in a commit cycle", f);
      end
      if (fr.awake != 0) begin
        tick.frame_start = 1'b1;
        tick.frame_id = tick.frame_id + 1'b1;
        strategy.active = fr.strategy[STRATEGY_W-1:0];
      end

      // clear, map records, slot
      cleared = 1'b0;
      queued  = 1'b0;
      while (position < boundary + SlotDelay) begin
        step();
        cfg_req = '0;
        if (fr.clear != 0 && !cleared && position >= boundary + 100) begin
          command.clear_lockout = 1'b1;
          cleared = 1'b1;
        end
        if (!queued && position >= boundary + 64'(fr.delay)) begin
          foreach (fr.records[k]) map_queue.push_back(fr.records[k]);
          queued = 1'b1;
        end
      end
      tick.slot = 1'b1;
      tick.slot_frame = fr.awake != 0;
      timebase.coarse = fr.coarse[HOP_W-1:0];
      // backdoor fault on the scheduler output, for the whole frame
      release dut.sched_rec.width;
      release dut.sched_rec.offset;
      release dut.sched_code;
      if (fr.force_field != 0) begin
        force_value = fr.force_field[15:0];
        step();
        case (fr.force_field >> 16)
          1: force dut.sched_rec.width = force_value[PHASE_W-1:0];
          2: force dut.sched_rec.offset = force_value[OFFSET_W-1:0];
          default: force dut.sched_code = force_value[CODE_W-1:0];
        endcase
      end
      // reset in mid-frame, then a table read in the first cycle after it
      if (fr.reset != 0) begin
        repeat (3) step();
        rst_n = 1'b0;
        repeat (5) begin
          step();
          if (map_ready) $fatal(1, "map_ready_o high in reset");
        end
        rst_n = 1'b1;
        restart_timebase();
        tick = '0;
        tick.link_bit = 1'b1;
        tick.sample = 1'b1;
        tick.hop = 6'd8;
        tick.frame_id = 8'hFF;
        tick.asleep = 1'b1;
        cfg = STIM_CFG_RESET;
        strategy = '0;
        cfg_read_check(0, 0);
        boundary = FirstBoundary;
        continue;
      end
      if (fr.delay > SlotDelay) begin
        while (position < boundary + 64'(fr.delay)) step();
        foreach (fr.records[k]) map_queue.push_back(fr.records[k]);
      end
      boundary += 64'(fr.hop) * 4000;
    end
    while (position + 400 < boundary) step();
    if (frame_fine != FineNone) begin
      $fdisplay(out_fd, "F %0d %0d %0d", frames.size() - 1, lengthened, shortened);
    end
    $fdisplay(out_fd, "T %0d %0d %0d", frames.size() - 1, status.stimulating, status.lockout);
    while (position + 1 < boundary) step();
    $display("stim clock enabled in %0d of %0d cycles outside %0d stalled cycles", busy_cycles,
             cycle - stall_cycles, stall_cycles);
    if (busy_cycles * 4 > cycle - stall_cycles) begin
      $fatal(1, "busy_o high in more than a quarter of the cycles");
    end
    $fdisplay(out_fd, "E");
    $fclose(out_fd);
    $finish;
  end

endmodule
