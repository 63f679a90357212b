`timescale 1ns / 1ps

module tb_link;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned FirstBoundary = 7 * 4000 + 512;
  localparam int unsigned SlotDelay = 2400;
  localparam longint unsigned WatchdogCycles = 64'd20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #7.8125 clk = ~clk;

  wci_tick_t tick;
  wci_link_cfg_t cfg;
  wci_command_t command;
  wci_cfg_req_t cfg_req;
  wci_cfg_rsp_t cfg_rsp;
  wci_stim_frame_t stim_frame;
  wci_link_req_t link_req;
  wci_pulse_rec_t pulse;
  logic pulse_ready;
  wci_bt_bit_t bt_bit;
  electrode_mask_t fault;
  logic link_data;
  logic link_active;
  wci_link_status_t status;
  logic busy;
  logic unit_clk;

  wci_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (busy || cfg_req.valid || !rst_n),
      .test_enable_i(1'b0),
      .gated_clk_o  (unit_clk)
  );

  wci_link dut (
      .clk_i            (unit_clk),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .cfg_i            (cfg),
      .command_i        (command),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (cfg_rsp),
      .frame_i          (stim_frame),
      .link_req_o       (link_req),
      .pulse_i          (pulse),
      .pulse_ready_o    (pulse_ready),
      .bt_bit_i         (bt_bit),
      .electrode_fault_o(fault),
      .link_data_o      (link_data),
      .link_active_o    (link_active),
      .status_o         (status),
      .busy_o           (busy)
  );

  typedef struct {
    int hop;
    int awake;
    int ready;
    wci_pulse_rec_t records[$];
    int command_kind[$];
    int command_electrode[$];
    int answer;
    int answer_delay;
    int reset;
    int frame_bits;
    int answer_end;
    int commit_timeout;
    int answer_complete;
    int probe_before;
    int probe_after;
    int probe_word;
    string answer_bits;
  } slot_t;

  slot_t slots[$];
  logic [95:0] cfg_words;
  int out_fd;
  longint unsigned busy_cycles = 0;
  always @(posedge clk) if (busy) busy_cycles++;
  longint unsigned cycle;
  longint run_cycle = 0;
  int current_slot = -1;

  task automatic read_scenario(string path);
    int fd, n, code;
    int unsigned w0, w1, w2;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "C %d %d %d %d\n", w0, w1, w2, n);
    cfg_words = {w2, w1, w0};
    for (int s = 0; s < n; s++) begin
      slot_t sl;
      int nrec, ncmd, dummy[6];
      dummy[0] = 0;
      code = $fscanf(
          fd,
          "S %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          sl.hop,
          sl.awake,
          sl.ready,
          nrec,
          ncmd,
          sl.answer,
          sl.answer_delay,
          dummy[1],
          dummy[2],
          dummy[3],
          dummy[4],
          dummy[5],
          sl.reset,
          sl.frame_bits,
          sl.answer_end,
          sl.commit_timeout
      );
      if (code != 16) $fatal(1, "bad slot line %0d", s);
      for (int k = 0; k < nrec; k++) begin
        int e, w, g, c, o, p, l;
        code = $fscanf(fd, "R %d %d %d %d %d %d %d\n", e, w, g, c, o, p, l);
        sl.records.push_back('{valid: 1'b1, last: l[0], present: p[0], electrode: e[4:0],
                             width: w[7:0], gap: g[5:0], code: c[7:0], offset: o[11:0]});
      end
      for (int k = 0; k < ncmd; k++) begin
        int kind, e;
        code = $fscanf(fd, "K %d %d\n", kind, e);
        sl.command_kind.push_back(kind);
        sl.command_electrode.push_back(e);
      end
      if (sl.answer != 0) begin
        code = $fscanf(fd, "A %d %d %d %d %s\n", sl.answer_complete, sl.probe_before,
                       sl.probe_after, sl.probe_word, sl.answer_bits);
        if (code != 5) $fatal(1, "bad answer line %0d", s);
      end
      slots.push_back(sl);
    end
    $fclose(fd);
  endtask

  // table reads at set cycles around the answers, run from step() beside the main thread's stimulus
  typedef struct {
    longint at;
    int slot;
    int word;
  } probe_t;

  probe_t probes[$];
  int probe_phase = 0;
  longint probe_start;

  task automatic probe_step();
    if (probe_phase == 2) begin
      cfg_req = '0;
      probe_phase = 0;
    end else if (probe_phase == 1) begin
      if (!cfg_rsp.ack) $fatal(1, "table read of cycle %0d without ack in the next", probe_start);
      if (cfg_rsp.error) $fatal(1, "table read of cycle %0d answered with an error", probe_start);
      $fdisplay(out_fd, "I %0d %0d %0d", probes[0].slot, probe_start, cfg_rsp.rdata);
      void'(probes.pop_front());
      probe_phase = 2;
    end else if (probes.size() != 0 && probes[0].at <= run_cycle) begin
      if (probes[0].at != run_cycle || cfg_req.valid)
        $fatal(1, "table read for cycle %0d not placed", probes[0].at);
      cfg_req = '{valid: 1'b1, write: 1'b0, addr: probes[0].word[CFG_ADDR_W-1:0], wdata: '0};
      probe_start = run_cycle;
      probe_phase = 1;
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    run_cycle++;
    probe_step();
    tick.link_bit = (cycle % 32) == 0;
    tick.sample = (cycle % 4000) == 0;
    tick.boundary = 1'b0;
    tick.frame_start = 1'b0;
    tick.slot = 1'b0;
    tick.slot_frame = 1'b0;
    tick.commit = 1'b0;
    command = '0;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  endtask

  // stim side: records with a short random delay each
  wci_pulse_rec_t record_queue[$];
  int record_head = 0;
  int record_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_head <= record_queue.size();
      record_wait <= 0;
      stim_frame.ready <= 1'b0;
    end else if (pulse.valid && pulse_ready) begin
      record_head <= record_head + 1;
      record_wait <= $urandom_range(30, 0);
    end else if (record_wait > 0) begin
      record_wait <= record_wait - 1;
    end
    if (link_req.take) stim_frame.ready <= 1'b0;
  end

  always_comb begin
    pulse = '0;
    if (record_head < record_queue.size() && record_wait == 0) pulse = record_queue[record_head];
  end

  // capture of the forward frames, one sample in the middle of each bit
  string frame_bits;
  longint unsigned frame_start_cycle;
  longint unsigned slot_cycle;
  logic active_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (link_active && !active_prev) begin
        frame_start_cycle = cycle;
        frame_bits = "";
        if (cycle != slot_cycle + 1)
          $fatal(1, "frame starts %0d cycles after the slot", cycle - slot_cycle);
      end
      if (link_active && (cycle - frame_start_cycle) % 32 == 16) begin
        frame_bits = {frame_bits, link_data ? "1" : "0"};
      end
      if (!link_active && active_prev) begin
        if ((cycle - frame_start_cycle) != 32 * frame_bits.len()) begin
          $fatal(1, "frame of %0d bits lasts %0d cycles", frame_bits.len(),
                 cycle - frame_start_cycle);
        end
        $fdisplay(out_fd, "F %0d %s", current_slot, frame_bits);
      end
      if (!link_active && link_data) $fatal(1, "link data high while idle");
      if (link_req.drop) $fdisplay(out_fd, "D %0d", current_slot);
      if (status.drop_event) $fdisplay(out_fd, "EV drop %0d", current_slot);
      if (status.fault_event) $fdisplay(out_fd, "EV fault %0d", current_slot);
      if (status.compliance_event) $fdisplay(out_fd, "EV compliance %0d", current_slot);
      if (status.telemetry_event) begin
        $fdisplay(out_fd, "EV failure %0d", current_slot);
        $fdisplay(out_fd, "T %0d %0d", current_slot, cycle - slot_cycle);
      end
      active_prev <= link_active;
    end else begin
      active_prev <= 1'b0;
    end
  end

  // fault and compliance state and events in every cycle, sampled between the edges
  electrode_mask_t fault_seen = '0;
  logic [$bits(status.compliance)-1:0] compliance_seen = '0;

  always @(negedge clk) begin
    if (fault != status.fault) $fatal(1, "electrode_fault_o differs from status_o.fault");
    if (status.fault != fault_seen || status.compliance != compliance_seen)
      $fdisplay(out_fd, "W %0d %0d %0d", run_cycle, status.fault, status.compliance);
    fault_seen = status.fault;
    compliance_seen = status.compliance;
    if (rst_n && status.fault_event) $fdisplay(out_fd, "P fault %0d", run_cycle);
    if (rst_n && status.compliance_event) $fdisplay(out_fd, "P compliance %0d", run_cycle);
  end

  // implant answers, after the frame or with the last bit at a set cycle around its end
  task automatic send_answer(slot_t sl);
    string bits;
    longint first_bit;
    longint complete;
    bits = sl.answer_bits;
    if (sl.frame_bits != 0) begin
      first_bit = longint'(slot_cycle) + 32 * sl.frame_bits + sl.answer_end - 8 * (bits.len() - 1);
      if (longint'(cycle) > first_bit) $fatal(1, "answer would start in the past");
      while (longint'(cycle) < first_bit) step();
    end else begin
      while (link_active || cycle < slot_cycle + 2) step();
      repeat (sl.answer_delay) step();
    end

    // reads of the requested electrode's word on either side of the judge cycle
    complete = run_cycle + 8 * sl.answer_complete;
    probes.push_back('{at: complete + sl.probe_before, slot: current_slot, word: sl.probe_word});
    probes.push_back('{at: complete + sl.probe_after, slot: current_slot, word: sl.probe_word});

    for (int i = 0; i < bits.len(); i++) begin
      if (i == sl.answer_complete) $fdisplay(out_fd, "B %0d %0d", current_slot, run_cycle);
      bt_bit = '{valid: 1'b1, data: bits[i] == "1"};
      step();
      bt_bit = '0;
      repeat (7) step();
    end
  endtask

  task automatic cfg_read(int addr, output int value, output logic error);
    if (probes.size() != 0 || probe_phase != 0) $fatal(1, "table read while a probe is pending");
    cfg_req = '{valid: 1'b1, write: 1'b0, addr: addr[CFG_ADDR_W-1:0], wdata: '0};
    do step(); while (!cfg_rsp.ack);
    value = cfg_rsp.rdata;
    error = cfg_rsp.error;
    // the request stays valid through the ack cycle, as wci_ctl holds it
    step();
    cfg_req = '0;
  endtask

  initial begin
    string scenario, out;
    longint unsigned boundary;
    int value;
    logic error;

    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "no +scenario");
    if (!$value$plusargs("out=%s", out)) $fatal(1, "no +out");
    void'($urandom(11));
    read_scenario(scenario);
    out_fd = $fopen(out, "w");

    tick = '0;
    tick.hop = 6'd8;
    tick.frame_id = 8'hFF;
    tick.asleep = 1'b1;
    cfg = wci_link_cfg_t'(cfg_words);
    command = '0;
    cfg_req = '0;
    bt_bit = '0;
    stim_frame = '0;
    slot_cycle = 0;

    // a falling edge, so the asynchronous reset acts without a clock
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    cycle = 0;
    tick.link_bit = 1'b1;
    tick.sample = 1'b1;

    // first boundary
    boundary = FirstBoundary;
    while (cycle + 1 < boundary) step();
    step();
    tick.boundary = 1'b1;
    tick.hop = slots[0].hop[HOP_W-1:0];
    if (slots[0].awake != 0) begin
      tick.frame_start = 1'b1;
      tick.frame_id = tick.frame_id + 1'b1;
      stim_frame.ready <= slots[0].ready != 0;
      stim_frame.frame_id <= slots[0].ready == 2 ? tick.frame_id - 1'b1 : tick.frame_id;
    end

    foreach (slots[s]) begin
      slot_t sl;
      sl = slots[s];

      // commands well before the slot
      while (cycle + 1 < boundary + SlotDelay - 100) step();
      if (link_active) $fatal(1, "frame of slot %0d still on the link", s - 1);
      step();
      foreach (sl.command_kind[k]) begin
        case (sl.command_kind[k])
          0: begin
            command.telemetry_request   = 1'b1;
            command.telemetry_electrode = sl.command_electrode[k][ELECTRODE_W-1:0];
          end
          1: command.clear_faults = 1'b1;
          2: command.clear_compliance = 1'b1;
          default: command.clear_telemetry = 1'b1;
        endcase
      end

      // the boundary of this slot lies behind; the hop and frame id were set there
      while (cycle + 1 < boundary + SlotDelay) step();
      step();
      current_slot = s;
      slot_cycle = cycle;
      tick.slot = 1'b1;
      tick.slot_frame = sl.awake != 0;
      tick.asleep = sl.awake == 0;
      if (sl.awake != 0 && sl.ready == 1) begin
        foreach (sl.records[k]) record_queue.push_back(sl.records[k]);
      end
      if (sl.answer != 0) begin
        step();
        send_answer(sl);
      end

      // reset in mid-frame, then a table read in the first cycle after it
      if (sl.reset != 0) begin
        repeat (100) step();
        rst_n = 1'b0;
        repeat (5) step();
        if (link_active || link_data) $fatal(1, "link output active in reset");
        rst_n = 1'b1;
        cycle = 0;
        tick = '0;
        tick.link_bit = 1'b1;
        tick.sample = 1'b1;
        tick.hop = 6'd8;
        tick.frame_id = 8'hFF;
        tick.asleep = 1'b1;
        cfg_read(0, value, error);
        if (error || value != 0) $fatal(1, "impedance table not cleared by reset");
        boundary = FirstBoundary;
      end else begin
        boundary += 64'(sl.hop) * 4000;
      end

      // next boundary: hop and frame id for the following slot
      while (cycle + 1 < boundary) step();
      step();
      tick.boundary = 1'b1;
      if (sl.commit_timeout >= 0) begin
        tick.commit = 1'b1;
        cfg.timeout_ticks = sl.commit_timeout[15:0];
      end
      if (s + 1 < slots.size()) begin
        tick.hop = slots[s+1].hop[HOP_W-1:0];
        if (slots[s+1].awake != 0) begin
          tick.frame_start = 1'b1;
          tick.frame_id = tick.frame_id + 1'b1;
          stim_frame.ready <= slots[s+1].ready != 0;
          stim_frame.frame_id <= slots[s+1].ready == 2 ? tick.frame_id - 1'b1 : tick.frame_id;
        end
      end
      if (record_head != record_queue.size()) $fatal(1, "records of slot %0d not all taken", s);
    end

    repeat (200) step();
    $fdisplay(out_fd, "Q %0d %0d %0d %0d", status.fault, status.compliance,
              status.telemetry_failure, status.seq);
    if (fault != status.fault) $fatal(1, "electrode_fault_o differs from status_o.fault");
    for (int e = 0; e < ELECTRODE_COUNT; e++) begin
      cfg_read(e, value, error);
      if (error) $fatal(1, "impedance read %0d answered with an error", e);
      $fdisplay(out_fd, "Z %0d %0d", e, value);
    end
    cfg_read(ELECTRODE_COUNT, value, error);
    if (!error) $fatal(1, "read past the impedance table gave no error");
    $display("link clock enabled in %0d of %0d cycles", busy_cycles, cycle);
    if (busy_cycles * 4 > cycle) $fatal(1, "busy_o high in more than a quarter of the cycles");
    $fdisplay(out_fd, "E");
    $fclose(out_fd);
    $finish;
  end

endmodule
