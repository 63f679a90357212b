`include "wci_assert.svh"

module wci_aco_fade
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                  clk_i,
    // the assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  sample_i,
    input  logic                  take_i,
    input  logic                  enable_i,
    input  logic           [ 7:0] delay_i,
    input  logic                  change_i,
    input  logic           [ 3:0] fade_shift_i,
    output wci_aco_state_e        state_o,
    output logic           [12:0] phi_o,
    output logic           [ 7:0] delay_o,
    output logic                  load_o,
    output logic                  clear_o,
    output logic                  start_o,
    output logic                  blank_o,
    output logic                  output_on_o,
    output logic                  output_on_next_o,
    output logic                  stepping_o,
    output logic                  settled_o
);

  localparam int unsigned PhiW = 13;
  localparam logic [PhiW-1:0] PhiUnity = PhiW'(4096);
  localparam int unsigned FadeShiftMax = 12;
  localparam int unsigned CountW = 9;
  localparam logic [CountW-1:0] FlushSamples = CountW'(3);

  wci_aco_state_e state_q, state_d;
  wci_aco_state_e mode;
  logic [PhiW-1:0] phi_q, phi_d;
  logic [CountW-1:0] count_q, count_d;
  logic [7:0] delay_q, delay_d;
  logic blank_q, blank_d;
  logic output_on_q, output_on_d;
  logic stepping_q, stepping_d;

  logic [3:0] shift;
  logic [PhiW-1:0] step;
  logic [PhiW:0] phi_up;
  logic [PhiW:0] phi_reach;
  logic [CountW-1:0] fill_end;
  logic flush_end;

  assign shift     = (fade_shift_i > 4'(FadeShiftMax)) ? 4'(FadeShiftMax) : fade_shift_i;
  assign step      = PhiW'(1) << (4'(FadeShiftMax) - shift);
  assign phi_up    = {1'b0, phi_q} + {1'b0, step};
  assign phi_reach = {1'b0, phi_d} + {1'b0, step};
  assign flush_end = state_q == ACO_FLUSH && count_q == FlushSamples;

  // handover: entry decision, then the fade gain of this sample
  always_comb begin
    mode    = state_q;
    state_d = state_q;
    phi_d   = phi_q;
    count_d = count_q;
    delay_d = delay_q;
    blank_d = blank_q;
    load_o   = 1'b0;
    clear_o  = 1'b0;
    fill_end = '0;

    if (sample_i) begin
      unique case (state_q)
        ACO_OFF: begin
          if (enable_i) begin
            clear_o = 1'b1;
            load_o  = 1'b1;
            count_d = '0;
            mode    = ACO_FILL;
          end
        end
        ACO_FILL: begin
          if (!enable_i) begin
            count_d = '0;
            mode    = output_on_q ? ACO_FLUSH : ACO_OFF;
          end else if (change_i || count_q == '0) begin
            load_o  = 1'b1;
            count_d = '0;
          end
        end
        ACO_FADE_IN, ACO_ON: begin
          if (!enable_i || change_i) begin
            mode = ACO_FADE_OUT;
          end
        end
        default: ;
      endcase

      if (load_o) begin
        delay_d = delay_i;
      end
      fill_end = CountW'(delay_d) + CountW'(1);

      blank_d  = 1'b0;
      unique case (mode)
        ACO_FILL: begin
          phi_d   = '0;
          count_d = count_d + 1'b1;
          blank_d = count_d != fill_end;
          state_d = blank_d ? ACO_FILL : ACO_FADE_IN;
        end
        ACO_FADE_IN: begin
          phi_d   = (phi_up >= {1'b0, PhiUnity}) ? PhiUnity : phi_up[PhiW-1:0];
          state_d = (phi_d == PhiUnity) ? ACO_ON : ACO_FADE_IN;
        end
        ACO_ON: begin
          phi_d   = PhiUnity;
          state_d = ACO_ON;
        end
        ACO_FADE_OUT: begin
          phi_d   = (phi_q > step) ? phi_q - step : '0;
          state_d = ACO_FADE_OUT;
          if (phi_d == '0) begin
            count_d = '0;
            state_d = enable_i ? ACO_FILL : ACO_FLUSH;
          end
        end
        ACO_FLUSH: begin
          phi_d   = '0;
          count_d = count_d + 1'b1;
          state_d = ACO_FLUSH;
        end
        default: begin
          phi_d   = '0;
          state_d = ACO_OFF;
        end
      endcase
    end else if (take_i && flush_end) begin
      state_d = ACO_OFF;
    end
  end

  assign start_o = sample_i && mode != ACO_OFF;

  // receiver enable and integrator stepping change at the take
  always_comb begin
    output_on_d = output_on_q;
    stepping_d  = stepping_q;
    if (take_i) begin
      output_on_d = (output_on_q || state_q == ACO_FADE_IN) && !flush_end;
      stepping_d  = !flush_end;
    end else if (sample_i && mode == ACO_OFF) begin
      stepping_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ACO_OFF;
      phi_q       <= '0;
      count_q     <= '0;
      delay_q     <= '0;
      blank_q     <= 1'b0;
      output_on_q <= 1'b0;
      stepping_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      phi_q       <= phi_d;
      count_q     <= count_d;
      delay_q     <= delay_d;
      blank_q     <= blank_d;
      output_on_q <= output_on_d;
      stepping_q  <= stepping_d;
    end
  end

  assign state_o = state_q;
  assign phi_o = phi_q;
  assign delay_o = delay_q;
  assign blank_o = blank_q;
  assign output_on_o = output_on_q;
  assign output_on_next_o = output_on_d;
  assign stepping_o = stepping_q || take_i;
  assign settled_o = state_q == ACO_ON && !change_i;

  // fade gain
  `WCI_ASSERT(phi_range_a, phi_q <= PhiUnity, clk_i, rst_ni)
  `WCI_ASSERT(phi_step_a, {1'b0, phi_d} <= phi_up && {1'b0, phi_q} <= phi_reach, clk_i, rst_ni)
  `WCI_ASSERT(phi_once_per_sample_a, sample_i || phi_d == phi_q, clk_i, rst_ni)
  `WCI_ASSERT(phi_only_when_on_a, phi_q == '0 || output_on_q, clk_i, rst_ni)

  // states
  `WCI_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `WCI_ASSERT(state_legal_a,
              state_q inside {ACO_OFF, ACO_FILL, ACO_FADE_IN, ACO_ON, ACO_FADE_OUT, ACO_FLUSH},
              clk_i, rst_ni)
  `WCI_ASSERT(off_quiet_a, state_q != ACO_OFF || (phi_q == '0 && !output_on_q && !stepping_q),
              clk_i, rst_ni)
  `WCI_ASSERT(fill_count_a, state_q != ACO_FILL || count_q <= CountW'(delay_q), clk_i, rst_ni)
  `WCI_ASSERT(flush_count_a, state_q != ACO_FLUSH || count_q <= FlushSamples, clk_i, rst_ni)
  `WCI_ASSERT(on_at_unity_a, state_q != ACO_ON || phi_q == PhiUnity, clk_i, rst_ni)
  `WCI_ASSERT(flush_silent_a, state_q != ACO_FLUSH || (phi_q == '0 && output_on_q), clk_i, rst_ni)
  `WCI_ASSERT_NEVER(take_at_sample_a, take_i && sample_i, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(blank_after_fill_a, blank_q && state_q != ACO_FILL, clk_i, rst_ni)
  `WCI_COVER(bottom_refill_c, sample_i && mode == ACO_FADE_OUT && state_d == ACO_FILL, clk_i,
             rst_ni)
  `WCI_COVER(flush_end_c, take_i && flush_end, clk_i, rst_ni)

endmodule
