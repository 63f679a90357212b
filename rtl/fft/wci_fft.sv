`include "wci_assert.svh"

module wci_fft
  import wci_pkg::*;
(
    input  logic            clk_i,
    // the assertion macros use the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  wci_tick_t       tick_i,
    input  wci_fft_cfg_t    cfg_i,
    input  wci_command_t    command_i,
    input  wci_sample_t     sample_i,
    output wci_bin_t        bin_o,
    input  logic            bin_ready_i,
    output wci_fft_status_t status_o,
    output logic            busy_o
);

  // read at step 0, multiply at 1, round at 3, write at 4
  localparam int unsigned WindowLast = FFT_POINTS + 3;
  // reads end at step 127, the last product is written at step 133
  localparam int unsigned StageLast = FFT_POINTS + 5;
  localparam logic [FFT_ADDR_W-1:0] HalfPoints = FFT_ADDR_W'(FFT_POINTS / 2);
  localparam logic [BIN_W-1:0] LastBin = BIN_W'(BIN_COUNT - 1);

  function automatic logic [FFT_ADDR_W-1:0] bit_reverse(logic [FFT_ADDR_W-1:0] value);
    logic [FFT_ADDR_W-1:0] result;
    for (int bit_index = 0; bit_index < FFT_ADDR_W; bit_index++) begin
      result[bit_index] = value[FFT_ADDR_W-1-bit_index];
    end
    return result;
  endfunction

  wci_fft_state_e state_d, state_q;
  logic [FFT_STEP_W-1:0] step_d, step_q;
  logic [SHIFT_W-1:0] stage_d, stage_q;
  logic [FFT_STAGES-1:0] scale_d, scale_q;
  logic [SHIFT_W-1:0] shift_d, shift_q;
  logic frame_overflow_d, frame_overflow_q;
  logic overflow_d, overflow_q;
  logic event_d, event_q;
  logic [BIN_W-1:0] bin_index_d, bin_index_q;
  logic bin_valid_d, bin_valid_q;
  logic live_d, live_q;

  logic start;
  logic window;
  logic stage;
  logic stream;
  logic step_odd;
  logic window_done;
  logic stage_done;
  logic transform_done;
  logic saturate;
  logic bin_fire;
  logic bin_read;

  assign start = tick_i.frame_start && state_q == FFT_IDLE;
  assign window = state_q == FFT_WINDOW;
  assign stage = state_q == FFT_STAGE;
  assign stream = state_q == FFT_STREAM;
  assign step_odd = step_q[0];
  assign window_done = window && step_q == FFT_STEP_W'(WindowLast);
  assign stage_done = stage && step_q == FFT_STEP_W'(StageLast);
  assign transform_done = stage_done && stage_q == SHIFT_W'(FFT_STAGES - 1);
  assign bin_fire = bin_valid_q && bin_ready_i;

  // sequencer
  always_comb begin
    state_d = state_q;
    step_d = step_q + 1'b1;
    stage_d = stage_q;
    scale_d = scale_q;
    shift_d = shift_q;
    bin_index_d = bin_index_q;
    bin_valid_d = bin_valid_q;
    bin_read = 1'b0;

    unique case (state_q)
      FFT_IDLE: begin
        step_d = '0;
        if (start) begin
          state_d = FFT_WINDOW;
        end
      end
      FFT_WINDOW: begin
        if (window_done) begin
          state_d = FFT_STAGE;
          step_d  = '0;
          stage_d = '0;
          scale_d = cfg_i.scale;
          shift_d = SHIFT_W'($countones(cfg_i.scale));
        end
      end
      FFT_STAGE: begin
        if (transform_done) begin
          state_d = FFT_STREAM;
          bin_index_d = '0;
        end else if (stage_done) begin
          step_d  = '0;
          stage_d = stage_q + 1'b1;
        end
      end
      FFT_STREAM: begin
        step_d = step_q;
        if (!bin_valid_q) begin
          bin_read = 1'b1;
          bin_valid_d = 1'b1;
        end else if (bin_fire) begin
          if (bin_index_q == LastBin) begin
            state_d = FFT_IDLE;
            bin_valid_d = 1'b0;
          end else begin
            bin_read = 1'b1;
            bin_index_d = bin_index_q + 1'b1;
          end
        end
      end
      default: state_d = FFT_IDLE;
    endcase
  end

  // overflow marking and sticky flag
  assign frame_overflow_d = start ? 1'b0 : frame_overflow_q || saturate;
  assign event_d = transform_done && frame_overflow_d;

  always_comb begin
    overflow_d = overflow_q;
    if (command_i.clear_overflow) begin
      overflow_d = 1'b0;
    end
    if (event_q) begin
      overflow_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FFT_IDLE;
      step_q <= '0;
      stage_q <= '0;
      scale_q <= '0;
      shift_q <= '0;
      frame_overflow_q <= 1'b0;
      overflow_q <= 1'b0;
      event_q <= 1'b0;
      bin_index_q <= '0;
      bin_valid_q <= 1'b0;
      live_q <= 1'b0;
    end else begin
      state_q <= state_d;
      step_q <= step_d;
      stage_q <= stage_d;
      scale_q <= scale_d;
      shift_q <= shift_d;
      frame_overflow_q <= frame_overflow_d;
      overflow_q <= overflow_d;
      event_q <= event_d;
      bin_index_q <= bin_index_d;
      bin_valid_q <= bin_valid_d;
      live_q <= live_d;
    end
  end

  // sample history
  logic history_read;
  logic history_live;
  logic history_busy;
  logic signed [SAMPLE_W-1:0] history_data;

  assign history_read = window && !step_q[FFT_STEP_W-1];
  assign live_d = history_read && history_live;

  wci_fft_history u_history (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sample_i     (sample_i),
      .asleep_i     (tick_i.asleep),
      .wake_i       (tick_i.wake),
      .frame_start_i(start),
      .pass_i       (window),
      .read_i       (history_read),
      .step_i       (step_q[FFT_ADDR_W-1:0]),
      .live_o       (history_live),
      .rdata_o      (history_data),
      .busy_o       (history_busy)
  );

  // window pass steps
  logic [BIN_W-1:0] window_index;
  logic window_round;
  logic window_write;

  assign window_index = step_q[FFT_ADDR_W-1:0] <= HalfPoints ? step_q[FFT_ADDR_W-1:0] :
      BIN_W'(FFT_POINTS) - step_q[FFT_ADDR_W-1:0];
  assign window_round = window && step_q >= 8'd3 && step_q <= 8'd130;
  assign window_write = window && step_q >= 8'd4;

  // stage engine addressing
  logic [FFT_ADDR_W-2:0] low_mask;
  logic [FFT_ADDR_W-1:0] half_span;
  logic [FFT_ADDR_W-2:0] read_pair;
  logic [FFT_ADDR_W-2:0] twiddle_pair;
  logic [FFT_ADDR_W-1:0] read_addr;
  logic [FFT_STAGES-2:0] exponent;
  logic bypass;

  assign low_mask = (FFT_ADDR_W - 1)'((FFT_POINTS / 2 - 1)) >> stage_q;
  assign half_span = HalfPoints >> stage_q;
  assign read_pair = step_q[FFT_ADDR_W-1:1];
  assign read_addr = {read_pair & ~low_mask, 1'b0} | FFT_ADDR_W'(read_pair & low_mask) |
      (step_odd ? half_span : '0);

  // the pair whose second operand arrives now
  assign twiddle_pair = (FFT_ADDR_W - 1)'(step_q[FFT_ADDR_W:1] - 1'b1);
  assign exponent = (twiddle_pair & low_mask) << stage_q;
  assign bypass = exponent == '0;

  logic stage_read;
  logic capture;
  logic butterfly;
  logic multiply;
  logic advance;
  logic product_re;
  logic product_im;
  logic sum_write;
  logic product_write;

  assign stage_read = stage && !step_q[FFT_STEP_W-1];
  assign capture = stage && step_odd && step_q <= 8'd127;
  assign butterfly = stage && !step_odd && step_q >= 8'd2 && step_q <= 8'd128;
  assign advance = stage && !step_odd && step_q >= 8'd4 && step_q <= 8'd130;
  assign product_re = stage && step_odd && step_q >= 8'd5 && step_q <= 8'd131;
  assign product_im = stage && !step_odd && step_q >= 8'd6 && step_q <= 8'd132;
  assign sum_write = advance;
  assign product_write = stage && step_odd && step_q >= 8'd7;

  // per-pair control, delayed with the data
  logic pair_bypass_q;
  logic product_bypass_q;
  logic [FFT_ADDR_W-1:0] pair_addr_q;
  logic [FFT_ADDR_W-1:0] product_addr_q;
  logic [FFT_ADDR_W-1:0] write_addr_q;

  assign multiply = stage && step_q >= 8'd3 && step_q <= 8'd130 && !pair_bypass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_bypass_q <= 1'b0;
      product_bypass_q <= 1'b0;
    end else begin
      if (butterfly) begin
        pair_bypass_q <= bypass;
      end
      if (advance) begin
        product_bypass_q <= pair_bypass_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (butterfly) begin
      pair_addr_q <= {twiddle_pair & ~low_mask, 1'b0} | FFT_ADDR_W'(twiddle_pair & low_mask);
    end
    if (advance) begin
      product_addr_q <= pair_addr_q | half_span;
    end
    if (product_im) begin
      write_addr_q <= product_addr_q;
    end
  end

  // arithmetic
  wci_fft_word_t a_rdata;
  wci_fft_word_t b_rdata;
  wci_fft_word_t source;
  wci_fft_word_t sum;
  wci_fft_word_t product;
  logic signed [FFT_DATA_W-1:0] windowed;

  assign source = stage_q[0] ? b_rdata : a_rdata;

  wci_fft_butterfly u_butterfly (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .source_i         (source),
      .history_i        (history_data),
      .window_lookup_i  (history_read),
      .window_index_i   (window_index),
      .window_multiply_i(live_q),
      .window_round_i   (window_round),
      .capture_i        (capture),
      .butterfly_i      (butterfly),
      .scale_i          (scale_q[stage_q]),
      .twiddle_lookup_i (butterfly && !bypass),
      .exponent_i       (exponent),
      .multiply_i       (multiply),
      .phase_i          (!step_odd),
      .delay_i          (advance && pair_bypass_q),
      .product_re_i     (product_re),
      .product_im_i     (product_im),
      .bypass_i         (product_bypass_q),
      .window_o         (windowed),
      .sum_o            (sum),
      .product_o        (product),
      .saturate_o       (saturate)
  );

  // buffer ports, the even stages read A and write B
  logic a_read, a_write, b_read, b_write;
  logic [FFT_ADDR_W-1:0] a_addr, b_addr;
  logic [FFT_ADDR_W-1:0] stage_write_addr;
  wci_fft_word_t stage_wdata;
  wci_fft_word_t a_wdata;

  assign stage_write_addr = sum_write ? pair_addr_q : write_addr_q;
  assign stage_wdata = sum_write ? sum : product;

  assign a_read = stage_read && !stage_q[0];
  assign b_read = (stage_read && stage_q[0]) || bin_read;
  assign a_write = window_write || ((sum_write || product_write) && stage_q[0]);
  assign b_write = (sum_write || product_write) && !stage_q[0];

  always_comb begin
    if (window) begin
      a_addr  = step_q[FFT_ADDR_W-1:0] - FFT_ADDR_W'(4);
      a_wdata = '{re: windowed, im: '0};
    end else begin
      a_addr  = a_write ? stage_write_addr : read_addr;
      a_wdata = stage_wdata;
    end
  end

  always_comb begin
    if (stream) begin
      b_addr = bit_reverse(bin_valid_q ? FFT_ADDR_W'(bin_index_q + 1'b1) : '0);
    end else begin
      b_addr = b_write ? stage_write_addr : read_addr;
    end
  end

  wci_ram_1p #(
      .WIDTH(2 * FFT_DATA_W),
      .DEPTH(FFT_POINTS)
  ) u_buffer_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(a_read || a_write),
      .write_i (a_write),
      .addr_i  (a_addr),
      .wdata_i (a_wdata),
      .rdata_o (a_rdata)
  );

  wci_ram_1p #(
      .WIDTH(2 * FFT_DATA_W),
      .DEPTH(FFT_POINTS)
  ) u_buffer_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(b_read || b_write),
      .write_i (b_write),
      .addr_i  (b_addr),
      .wdata_i (stage_wdata),
      .rdata_o (b_rdata)
  );

  // bin stream straight from the buffer output, which holds between reads
  assign bin_o.valid = bin_valid_q;
  assign bin_o.last = bin_index_q == LastBin;
  assign bin_o.index = bin_index_q;
  assign bin_o.re = b_rdata.re;
  assign bin_o.im = b_rdata.im;
  assign bin_o.shift = shift_q;

  assign status_o.overflow = overflow_q;
  assign status_o.overflow_event = event_q;

  assign busy_o = history_busy || tick_i.frame_start || event_q || (command_i.clear_overflow && overflow_q) ||
      (state_q != FFT_IDLE && !(stream && bin_valid_q && !bin_ready_i));

  logic unused_inputs;
  assign unused_inputs = ^{
    tick_i.pdm,
    tick_i.tdm_bit,
    tick_i.link_bit,
    tick_i.sample,
    tick_i.boundary,
    tick_i.slot,
    tick_i.slot_frame,
    tick_i.commit,
    tick_i.hop,
    tick_i.frame_id,
    command_i.swap_request,
    command_i.clear_image_error,
    command_i.clear_lockout,
    command_i.clear_faults,
    command_i.clear_compliance,
    command_i.clear_telemetry,
    command_i.telemetry_request,
    command_i.telemetry_electrode,
    cfg_i.reserved_w0
  };

  `WCI_ASSERT_HANDSHAKE(bin_handshake_a, bin_o.valid, bin_ready_i, bin_o, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(bin_known_a, bin_o.valid ? bin_o : '0, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(frame_overrun_a, tick_i.frame_start && state_q != FFT_IDLE, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(buffer_a_conflict_a, a_read && a_write, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(buffer_b_conflict_a, b_read && b_write, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(write_slot_conflict_a, sum_write && product_write, clk_i, rst_ni)
  `WCI_COVER(overflow_event_c, event_q, clk_i, rst_ni)
  `WCI_COVER(bin_stall_c, bin_o.valid && !bin_ready_i, clk_i, rst_ni)

endmodule
