`include "wci_assert.svh"

module wci_aco_fade_sva
  import wci_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  sample_i,
    input logic                  take_i,
    input logic                  enable_i,
    input logic           [ 7:0] delay_i,
    input logic                  change_i,
    input logic           [ 3:0] fade_shift_i,
    input wci_aco_state_e        state_i,
    input logic           [12:0] phi_i,
    input logic           [ 7:0] applied_delay_i,
    input logic                  load_i,
    input logic                  clear_i,
    input logic                  start_i,
    input logic                  blank_i,
    input logic                  output_on_i,
    input logic                  output_on_next_i,
    input logic                  stepping_i,
    input logic                  settled_i
);

  localparam logic [12:0] PhiUnity = 13'd4096;
  localparam int unsigned FlushSamples = 3;
  localparam int unsigned CountW = 13;
  localparam logic [CountW-1:0] CountMax = '1;

  // fade step and pending change of this handover
  logic [3:0] shift;
  logic [12:0] step;
  logic pending;

  assign shift = fade_shift_i > 4'd12 ? 4'd12 : fade_shift_i;
  assign step = 13'd1 << (4'd12 - shift);
  assign pending = change_i;

  // new-sample count k of the fill and flush count f
  logic [8:0] fill_q;
  logic [1:0] flush_q;

  // entry decision in the state left by the previous sample
  wci_aco_state_e mode;
  logic load_rule;
  logic clear_rule;
  logic [8:0] fill_start;
  logic [1:0] flush_start;

  always_comb begin
    mode        = state_i;
    load_rule   = 1'b0;
    clear_rule  = 1'b0;
    fill_start  = fill_q;
    flush_start = flush_q;
    unique case (state_i)
      ACO_OFF: begin
        if (enable_i) begin
          clear_rule = 1'b1;
          load_rule  = 1'b1;
          fill_start = '0;
          mode       = ACO_FILL;
        end
      end
      ACO_FILL: begin
        if (!enable_i) begin
          flush_start = '0;
          mode        = output_on_i ? ACO_FLUSH : ACO_OFF;
        end else if (pending || fill_q == '0) begin
          load_rule  = 1'b1;
          fill_start = '0;
        end
      end
      ACO_FADE_IN, ACO_ON: begin
        if (!enable_i || pending) mode = ACO_FADE_OUT;
      end
      default: ;
    endcase
  end

  // the sample processed in the resulting state
  logic [7:0] applied;
  logic [8:0] fill_next;
  logic [1:0] flush_next;
  logic [12:0] phi_next;
  logic [13:0] phi_sum;
  wci_aco_state_e state_next;
  logic blank_next;
  logic entered_next;

  assign applied = load_rule ? delay_i : applied_delay_i;
  assign phi_sum = {1'b0, phi_i} + {1'b0, step};

  always_comb begin
    fill_next    = '0;
    flush_next   = '0;
    phi_next     = '0;
    state_next   = mode;
    blank_next   = 1'b0;
    entered_next = 1'b0;
    unique case (mode)
      ACO_FILL: begin
        fill_next    = fill_start + 9'd1;
        blank_next   = fill_next <= {1'b0, applied};
        entered_next = fill_next == {1'b0, applied} + 9'd1;
        state_next   = entered_next ? ACO_FADE_IN : ACO_FILL;
      end
      ACO_FADE_IN: begin
        phi_next   = phi_sum >= {1'b0, PhiUnity} ? PhiUnity : phi_sum[12:0];
        state_next = phi_next == PhiUnity ? ACO_ON : ACO_FADE_IN;
      end
      ACO_ON: phi_next = PhiUnity;
      ACO_FADE_OUT: begin
        phi_next = phi_i > step ? phi_i - step : '0;
        if (phi_next == '0) state_next = enable_i ? ACO_FILL : ACO_FLUSH;
      end
      ACO_FLUSH: flush_next = flush_start + 2'd1;
      default: phi_next = phi_i;
    endcase
  end

  // last handover and previous cycle
  logic awaiting_q;
  logic sample_q;
  logic take_q;
  logic start_q;
  logic load_q;
  logic [12:0] phi_q;
  logic [12:0] step_q;
  logic [12:0] phi_expected_q;
  wci_aco_state_e state_q;
  wci_aco_state_e state_expected_q;
  logic [7:0] applied_q;
  logic [7:0] delay_q;
  logic blank_q;
  logic blank_expected_q;
  logic entered_q;
  logic flush_end_q;
  logic output_on_q;
  logic output_on_next_q;
  logic taken_q;
  logic flush_end;

  assign flush_end = state_i == ACO_FLUSH && flush_q == 2'(FlushSamples);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q       <= 1'b0;
      sample_q         <= 1'b0;
      take_q           <= 1'b0;
      start_q          <= 1'b0;
      load_q           <= 1'b0;
      phi_q            <= '0;
      step_q           <= '0;
      phi_expected_q   <= '0;
      state_q          <= ACO_OFF;
      state_expected_q <= ACO_OFF;
      applied_q        <= '0;
      delay_q          <= '0;
      blank_q          <= 1'b0;
      blank_expected_q <= 1'b0;
      entered_q        <= 1'b0;
      flush_end_q      <= 1'b0;
      output_on_q      <= 1'b0;
      output_on_next_q <= 1'b0;
      taken_q          <= 1'b0;
      fill_q           <= '0;
      flush_q          <= '0;
    end else begin
      if (start_i) begin
        awaiting_q <= 1'b1;
      end else if (take_i) begin
        awaiting_q <= 1'b0;
      end
      sample_q         <= sample_i;
      take_q           <= take_i;
      start_q          <= start_i;
      load_q           <= load_i;
      phi_q            <= phi_i;
      step_q           <= step;
      state_q          <= state_i;
      applied_q        <= applied_delay_i;
      delay_q          <= delay_i;
      blank_q          <= blank_i;
      flush_end_q      <= take_i && flush_end;
      output_on_q      <= output_on_i;
      output_on_next_q <= output_on_next_i;
      if (sample_i) begin
        phi_expected_q   <= phi_next;
        state_expected_q <= state_next;
        blank_expected_q <= blank_next;
        entered_q        <= entered_next;
        fill_q           <= fill_next;
        flush_q          <= flush_next;
      end
      if (clear_i) begin
        taken_q <= 1'b0;
      end else if (take_i) begin
        taken_q <= 1'b1;
      end
    end
  end

  // samples started since the last load or clear, the loading sample included
  logic [8:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (start_i) begin
      written_q <= load_i || clear_i ? 9'd1 : written_q == '1 ? written_q : written_q + 9'd1;
    end
  end

  // rise run from the enable, fall run over the handovers with ENABLE = 0
  logic rise_valid_q;
  logic [CountW-1:0] rise_samples_q;
  logic [3:0] rise_shift_q;
  logic [CountW-1:0] fall_samples_q;
  logic [3:0] fall_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_valid_q   <= 1'b0;
      rise_samples_q <= '0;
      rise_shift_q   <= '0;
      fall_samples_q <= '0;
      fall_shift_q   <= '0;
    end else if (sample_i) begin
      if (clear_i) begin
        rise_valid_q   <= 1'b1;
        rise_samples_q <= CountW'(1);
        rise_shift_q   <= shift;
      end else if (!enable_i || pending || shift != rise_shift_q) begin
        rise_valid_q <= 1'b0;
      end else if (rise_samples_q != CountMax) begin
        rise_samples_q <= rise_samples_q + 1'b1;
      end
      if (enable_i) begin
        fall_samples_q <= '0;
      end else if (fall_samples_q == '0 || shift != fall_shift_q) begin
        fall_samples_q <= CountW'(1);
        fall_shift_q   <= shift;
      end else if (fall_samples_q != CountMax) begin
        fall_samples_q <= fall_samples_q + 1'b1;
      end
    end
  end

  int   phi_distance;
  logic rise_due;
  logic fall_due;

  assign phi_distance = phi_i >= phi_q ? int'(phi_i) - int'(phi_q) : int'(phi_q) - int'(phi_i);
  assign rise_due = rise_valid_q &&
                    int'(rise_samples_q) >= int'(applied_delay_i) + 1 + (1 << rise_shift_q);
  assign fall_due = int'(fall_samples_q) >= (1 << fall_shift_q) + int'(FlushSamples);

  // schedule of wci_aco
  `WCI_ASSERT(take_awaited_a, !take_i || (awaiting_q && !sample_i), clk_i, rst_ni)
  `WCI_ASSERT_NEVER(sample_before_take_a, sample_i && awaiting_q, clk_i, rst_ni)

  // fade gain
  `WCI_ASSERT(phi_range_a, phi_i <= PhiUnity, clk_i, rst_ni)
  `WCI_ASSERT(phi_hold_a, sample_q || phi_i == phi_q, clk_i, rst_ni)
  `WCI_ASSERT(phi_step_a, !sample_q || phi_distance <= int'(step_q), clk_i, rst_ni)
  `WCI_ASSERT(phi_rule_a, !sample_q || phi_i == phi_expected_q, clk_i, rst_ni)

  // receiver enable
  `WCI_ASSERT(on_silent_a, output_on_i || phi_i == '0, clk_i, rst_ni)
  `WCI_ASSERT(on_rise_a, !(output_on_i && !output_on_q) || (take_q && entered_q), clk_i, rst_ni)
  `WCI_ASSERT(on_fall_a, !(!output_on_i && output_on_q) || (take_q && flush_end_q), clk_i, rst_ni)
  `WCI_ASSERT(on_raised_a, !(take_q && entered_q) || output_on_i, clk_i, rst_ni)
  `WCI_ASSERT(on_dropped_a, !(take_q && flush_end_q) || !output_on_i, clk_i, rst_ni)
  `WCI_ASSERT(on_next_a, output_on_i == output_on_next_q, clk_i, rst_ni)

  // fill and delay
  `WCI_ASSERT(fade_in_delay_a, phi_i == '0 || int'(written_q) >= int'(applied_delay_i) + 2, clk_i,
              rst_ni)
  `WCI_ASSERT(blank_rule_a, !start_q || blank_i == blank_expected_q, clk_i, rst_ni)
  `WCI_ASSERT(blank_hold_a, sample_q || blank_i == blank_q, clk_i, rst_ni)

  // load and clear
  `WCI_ASSERT(load_rule_a, load_i == (sample_i && load_rule), clk_i, rst_ni)
  `WCI_ASSERT(load_silent_a, !load_i || phi_i == '0, clk_i, rst_ni)
  `WCI_ASSERT(delay_load_a, applied_delay_i == applied_q || load_q, clk_i, rst_ni)
  `WCI_ASSERT(delay_value_a, !load_q || applied_delay_i == delay_q, clk_i, rst_ni)
  `WCI_ASSERT(clear_rule_a, clear_i == (sample_i && clear_rule), clk_i, rst_ni)

  // states
  `WCI_ASSERT(off_quiet_a, state_i != ACO_OFF || (phi_i == '0 && !output_on_i && !stepping_i),
              clk_i, rst_ni)
  `WCI_ASSERT(state_rule_a, !sample_q || state_i == state_expected_q, clk_i, rst_ni)
  `WCI_ASSERT(flush_off_a, !(take_q && flush_end_q) || state_i == ACO_OFF, clk_i, rst_ni)
  `WCI_ASSERT(state_hold_a, sample_q || (take_q && flush_end_q) || state_i == state_q, clk_i,
              rst_ni)
  `WCI_ASSERT(start_rule_a, start_i == (sample_i && mode != ACO_OFF), clk_i, rst_ni)
  `WCI_ASSERT(stepping_rule_a, stepping_i == (take_i || (taken_q && state_i != ACO_OFF)), clk_i,
              rst_ni)
  `WCI_ASSERT(settled_rule_a, settled_i == (state_i == ACO_ON && !pending), clk_i, rst_ni)

  // bounds
  `WCI_ASSERT(rise_bound_a, !rise_due || (state_i == ACO_ON && phi_i == PhiUnity), clk_i, rst_ni)
  `WCI_ASSERT(fall_bound_a, !(sample_i && fall_due) || state_i == ACO_OFF, clk_i, rst_ni)

  `WCI_COVER(on_rise_c, output_on_i && !output_on_q, clk_i, rst_ni)
  `WCI_COVER(on_fall_c, !output_on_i && output_on_q, clk_i, rst_ni)
  `WCI_COVER(refill_c, sample_q && state_q == ACO_FADE_OUT && state_i == ACO_FILL, clk_i, rst_ni)
  `WCI_COVER(fill_load_c, load_i && state_i == ACO_FILL && fill_q != '0, clk_i, rst_ni)
  `WCI_COVER(rise_bound_c, rise_due, clk_i, rst_ni)
  `WCI_COVER(fall_bound_c, sample_i && fall_due, clk_i, rst_ni)

endmodule

bind wci_aco_fade wci_aco_fade_sva u_fade_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sample_i        (sample_i),
    .take_i          (take_i),
    .enable_i        (enable_i),
    .delay_i         (delay_i),
    .change_i        (change_i),
    .fade_shift_i    (fade_shift_i),
    .state_i         (state_o),
    .phi_i           (phi_o),
    .applied_delay_i (delay_o),
    .load_i          (load_o),
    .clear_i         (clear_o),
    .start_i         (start_o),
    .blank_i         (blank_o),
    .output_on_i     (output_on_o),
    .output_on_next_i(output_on_next_o),
    .stepping_i      (stepping_o),
    .settled_i       (settled_o)
);
