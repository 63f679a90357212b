`include "wci_assert.svh"

module wci_pdm_halfband
  import wci_pdm_coef_pkg::*;
#(
    parameter int unsigned TAPS = HB1_TAPS,
    parameter int unsigned SHIFT = HB1_SHIFT,
    parameter int unsigned TABLE_SIZE = HB1_TABLE_SIZE,
    parameter logic signed [HB_ENTRY_W-1:0] TABLE[TABLE_SIZE] = HB1_TABLE,
    parameter int unsigned IN_W = 23,
    parameter int unsigned OUT_W = 23
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    push_i,
    input  logic signed [ IN_W-1:0] sample_i,
    input  logic                    start_i,
    output logic                    valid_o,
    output logic signed [OUT_W-1:0] result_o
);

  logic line_clk;
  logic signed [IN_W-1:0] line_q[TAPS];

  // delay line, clocked only on a push
  wci_clock_gate u_line_gate (
      .clk_i        (clk_i),
      .enable_i     (push_i),
      .test_enable_i(1'b0),
      .gated_clk_o  (line_clk)
  );

  // The line is reset so that the first outputs after reset do not depend on power-up state, which
  // the AGC and the beamformer would otherwise integrate.
  always_ff @(posedge line_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '{default: '0};
    end else begin
      line_q[0] <= sample_i;
      for (int k = 1; k < TAPS; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end
  end

  // only the centre and the odd distances from it carry taps
  wci_da_filter #(
      .TAPS      (TAPS),
      .TAP_STEP  (2),
      .IN_W      (IN_W),
      .OUT_W     (OUT_W),
      .ENTRY_W   (HB_ENTRY_W),
      .ACC_W     (HB_ACC_W),
      .SHIFT     (SHIFT),
      .BLOCK_BITS(HB_BLOCK_BITS),
      .TABLE_SIZE(TABLE_SIZE),
      .TABLE     (TABLE)
  ) u_da (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .line_i  (line_q),
      .valid_o (valid_o),
      .result_o(result_o)
  );

  `WCI_ASSERT_KNOWN(control_known_a, {push_i, start_i}, clk_i, rst_ni)

endmodule
