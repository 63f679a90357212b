// The Liberty model of this cell is a statetable, which read_liberty drops, so the gate-level build
// takes this model instead. It behaves as the latch of wci_clock_gate.
module sg13g2_lgcp_1 (
    input  logic CLK,
    input  logic GATE,
    output logic GCLK
);

  logic enable;

  always_latch begin
    if (!CLK) begin
      enable = GATE;
    end
  end

  assign GCLK = CLK & enable;

endmodule
