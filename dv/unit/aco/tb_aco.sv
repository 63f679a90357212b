`timescale 1ns / 1ps
`include "wci_assert.svh"

module tb_aco;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned HandoverPhase = 51;
  localparam int unsigned PdmPhase = 25;
  localparam int unsigned CfgWords = ACO_CFG_WORDS + 2 * ACO_SECTION_CFG_WORDS;
  localparam int unsigned AckLimit = 8;
  localparam longint unsigned WatchdogCycles = 64'd200_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #7.8125 clk = ~clk;

  wci_tick_t tick;
  wci_aco_cfg_t cfg;
  wci_aco_section_cfg_t [1:0] section;
  wci_sample_t sample;
  wci_cfg_req_t cfg_req;
  wci_cfg_rsp_t cfg_rsp;
  wci_aco_status_t status;
  logic rcv_data;
  logic rcv_en;
  logic busy;
  logic unit_clk;

  // clock enable as wci_ctl forms it, so a missing busy_o shows up as a mismatch
  wci_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (busy || cfg_req.valid || !rst_n),
      .test_enable_i(1'b0),
      .gated_clk_o  (unit_clk)
  );

  wci_aco dut (
      .clk_i     (unit_clk),
      .rst_ni    (rst_n),
      .tick_i    (tick),
      .cfg_i     (cfg),
      .section_i (section),
      .sample_i  (sample),
      .cfg_req_i (cfg_req),
      .cfg_rsp_o (cfg_rsp),
      .status_o  (status),
      .rcv_data_o(rcv_data),
      .rcv_en_o  (rcv_en),
      .busy_o    (busy)
  );

  // no input within the 20-bit range drives a modulator integrator to its bound
  `WCI_ASSERT_NEVER(overload_never_a, status.overload_event, clk, rst_n)

  // scenario items, sorted by cycle
  typedef enum int {
    ITEM_INPUT,
    ITEM_CFG,
    ITEM_COMMIT,
    ITEM_WRITE,
    ITEM_READ,
    ITEM_RESET,
    ITEM_END
  } item_kind_e;

  typedef struct {
    longint t;
    item_kind_e kind;
    logic [31:0] a[CfgWords];
  } item_t;

  item_t items[$];
  int out_fd;
  int errors = 0;

  // cycle 0 is the first cycle after the initial reset, c the cycle of the sample period
  longint cycle = -1;
  longint period;
  int c;
  logic [SAMPLE_W-1:0] input_value = '0;
  longint reset_until = -1;

  task automatic fail(string text);
    errors++;
    $fdisplay(out_fd, "E %0d %s", cycle, text);
    if (errors <= 10) $display("tb_aco: cycle %0d: %s", cycle, text);
  endtask

  task automatic read_scenario(string path);
    int fd, code, words;
    longint t, last_t;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    last_t = -1;
    forever begin
      item_t item;
      code = $fscanf(fd, "%d %s", t, kind);
      if (code != 2) break;
      if (t < last_t) $fatal(1, "scenario item at cycle %0d after cycle %0d", t, last_t);
      last_t = t;
      item.t = t;
      case (kind)
        "x": begin
          item.kind = ITEM_INPUT;
          words = 1;
        end
        "cfg": begin
          item.kind = ITEM_CFG;
          words = CfgWords;
        end
        "commit": begin
          item.kind = ITEM_COMMIT;
          words = 0;
        end
        "write": begin
          item.kind = ITEM_WRITE;
          words = 2;
        end
        "read": begin
          item.kind = ITEM_READ;
          words = 1;
        end
        "reset": begin
          item.kind = ITEM_RESET;
          words = 1;
        end
        "end": begin
          item.kind = ITEM_END;
          words = 0;
        end
        default: $fatal(1, "unknown scenario item %s", kind);
      endcase
      for (int k = 0; k < words; k++) begin
        code = $fscanf(fd, "%h", item.a[k]);
        if (code != 1) $fatal(1, "bad %s item at cycle %0d", kind, t);
      end
      items.push_back(item);
    end
    $fclose(fd);
    if (items.size() == 0 || items[$].kind != ITEM_END) $fatal(1, "scenario without an end");
  endtask

  // table access in flight
  logic access_ack_seen = 1'b0;
  longint access_start;
  logic [31:0] access_rdata;
  logic access_error;
  longint access_ack_cycle;

  // pins after every pdm tick, busy runs and previous values of the monitor
  logic [ACO_PDM_PER_SAMPLE-1:0] tick_en;
  logic [ACO_PDM_PER_SAMPLE-1:0] tick_data;
  string modulator_inputs = "";
  string busy_runs = "";
  int busy_run_count = 0;
  int busy_start = -1;
  logic previous_pdm = 1'b0;
  logic previous_reset = 1'b1;
  logic previous_en = 1'b0;
  logic previous_data = 1'b0;
  logic [1:0] previous_levels = '0;
  logic reset_dropped = 1'b0;

  function automatic logic [31:0] cfg_word(int k);
    logic [32*CfgWords-1:0] image;
    image = {section[1], section[0], cfg};
    return image[32*k+:32];
  endfunction

  task automatic log_commit(logic reset_values);
    string line;
    line = $sformatf("C %0d %0d", cycle, reset_values);
    for (int k = 0; k < CfgWords; k++) line = {line, $sformatf(" %08h", cfg_word(k))};
    $fdisplay(out_fd, "%s", line);
  endtask

  task automatic cfg_reset();
    cfg = ACO_CFG_RESET;
    section[0] = ACO_SECTION_CFG_RESET;
    section[1] = ACO_SECTION_CFG_RESET;
  endtask

  // mid-cycle monitor on the ungated clock
  always @(negedge clk) begin
    logic [2:0] events;
    logic [1:0] levels;
    if (cycle >= 0) begin
      events = {status.overflow_event, status.overload_event, status.clip_event};
      levels = {status.output_on, status.settled};

      // pins hold between pdm ticks, and only a reset may clear them in between
      if ((rcv_en != previous_en || rcv_data != previous_data) && !previous_pdm
          && !(!rst_n && !rcv_en && !rcv_data) && previous_reset) begin
        fail("rcv_en_o or rcv_data_o changed after a cycle without a pdm tick");
      end
      if (rcv_data && !rcv_en) fail("rcv_data_o high while rcv_en_o is low");
      if (status.output_on != rcv_en) fail("output_on differs from rcv_en_o");
      if (!rst_n && (rcv_en || rcv_data)) fail("pins high in reset");
      if (rst_n && $isunknown({rcv_en, rcv_data, busy, events, levels, cfg_rsp})) begin
        fail("unknown value on an output");
      end
      if (!rst_n && events != '0) fail("status event in reset");
      if (cfg_rsp.ack && !cfg_req.valid) fail("ack without a request");

      // the interface specification names this signal as the x_m of each tick
      if (tick.pdm) begin
        modulator_inputs = {modulator_inputs, $sformatf(" %0d", $signed(dut.u_output.modulator_input))};
      end
      if (c % PDM_PERIOD == PdmPhase + 1) begin
        tick_en[c/PDM_PERIOD]   = rcv_en;
        tick_data[c/PDM_PERIOD] = rcv_data;
      end
      if (events != '0 && rst_n) begin
        $fdisplay(out_fd, "S %0d %0d %0d %0d", cycle, events[2], events[1], events[0]);
      end
      if (levels != previous_levels) $fdisplay(out_fd, "L %0d %0d %0d", cycle, levels[1], levels[0]);

      if (busy && busy_start < 0) busy_start = c;
      if (busy_start >= 0 && (!busy || c == CYCLES_PER_SAMPLE - 1)) begin
        busy_runs = {busy_runs, $sformatf(" %0d:%0d", busy_start, (busy ? c + 1 : c) - busy_start)};
        busy_run_count++;
        busy_start = -1;
      end
      if (cfg_req.valid && cfg_rsp.ack) begin
        if (access_ack_seen) fail("second ack for one request");
        access_ack_seen = 1'b1;
        access_ack_cycle = cycle;
        access_rdata = cfg_rsp.rdata;
        access_error = cfg_rsp.error;
      end

      if (c == CYCLES_PER_SAMPLE - 1) begin
        $fdisplay(out_fd, "P %0d %b %b", period, tick_en, tick_data);
        $fdisplay(out_fd, "B %0d %0d%s", period, busy_run_count, busy_runs);
        $fdisplay(out_fd, "X %0d%s", period, modulator_inputs);
        modulator_inputs = "";
        busy_runs = "";
        busy_run_count = 0;
      end
      previous_levels = levels;
    end
    previous_pdm = tick.pdm;
    previous_reset = rst_n;
    previous_en = rcv_en;
    previous_data = rcv_data;
  end

  task automatic start_access(item_t item);
    if (cfg_req.valid) $fatal(1, "table access at cycle %0d while one is in flight", cycle);
    cfg_req.valid = 1'b1;
    cfg_req.write = item.kind == ITEM_WRITE;
    cfg_req.addr = item.a[0][CFG_ADDR_W-1:0];
    cfg_req.wdata = item.kind == ITEM_WRITE ? item.a[1] : 32'h0;
    access_start = cycle;
    access_ack_seen = 1'b0;
  endtask

  // the request is withdrawn in the cycle after the ack, as wci_ctl does
  task automatic finish_access();
    if (!cfg_req.valid) return;
    if (access_ack_seen) begin
      if (access_ack_cycle != access_start + 1) fail("ack not in the second cycle of the request");
      $fdisplay(out_fd, "A %0d %0d %0d %0d %08h %08h %0d", access_start, access_ack_cycle,
                cfg_req.write, cfg_req.addr, cfg_req.wdata, access_rdata, access_error);
      cfg_req = '0;
      access_ack_seen = 1'b0;
    end else if (cycle - access_start > AckLimit) begin
      fail("table access without an ack");
      cfg_req = '0;
    end
  endtask

  initial begin
    string scenario;
    string out_name;
    longint end_cycle;

    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "no +scenario");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    read_scenario(scenario);
    end_cycle = items[$].t;
    out_fd = $fopen(out_name, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_name);

    tick = '0;
    sample = '0;
    cfg_req = '0;
    cfg_reset();

    // a falling edge, so the asynchronous reset acts without a clock
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    cycle = 0;
    log_commit(1'b1);

    while (cycle < end_cycle) begin
      period = cycle / CYCLES_PER_SAMPLE;
      c = int'(cycle % CYCLES_PER_SAMPLE);
      if (cycle == reset_until) begin
        rst_n = 1'b1;
        reset_until = -1;
        $fdisplay(out_fd, "Z %0d", cycle);
      end
      finish_access();

      tick.pdm = c % PDM_PERIOD == PdmPhase;
      tick.sample = c == 0;
      tick.commit = 1'b0;
      sample = '0;

      while (items.size() != 0 && items[0].t == cycle) begin
        item_t item;
        item = items.pop_front();
        case (item.kind)
          ITEM_INPUT: input_value = item.a[0][SAMPLE_W-1:0];
          ITEM_CFG: begin
            logic [32*CfgWords-1:0] image;
            for (int k = 0; k < CfgWords; k++) image[32*k+:32] = item.a[k];
            {section[1], section[0], cfg} = image;
            tick.commit = 1'b1;
            log_commit(1'b0);
          end
          ITEM_COMMIT: begin
            tick.commit = 1'b1;
            log_commit(1'b0);
          end
          ITEM_WRITE, ITEM_READ: start_access(item);
          ITEM_RESET: begin
            if (reset_until >= 0) $fatal(1, "reset at cycle %0d inside a reset", cycle);
            reset_until = cycle + longint'(item.a[0]);
            reset_dropped = 1'b1;
          end
          default: ;
        endcase
      end
      if (items.size() != 0 && items[0].t < cycle) $fatal(1, "scenario item for a past cycle");

      if (c == HandoverPhase) begin
        sample.valid = 1'b1;
        sample.value = input_value;
        if (rst_n && reset_until < 0) begin
          $fdisplay(out_fd, "H %0d %0d %0d", cycle, $signed(input_value), cfg.enable);
        end
      end

      // reset in mid-cycle, the pins must fall before the next edge
      if (reset_dropped) begin
        reset_dropped = 1'b0;
        #2;
        rst_n = 1'b0;
        tick = '0;
        cfg_req = '0;
        cfg_reset();
        #1;
        $fdisplay(out_fd, "R %0d %0d %0d", cycle, rcv_en, rcv_data);
        if (rcv_en || rcv_data) fail("pins not low at once in reset");
        log_commit(1'b1);
      end

      @(posedge clk);
      #1;
      cycle++;
      if (cycle > longint'(WatchdogCycles)) $fatal(1, "watchdog expired");
    end

    $fdisplay(out_fd, "Q %0d %0d", cycle, errors);
    $fclose(out_fd);
    $display("tb_aco: %0d cycles, %0d testbench errors", cycle, errors);
    $finish;
  end

endmodule
