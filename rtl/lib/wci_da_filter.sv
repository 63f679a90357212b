`include "wci_assert.svh"

module wci_da_filter #(
    parameter int unsigned TAPS = 7,
    parameter int unsigned TAP_STEP = 1,
    parameter int unsigned IN_W = 20,
    parameter int unsigned OUT_W = 20,
    parameter int unsigned ENTRY_W = 19,
    parameter int unsigned ACC_W = 40,
    parameter int unsigned SHIFT = 16,
    parameter int unsigned BLOCK_BITS = 4,
    parameter int unsigned TABLE_SIZE = 16,
    parameter logic signed [ENTRY_W-1:0] TABLE[TABLE_SIZE] = '{default: '0}
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic signed [ IN_W-1:0] line_i  [TAPS],
    output logic                    valid_o,
    output logic signed [OUT_W-1:0] result_o
);

  localparam int unsigned Centre = TAPS / 2;
  localparam int unsigned Pairs = (Centre - 1) / TAP_STEP + 1;
  localparam int unsigned Inputs = Pairs + 1;
  localparam int unsigned Blocks = (Inputs + BLOCK_BITS - 1) / BLOCK_BITS;
  localparam int unsigned LastBits = Inputs - (Blocks - 1) * BLOCK_BITS;
  localparam int unsigned PairW = IN_W + 1;
  localparam int unsigned SumW = ENTRY_W + $clog2(Blocks);
  localparam int unsigned BitW = $clog2(PairW);
  localparam logic [BitW-1:0] TopBit = BitW'(PairW - 1);
  localparam logic signed [ACC_W-1:0] Half = ACC_W'(1) <<< (SHIFT - 1);
  localparam logic signed [ACC_W-1:0] OutMax = ACC_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] OutMin = -(ACC_W'(1) <<< (OUT_W - 1));

  logic [Inputs-1:0][PairW-1:0] da_input;
  logic [Blocks*BLOCK_BITS-1:0] address;
  logic signed [SumW-1:0] entry;

  logic [BitW-1:0] bit_q;
  logic active_q;
  logic entry_valid_q;
  logic entry_first_q;
  logic entry_last_q;
  logic done_q;
  logic valid_q;
  logic signed [SumW-1:0] entry_q;
  logic signed [ACC_W-1:0] acc_q;
  logic signed [ACC_W-1:0] rounded;
  logic signed [OUT_W-1:0] result_q;

  if (TAPS % 2 != 1 || (Centre - 1) % TAP_STEP != 0) begin : g_bad_taps
    $error("wci_da_filter: TAPS must be odd and the outer taps TAP_STEP * k + 1 from the centre");
  end

  if (TABLE_SIZE != ((Blocks - 1) << BLOCK_BITS) + (1 << LastBits)) begin : g_bad_table
    $error("wci_da_filter: TABLE_SIZE does not match the address blocks");
  end

  // symmetric pre-add
  for (genvar j = 0; j < Pairs; j++) begin : g_pair
    assign da_input[j] = PairW'(line_i[Centre-(TAP_STEP*j+1)]) +
                         PairW'(line_i[Centre+(TAP_STEP*j+1)]);
  end
  assign da_input[Pairs] = PairW'(line_i[Centre]);

  always_comb begin
    address = '0;
    for (int j = 0; j < Inputs; j++) begin
      address[j] = da_input[j][bit_q];
    end
  end

  // partial-sum tables, one per address block, distributed arithmetic after Siu and Chen, "New
  // realisation technique of high-speed discrete Fourier transform described by distributed
  // arithmetic", sections 2 and 3
  always_comb begin
    entry = '0;
    for (int b = 0; b < Blocks; b++) begin
      entry = entry + SumW'(TABLE[(b<<BLOCK_BITS)+int'(address[b*BLOCK_BITS+:BLOCK_BITS])]);
    end
  end

  // bit-serial lookup, MSB first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_q         <= '0;
      active_q      <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_first_q <= 1'b0;
      entry_last_q  <= 1'b0;
      entry_q       <= '0;
    end else begin
      entry_valid_q <= active_q;
      if (start_i) begin
        bit_q    <= TopBit;
        active_q <= 1'b1;
      end else if (active_q) begin
        bit_q    <= bit_q - 1'b1;
        active_q <= (bit_q != '0);
      end
      if (active_q) begin
        entry_q       <= entry;
        entry_first_q <= (bit_q == TopBit);
        entry_last_q  <= (bit_q == '0);
      end
    end
  end

  // accumulate, the sign bit weighs negative
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= entry_valid_q && entry_last_q;
      if (entry_valid_q) begin
        acc_q <= entry_first_q ? -ACC_W'(entry_q) : (acc_q <<< 1) + ACC_W'(entry_q);
      end
    end
  end

  // round half up and saturate
  assign rounded = (acc_q + Half) >>> SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      result_q <= '0;
    end else begin
      valid_q <= done_q;
      if (done_q) begin
        if (rounded > OutMax) begin
          result_q <= OutMax[OUT_W-1:0];
        end else if (rounded < OutMin) begin
          result_q <= OutMin[OUT_W-1:0];
        end else begin
          result_q <= rounded[OUT_W-1:0];
        end
      end
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  `WCI_ASSERT_NEVER(start_while_busy_a, start_i && (active_q || entry_valid_q || done_q), clk_i,
                    rst_ni)
  // the line may change with the start, never during the bit-serial pass
  `WCI_ASSERT(line_stable_a, !(active_q && $past(active_q)) || $stable(da_input), clk_i, rst_ni)
  `WCI_ASSERT(valid_single_a, valid_q |=> !valid_q, clk_i, rst_ni)

endmodule
