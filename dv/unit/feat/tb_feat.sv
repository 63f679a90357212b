module tb_feat;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam longint WatchdogCycles = 5_000_000;
  localparam longint WaitCycles = 200_000;
  localparam int unsigned TickW = $bits(wci_tick_t);
  localparam int unsigned ReportLimit = 20;

  logic clk;
  logic rst_n;
  logic unit_clk;
  logic busy;

  wci_tick_t tick;
  wci_feat_cfg_t cfg;
  wci_chan_rec_t chan;
  wci_chan_rec_t chan_offered;
  logic chan_ready;
  logic sel_ready;
  wci_plane_t plane;
  logic plane_ready;

  int sel_percent;
  int plane_percent;
  int gap_percent;
  int out_file;
  int errors;
  longint cycle;
  longint planes_seen;
  longint planes_due;
  bit record_taken;

  logic gate_open;
  int stall_planes[$];
  int stall_lengths[$];
  int stalls_taken;
  int stall_left;
  longint stall_edges;
  longint stalled_cycles;

  logic collecting;
  int closing;
  logic busy_expected;
  logic plane_held;
  wci_plane_t plane_before;
  logic busy_before;
  logic chan_ready_before;
  longint free_idle_cycles;

  wci_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (busy || !rst_n),
      .test_enable_i(gate_open),
      .gated_clk_o  (unit_clk)
  );

  wci_feat dut (
      .clk_i        (unit_clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .cfg_i        (cfg),
      .chan_i       (chan_offered),
      .chan_ready_o (chan_ready),
      .plane_o      (plane),
      .plane_ready_i(plane_ready),
      .busy_o       (busy)
  );

  // as at the top level, a record is offered only while the other consumer can take it
  always_comb begin
    chan_offered = chan;
    chan_offered.valid = chan.valid && sel_ready;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // watchdog and monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
    // the record is shared with a second consumer, as wci_sel is at the top level
    if (chan.valid && chan_ready && sel_ready) begin
      record_taken <= 1'b1;
    end
    if (rst_n && plane.valid && plane_ready) begin
      $fdisplay(out_file, "P %0d %0d %08h", plane.plane, plane.last, plane.bits);
      planes_seen <= planes_seen + 1;
    end
    if (!rst_n && (plane.valid || chan_ready)) begin
      $display("FAIL: port active in reset");
      errors++;
    end
  end

  // handshake and busy rule, from the transfers seen at the ports
  always_comb begin
    busy_expected = (collecting && chan_offered.valid) || closing != 0 || (plane.valid && plane_ready);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      collecting <= 1'b1;
      closing    <= 0;
      plane_held <= 1'b0;
    end else begin
      if (busy !== busy_expected) begin
        report($sformatf("busy_o %b, collecting %b, closing %0d", busy, collecting, closing));
      end
      if (chan_ready !== collecting) begin
        report($sformatf("chan_ready_o %b while collecting is %b", chan_ready, collecting));
      end
      if (plane.valid !== (!collecting && closing == 0)) begin
        report($sformatf("plane_o.valid %b in state %b%0d", plane.valid, collecting, closing));
      end
      if (plane_held && plane !== plane_before) begin
        report($sformatf("plane %0d changed before its transfer", plane_before.plane));
      end
      if (!busy_before && (plane !== plane_before || chan_ready !== chan_ready_before)) begin
        report("outputs changed after a cycle with busy_o low");
      end

      if (collecting && chan_offered.valid && chan.last) begin
        collecting <= 1'b0;
        closing    <= 3;
      end else if (closing != 0) begin
        closing <= closing - 1;
      end
      if (plane.valid && plane_ready && plane.last) begin
        collecting <= 1'b1;
      end
      plane_held <= plane.valid && !plane_ready;
      if (gate_open && !busy) begin
        free_idle_cycles <= free_idle_cycles + 1;
      end
    end
    plane_before      <= plane;
    busy_before       <= busy || !rst_n;
    chan_ready_before <= chan_ready;
  end

  // a stalled stream must stop the unit clock
  always @(posedge unit_clk) begin
    if (rst_n && !gate_open && plane.valid && !plane_ready) begin
      stall_edges <= stall_edges + 1;
    end
  end

  always @(negedge clk) begin
    sel_ready <= $urandom_range(99) < sel_percent;
    tick <= wci_tick_t'(TickW'({$urandom, $urandom, $urandom}));
    if (!rst_n) begin
      stall_left  <= 0;
      plane_ready <= $urandom_range(99) < plane_percent;
    end else if (stall_left != 0) begin
      stall_left  <= stall_left - 1;
      plane_ready <= 1'b0;
    end else if (stall_planes.size() != 0 && plane.valid && plane.plane == stall_planes[0]) begin
      stalls_taken <= stalls_taken + 1;
      stall_left   <= stall_lengths.pop_front() - 1;
      plane_ready  <= 1'b0;
      void'(stall_planes.pop_front());
    end else begin
      plane_ready <= $urandom_range(99) < plane_percent;
    end
    if (stall_left != 0) begin
      stalled_cycles <= stalled_cycles + 1;
    end
  end

  function automatic void report(string text);
    if (errors < ReportLimit) begin
      $display("FAIL: cycle %0d: %s", cycle, text);
    end
    errors++;
  endfunction

  task automatic offer(input wci_chan_rec_t record);
    longint start;
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
    end
    chan = record;
    record_taken = 1'b0;
    start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > WaitCycles) begin
        $display("FAIL: record not taken");
        $fatal(1);
      end
    end while (!record_taken);
    chan = '0;
  endtask

  task automatic wait_planes();
    longint start;
    start = cycle;
    while (planes_seen < planes_due) begin
      @(negedge clk);
      if (cycle - start > WaitCycles) begin
        $display("FAIL: planes missing");
        $fatal(1);
      end
    end
    @(negedge clk);
    if (busy) begin
      $display("FAIL: busy_o high while idle");
      errors++;
    end
  endtask

  initial begin
    string stim_name;
    string out_name;
    string command;
    int fd;
    int status;
    int channel;
    int broadband;
    int last;
    int level;
    int snr;
    int stall_plane;
    int stall_length;
    int open_gate;
    logic [31:0] word;
    wci_chan_rec_t record;

    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("out=%s", out_name)) begin
      $display("FAIL: +stim= and +out= are required");
      $fatal(1);
    end
    fd = $fopen(stim_name, "r");
    out_file = $fopen(out_name, "w");
    if (fd == 0 || out_file == 0) begin
      $display("FAIL: cannot open the stimulus or output file");
      $fatal(1);
    end

    errors = 0;
    cycle = 0;
    planes_seen = 0;
    planes_due = 0;
    sel_percent = 100;
    plane_percent = 100;
    gap_percent = 0;
    tick = '0;
    gate_open = 1'b0;
    stalls_taken = 0;
    stall_left = 0;
    stall_edges = 0;
    stalled_cycles = 0;
    free_idle_cycles = 0;
    cfg = FEAT_CFG_RESET;
    chan = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      status = $fscanf(fd, "%s", command);
      if (status != 1 || command == "E") begin
        break;
      end
      if (command == "P") begin
        status = $fscanf(fd, "%d %d %d\n", sel_percent, plane_percent, gap_percent);
      end else if (command == "C") begin
        status = $fscanf(fd, "%h\n", word);
        @(negedge clk);
        cfg = wci_feat_cfg_t'(word);
      end else if (command == "Y") begin
        wait_planes();
      end else if (command == "F") begin
        planes_due += FEATURE_W;
      end else if (command == "R") begin
        status = $fscanf(fd, "%d %d %d %d %h\n", channel, broadband, last, level, snr);
        record = '0;
        record.valid = 1'b1;
        record.channel = CHANNEL_W'(channel);
        record.broadband = broadband[0];
        record.last = last[0];
        record.level = LEVEL_W'(level);
        record.snr = SNR_W'(snr);
        record.gained = LEVEL_W'($urandom);
        offer(record);
      end else if (command == "S") begin
        // the stall belongs to the next frame, so the current stream must end first
        status = $fscanf(fd, "%d %d\n", stall_plane, stall_length);
        wait_planes();
        stall_planes.push_back(stall_plane);
        stall_lengths.push_back(stall_length);
      end else if (command == "G") begin
        status = $fscanf(fd, "%d\n", open_gate);
        @(negedge clk);
        gate_open = open_gate[0];
      end else if (command == "D") begin
        // next frame may follow at once
      end else if (command == "Z") begin
        status = $fscanf(fd, "%d\n", level);
        repeat (level) @(negedge clk);
        rst_n = 1'b0;
        $fdisplay(out_file, "ZCUT");
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        planes_due = planes_seen;
      end else begin
        $display("FAIL: unknown stimulus command %s", command);
        $fatal(1);
      end
    end

    wait_planes();
    repeat (10) @(negedge clk);
    $fclose(out_file);
    if (stall_planes.size() != 0) begin
      report($sformatf("%0d plane stalls not reached", stall_planes.size()));
    end
    if (stall_edges != 0) begin
      report($sformatf("%0d unit clock edges while the plane stream stalled", stall_edges));
    end
    if (free_idle_cycles == 0) begin
      report("the free-running clock never met an idle cycle");
    end
    $display("%0d stalls, %0d stalled cycles, %0d idle cycles on the free-running clock",
             stalls_taken, stalled_cycles, free_idle_cycles);
    if (errors != 0) begin
      $display("FAIL: %0d testbench errors", errors);
      $fatal(1);
    end
    $display("simulation done after %0d cycles, %0d planes", cycle, planes_seen);
    $finish;
  end

endmodule
