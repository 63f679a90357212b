module wci_tb;

  import wci_cfg_pkg::*;
  import wci_pkg::*;
  import wci_tb_pkg::*;

  localparam real HalfPeriodNs = 7.8125;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic pdm_clk;
  logic [MIC_COUNT-1:0] pdm_data;
  logic tdm_bclk;
  logic tdm_fsync;
  logic tdm_data;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic link_data;
  logic link_active;
  logic bt_strobe;
  logic bt_data;
  logic irq;
  logic status_asleep;
  logic status_stimulating;
  logic status_lockout;
  logic [STRATEGY_W-1:0] status_strategy;

  always #(HalfPeriodNs) clk = ~clk;

  always @(posedge clk) cycle++;

  wci_top u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pdm_clk_o           (pdm_clk),
      .pdm_data_i          (pdm_data),
      .tdm_bclk_o          (tdm_bclk),
      .tdm_fsync_o         (tdm_fsync),
      .tdm_data_i          (tdm_data),
      .paddr_i             (paddr),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .link_data_o         (link_data),
      .link_active_o       (link_active),
      .bt_strobe_i         (bt_strobe),
      .bt_data_i           (bt_data),
      .bin_tx_o            (),
      .bin_active_o        (),
      .bin_strobe_i        (1'b0),
      .bin_data_i          (1'b0),
      .irq_o               (irq),
      .status_asleep_o     (status_asleep),
      .status_stimulating_o(status_stimulating),
      .status_lockout_o    (status_lockout),
      .status_strategy_o   (status_strategy)
  );

  wci_tb_pdm #(
      .MICS(MIC_COUNT)
  ) u_pdm (
      .clk_i     (clk),
      .pdm_clk_i (pdm_clk),
      .pdm_data_o(pdm_data)
  );

  wci_tb_tdm u_tdm (
      .clk_i  (clk),
      .bclk_i (tdm_bclk),
      .fsync_i(tdm_fsync),
      .data_o (tdm_data)
  );

  wci_tb_apb u_apb (
      .clk_i    (clk),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

`ifdef WCI_GATE_LEVEL
  // The netlist keeps none of the nets that the monitor reads. The release of the synchronized reset
  // comes from a copy of the synchronizer, and the electrode faults are replayed from the monitor log
  // of the RTL run of the same program.
  logic [2:0] reset_stage_q;
  logic release_q = 1'b0;
  logic [31:0] fault_replay = '0;
  int unsigned fault_changes = 0;
  int unsigned fault_changes_set = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_stage_q <= '0;
    else reset_stage_q <= {reset_stage_q[1:0], 1'b1};
  end

  always @(negedge clk) begin
    if (reset_stage_q[2] && !release_q) u_implant.release_cycle = longint'(cycle);
    release_q <= reset_stage_q[2];
  end

  initial begin
    string file_name;
    string line;
    int fd;
    longint unsigned at;
    logic [31:0] value;
    if (!$value$plusargs("fault_log=%s", file_name)) begin
      fail("no +fault_log given");
    end else begin
      fd = $fopen(file_name, "r");
      if (fd == 0) fail($sformatf("cannot open the fault log %s", file_name));
      // a change is logged at the falling edge after the rising edge that made it
      while (fd != 0 && $fgets(line, fd) > 0) begin
        if ($sscanf(line, "%d FAULT %h", at, value) == 2) begin
          wait (cycle >= at);
          fault_replay = value;
          fault_changes++;
          if (value != '0) fault_changes_set++;
        end
      end
    end
  end
`endif

  wci_tb_implant #(
      .ELECTRODES (ELECTRODE_COUNT),
      .SPACING_MIN(SPACING_MIN_TICKS)
  ) u_implant (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sync_rst_ni  (1'b1),
      .link_bit_i   (1'b0),
      .link_data_i  (link_data),
      .link_active_i(link_active),
`ifdef WCI_GATE_LEVEL
      .fault_i      (fault_replay),
`else
      .fault_i      (32'(u_dut.electrode_fault)),
`endif
      .bt_strobe_o  (bt_strobe),
      .bt_data_o    (bt_data)
  );

  wci_tb_monitor u_monitor (.clk_i(clk));

  wci_tb_trace #(
      .STRATEGY_W(STRATEGY_W)
  ) u_trace (
      .clk_i               (clk),
      .paddr_i             (paddr),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .prdata_i            (prdata),
      .pready_i            (pready),
      .pslverr_i           (pslverr),
      .pdm_clk_i           (pdm_clk),
      .tdm_bclk_i          (tdm_bclk),
      .tdm_fsync_i         (tdm_fsync),
      .link_data_i         (link_data),
      .link_active_i       (link_active),
      .irq_i               (irq),
      .status_asleep_i     (status_asleep),
      .status_stimulating_i(status_stimulating),
      .status_lockout_i    (status_lockout),
      .status_strategy_i   (status_strategy)
  );

  // every unit clock runs in every cycle, for comparison with the gated run
`ifndef WCI_GATE_LEVEL
  initial if ($test$plusargs("gates_open")) force u_dut.clk_enable = '1;
`endif

  // watchdog
  longint unsigned max_cycles = 64'd20_000_000;
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: no finish after %0d cycles", max_cycles));
      finish_test();
    end
  end

  function automatic void finish_test();
    u_monitor.close();
    u_trace.close();
    $display("implant: %0d frames (%0d keepalive), %0d records, %0d bad", u_implant.frames,
             u_implant.keepalives, u_implant.records, u_implant.bad_frames);
    $display("apb: %0d transfers, at most %0d wait states", u_apb.transfers, u_apb.wait_states_max);
`ifdef WCI_GATE_LEVEL
    $display("fault replay: %0d changes, %0d with a fault set", fault_changes, fault_changes_set);
`endif
    if (error_count == 0) $display("PASS simulation (%0d cycles)", cycle);
    else $display("FAIL simulation: %0d errors", error_count);
    $fflush();
    if (error_count == 0) $finish;
    else $fatal(1, "simulation failed");
  endfunction

  // reset with an optional write in the first cycle after it ends
  task automatic apply_reset(int unsigned low_cycles, int unsigned mode, logic [15:0] addr,
                             logic [31:0] data);
    @(negedge clk);
    #3;
    rst_n = 1'b0;
    u_implant.expect_restart = 1'b1;
    u_monitor.mark("reset");
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    if (mode == 1) begin
      u_apb.write(addr, data, 4'hF, 1'b0);
    end else if (mode == 2) begin
`ifdef WCI_GATE_LEVEL
      do @(negedge clk); while (!reset_stage_q[2]);
`else
      do @(negedge clk); while (!u_dut.rst_n);
`endif
      u_apb.write(addr, data, 4'hF, 1'b0);
    end
  endtask

  // chain trees whose every compare sees a feature equal to its threshold
  task automatic trees_from_features(int unsigned depth, int unsigned trees, int unsigned image,
                                     int unsigned feature_list[$]);
    for (int unsigned tree = 0; tree < trees; tree++) begin
      for (int unsigned level = 0; level < depth; level++) begin
        int unsigned node = (level == 0) ? 0 : 2 * level - 1;
        int unsigned left = 2 * level + 1;
        int unsigned feature = feature_list[(level+tree)%feature_list.size()];
        logic [31:0] word;
        word = {3'b0, 5'(feature), 12'(u_monitor.features_latest[feature]), 4'b0, 8'(left)};
        u_apb.write(16'h8000 | 16'({3'(tree), 1'(image), 8'(node)} << 2), word, 4'hF, 1'b0);
        // right leaf, strategy 0 scores highest
        word = {1'b0, 1'b1, 2'b0, 4'd1, 24'o00000007};
        u_apb.write(16'h8000 | 16'({3'(tree), 1'(image), 8'(left + 1)} << 2), word, 4'hF, 1'b0);
      end
      u_apb.write(16'h8000 | 16'({3'(tree), 1'(image), 8'(2 * depth - 1)} << 2), {
                  1'b0, 1'b1, 2'b0, 4'd0, 24'o00000007}, 4'hF, 1'b0);
    end
    u_monitor.log_features("tree_thresholds");
  endtask

  // hold the fft clock low after a frame start, so that frame misses its slot
  task automatic freeze_fft(int unsigned delay, int unsigned length);
    u_monitor.wait_tick("frame_start", 1);
    repeat (delay) @(negedge clk);
    u_monitor.mark("freeze");
`ifdef WCI_GATE_LEVEL
    fail("freeze_fft: the netlist has no unit clock to hold");
`else
    force u_dut.unit_clk[UNIT_FFT] = 1'b0;
    repeat (length) @(negedge clk);
    release u_dut.unit_clk[UNIT_FFT];
`endif
    u_monitor.mark("thaw");
  endtask

  // test program interpreter
  task automatic run_script(string file_name);
    int fd;
    string line;
    string command;
    string text;
    int count;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
    real value;
    int unsigned line_number = 0;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open test program %s", file_name));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      command = "";
      count   = $sscanf(line, "%s", command);
      if (count < 1 || command.len() == 0 || command.substr(0, 0) == "#") continue;
      case (command)
        "write": begin
          a = 0;
          b = 0;
          c = 32'hF;
          d = 0;
          count = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          if (count < 3) fail($sformatf("%s:%0d: bad write", file_name, line_number));
          else u_apb.write(a[15:0], b, c[3:0], d[0]);
        end
        "read": begin
          logic [31:0] data;
          a = 0;
          b = 0;
          c = 0;
          d = 0;
          count = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          if (count < 4) fail($sformatf("%s:%0d: bad read", file_name, line_number));
          else begin
            u_apb.read(a[15:0], data, d[0]);
            if ((data & c) !== (b & c)) begin
              fail($sformatf(
                   "read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h", a[15:0], data, b, c));
            end
          end
        end
        "readlog": begin
          logic [31:0] data;
          count = $sscanf(line, "%s %h", command, a);
          u_apb.read(a[15:0], data, 1'b0);
          u_monitor.log_read(a[15:0], data);
        end
        "wait": begin
          count = $sscanf(line, "%s %d", command, a);
          repeat (a) @(negedge clk);
        end
        "wait_tick": begin
          count = $sscanf(line, "%s %s %d", command, text, a);
          u_monitor.wait_tick(text, a);
        end
        "wait_asleep": begin
          count = $sscanf(line, "%s %d %d", command, a, b);
          u_monitor.wait_asleep(a[0], b);
        end
        "wait_link": begin
          count = $sscanf(line, "%s %d", command, a);
          repeat (a) @(posedge link_active);
        end
        "audio": begin
          count = $sscanf(line, "%s %s", command, text);
          u_pdm.load(text, 4);
          u_tdm.load(text);
          u_monitor.mark("audio");
        end
        "reset": begin
          a = 0;
          b = 0;
          c = 0;
          d = 0;
          count = $sscanf(line, "%s %d %d %h %h", command, a, b, c, d);
          apply_reset(a, b, c[15:0], d);
        end
        "limit": begin
          count = $sscanf(line, "%s %d %d", command, a, b);
          u_implant.charge_limit[a] = int'(b);
        end
        "rules": begin
          count = $sscanf(line, "%s %d %d", command, a, b);
          u_implant.min_gap = a;
          u_implant.spacing = b;
        end
        "widths": begin
          // a line shorter than the format gives -1, so fewer widths are tried next
          count = $sscanf(line, "%s %d %d %d", command, a, b, c);
          if (count < 0) count = $sscanf(line, "%s %d %d", command, a, b);
          if (count < 0) count = $sscanf(line, "%s %d", command, a);
          u_implant.width_allowed.delete();
          u_implant.width_allowed.push_back(a);
          if (count > 2) u_implant.width_allowed.push_back(b);
          if (count > 3) u_implant.width_allowed.push_back(c);
        end
        "mark": begin
          count = $sscanf(line, "%s %s", command, text);
          u_monitor.mark(text);
        end
        "trees_from_features": begin
          int unsigned list[$];
          int unsigned f[10];
          count = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
              command,
              a,
              b,
              c,
              f[0],
              f[1],
              f[2],
              f[3],
              f[4],
              f[5],
              f[6],
              f[7],
              f[8],
              f[9]
          );
          for (int i = 0; i < count - 4; i++) list.push_back(f[i]);
          if (count < 5 || !u_monitor.features_seen)
            fail("trees_from_features: no feature vector yet");
          else trees_from_features(a, b, c, list);
        end
        "impedance": begin
          count = $sscanf(line, "%s %d %d", command, a, b);
          u_implant.impedance[a] = b;
        end
        "compliance": begin
          count = $sscanf(line, "%s %h", command, a);
          u_implant.compliance = a;
        end
        "silent": begin
          count = $sscanf(line, "%s %h", command, a);
          u_implant.silent = a;
        end
        "answer_errors": begin
          count = $sscanf(line, "%s %d", command, a);
          u_implant.answer_errors = a;
        end
        "answer_into_frame": begin
          count = $sscanf(line, "%s %d", command, a);
          u_implant.answer_into_frame = a;
        end
        "freeze_fft": begin
          count = $sscanf(line, "%s %d %d", command, a, b);
          freeze_fft(a, b);
        end
        "bt": begin
          bit frame_bits[$];
          count = $sscanf(line, "%s %f %d %s", command, value, a, text);
          for (int i = 0; i < text.len(); i++) frame_bits.push_back(text[i] == "1");
          fork
            u_implant.u_bt.send(frame_bits, value, int'(a));
          join_none
        end
        "bt_wait": begin
          wait (!u_implant.u_bt.busy);
        end
        "finish": begin
          break;
        end
        default: fail($sformatf("%s:%0d: unknown command %s", file_name, line_number, command));
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    string program_file;
    string log_dir;
    longint unsigned limit;
    if (!$value$plusargs("program=%s", program_file)) begin
      fail("no +program given");
      finish_test();
    end
    if (!$value$plusargs("logdir=%s", log_dir)) log_dir = ".";
    if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
    // Random initial state can leave the synchronized reset low with no edge, so the flops would not
    // be reset before the first clock edge. Hold it high until the pin reset gives it a falling edge.
`ifdef WCI_GATE_LEVEL
    #1 rst_n = 1'b0;
`else
    force u_dut.rst_n = 1'b1;
    #1 rst_n = 1'b0;
    release u_dut.rst_n;
`endif
    u_monitor.open(log_dir);
    u_implant.log_fd = $fopen({log_dir, "/link.log"}, "w");
    u_apb.log_fd = $fopen({log_dir, "/apb.log"}, "w");
    if (u_implant.log_fd == 0 || u_apb.log_fd == 0) fail("cannot open the logs");
    note($sformatf("build %s, program %s", BUILD_SMALL ? "small" : "large", program_file));
    repeat (5) @(negedge clk);
    #2 rst_n = 1'b1;
    run_script(program_file);
    repeat (2) @(negedge clk);
    finish_test();
  end

endmodule
