`include "wci_assert.svh"

module wci_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  write_i,
    input  logic [ADDR_WIDTH-1:0] addr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    output logic [     WIDTH-1:0] rdata_o
);

  localparam int unsigned MacroBitsMin = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH) >= MacroBitsMin;

  if (UseMacro && DEPTH <= 256 && WIDTH <= 16) begin : g_macro_256x16
    localparam int unsigned MacroWidth = 16;
    localparam int unsigned MacroAddrWidth = 8;
    logic [MacroWidth-1:0] macro_din;
    logic [MacroWidth-1:0] macro_dout;
    logic [MacroAddrWidth-1:0] macro_addr;

    assign macro_din  = MacroWidth'(wdata_i);
    assign macro_addr = MacroAddrWidth'(addr_i);

    RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (enable_i),
        .A_WEN      (enable_i & write_i),
        .A_REN      (enable_i & ~write_i),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_dout),
        .A_BM       ({MacroWidth{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

    assign rdata_o = macro_dout[WIDTH-1:0];

    logic unused_dout;
    assign unused_dout = ^macro_dout;
  end else if (UseMacro && DEPTH <= 256 && WIDTH <= 48) begin : g_macro_256x48
    localparam int unsigned MacroWidth = 48;
    localparam int unsigned MacroAddrWidth = 8;
    logic [MacroWidth-1:0] macro_din;
    logic [MacroWidth-1:0] macro_dout;
    logic [MacroAddrWidth-1:0] macro_addr;

    assign macro_din  = MacroWidth'(wdata_i);
    assign macro_addr = MacroAddrWidth'(addr_i);

    RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (enable_i),
        .A_WEN      (enable_i & write_i),
        .A_REN      (enable_i & ~write_i),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_dout),
        .A_BM       ({MacroWidth{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

    assign rdata_o = macro_dout[WIDTH-1:0];

    // upper macro bits are never written
    logic unused_dout;
    assign unused_dout = ^macro_dout;
  end else if (UseMacro && DEPTH <= 512 && WIDTH <= 32) begin : g_macro_512x32
    localparam int unsigned MacroWidth = 32;
    localparam int unsigned MacroAddrWidth = 9;
    logic [MacroWidth-1:0] macro_din;
    logic [MacroWidth-1:0] macro_dout;
    logic [MacroAddrWidth-1:0] macro_addr;

    assign macro_din  = MacroWidth'(wdata_i);
    assign macro_addr = MacroAddrWidth'(addr_i);

    RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (enable_i),
        .A_WEN      (enable_i & write_i),
        .A_REN      (enable_i & ~write_i),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_dout),
        .A_BM       ({MacroWidth{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

    assign rdata_o = macro_dout[WIDTH-1:0];

    logic unused_dout;
    assign unused_dout = ^macro_dout;
  end else begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] rows;
    logic [WIDTH-1:0] rdata_q;

    // one gate per row, so a write clocks only its own row
    for (genvar row = 0; row < DEPTH; row++) begin : g_row
      logic row_clk;
      logic [WIDTH-1:0] row_q;

      wci_clock_gate u_row_gate (
          .clk_i        (clk_i),
          .enable_i     (enable_i && write_i && addr_i == ADDR_WIDTH'(row)),
          .test_enable_i(1'b0),
          .gated_clk_o  (row_clk)
      );

      always_ff @(posedge row_clk) begin
        row_q <= wdata_i;
      end

      assign rows[row] = row_q;
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        rdata_q <= rows[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  if (UseMacro && !(DEPTH <= 512 && WIDTH <= 48)) begin : g_no_macro
    $error("wci_ram_1p: no SG13G2 macro for this size");
  end

  if (DEPTH != (1 << ADDR_WIDTH)) begin : g_range_check
    `WCI_ASSERT(addr_in_range_a, !enable_i || addr_i < ADDR_WIDTH'(DEPTH), clk_i, rst_ni)
  end
  `WCI_ASSERT_KNOWN(control_known_a, {enable_i, write_i}, clk_i, rst_ni)

endmodule
