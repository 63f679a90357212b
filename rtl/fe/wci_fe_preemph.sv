`include "wci_assert.svh"

module wci_fe_preemph
  import wci_pkg::*;
  import wci_fe_coef_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    start_i,
    input  sample_t sample_i,
    output logic    valid_o,
    output sample_t result_o
);

  localparam int unsigned AccW = 40;

  sample_t line_q[PREEMPH_TAPS];

  // sample line, the new sample enters with the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '{default: '0};
    end else if (start_i) begin
      line_q[0] <= sample_i;
      for (int k = 1; k < PREEMPH_TAPS; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end
  end

  wci_da_filter #(
      .TAPS      (PREEMPH_TAPS),
      .TAP_STEP  (1),
      .IN_W      (SAMPLE_W),
      .OUT_W     (SAMPLE_W),
      .ENTRY_W   (PREEMPH_ENTRY_W),
      .ACC_W     (AccW),
      .SHIFT     (PREEMPH_SHIFT),
      .BLOCK_BITS(PREEMPH_BLOCK_BITS),
      .TABLE_SIZE(PREEMPH_TABLE_SIZE),
      .TABLE     (PREEMPH_TABLE)
  ) u_da (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .line_i  (line_q),
      .valid_o (valid_o),
      .result_o(result_o)
  );

  `WCI_ASSERT_KNOWN(start_known_a, start_i, clk_i, rst_ni)

endmodule
