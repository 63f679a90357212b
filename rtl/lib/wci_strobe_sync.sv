`include "wci_assert.svh"

module wci_strobe_sync
  import wci_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        strobe_i,
    input  logic        data_i,
    output wci_bt_bit_t bit_o
);

  // the strobe stages reset high, so a pin that is high out of reset gives no bit
  logic strobe_sync;
  logic data_sync;
  logic strobe_q;
  wci_bt_bit_t bit_q;

  wci_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i({data_i, strobe_i}),
      .sync_o ({data_sync, strobe_sync})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b1;
      bit_q    <= '0;
    end else begin
      strobe_q    <= strobe_sync;
      bit_q.valid <= strobe_sync && !strobe_q;
      bit_q.data  <= data_sync;
    end
  end

  assign bit_o = bit_q;

  `WCI_ASSERT(bit_single_a, bit_q.valid |=> !bit_q.valid, clk_i, rst_ni)

endmodule
