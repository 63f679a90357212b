`timescale 1ns / 1ps

module wci_gl_reset_tb;

  parameter int MICS = 2;
  parameter bit SMALL = 1'b0;
  parameter int RESET_CYCLES = 8;
  // four microphone sample periods, so the first samples and wake decisions are inside the window
  parameter int RUN_CYCLES = 16000;

  localparam real HalfPeriodNs = 7.8125;
  localparam int SyncStages = 3;
  localparam int ReadyTimeout = 16;

  // expected read data from the register map
  localparam logic [31:0] IdValue = 32'h5743_0100;
  localparam logic [31:0] BuildValue = SMALL ? 32'h4410_1011 : 32'h8816_162E;
  localparam logic [31:0] StatusValue = 32'h0000_0001;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [MICS-1:0] pdm_data = '0;
  logic tdm_data = 1'b0;
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic bt_strobe = 1'b0;
  logic bt_data = 1'b0;

  wire pdm_clk;
  wire tdm_bclk;
  wire tdm_fsync;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire link_data;
  wire link_active;
  wire rcv_data;
  wire rcv_en;
  wire irq;
  wire status_asleep;
  wire status_stimulating;
  wire status_lockout;
  wire [2:0] status_strategy;

  int errors = 0;
  int cycle = 0;
  bit checking = 1'b0;

  always #(HalfPeriodNs) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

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
      .rcv_data_o          (rcv_data),
      .rcv_en_o            (rcv_en),
      .irq_o               (irq),
      .status_asleep_o     (status_asleep),
      .status_stimulating_o(status_stimulating),
      .status_lockout_o    (status_lockout),
      .status_strategy_o   (status_strategy)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  task automatic check_known(input string name, input logic [31:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        fail($sformatf("%s bit %0d is %b", name, bit_index, value[bit_index]));
      end
    end
  endtask

  // every control and status output, checked at each falling edge once reset has ended
  always @(negedge clk) begin
    if (checking) begin
      check_known("pready_o", 32'(pready), 1);
      check_known("pslverr_o", 32'(pslverr), 1);
      check_known("irq_o", 32'(irq), 1);
      check_known("link_active_o", 32'(link_active), 1);
      check_known("link_data_o", 32'(link_data), 1);
      check_known("pdm_clk_o", 32'(pdm_clk), 1);
      check_known("tdm_bclk_o", 32'(tdm_bclk), 1);
      check_known("tdm_fsync_o", 32'(tdm_fsync), 1);
      check_known("status_asleep_o", 32'(status_asleep), 1);
      check_known("status_stimulating_o", 32'(status_stimulating), 1);
      check_known("status_lockout_o", 32'(status_lockout), 1);
      check_known("status_strategy_o", 32'(status_strategy), 3);
      check_known("rcv_data_o", 32'(rcv_data), 1);
      check_known("rcv_en_o", 32'(rcv_en), 1);
    end
  end

  // the acoustic output stays off with its reset configuration, and reset takes both pins low at once
  always @(negedge clk) begin
    if (checking || !rst_n) begin
      if (rcv_en !== 1'b0) fail($sformatf("rcv_en_o is %b, expected low", rcv_en));
      if (rcv_data !== 1'b0) fail($sformatf("rcv_data_o is %b, expected low", rcv_data));
    end
  end

  // inputs change at the falling edge, ready and data are sampled just before the rising edge
  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected);
    int waits;
    paddr = address;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    #(HalfPeriodNs - 0.5);
    while (pready !== 1'b1 && waits < ReadyTimeout) begin
      @(negedge clk);
      #(HalfPeriodNs - 0.5);
      waits++;
    end
    if (pready !== 1'b1) begin
      fail($sformatf("read of 0x%04h: no pready_o within %0d cycles", address, ReadyTimeout));
    end else if (pslverr !== 1'b0) begin
      fail($sformatf("read of 0x%04h: pslverr_o is %b", address, pslverr));
    end else if (prdata !== expected) begin
      fail($sformatf("read of 0x%04h: 0x%08h, expected 0x%08h", address, prdata, expected));
    end else begin
      $display("read 0x%04h = 0x%08h after %0d wait states", address, prdata, waits);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    #2 rst_n = 1'b1;

    // the first cycle after the synchronizer releases, a few cycles later for the output check
    repeat (SyncStages) @(posedge clk);
    @(negedge clk);
    apb_read(16'h0000, IdValue);
    checking = 1'b1;
    apb_read(16'h0004, BuildValue);
    apb_read(16'h000C, StatusValue);

    repeat (RUN_CYCLES) @(negedge clk);
    if (errors == 0) begin
      $display("PASS reset check, %0d cycles", cycle);
      $finish;
    end
    $display("FAIL reset check: %0d errors", errors);
    $fatal(1);
  end

endmodule
