module wci_tb_bil;

  import wci_tb_pkg::*;

  logic clk_a;
  logic clk_b;
  logic link_bit_a;
  logic link_bit_b;
  logic tx_a;
  logic tx_b;
  logic active_a;
  logic active_b;
  logic strobe_a;
  logic strobe_b;
  logic data_a;
  logic data_b;

  // the shared cycle count of the testbench package follows side a
  always @(posedge clk_a) cycle++;

  wci_tb #(
      .SIDE("a")
  ) u_side_a (
      .clk_o       (clk_a),
      .link_bit_o  (link_bit_a),
      .bin_tx_o    (tx_a),
      .bin_active_o(active_a),
      .bin_strobe_i(strobe_a),
      .bin_data_i  (data_a)
  );

  wci_tb #(
      .SIDE("b")
  ) u_side_b (
      .clk_o       (clk_b),
      .link_bit_o  (link_bit_b),
      .bin_tx_o    (tx_b),
      .bin_active_o(active_b),
      .bin_strobe_i(strobe_b),
      .bin_data_i  (data_b)
  );

  wci_tb_bil_radio u_radio (
      .clk_a_i     (clk_a),
      .clk_b_i     (clk_b),
      .link_bit_a_i(link_bit_a),
      .link_bit_b_i(link_bit_b),
      .tx_a_i      (tx_a),
      .tx_b_i      (tx_b),
      .active_a_i  (active_a),
      .active_b_i  (active_b),
      .locked_a_i  (u_side_a.u_dut.u_bil.status_o.locked),
      .locked_b_i  (u_side_b.u_dut.u_bil.status_o.locked),
      .strobe_a_o  (strobe_a),
      .strobe_b_o  (strobe_b),
      .data_a_o    (data_a),
      .data_b_o    (data_b)
  );

  function automatic void finish_test();
    u_side_a.close_logs();
    u_side_b.close_logs();
    if (u_radio.log_fd != 0) $fclose(u_radio.log_fd);
    u_radio.log_fd = 0;
    u_side_a.summary();
    u_side_b.summary();
    u_radio.report();
    if (error_count == 0) $display("PASS simulation (%0.3f ms)", $realtime / 1.0e6);
    else $display("FAIL simulation: %0d errors", error_count);
    $fflush();
    if (error_count == 0) $finish;
    else $fatal(1, "simulation failed");
  endfunction

  // watchdog on simulated time
  initial begin
    real limit_ms;
    if (!$value$plusargs("max_ms=%f", limit_ms)) limit_ms = 1000.0;
    #(limit_ms * 1.0e6);
    fail($sformatf("watchdog: no finish after %0.1f ms", limit_ms));
    finish_test();
  end

  initial begin
    string radio_file;
    string log_dir;
    if (!$value$plusargs("logdir=%s", log_dir)) log_dir = ".";
    if (!$value$plusargs("radio=%s", radio_file)) fail("no +radio given");
    else u_radio.load(radio_file);
    u_radio.log_fd = $fopen({log_dir, "/radio.log"}, "w");
    if (u_radio.log_fd == 0) fail("cannot open radio.log");
    wait (u_side_a.done && u_side_b.done);
    #1;
    finish_test();
  end

endmodule
