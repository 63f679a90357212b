module wci_aco_fade_formal
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       sample_i,
    input logic       take_i,
    input logic       enable_i,
    input logic [7:0] delay_i,
    input logic       change_i,
    input logic [3:0] fade_shift_i
);

  localparam logic [12:0] PhiUnity = 13'd4096;
  localparam int unsigned FlushSamples = 3;
  localparam int unsigned CountW = 13;
  localparam logic [CountW-1:0] CountMax = '1;

  wci_aco_state_e state;
  logic [12:0] phi;
  logic [7:0] delay;
  logic load;
  logic clear;
  logic start;
  logic blank;
  logic output_on;
  logic output_on_next;
  logic stepping;
  logic settled;

  wci_aco_fade u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sample_i        (sample_i),
      .take_i          (take_i),
      .enable_i        (enable_i),
      .delay_i         (delay_i),
      .change_i        (change_i),
      .fade_shift_i    (fade_shift_i),
      .state_o         (state),
      .phi_o           (phi),
      .delay_o         (delay),
      .load_o          (load),
      .clear_o         (clear),
      .start_o         (start),
      .blank_o         (blank),
      .output_on_o     (output_on),
      .output_on_next_o(output_on_next),
      .stepping_o      (stepping),
      .settled_o       (settled)
  );

  // start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // The schedule of a processed sample ends in its take, one PDM tick after the 26 cycles of the
  // schedule, and the next sample comes thousands of cycles later. Here a take can come in any cycle
  // after its sample, and the next sample in any cycle after the take.
  logic awaiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q <= 1'b0;
    end else if (start) begin
      awaiting_q <= 1'b1;
    end else if (take_i) begin
      awaiting_q <= 1'b0;
    end
  end

  always_comb begin
    if (take_i) assume (awaiting_q && !sample_i);
    if (sample_i) assume (!awaiting_q);
  end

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
    mode        = state;
    load_rule   = 1'b0;
    clear_rule  = 1'b0;
    fill_start  = fill_q;
    flush_start = flush_q;
    unique case (state)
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
          mode        = output_on ? ACO_FLUSH : ACO_OFF;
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

  assign applied = load_rule ? delay_i : delay;
  assign phi_sum = {1'b0, phi} + {1'b0, step};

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
        phi_next = phi > step ? phi - step : '0;
        if (phi_next == '0) state_next = enable_i ? ACO_FILL : ACO_FLUSH;
      end
      ACO_FLUSH: flush_next = flush_start + 2'd1;
      default: phi_next = phi;
    endcase
  end

  // shadow of the last handover and of the previous cycle
  logic sample_q;
  logic enable_q;
  logic take_q;
  logic start_q;
  logic load_q;
  logic [12:0] phi_q;
  logic [12:0] step_q;
  logic [12:0] phi_expected_q;
  wci_aco_state_e state_q;
  wci_aco_state_e state_expected_q;
  logic [7:0] delay_q;
  logic [7:0] delay_in_q;
  logic blank_q;
  logic blank_expected_q;
  logic entered_q;
  logic flush_end_q;
  logic output_on_q;
  logic output_on_next_q;
  logic taken_q;
  logic flush_end;

  assign flush_end = state == ACO_FLUSH && flush_q == 2'(FlushSamples);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q         <= 1'b0;
      enable_q         <= 1'b0;
      take_q           <= 1'b0;
      start_q          <= 1'b0;
      load_q           <= 1'b0;
      phi_q            <= '0;
      step_q           <= '0;
      phi_expected_q   <= '0;
      state_q          <= ACO_OFF;
      state_expected_q <= ACO_OFF;
      delay_q          <= '0;
      delay_in_q       <= '0;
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
      sample_q         <= sample_i;
      enable_q         <= enable_i;
      take_q           <= take_i;
      start_q          <= start;
      load_q           <= load;
      phi_q            <= phi;
      step_q           <= step;
      state_q          <= state;
      delay_q          <= delay;
      delay_in_q       <= delay_i;
      blank_q          <= blank;
      flush_end_q      <= take_i && flush_end;
      output_on_q      <= output_on;
      output_on_next_q <= output_on_next;
      if (sample_i) begin
        phi_expected_q   <= phi_next;
        state_expected_q <= state_next;
        blank_expected_q <= blank_next;
        entered_q        <= entered_next;
        fill_q           <= fill_next;
        flush_q          <= flush_next;
      end
      if (clear) begin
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
    end else if (start) begin
      written_q <= load || clear ? 9'd1 : written_q == '1 ? written_q : written_q + 9'd1;
    end
  end

  // Runs for the two bounds. A rise run starts at the enable from OFF and lasts while every later
  // handover has ENABLE = 1, no change pending and the same fade shift. A fall run counts the
  // handovers with ENABLE = 0 since the last one with ENABLE = 1 or a new fade shift.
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
      if (clear) begin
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

  int rise_bound;
  int fall_bound;
  int phi_distance;
  int rise_phi;
  int fall_reach;

  assign rise_bound = int'(delay) + 1 + (1 << rise_shift_q);
  assign fall_bound = (1 << fall_shift_q) + int'(FlushSamples);
  assign phi_distance = phi >= phi_q ? int'(phi) - int'(phi_q) : int'(phi_q) - int'(phi);
  assign rise_phi = (int'(rise_samples_q) - int'(delay) - 1) << (12 - rise_shift_q);
  assign fall_reach = int'(phi) + (int'(fall_samples_q) << (12 - fall_shift_q));

  // port properties
  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_a : assert (state == ACO_OFF && phi == '0 && !output_on && !stepping);
    if (rst_ni && !init_q) begin
      // fade gain
      phi_range_a : assert (phi <= PhiUnity);
      if (!sample_q) phi_hold_a : assert (phi == phi_q);
      if (sample_q) begin
        phi_step_a : assert (phi_distance <= int'(step_q));
        phi_rule_a : assert (phi == phi_expected_q);
      end

      // receiver enable
      if (!output_on) on_silent_a : assert (phi == '0);
      if (output_on && !output_on_q) on_rise_a : assert (take_q && entered_q);
      if (!output_on && output_on_q) on_fall_a : assert (take_q && flush_end_q);
      if (take_q && entered_q) on_raised_a : assert (output_on);
      if (take_q && flush_end_q) on_dropped_a : assert (!output_on);
      on_next_a : assert (output_on == output_on_next_q);

      // fill and delay
      if (phi != '0) fade_in_delay_a : assert (int'(written_q) >= int'(delay) + 2);
      if (start_q) blank_rule_a : assert (blank == blank_expected_q);
      if (!sample_q) blank_hold_a : assert (blank == blank_q);

      // load and clear
      load_rule_a : assert (load == (sample_i && load_rule));
      if (load) load_silent_a : assert (phi == '0);
      if (delay != delay_q) delay_load_a : assert (load_q);
      if (load_q) delay_value_a : assert (delay == delay_in_q);
      clear_rule_a : assert (clear == (sample_i && clear_rule));

      // states
      if (state == ACO_OFF) off_quiet_a : assert (phi == '0 && !output_on && !stepping);
      if (sample_q) begin
        state_rule_a : assert (state == state_expected_q);
      end else if (take_q && flush_end_q) begin
        flush_off_a : assert (state == ACO_OFF);
      end else begin
        state_hold_a : assert (state == state_q);
      end
      start_rule_a : assert (start == (sample_i && mode != ACO_OFF));
      stepping_rule_a : assert (stepping == (take_i || (taken_q && state != ACO_OFF)));
      settled_rule_a : assert (settled == (state == ACO_ON && !pending));

      // bounds
      if (rise_valid_q && int'(rise_samples_q) >= rise_bound) begin
        rise_bound_a : assert (state == ACO_ON && phi == PhiUnity);
      end
      if (sample_i && int'(fall_samples_q) >= fall_bound) fall_bound_a : assert (state == ACO_OFF);
    end
  end

  // helper invariants
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      state_legal_a :
      assert (state inside {ACO_OFF, ACO_FILL, ACO_FADE_IN, ACO_ON, ACO_FADE_OUT, ACO_FLUSH});
      if (awaiting_q) awaiting_a : assert (state != ACO_OFF);
      if (blank) blank_fill_a : assert (state == ACO_FILL);
      if (entered_q) entered_a : assert (state == ACO_FADE_IN && phi == '0);
      unique case (state)
        ACO_FILL: begin
          fill_helper_a : assert (u_dut.count_q == fill_q && fill_q <= {1'b0, delay} && phi == '0);
          if (fill_q != '0) fill_written_a : assert (written_q == fill_q);
        end
        ACO_FADE_IN: begin
          fade_in_helper_a :
          assert (phi < PhiUnity && int'(written_q) >= int'(delay) + 1
                  && (output_on || (entered_q && awaiting_q)));
        end
        ACO_ON: on_helper_a : assert (phi == PhiUnity && output_on);
        ACO_FADE_OUT: fade_out_helper_a : assert (phi != '0 && output_on);
        ACO_FLUSH: begin
          flush_helper_a : assert (u_dut.count_q == 9'(flush_q) && phi == '0 && output_on);
          if (flush_q == 2'(FlushSamples)) flush_awaiting_a : assert (awaiting_q);
        end
        default: ;
      endcase
      if (rise_valid_q) begin
        rise_state_a :
        assert (state inside {ACO_FILL, ACO_FADE_IN, ACO_ON} && rise_samples_q != '0);
        if (state == ACO_FILL) rise_fill_a : assert (int'(rise_samples_q) == int'(fill_q));
        if (state == ACO_FADE_IN) rise_fade_a : assert (int'(phi) == rise_phi);
      end
      if (fall_samples_q != '0) begin
        fall_state_a : assert (state inside {ACO_OFF, ACO_FADE_OUT, ACO_FLUSH});
        if (state == ACO_FADE_OUT) fall_fade_a : assert (fall_reach <= int'(PhiUnity));
        if (state == ACO_FLUSH) begin
          fall_flush_a : assert (int'(fall_samples_q) <= (1 << fall_shift_q) + int'(flush_q));
        end
      end
    end
  end

  // reachability from reset
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      fade_in_c : cover (phi != '0 && phi_q == '0 && delay == 8'd2);
      rise_bound_c :
      cover (rise_valid_q && int'(rise_samples_q) == rise_bound && rise_shift_q == 4'd2
             && delay == 8'd2);
      fall_bound_c :
      cover (sample_i && int'(fall_samples_q) == fall_bound - 1 && fall_shift_q == 4'd1
             && state == ACO_FLUSH);
      on_rise_c : cover (output_on && !output_on_q);
      on_fall_c : cover (!output_on && output_on_q);
      refill_c : cover (sample_q && state_q == ACO_FADE_OUT && state == ACO_FILL && output_on);
      change_fade_c : cover (sample_q && state_q == ACO_ON && state == ACO_FADE_OUT && enable_q);
      fill_load_c : cover (load && state == ACO_FILL && fill_q != '0);
      fill_off_c : cover (sample_i && state == ACO_FILL && !enable_i && !output_on);
      fill_flush_c : cover (sample_i && state == ACO_FILL && !enable_i && output_on);
    end
  end

endmodule
