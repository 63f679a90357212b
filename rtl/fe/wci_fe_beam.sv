`include "wci_assert.svh"

module wci_fe_beam
  import wci_pkg::*;
#(
    parameter int unsigned A_WIDTH = 22,
    parameter int unsigned B_WIDTH = 18
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic           [                5:0] step_i,
    input  logic                                 running_i,
    input  sample_t                              front_i,
    input  sample_t                              back_i,
    input  wci_beam_mode_e                       mode_i,
    input  logic           [                7:0] delay_i,
    input  logic           [                3:0] nlms_shift_i,
    input  logic signed    [A_WIDTH+B_WIDTH-1:0] product_i,
    output logic                                 mul_valid_o,
    output logic signed    [        A_WIDTH-1:0] mul_a_o,
    output logic signed    [        B_WIDTH-1:0] mul_b_o,
    output logic signed    [        A_WIDTH-1:0] beam_o
);

  localparam int unsigned ProductW = A_WIDTH + B_WIDTH;
  localparam int unsigned BetaW = 17;
  localparam int unsigned PowerW = 38;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned PowerShift = 5;
  localparam int unsigned NormFloor = 16;
  localparam int unsigned QShift = 3;
  localparam logic [BetaW-1:0] BetaOne = BetaW'(1 << 16);

  // schedule steps
  localparam logic [5:0] StepFrontDelay = 6'd0;
  localparam logic [5:0] StepBackDelay = 6'd1;
  localparam logic [5:0] StepFrontDone = 6'd2;
  localparam logic [5:0] StepCardioid = 6'd3;
  localparam logic [5:0] StepNull = 6'd4;
  localparam logic [5:0] StepPower = 6'd5;
  localparam logic [5:0] StepOutput = 6'd6;
  localparam logic [5:0] StepPowerStep = 6'd7;
  localparam logic [5:0] StepUpdate = 6'd8;
  localparam logic [5:0] StepNorm = 6'd9;
  localparam logic [5:0] StepBetaStep = 6'd10;
  localparam logic [5:0] StepBeta = 6'd11;

  logic signed [A_WIDTH-1:0] front;
  logic signed [A_WIDTH-1:0] back;
  logic signed [A_WIDTH-1:0] front_prev_q;
  logic signed [A_WIDTH-1:0] back_prev_q;
  logic signed [A_WIDTH-1:0] front_delayed_q;
  logic signed [A_WIDTH-1:0] forward_q;
  logic signed [A_WIDTH-1:0] backward_q;
  logic signed [A_WIDTH-1:0] beam_q;
  logic signed [B_WIDTH-1:0] backward_scaled;
  logic [BetaW-1:0] beta_q;
  logic [PowerW-1:0] power_q;
  logic signed [PowerW:0] power_step_q;
  logic signed [ProductW-1:0] beta_step_q;
  logic [ShiftW-1:0] shift_q;

  logic signed [A_WIDTH-1:0] delay_term;
  logic signed [A_WIDTH-1:0] null_term;
  logic signed [PowerW:0] power_diff;
  logic signed [PowerW:0] power_step;
  logic signed [ProductW-1:0] beta_step;
  logic signed [ProductW:0] beta_sum;
  logic [ShiftW-1:0] leading_one;
  logic adaptive;
  logic steered;

  function automatic logic [ShiftW-1:0] leading_one_of(logic [PowerW-1:0] value);
    leading_one_of = '0;
    for (int i = 0; i < PowerW; i++) begin
      if (value[i]) begin
        leading_one_of = ShiftW'(i);
      end
    end
  endfunction

  assign front = A_WIDTH'(front_i);
  assign back = A_WIDTH'(back_i);
  assign adaptive = mode_i == BEAM_ADAPTIVE;
  assign steered = adaptive || mode_i == BEAM_CARDIOID;
  assign backward_scaled = B_WIDTH'(backward_q >>> QShift);

  // shared multiplier requests
  always_comb begin
    mul_valid_o = 1'b0;
    mul_a_o     = '0;
    mul_b_o     = '0;
    if (running_i) begin
      unique case (step_i)
        StepFrontDelay: begin
          mul_valid_o = steered;
          mul_a_o     = front_prev_q - front;
          mul_b_o     = B_WIDTH'(delay_i);
        end
        StepBackDelay: begin
          mul_valid_o = steered;
          mul_a_o     = back_prev_q - back;
          mul_b_o     = B_WIDTH'(delay_i);
        end
        StepNull: begin
          mul_valid_o = adaptive;
          mul_a_o     = backward_q;
          mul_b_o     = B_WIDTH'(beta_q);
        end
        StepPower: begin
          mul_valid_o = adaptive;
          mul_a_o     = backward_q;
          mul_b_o     = backward_scaled;
        end
        StepUpdate: begin
          mul_valid_o = adaptive;
          mul_a_o     = beam_q;
          mul_b_o     = backward_scaled;
        end
        default: ;
      endcase
    end
  end

  assign delay_term = A_WIDTH'((product_i + ProductW'(128)) >>> 8);
  assign null_term = A_WIDTH'((product_i + (ProductW'(1) <<< 15)) >>> 16);
  // separate signed steps keep the shifts arithmetic
  assign power_diff = (PowerW + 1)'(product_i) - (PowerW + 1)'(power_q);
  assign power_step = power_diff >>> PowerShift;
  assign beta_step = product_i >>> shift_q;
  assign beta_sum = (ProductW + 1)'(beta_q) + (ProductW + 1)'(beta_step_q);
  assign leading_one = leading_one_of(power_q);

  // fractional delay and cardioids
  always_ff @(posedge clk_i) begin
    if (running_i) begin
      unique case (step_i)
        StepFrontDone: begin
          front_delayed_q <= front + delay_term;
        end
        StepCardioid: begin
          forward_q  <= front - (back + delay_term);
          backward_q <= back - front_delayed_q;
        end
        StepOutput: begin
          unique case (mode_i)
            BEAM_CARDIOID: beam_q <= forward_q;
            BEAM_ADAPTIVE: beam_q <= forward_q - null_term;
            default:       beam_q <= front;
          endcase
        end
        // both steps are registered ahead of their sums, to keep one carry chain per cycle
        StepPowerStep: begin
          power_step_q <= power_step;
        end
        StepBetaStep: begin
          beta_step_q <= beta_step;
        end
        default: ;
      endcase
    end
  end

  // previous samples of the fractional delay, reset like the filter lines before them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_prev_q <= '0;
      back_prev_q  <= '0;
    end else if (running_i && step_i == StepCardioid) begin
      front_prev_q <= front;
      back_prev_q  <= back;
    end
  end

  // null steering, normalised by the leading one of the power
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_q  <= '0;
      power_q <= '0;
      shift_q <= '0;
    end else if (running_i && adaptive) begin
      unique case (step_i)
        StepUpdate: begin
          power_q <= PowerW'((PowerW + 1)'(power_q) + power_step_q);
        end
        StepNorm: begin
          shift_q <= ((leading_one > ShiftW'(NormFloor)) ? leading_one - ShiftW'(NormFloor) : '0)
              + ShiftW'(nlms_shift_i);
        end
        StepBeta: begin
          if (beta_sum < 0) begin
            beta_q <= '0;
          end else if (beta_sum > (ProductW + 1)'(BetaOne)) begin
            beta_q <= BetaOne;
          end else begin
            beta_q <= beta_sum[BetaW-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  assign beam_o = beam_q;

  `WCI_ASSERT(beta_in_range_a, beta_q <= BetaOne, clk_i, rst_ni)
  `WCI_ASSERT(power_positive_a,
              !(running_i && adaptive && step_i == StepPowerStep) || product_i >= 0, clk_i, rst_ni)

endmodule
