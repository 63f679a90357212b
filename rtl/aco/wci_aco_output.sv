`include "wci_assert.svh"

module wci_aco_output
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                         clk_i,
    // the assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         step_i,
    input  logic                         take_i,
    input  logic                         clear_i,
    input  logic signed [ACO_WORD_W-1:0] sample_i,
    input  logic                         output_on_i,
    output logic                         data_o,
    output logic                         overload_o
);

  localparam int unsigned IntegratorW = 30;
  localparam int unsigned ScaledW = IntegratorW - 12;
  localparam int unsigned InputW = 16;
  localparam int unsigned Stage1W = 19;
  localparam int unsigned Stage2W = 21;
  localparam logic signed [IntegratorW:0] ScaleHalf = (IntegratorW + 1)'(4096);
  localparam logic signed [InputW-1:0] InputLimit = InputW'(24576);
  localparam logic signed [Stage1W-1:0] Feedback = Stage1W'(32768);
  localparam logic signed [Stage1W-1:0] Stage1Bound = Stage1W'(1 << 17);
  localparam logic signed [Stage2W-1:0] Stage2Bound = Stage2W'(1 << 19);

  // combs, at the sample rate
  logic signed [ACO_WORD_W-1:0] sample_prev_q;
  logic signed [  ACO_WORD_W:0] comb1_prev_q;
  logic signed [ACO_WORD_W+1:0] comb2_prev_q;
  logic signed [  ACO_WORD_W:0] comb1;
  logic signed [ACO_WORD_W+1:0] comb2;
  logic signed [ACO_WORD_W+2:0] comb3;

  assign comb1 = (ACO_WORD_W + 1)'(sample_i) - (ACO_WORD_W + 1)'(sample_prev_q);
  assign comb2 = (ACO_WORD_W + 2)'(comb1) - (ACO_WORD_W + 2)'(comb1_prev_q);
  assign comb3 = (ACO_WORD_W + 3)'(comb2) - (ACO_WORD_W + 3)'(comb2_prev_q);

  // datapath, so the enable's clear stands in for a reset
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      sample_prev_q <= '0;
      comb1_prev_q  <= '0;
      comb2_prev_q  <= '0;
    end else if (take_i) begin
      sample_prev_q <= sample_i;
      comb1_prev_q  <= comb1;
      comb2_prev_q  <= comb2;
    end
  end

  // integrators, at the tick rate, each from the previous value of the one before
  logic signed [IntegratorW-1:0] integrator1_q;
  logic signed [IntegratorW-1:0] integrator2_q;
  logic signed [IntegratorW-1:0] integrator3_q;
  logic signed [IntegratorW-1:0] impulse;

  assign impulse = take_i ? IntegratorW'(comb3) : '0;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      integrator1_q <= '0;
      integrator2_q <= '0;
      integrator3_q <= '0;
    end else if (step_i) begin
      integrator1_q <= integrator1_q + impulse;
      integrator2_q <= integrator2_q + integrator1_q;
      integrator3_q <= integrator3_q + integrator2_q;
    end
  end

  // modulator input, limited to the stable range
  logic signed [ScaledW-1:0] scaled;
  logic signed [ InputW-1:0] modulator_input;

  assign scaled = ScaledW'(((IntegratorW + 1)'(integrator3_q) + ScaleHalf) >>> 13);
  assign modulator_input = (scaled > ScaledW'(InputLimit)) ? InputLimit :
                           (scaled < -ScaledW'(InputLimit)) ? -InputLimit :
                           scaled[InputW-1:0];

  // second-order modulator
  logic signed [Stage1W-2:0] stage1_q;
  logic signed [Stage2W-2:0] stage2_q;
  logic signed [Stage1W-1:0] stage1;
  logic signed [Stage2W-1:0] stage2;
  logic signed [Stage1W-1:0] feedback;
  logic bit_out;
  logic overload;

  assign bit_out = !stage2_q[Stage2W-2];
  assign feedback = bit_out ? Feedback : -Feedback;
  assign stage1 = Stage1W'(stage1_q) + Stage1W'(modulator_input) - feedback;
  assign stage2 = Stage2W'(stage2_q) + Stage2W'(stage1) - Stage2W'(feedback);
  assign overload = stage1 >= Stage1Bound || stage1 <= -Stage1Bound ||
                    stage2 >= Stage2Bound || stage2 <= -Stage2Bound;

  logic data_q;
  logic overload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else if (clear_i || (step_i && overload)) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else if (step_i) begin
      stage1_q <= stage1[Stage1W-2:0];
      stage2_q <= stage2[Stage2W-2:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q     <= 1'b0;
      overload_q <= 1'b0;
    end else begin
      overload_q <= step_i && overload;
      if (step_i) begin
        data_q <= bit_out && output_on_i;
      end
    end
  end

  assign data_o = data_q;
  assign overload_o = overload_q;

  // integrators inside their bounds after the overload clear
  `WCI_ASSERT(stage1_bound_a, stage1_q != {1'b1, {(Stage1W - 2) {1'b0}}}, clk_i, rst_ni)
  `WCI_ASSERT(stage2_bound_a, stage2_q != {1'b1, {(Stage2W - 2) {1'b0}}}, clk_i, rst_ni)
  `WCI_ASSERT(overload_clears_a, (step_i && overload) |=> stage1_q == '0 && stage2_q == '0, clk_i,
              rst_ni)
  `WCI_ASSERT(input_range_a, modulator_input <= InputLimit && modulator_input >= -InputLimit,
              clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_without_step_a, take_i && !step_i, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(outputs_known_a, {data_q, overload_q}, clk_i, rst_ni)
  `WCI_COVER(overload_c, step_i && overload, clk_i, rst_ni)

endmodule
