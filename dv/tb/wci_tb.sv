`include "dv/tb/wci_tb_gates.sv"

module wci_tb #(
    parameter string SIDE = ""
) (
    output logic clk_o,
    output logic link_bit_o,
    output logic bin_tx_o,
    output logic bin_active_o,
    input  logic bin_strobe_i,
    input  logic bin_data_i
);

  import wci_cfg_pkg::*;
  import wci_pkg::*;
  import wci_tb_pkg::*;

  // This module is the single-processor testbench at the top, with the radio inputs held low. The
  // two-processor testbench places it once for each side, named by SIDE, and ends the simulation itself.
  localparam bit Bilateral = SIDE != "";
  localparam real HalfPeriodNs = 7.8125;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  real half_period_ns = Bilateral ? 0.0 : HalfPeriodNs;
  bit done = 1'b0;
  longint unsigned own_cycle = 0;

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
  logic rcv_data;
  logic rcv_en;
  logic irq;
  logic status_asleep;
  logic status_stimulating;
  logic status_lockout;
  logic [STRATEGY_W-1:0] status_strategy;
  logic sync_rst_n;
  logic link_bit;
  logic [31:0] fault;
  logic pdm_tick;
  logic [15:0] modulator_input;

  // a side's clock starts once its program has given the period
  initial begin
    wait (half_period_ns > 0.0);
    forever #(half_period_ns) clk = ~clk;
  end

  always @(posedge clk) begin
    own_cycle++;
    if (!Bilateral) cycle++;
  end

  assign clk_o = clk;
  assign link_bit_o = link_bit;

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
      .bin_tx_o            (bin_tx_o),
      .bin_active_o        (bin_active_o),
      .bin_strobe_i        (Bilateral && bin_strobe_i),
      .bin_data_i          (Bilateral && bin_data_i),
      .rcv_data_o          (rcv_data),
      .rcv_en_o            (rcv_en),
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

  assign sync_rst_n = reset_stage_q[2];
  assign link_bit = 1'b0;
  assign fault = fault_replay;
`else
  assign sync_rst_n = u_dut.rst_n;
  assign link_bit = u_dut.tick.link_bit;
  assign fault = 32'(u_dut.electrode_fault);
`endif

  wci_tb_implant #(
      .SIDE       (SIDE),
      .ELECTRODES (ELECTRODE_COUNT),
      .SPACING_MIN(SPACING_MIN_TICKS),
      .TICK_GRID  (Bilateral)
  ) u_implant (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sync_rst_ni  (sync_rst_n),
      .link_bit_i   (link_bit),
      .link_data_i  (link_data),
      .link_active_i(link_active),
      .fault_i      (fault),
      .bt_strobe_o  (bt_strobe),
      .bt_data_o    (bt_data)
  );

  // a side logs its monitor records only when its program asks for them
  wci_tb_monitor u_monitor (.clk_i(clk));

  // the receiver log carries the modulator input of the RTL for the bit-exact comparison
`ifdef WCI_GATE_LEVEL
  localparam bit ModulatorProbe = 1'b0;
  // the tick is the cycle in which pdm_clk_o falls
  logic pdm_clk_q = 1'b0;
  always @(posedge clk) pdm_clk_q <= pdm_clk;
  assign pdm_tick = pdm_clk_q && !pdm_clk;
  assign modulator_input = '0;
`else
  localparam bit ModulatorProbe = HAS_ACOUSTIC;
  assign pdm_tick = u_dut.tick.pdm;
  if (HAS_ACOUSTIC) begin : g_modulator_probe
    assign modulator_input = 16'(u_dut.g_aco.u_aco.u_output.modulator_input);
  end else begin : g_no_modulator_probe
    assign modulator_input = '0;
  end
`endif

  wci_tb_rcv #(
      .HAS_XM(ModulatorProbe)
  ) u_rcv (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .pdm_clk_i (pdm_clk),
      .tick_i    (pdm_tick),
      .rcv_data_i(rcv_data),
      .rcv_en_i  (rcv_en),
      .xm_i      (modulator_input)
  );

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
      .rcv_data_i          (rcv_data),
      .rcv_en_i            (rcv_en),
      .irq_i               (irq),
      .status_asleep_i     (status_asleep),
      .status_stimulating_i(status_stimulating),
      .status_lockout_i    (status_lockout),
      .status_strategy_i   (status_strategy)
  );

