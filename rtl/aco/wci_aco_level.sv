`include "wci_assert.svh"

module wci_aco_level
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                         clk_i,
    // the assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         clear_i,
    input  logic                         capture_i,
    input  logic                         update_i,
    input  logic                         convert_i,
    input  logic signed [ACO_WORD_W-1:0] sample_i,
    input  logic        [           3:0] attack_shift_i,
    input  logic        [           3:0] release_shift_i,
    output logic        [           9:0] level_o
);

  localparam int unsigned EnvelopeW = 24;
  localparam int unsigned LeadW = 5;
  localparam int unsigned MantissaW = 5;
  localparam int unsigned LogW = 11;
  localparam int unsigned LevelW = 10;
  localparam logic [LogW-1:0] LevelOffset = LogW'(512);
  localparam logic [LogW-1:0] LevelMax = LogW'(1023);

  // round(64 log2(1 + k/32))
  localparam logic [5:0] LogTable[32] = '{
      6'd0,
      6'd3,
      6'd6,
      6'd8,
      6'd11,
      6'd13,
      6'd16,
      6'd18,
      6'd21,
      6'd23,
      6'd25,
      6'd27,
      6'd29,
      6'd31,
      6'd34,
      6'd35,
      6'd37,
      6'd39,
      6'd41,
      6'd43,
      6'd45,
      6'd47,
      6'd48,
      6'd50,
      6'd52,
      6'd53,
      6'd55,
      6'd56,
      6'd58,
      6'd60,
      6'd61,
      6'd63
  };

  logic [ACO_WORD_W-2:0] rectified_q;
  logic [EnvelopeW-1:0] envelope_q;
  logic [EnvelopeW-1:0] envelope_d;
  logic [LevelW-1:0] level_q;

  // rectifier and envelope
  logic [ACO_WORD_W-1:0] magnitude;
  logic [ACO_WORD_W-2:0] rectified;
  logic [EnvelopeW-1:0] target;
  logic rising;

  assign magnitude = sample_i[ACO_WORD_W-1] ? ACO_WORD_W'(-sample_i) : ACO_WORD_W'(sample_i);
  assign rectified = magnitude[ACO_WORD_W-1] ? '1 : magnitude[ACO_WORD_W-2:0];
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      rectified_q <= rectified;
    end
  end

  assign target = EnvelopeW'({rectified_q, 8'd0});
  assign rising = target > envelope_q;
  assign envelope_d = rising ? envelope_q + ((target - envelope_q) >> attack_shift_i) :
                               envelope_q - ((envelope_q - target) >> release_shift_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      envelope_q <= '0;
    end else if (clear_i) begin
      envelope_q <= '0;
    end else if (update_i) begin
      envelope_q <= envelope_d;
    end
  end

  // log level and table position
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] align;
  logic [MantissaW-1:0] mantissa;
  logic [LogW-1:0] log_level;
  logic [LevelW-1:0] level;

  always_comb begin
    lead = '0;
    for (int index = 1; index < EnvelopeW; index++) begin
      if (envelope_q[index]) begin
        lead = LeadW'(index);
      end
    end
  end

  // the five bits below the leading one, zero-filled on the right
  assign align = LeadW'(EnvelopeW - 1) - lead;
  assign mantissa = MantissaW'((envelope_q << align) >> (EnvelopeW - 1 - MantissaW));
  assign log_level = (envelope_q == '0) ? '0 : {lead, 6'd0} + LogW'(LogTable[mantissa]);
  assign level = (log_level < LevelOffset) ? '0 :
                 (log_level - LevelOffset > LevelMax) ? LevelMax[LevelW-1:0] :
                 LevelW'(log_level - LevelOffset);

  always_ff @(posedge clk_i) begin
    if (convert_i) begin
      level_q <= level;
    end
  end

  assign level_o = level_q;

  `WCI_ASSERT(envelope_range_a, envelope_q < EnvelopeW'(32'h80_0000), clk_i, rst_ni)
  `WCI_ASSERT(capture_before_update_a, !update_i || $past(capture_i), clk_i, rst_ni)
  `WCI_ASSERT_NEVER(update_and_convert_a, update_i && convert_i, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(control_known_a, {clear_i, capture_i, update_i, convert_i}, clk_i, rst_ni)

endmodule
