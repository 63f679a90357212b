module tb_sel;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned CycleLimit = 2_000_000;
  localparam int unsigned SampleSpacing = 40;
  localparam int unsigned MaxRecords = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic gated_clk;

  wci_tick_t tick;
  wci_sel_cfg_t cfg;
  wci_strategy_t strategy;
  wci_cfg_req_t cfg_req;
  wci_sample_t sample;
  wci_chan_rec_t chan;
  channel_mask_t channel_mask;
  logic sel_ready;

  // the unit on a gated clock, as in the top level
  wci_cfg_rsp_t cfg_rsp;
  logic chan_ready;
  wci_sel_rec_t sel_rec;
  logic busy;

  // a twin on the free-running clock, which must behave the same
  wci_cfg_rsp_t twin_cfg_rsp;
  logic twin_chan_ready;
  wci_sel_rec_t twin_sel_rec;
  logic twin_busy;

  // the hop of the committed CTL block, taken in the boundary cycle of a commit
  int next_hop = HOP_MAX;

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

  wci_sel dut (
      .clk_i         (gated_clk),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .cfg_i         (cfg),
      .strategy_i    (strategy),
      .cfg_req_i     (cfg_req),
      .cfg_rsp_o     (cfg_rsp),
      .sample_i      (sample),
      .chan_i        (chan),
      .chan_ready_o  (chan_ready),
      .channel_mask_i(channel_mask),
      .sel_o         (sel_rec),
      .sel_ready_i   (sel_ready),
      .busy_o        (busy)
  );

  wci_sel twin (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .cfg_i         (cfg),
      .strategy_i    (strategy),
      .cfg_req_i     (cfg_req),
      .cfg_rsp_o     (twin_cfg_rsp),
      .sample_i      (sample),
      .chan_i        (chan),
      .chan_ready_o  (twin_chan_ready),
      .channel_mask_i(channel_mask),
      .sel_o         (twin_sel_rec),
      .sel_ready_i   (sel_ready),
      .busy_o        (twin_busy)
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
      if (chan_ready !== twin_chan_ready || sel_rec.valid !== twin_sel_rec.valid ||
          (sel_rec.valid && sel_rec !== twin_sel_rec) || cfg_rsp.ack !== twin_cfg_rsp.ack ||
          (cfg_rsp.ack && cfg_rsp !== twin_cfg_rsp) || busy !== twin_busy) begin
        errors++;
        $display("%0d: gated unit and free-running twin differ", cycles);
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
      tick.frame_start = !tick.asleep;
      tick.commit = 1'b1;
      tick.hop = HOP_W'(next_hop);
    end
    @(negedge clk);
    tick.boundary = 1'b0;
    tick.frame_start = 1'b0;
    tick.commit = 1'b0;
    cfg_req = '0;
    if (commit_at_ack) begin
      idle(4);
    end
  endtask

  task automatic pulse_tick(input logic boundary, input logic commit, input logic wake);
    @(negedge clk);
    tick.boundary = boundary;
    tick.frame_start = boundary && !tick.asleep;
    tick.commit = commit;
    tick.wake = wake;
    if (boundary && commit) tick.hop = HOP_W'(next_hop);
    @(negedge clk);
    tick.boundary = 1'b0;
    tick.frame_start = 1'b0;
    tick.commit = 1'b0;
    tick.wake = 1'b0;
    idle(4);
  endtask

  task automatic drive_sample(input int value);
    @(negedge clk);
    sample.valid = 1'b1;
    sample.value = SAMPLE_W'(value);
    @(negedge clk);
    sample = '0;
    idle(SampleSpacing);
  endtask

  // one frame: records in with random gaps, records out with random ready
  task automatic run_frame(input int fd, input int in_count, input int out_count,
                           input int gap_percent, input int ready_percent);
    wci_chan_rec_t in_records[MaxRecords];
    wci_sel_rec_t expected[MaxRecords];
    int in_index = 0;
    int out_index = 0;
    logic in_fire = 1'b0;
    int code;
    int channel, gained, last, broadband, level;
    int present, zc_valid, zc_offset;
    string word;
    for (int i = 0; i < in_count; i++) begin
      code = $fscanf(fd, "%s %d %d %d %d %d", word, channel, gained, last, broadband, level);
      in_records[i] = '0;
      in_records[i].valid = 1'b1;
      in_records[i].channel = CHANNEL_W'(channel);
      in_records[i].gained = LEVEL_W'(gained);
      in_records[i].last = last[0];
      in_records[i].broadband = broadband[0];
      in_records[i].level = LEVEL_W'(level);
    end
    for (int i = 0; i < out_count; i++) begin
      code = $fscanf(fd, "%s %d %d %d %d %d %d", word, present, channel, level, zc_valid, zc_offset,
                     last);
      expected[i] = '0;
      expected[i].valid = 1'b1;
      expected[i].present = present[0];
      expected[i].channel = CHANNEL_W'(channel);
      expected[i].level = LEVEL_W'(level);
      expected[i].zc_valid = zc_valid[0];
      expected[i].zc_offset = OFFSET_W'(zc_offset);
      expected[i].last = last[0];
    end

    // a transfer is decided before the edge and counted after it
    while (in_index < in_count || out_index < out_count) begin
      @(negedge clk);
      if (in_fire) begin
        in_index++;
        chan = '0;
      end
      if (!chan.valid && in_index < in_count && $urandom_range(99) >= gap_percent) begin
        chan = in_records[in_index];
      end
      sel_ready = $urandom_range(99) < ready_percent;
      #1;
      in_fire = chan.valid && chan_ready;
      if (sel_rec.valid && sel_ready) begin
        checked++;
        if (out_index >= out_count) begin
          errors++;
          $display("%0d: extra record channel %0d", cycles, sel_rec.channel);
        end else if (sel_rec !== expected[out_index]) begin
          errors++;
          $display("%0d: record %0d got p%0d ch%0d lv%0d zc%0d/%0d last%0d", cycles, out_index,
                   sel_rec.present, sel_rec.channel, sel_rec.level, sel_rec.zc_valid,
                   sel_rec.zc_offset, sel_rec.last);
          $display("%0d: record %0d exp p%0d ch%0d lv%0d zc%0d/%0d last%0d", cycles, out_index,
                   expected[out_index].present, expected[out_index].channel,
                   expected[out_index].level, expected[out_index].zc_valid,
                   expected[out_index].zc_offset, expected[out_index].last);
        end
        out_index++;
      end
    end
    @(negedge clk);
    sel_ready = 1'b0;
    idle(3);
    if (sel_rec.valid) begin
      errors++;
      $display("%0d: record after the last one", cycles);
    end
  endtask

  // reset in the middle of a frame, released so that the next access falls in the first cycle
  task automatic reset_during(input int fd, input int in_count, input int delay);
    wci_chan_rec_t records[MaxRecords];
    int in_index = 0;
    logic in_fire = 1'b0;
    int code;
    int channel, gained, last, broadband, level;
    string word;
    for (int i = 0; i < in_count; i++) begin
      code = $fscanf(fd, "%s %d %d %d %d %d", word, channel, gained, last, broadband, level);
      records[i] = '0;
      records[i].valid = 1'b1;
      records[i].channel = CHANNEL_W'(channel);
      records[i].gained = LEVEL_W'(gained);
      records[i].last = last[0];
      records[i].broadband = broadband[0];
      records[i].level = LEVEL_W'(level);
    end
    repeat (delay) begin
      @(negedge clk);
      if (in_fire) begin
        in_index++;
        chan = '0;
      end
      if (!chan.valid && in_index < in_count) begin
        chan = records[in_index];
      end
      sel_ready = $urandom_range(1);
      #1;
      in_fire = chan.valid && chan_ready;
    end
    #2 rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #1;
      checked++;
      if (chan_ready || sel_rec.valid || cfg_rsp.ack) begin
        errors++;
        $display("%0d: port active in reset", cycles);
      end
    end
    chan = '0;
    sel_ready = 1'b0;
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
    logic [31:0] word0, word1;

    tick = '0;
    tick.asleep = 1'b1;
    tick.hop = HOP_W'(HOP_MAX);
    cfg = SEL_CFG_RESET;
    strategy = '0;
    cfg_req = '0;
    sample = '0;
    chan = '0;
    channel_mask = '0;
    sel_ready = 1'b0;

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
    rst_n = 1'b1;
    idle(3);

    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") break;
      if ($test$plusargs("trace")) $display("%0d: %s", cycles, word);
      case (word)
        "asleep": begin
          code = $fscanf(fd, "%d", a);
          @(negedge clk);
          tick.asleep = a[0];
        end
        "tick": begin
          code = $fscanf(fd, "%d %d %d", a, b, c);
          pulse_tick(a[0], b[0], c[0]);
        end
        "hop": begin
          code = $fscanf(fd, "%d", a);
          next_hop = a;
        end
        "cfg": begin
          code = $fscanf(fd, "%h %h", word0, word1);
          @(negedge clk);
          cfg = {word1, word0};
        end
        "strategy": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          @(negedge clk);
          strategy.active = STRATEGY_W'(a);
          strategy.previous = STRATEGY_W'(b);
          strategy.fading = c[0];
          strategy.blend = BLEND_W'(d);
        end
        "mask": begin
          code = $fscanf(fd, "%h", data);
          @(negedge clk);
          channel_mask = channel_mask_t'(data);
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
        "sample": begin
          code = $fscanf(fd, "%d", a);
          drive_sample(a);
        end
        "reset": begin
          code = $fscanf(fd, "%d %d", a, b);
          reset_during(fd, a, b);
        end
        "frame": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          run_frame(fd, a, b, c, d);
        end
        default: $fatal(1, "unknown command %s", word);
      endcase
    end

    idle(10);
    $display("checked %0d responses, %0d gated edges in %0d cycles", checked, gated_edges, cycles);
    if (checked == 0) begin
      $fatal(1, "nothing was checked");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
