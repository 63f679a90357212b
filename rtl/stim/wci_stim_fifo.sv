`include "wci_assert.svh"

module wci_stim_fifo #(
    parameter  int unsigned DEPTH  = 2,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic             push_i,
    input logic [WIDTH-1:0] data_i,

    input  logic              pop_i,
    output logic              valid_o,
    output logic [ WIDTH-1:0] data_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o
);

  // entry 0 is the head, so the output comes straight from flops
  logic [DEPTH-1:0] used_q;
  logic [DEPTH-1:0] used_d;
  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [DEPTH-1:0] load;
  logic [DEPTH-1:0][WIDTH-1:0] entry_d;
  logic [DEPTH-1:0] kept;

  always_comb begin
    kept = pop_i ? DEPTH'({1'b0, used_q} >> 1) : used_q;
    used_d = kept;
    load = '0;
    entry_d = entry_q;
    for (int i = 0; i < DEPTH; i++) begin
      if (pop_i && i + 1 < DEPTH) begin
        load[i] = used_q[i+1];
        entry_d[i] = entry_q[i+1];
      end
      // the tail is the lowest entry left free after the pop
      if (push_i && !kept[i] && (i == 0 || kept[i-1])) begin
        load[i] = 1'b1;
        entry_d[i] = data_i;
        used_d[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (load[i]) entry_q[i] <= entry_d[i];
    end
  end

  assign valid_o = used_q[0];
  assign data_o  = entry_q[0];
  assign full_o  = used_q[DEPTH-1];

  always_comb begin
    count_o = '0;
    for (int i = 0; i < DEPTH; i++) count_o += CountW'(used_q[i]);
  end

  `WCI_ASSERT_NEVER(push_when_full_a, push_i && full_o, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(pop_when_empty_a, pop_i && !valid_o, clk_i, rst_ni)
  `WCI_ASSERT(count_step_a, 1'b1 |=> {1'b0, count_o} == {1'b0, $past(count_o)} + $past(push_i)
                            - $past(pop_i), clk_i, rst_ni)
  `WCI_ASSERT(used_packed_a, (({1'b0, used_q} >> 1) & ~{1'b0, used_q}) == '0, clk_i, rst_ni)
  `WCI_ASSERT_HANDSHAKE(head_held_a, valid_o, pop_i, data_o, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(used_known_a, used_q, clk_i, rst_ni)

endmodule