`ifndef WCI_GATE_LEVEL
  // the bil event log of a side, from the ports of its wci_bil on the ungated clock
  wci_bil_logger #(
      .LogArg({"bil_log_", SIDE})
  ) u_log (
      .clk_i        (clk),
      .rst_ni       (u_dut.u_bil.rst_ni),
      .tick_i       (u_dut.u_bil.tick_i),
      .timebase_i   (u_dut.u_bil.timebase_i),
      .cfg_i        (u_dut.u_bil.cfg_i),
      .stim_status_i(u_dut.u_bil.stim_status_i),
      .bin_bit_i    (u_dut.u_bil.bin_bit_i),
      .bin_tx_i     (u_dut.u_bil.bin_tx_o),
      .bin_active_i (u_dut.u_bil.bin_active_o),
      .steer_i      (u_dut.u_bil.steer_o),
      .status_i     (u_dut.u_bil.status_o)
  );

  // every unit clock runs in every cycle, for comparison with the gated run
  initial if ($test$plusargs("gates_open")) force u_dut.clk_enable = '1;
`endif

  // messages of a side carry its name and its own cycle
  function automatic void side_fail(string message);
    if (Bilateral) fail($sformatf("side %s cycle %0d: %s", SIDE, own_cycle, message));
    else fail(message);
  endfunction

  function automatic void side_note(string message);
    if (Bilateral) note($sformatf("side %s cycle %0d: %s", SIDE, own_cycle, message));
    else note(message);
  endfunction

  // Interface clock phases. A fine correction holds or skips cycle 2001, which lies in the high phase
  // of pdm_clk_o and tdm_bclk_o and in the low phase of tdm_fsync_o, so only those can be a cycle
  // longer or shorter.
  typedef struct {
    string name;
    int unsigned high;
    int unsigned low;
    bit high_corrected;
    logic level;
    int unsigned run;
    bit known;
    int unsigned corrected;
  } pin_phase_t;

  pin_phase_t pins[3] = '{
      '{"pdm_clk_o", 25, 25, 1'b1, 1'b0, 0, 1'b0, 0},
      '{"tdm_bclk_o", 63, 62, 1'b1, 1'b0, 0, 1'b0, 0},
      '{"tdm_fsync_o", 125, 3875, 1'b0, 1'b0, 0, 1'b0, 0}
  };

  function automatic void check_phase(int index, logic level);
    int unsigned expected;
    bit correctable;
    if (level === pins[index].level) begin
      pins[index].run++;
      return;
    end
    expected = pins[index].level ? pins[index].high : pins[index].low;
    correctable = pins[index].level == pins[index].high_corrected;
    if (pins[index].known) begin
      if (pins[index].run != expected && !(correctable && (pins[index].run + 1 == expected ||
                                                            pins[index].run == expected + 1)))
        side_fail($sformatf("%s %s for %0d cycles", pins[index].name, pins[index].level ? "high" : "low",
                            pins[index].run));
      else if (pins[index].run != expected) pins[index].corrected++;
    end
    pins[index].known = 1'b1;
    pins[index].level = level;
    pins[index].run = 1;
  endfunction

  if (Bilateral) begin : g_pin_check
    always @(negedge clk) begin
      if (sync_rst_n !== 1'b1) begin
        foreach (pins[i]) pins[i].known = 1'b0;
      end else begin
        check_phase(0, pdm_clk);
        check_phase(1, tdm_bclk);
        check_phase(2, tdm_fsync);
      end
    end
  end

  // watchdog of the single-processor bench
  longint unsigned max_cycles = 64'd20_000_000;
  always @(posedge clk) begin
    if (!Bilateral && cycle > max_cycles) begin
      fail($sformatf("watchdog: no finish after %0d cycles", max_cycles));
      finish_test();
    end
  end

  function automatic void open_logs(string log_dir);
    u_implant.log_fd = $fopen({log_dir, "/", Bilateral ? {SIDE, ".link.log"} : "link.log"}, "w");
    if (u_implant.log_fd == 0) side_fail("cannot open the link log");
    if (!Bilateral) open_monitor(log_dir);
  endfunction

  // Every wrapper of the design registers its edge counter in one package, and the counters of the
  // own processor are picked out by the scope of this bench.
  string scope;
  initial scope = $sformatf("%m");

  function automatic void log_gates();
    string prefix = {scope, ".u_dut."};
    string text = "";
    string name;
    foreach (wci_tb_gates_pkg::gate_names[i]) begin
      name = wci_tb_gates_pkg::gate_names[i];
      if (name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix) begin
        text = {text, $sformatf(" %s=%0d", name.substr(prefix.len(), name.len() - 1),
                                wci_tb_gates_pkg::gate_edges[i])};
      end
    end
    if (u_monitor.fd != 0) $fdisplay(u_monitor.fd, "%0d GATES%s", u_monitor.own_cycle, text);
  endfunction

  // the monitor and APB logs of a side are in a folder of their own, in its own cycles
  function automatic void open_monitor(string log_dir);
    u_monitor.open(log_dir);
    u_rcv.open(log_dir);
    u_apb.log_fd = $fopen({log_dir, "/apb.log"}, "w");
    if (u_apb.log_fd == 0) side_fail("cannot open the APB log");
  endfunction

  // The single-processor bench leaves the implant and APB logs open until the simulation ends, so that
  // a line written after the finish call in the same time step still reaches them.
  function automatic void close_logs();
    log_gates();
    u_monitor.close();
    u_rcv.close();
    u_trace.close();
    if (Bilateral) begin
      if (u_implant.log_fd != 0) $fclose(u_implant.log_fd);
      u_implant.log_fd = 0;
      if (u_apb.log_fd != 0) $fclose(u_apb.log_fd);
      u_apb.log_fd = 0;
    end
  endfunction

  function automatic void summary();
    string prefix = Bilateral ? {"side ", SIDE, " "} : "";
    string ticks = Bilateral ? $sformatf(", ticks of 31 and 33 cycles %0d %0d", u_implant.tick_short,
                                         u_implant.tick_long) : "";
    if (Bilateral) $display("side %s: %0d cycles", SIDE, own_cycle);
    $display("%simplant: %0d frames (%0d keepalive), %0d records, %0d bad%s", prefix, u_implant.frames,
             u_implant.keepalives, u_implant.records, u_implant.bad_frames, ticks);
    $display("%sapb: %0d transfers, at most %0d wait states", prefix, u_apb.transfers,
             u_apb.wait_states_max);
    $display("%sreceiver: %0d PDM ticks, %0d with rcv_en_o high, %0d ones", prefix, u_rcv.ticks,
             u_rcv.ticks_on, u_rcv.ones);
    if (Bilateral)
      $display("side %s pins: %0d pdm_clk_o, %0d tdm_bclk_o and %0d tdm_fsync_o phases corrected", SIDE,
               pins[0].corrected, pins[1].corrected, pins[2].corrected);
  endfunction

  function automatic void finish_test();
    close_logs();
    summary();
`ifdef WCI_GATE_LEVEL
    $display("fault replay: %0d changes, %0d with a fault set", fault_changes, fault_changes_set);
`endif
    if (error_count == 0) $display("PASS simulation (%0d cycles)", cycle);
    else $display("FAIL simulation: %0d errors", error_count);
    $fflush();
    if (error_count == 0) $finish;
    else $fatal(1, "simulation failed");
  endfunction

  // Random initial state can leave the synchronized reset low with no edge, so the flops would not be
  // reset before the first clock edge. It is held high until the pin reset falls.
  task automatic pin_reset_fall();
    #1 rst_n = 1'b0;
`ifndef WCI_GATE_LEVEL
    release u_dut.rst_n;
`endif
  endtask

  task automatic wait_until(real at_ps);
    real now_ps = $realtime * 1000.0;
    if (at_ps > now_ps) #((at_ps - now_ps) / 1000.0);
    @(negedge clk);
  endtask

  // reset with an optional write in the first cycle after it ends
  task automatic apply_reset(int unsigned low_cycles, int unsigned mode, logic [15:0] addr,
                             logic [31:0] data);
    @(negedge clk);
    #3;
    rst_n = 1'b0;
    u_implant.expect_restart = 1'b1;
    if (Bilateral) side_note("reset");
    else u_monitor.mark("reset");
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    if (mode == 1) begin
      u_apb.write(addr, data, 4'hF, 1'b0);
    end else if (mode == 2) begin
      do @(negedge clk); while (!sync_rst_n);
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

  // hold the fft clock low for length cycles after a frame start, so that frame misses its slot. cycles
  // with a new sample keep their edge for the history and are not counted.
  task automatic freeze_fft(int unsigned delay, int unsigned length);
    int unsigned held = 0;
    u_monitor.wait_tick("frame_start", 1);
    repeat (delay) @(negedge clk);
    u_monitor.mark("freeze");
`ifdef WCI_GATE_LEVEL
    fail("freeze_fft: the netlist has no unit clock to hold");
`else
    while (held < length) begin
      if (u_dut.sample.valid) begin
        release u_dut.unit_clk[UNIT_FFT];
      end else begin
        force u_dut.unit_clk[UNIT_FFT] = 1'b0;
        held++;
      end
      @(negedge clk);
    end
    release u_dut.unit_clk[UNIT_FFT];
`endif
    u_monitor.mark("thaw");
  endtask

  // test program interpreter
  task automatic run_program(string file_name);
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
      side_fail($sformatf("cannot open test program %s", file_name));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      line_number++;
      command = "";
      count   = $sscanf(line, "%s", command);
      if (count < 1 || command.len() == 0 || command.substr(0, 0) == "#") continue;
      case (command)
        "clock": begin
          count = $sscanf(line, "%s %f", command, value);
          if (count != 2 || value <= 0.0) side_fail($sformatf("%s:%0d: bad clock", file_name, line_number));
          else half_period_ns = value / 2000.0;
        end
        "release": begin
          // the pin reset falls at 1 ns and rises at the given time
          count = $sscanf(line, "%s %f", command, value);
          if (half_period_ns == 0.0) side_fail("release before clock");
          pin_reset_fall();
          wait_until(value);
          #2 rst_n = 1'b1;
          side_note("reset released");
        end
        "monitor": begin
          count = $sscanf(line, "%s %s", command, text);
          open_monitor(text);
        end
        "write": begin
          a = 0;
          b = 0;
          c = 32'hF;
          d = 0;
          count = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          if (count < 3) side_fail($sformatf("%s:%0d: bad write", file_name, line_number));
          else u_apb.write(a[15:0], b, c[3:0], d[0]);
        end
        "read": begin
          logic [31:0] data;
          a = 0;
          b = 0;
          c = 0;
          d = 0;
          count = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          if (count < 4) side_fail($sformatf("%s:%0d: bad read", file_name, line_number));
          else begin
            u_apb.read(a[15:0], data, d[0]);
            if ((data & c) !== (b & c)) begin
              side_fail($sformatf(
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
        "wait_until": begin
          count = $sscanf(line, "%s %f", command, value);
          wait_until(value);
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
          // a side marks no audio, which keeps the accessory check off its monitor log
          count = $sscanf(line, "%s %s", command, text);
          u_pdm.load(text, 4);
          u_tdm.load(text);
          if (!Bilateral) u_monitor.mark("audio");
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
          if (Bilateral) side_note({"mark ", text});
          u_monitor.mark(text);
          log_gates();
        end
        "trees_from_features": begin
          int unsigned list[$];
          int unsigned f[10];
          count = $sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d", command, a, b, c, f[0], f[1],
                          f[2], f[3], f[4], f[5], f[6], f[7], f[8], f[9]);
          for (int i = 0; i < count - 4; i++) list.push_back(f[i]);
          if (count < 5 || !u_monitor.features_seen)
            side_fail("trees_from_features: no feature vector yet");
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
        default: side_fail($sformatf("%s:%0d: unknown command %s", file_name, line_number, command));
      endcase
    end
    $fclose(fd);
  endtask

  // A side's program gives its clock and releases its reset. The single-processor bench releases the
  // reset after five cycles and finishes after its program.
  initial begin
    string program_arg = Bilateral ? {"program_", SIDE} : "program";
    string program_file;
    string log_dir;
    longint unsigned limit;
`ifndef WCI_GATE_LEVEL
    force u_dut.rst_n = 1'b1;
`endif
    if (!$value$plusargs({program_arg, "=%s"}, program_file)) begin
      side_fail($sformatf("no +%s given", program_arg));
      if (!Bilateral) finish_test();
    end else begin
      if (!$value$plusargs("logdir=%s", log_dir)) log_dir = ".";
      if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
      if (!Bilateral) pin_reset_fall();
      open_logs(log_dir);
      side_note($sformatf("build %s, program %s", BUILD_SMALL ? "small" : "large", program_file));
      if (!Bilateral) begin
        repeat (5) @(negedge clk);
        #2 rst_n = 1'b1;
      end
      run_program(program_file);
      if (!Bilateral) begin
        repeat (2) @(negedge clk);
        finish_test();
      end
    end
    done = 1'b1;
  end

endmodule
