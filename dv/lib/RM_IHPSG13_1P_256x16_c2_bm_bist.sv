// simulation model: one-cycle read, bit mask, write-through when read and write are both enabled
module RM_IHPSG13_1P_256x16_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic [15:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM
);

  logic [15:0] memory [256];
  logic [15:0] dout_q;
  logic [15:0] merged;

  assign merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= merged;
      if (A_REN) begin
        dout_q <= merged;
      end
    end else if (A_MEN && A_REN) begin
      dout_q <= memory[A_ADDR];
    end
  end

  assign A_DOUT = dout_q;

  // bist port is tied off in this design
  logic unused_bist;
  assign unused_bist = ^{A_DLY, A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
                         A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

endmodule
