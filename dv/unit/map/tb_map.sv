module tb_map;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned CycleLimit = 2_000_000;
  localparam int unsigned MaxRecords = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic gated_clk;

  wci_tick_t tick;
  wci_map_cfg_t cfg;
  wci_strategy_t strategy;
  wci_cfg_req_t cfg_req;
  electrode_mask_t electrode_fault;
  wci_sel_rec_t sel_rec;
  logic map_ready;

  // the unit on a gated clock, as in the top level
  wci_cfg_rsp_t cfg_rsp;
  channel_mask_t channel_mask;
  logic sel_ready;
  wci_map_rec_t map_rec;
  logic busy;

  // a twin on the free-running clock, which must behave the same
  wci_cfg_rsp_t twin_cfg_rsp;
  channel_mask_t twin_channel_mask;
  logic twin_sel_ready;
  wci_map_rec_t twin_map_rec;
  logic twin_busy;

  int errors = 0;
  int checked = 0;
  int cycles = 0;
  int gated_edges = 0;

  always #5 clk = ~clk;

  wci_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (busy || cfg_req.valid),
      .test_enable_i(1'b0),
      .gated_clk_o  (gated_clk)
  );

  wci_map dut (
      .clk_i            (gated_clk),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .cfg_i            (cfg),
      .strategy_i       (strategy),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (cfg_rsp),
      .electrode_fault_i(electrode_fault),
      .channel_mask_o   (channel_mask),
      .sel_i            (sel_rec),
      .sel_ready_o      (sel_ready),
      .map_o            (map_rec),
      .map_ready_i      (map_ready),
      .busy_o           (busy)
  );

  wci_map twin (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tick_i           (tick),
      .cfg_i            (cfg),
      .strategy_i       (strategy),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (twin_cfg_rsp),
      .electrode_fault_i(electrode_fault),
      .channel_mask_o   (twin_channel_mask),
      .sel_i            (sel_rec),
      .sel_ready_o      (twin_sel_ready),
      .map_o            (twin_map_rec),
      .map_ready_i      (map_ready),
      .busy_o           (twin_busy)
  );

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycles);
    end
  end

  always @(posedge gated_clk) begin
    gated_edges <= gated_edges + 1;
  end

  // busy rule: the gated unit and its twin agree on every visible output
  always @(negedge clk) begin
    if (rst_n) begin
      #2;
      if (sel_ready !== twin_sel_ready || map_rec.valid !== twin_map_rec.valid ||
          (map_rec.valid && map_rec !== twin_map_rec) || cfg_rsp.ack !== twin_cfg_rsp.ack ||
          channel_mask !== twin_channel_mask ||
          (cfg_rsp.ack && cfg_rsp !== twin_cfg_rsp) || busy !== twin_busy) begin
        errors++;
        $display("%0d: gated unit and free-running twin differ", cycles);
      end
    end
  end

  // idle rule: once nothing has been offered, sent, accessed or committed for longer than the
  // product pipeline, busy_o must be low and the unit clock must stop
  localparam int unsigned DrainCycles = 16;
  int quiet_cycles = 0;
  int idle_checks = 0;

  always @(negedge clk) begin
    if (!rst_n || sel_rec.valid || map_rec.valid || cfg_req.valid || tick.commit) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles >= DrainCycles) begin
        idle_checks <= idle_checks + 1;
        if (busy !== 1'b0) begin
          errors++;
          $display("%0d: busy_o high after %0d quiet cycles", cycles, quiet_cycles);
        end
      end
    end
  end

  task automatic idle(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic bus_access(input logic write, input int addr, input logic [31:0] data,
                            input logic [31:0] expected, input logic expected_error,
                            input logic commit_at_ack = 1'b0);
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = CFG_ADDR_W'(addr);
    cfg_req.wdata = data;
    do @(negedge clk); while (!cfg_rsp.ack);
    checked++;
    if (cfg_rsp.error !== expected_error || (!write && cfg_rsp.rdata !== expected)) begin
      errors++;
      $display("%0d: table %s %03x: got %08x error %0d, expected %08x error %0d", cycles,
               write ? "write" : "read", addr, cfg_rsp.rdata, cfg_rsp.error, expected,
               expected_error);
    end

    // the request stays valid through the ack cycle, as wci_ctl holds it
    if (commit_at_ack) begin
      tick.boundary = 1'b1;
      tick.commit   = 1'b1;
    end
    @(negedge clk);
    tick.boundary = 1'b0;
    tick.commit = 1'b0;
    cfg_req = '0;
    if (commit_at_ack) begin
      idle(3);
    end
  endtask

  task automatic pulse_commit();
    @(negedge clk);
    tick.boundary = 1'b1;
    tick.commit   = 1'b1;
    @(negedge clk);
    tick.boundary = 1'b0;
    tick.commit   = 1'b0;
    idle(3);
  endtask

  // one frame: records in with random gaps, records out with random ready
  // with mixed set, every input record carries its own strategy, driven while it is offered
  task automatic run_frame(input int fd, input int in_count, input int out_count,
                           input int gap_percent, input int ready_percent, input bit mixed = 1'b0,
                           input int interval = 0, input int latency = 0);
    wci_sel_rec_t in_records[MaxRecords];
    wci_strategy_t in_strategy[MaxRecords];
    wci_map_rec_t expected[MaxRecords];
    int take_cycle[MaxRecords];
    int out_cycle[MaxRecords];
    int in_index = 0;
    int out_index = 0;
    logic in_fire = 1'b0;
    int code;
    int present, channel, level, electrode, value, zc_valid, zc_offset, last;
    int active, previous, fading, blend;
    string word;
    for (int i = 0; i < in_count; i++) begin
      code = $fscanf(fd, "%s %d %d %d %d %d %d", word, present, channel, level, zc_valid, zc_offset,
                     last);
      in_strategy[i] = strategy;
      if (mixed) begin
        code = $fscanf(fd, "%d %d %d %d", active, previous, fading, blend);
        in_strategy[i].active = STRATEGY_W'(active);
        in_strategy[i].previous = STRATEGY_W'(previous);
        in_strategy[i].fading = fading[0];
        in_strategy[i].blend = BLEND_W'(blend);
      end
      in_records[i] = '0;
      in_records[i].valid = 1'b1;
      in_records[i].present = present[0];
      in_records[i].channel = CHANNEL_W'(channel);
      in_records[i].level = LEVEL_W'(level);
      in_records[i].zc_valid = zc_valid[0];
      in_records[i].zc_offset = OFFSET_W'(zc_offset);
      in_records[i].last = last[0];
    end
    for (int i = 0; i < out_count; i++) begin
      code = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d",
          word,
          present,
          channel,
          electrode,
          value,
          zc_valid,
          zc_offset,
          last
      );
      expected[i] = '0;
      expected[i].valid = 1'b1;
      expected[i].present = present[0];
      expected[i].channel = CHANNEL_W'(channel);
      expected[i].electrode = ELECTRODE_W'(electrode);
      expected[i].code = CODE_W'(value);
      expected[i].zc_valid = zc_valid[0];
      expected[i].zc_offset = OFFSET_W'(zc_offset);
      expected[i].last = last[0];
    end

    // a transfer is decided before the edge and counted after it
    while (in_index < in_count || out_index < out_count) begin
      @(negedge clk);
      if (in_fire) begin
        in_index++;
        sel_rec = '0;
      end
      if (!sel_rec.valid && in_index < in_count && $urandom_range(99) >= gap_percent) begin
        sel_rec  = in_records[in_index];
        strategy = in_strategy[in_index];
      end
      map_ready = $urandom_range(99) < ready_percent;
      #1;
      in_fire = sel_rec.valid && sel_ready;
      if (in_fire) begin
        take_cycle[in_index] = cycles;
      end
      if (in_fire && $test$plusargs("trace")) begin
        $display("%0d: take ch%0d present %0d fading %0d", cycles, sel_rec.channel,
                 sel_rec.present, strategy.fading);
      end
      if (map_rec.valid && map_ready) begin
        checked++;
        if (out_index < out_count) begin
          out_cycle[out_index] = cycles;
        end
        if (out_index >= out_count) begin
          errors++;
          $display("%0d: extra record channel %0d", cycles, map_rec.channel);
        end else if (map_rec !== expected[out_index]) begin
          errors++;
          $display("%0d: record %0d got p%0d ch%0d el%0d code%0d zc%0d/%0d last%0d", cycles,
                   out_index, map_rec.present, map_rec.channel, map_rec.electrode, map_rec.code,
                   map_rec.zc_valid, map_rec.zc_offset, map_rec.last);
          $display("%0d: record %0d exp p%0d ch%0d el%0d code%0d zc%0d/%0d last%0d", cycles,
                   out_index, expected[out_index].present, expected[out_index].channel,
                   expected[out_index].electrode, expected[out_index].code,
                   expected[out_index].zc_valid, expected[out_index].zc_offset,
                   expected[out_index].last);
        end
        out_index++;
      end
    end
    @(negedge clk);
    map_ready = 1'b0;
    idle(3);
    if (map_rec.valid) begin
      errors++;
      $display("%0d: record after the last one", cycles);
    end

    // rate and latency, for frames offered back to back into an idle unit with ready held high
    if (latency > 0) begin
      checked++;
      if (out_cycle[0] - take_cycle[0] != latency) begin
        errors++;
        $display("%0d: first record out %0d cycles after its transfer, expected %0d", cycles,
                 out_cycle[0] - take_cycle[0], latency);
      end
    end
    if (interval > 0) begin
      for (int i = 1; i < out_count; i++) begin
        checked++;
        if (out_cycle[i] - out_cycle[i-1] != interval) begin
          errors++;
          $display("%0d: record %0d out %0d cycles after the previous one, expected %0d", cycles, i,
                   out_cycle[i] - out_cycle[i-1], interval);
        end
      end
    end
  endtask

  // record control is reset, not left to the first record (4-state simulation would see X)
  task automatic check_reset_state();
    checked++;
    if (dut.pulse_q !== 1'b0 || dut.fading_q !== 1'b0 || dut.active_q !== '0 ||
        dut.previous_q !== '0) begin
      errors++;
      $display("%0d: record control not reset: pulse %0d fading %0d active %0d previous %0d",
               cycles, dut.pulse_q, dut.fading_q, dut.active_q, dut.previous_q);
    end
  endtask

  // reset in the middle of a frame, released so that the next access falls in the first cycle
  task automatic reset_during(input int fd, input int in_count, input int delay);
    wci_sel_rec_t records[MaxRecords];
    int in_index = 0;
    logic in_fire = 1'b0;
    int code;
    int present, channel, level, zc_valid, zc_offset, last;
    string word;
    for (int i = 0; i < in_count; i++) begin
      code = $fscanf(fd, "%s %d %d %d %d %d %d", word, present, channel, level, zc_valid, zc_offset,
                     last);
      records[i] = '0;
      records[i].valid = 1'b1;
      records[i].present = present[0];
      records[i].channel = CHANNEL_W'(channel);
      records[i].level = LEVEL_W'(level);
      records[i].zc_valid = zc_valid[0];
      records[i].zc_offset = OFFSET_W'(zc_offset);
      records[i].last = last[0];
    end
    repeat (delay) begin
      @(negedge clk);
      if (in_fire) begin
        in_index++;
        sel_rec = '0;
      end
      if (!sel_rec.valid && in_index < in_count) begin
        sel_rec = records[in_index];
      end
      map_ready = $urandom_range(1);
      #1;
      in_fire = sel_rec.valid && sel_ready;
    end
    #2 rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #1;
      checked++;
      if (sel_ready || map_rec.valid || cfg_rsp.ack) begin
        errors++;
        $display("%0d: port active in reset", cycles);
      end
    end
    check_reset_state();
    sel_rec   = '0;
    map_ready = 1'b0;
    @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  initial begin
    string path;
    string word;
    int fd;
    int code;
    int a, b, c, d;
    logic [31:0] data;
    logic [31:0] word0, word1, word2;

    tick = '0;
    cfg = MAP_CFG_RESET;
    strategy = '0;
    cfg_req = '0;
    electrode_fault = '0;
    sel_rec = '0;
    map_ready = 1'b0;

    if (!$value$plusargs("cases=%s", path)) begin
      $fatal(1, "no +cases file given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    // a falling edge, so the async resets of rarely clocked rows take effect
    #1 rst_n = 1'b0;
    idle(3);
    check_reset_state();
    rst_n = 1'b1;
    idle(3);

    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") break;
      if ($test$plusargs("trace")) $display("%0d: %s", cycles, word);
      case (word)
        "commit": pulse_commit();
        "cfg": begin
          code = $fscanf(fd, "%h %h %h", word0, word1, word2);
          @(negedge clk);
          cfg = {word2, word1, word0};
        end
        "fault": begin
          code = $fscanf(fd, "%h", data);
          @(negedge clk);
          electrode_fault = electrode_mask_t'(data);
        end
        "cmask": begin
          code = $fscanf(fd, "%h", data);
          @(negedge clk);
          #1;
          checked++;
          if (channel_mask !== channel_mask_t'(data)) begin
            errors++;
            $display("%0d: channel mask %x, expected %x", cycles, channel_mask, data);
          end
        end
        "strategy": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          @(negedge clk);
          strategy.active = STRATEGY_W'(a);
          strategy.previous = STRATEGY_W'(b);
          strategy.fading = c[0];
          strategy.blend = BLEND_W'(d);
        end
        "read": begin
          code = $fscanf(fd, "%d %h %d", a, data, b);
          bus_access(1'b0, a, '0, data, b[0]);
        end
        "write": begin
          code = $fscanf(fd, "%d %h %d", a, data, b);
          bus_access(1'b1, a, data, '0, b[0]);
        end
        "write_commit": begin
          code = $fscanf(fd, "%d %h %d", a, data, b);
          bus_access(1'b1, a, data, '0, b[0], 1'b1);
        end
        "reset": begin
          code = $fscanf(fd, "%d %d", a, b);
          reset_during(fd, a, b);
        end
        "frame": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          run_frame(fd, a, b, c, d);
        end
        "mixed_frame": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          run_frame(fd, a, b, c, d, 1'b1);
        end
        "timed_frame": begin
          code = $fscanf(fd, "%d %d %d", a, b, c);
          run_frame(fd, a, a, 0, 100, 1'b0, b, c);
        end
        default:  $fatal(1, "unknown command %s", word);
      endcase
    end

    idle(10);
    $display("checked %0d responses, %0d idle cycles, %0d gated edges in %0d cycles", checked,
             idle_checks, gated_edges, cycles);
    if (checked == 0 || idle_checks == 0) begin
      $fatal(1, "nothing was checked");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
