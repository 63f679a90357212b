`include "wci_assert.svh"

module wci_bil
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic             clk_i,
    // disable iff in the assertions samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wci_tick_t        tick_i,
    input  wci_timebase_t    timebase_i,
    input  wci_bil_cfg_t     cfg_i,
    input  wci_stim_status_t stim_status_i,
    input  wci_bt_bit_t      bin_bit_i,
    output logic             bin_tx_o,
    output logic             bin_active_o,
    output wci_steer_t       steer_o,
    output wci_bil_status_t  status_o,
    output logic             busy_o
);

  localparam int unsigned PositionW = BIL_POSITION_W;
  localparam int unsigned AccW = 24;
  localparam int unsigned WordW = BIL_FREQ_W;
  localparam int unsigned ScaledW = 19;
  localparam int unsigned SumW = 20;
  localparam int unsigned CountW = 6;
  localparam int unsigned WaitW = 12;

  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [WordW-1:0] word_t;
  typedef logic signed [SumW-1:0] sum_t;

  localparam logic [PositionW-1:0] SlotBase = PositionW'((1 << PositionW) - SLOT_PHASE);
  localparam sum_t WordLimit = sum_t'(1 << BIL_FREQ_FRAC);
  localparam acc_t ArrivalCycles = acc_t'(BIL_ARRIVAL_TICKS * LINK_BIT_PERIOD);
  localparam acc_t CoarseLimit = acc_t'(BIL_COARSE_LIMIT);

  function automatic logic [15:0] crc_step(logic [15:0] crc, logic data);
    return {crc[14:0], 1'b0} ^ ((crc[15] ^ data) ? CRC_POLY : 16'h0000);
  endfunction

  function automatic word_t clamp_word(sum_t value);
    if (value > WordLimit) return word_t'(WordLimit);
    if (value < -WordLimit) return word_t'(-WordLimit);
    return word_t'(value);
  endfunction

  // role
  wci_bil_role_e role_q;
  wci_bil_role_e role_next;
  logic role_on;
  logic follower;
  logic restart;

  assign role_next = cfg_i.role == BIL_ROLE_LEADER ? BIL_ROLE_LEADER
                   : cfg_i.role == BIL_ROLE_FOLLOWER ? BIL_ROLE_FOLLOWER : BIL_ROLE_OFF;
  assign role_on = role_q != BIL_ROLE_OFF;
  assign follower = role_q == BIL_ROLE_FOLLOWER;

  // The committed role is visible in the commit cycle, so a change is seen at that edge and returns
  // every state below to its reset value.
  assign restart = role_next != role_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q <= BIL_ROLE_OFF;
    end else begin
      role_q <= role_next;
    end
  end

  // effective settings
  logic [7:0] interval;
  logic [7:0] lock_count;
  logic [7:0] loss_count;
  logic [8:0] holdover_count;

  assign interval = cfg_i.interval == '0 ? 8'd1 : cfg_i.interval;
  assign lock_count = cfg_i.lock_count == '0 ? 8'd1 : cfg_i.lock_count;
  assign loss_count = cfg_i.loss_count == '0 ? 8'd1 : cfg_i.loss_count;
  assign holdover_count = {1'b0, interval} + 9'd1;

  // frame period in cycles and in ticks
  logic [HOP_W-1:0] hop;
  acc_t period;
  logic [12:0] period_ticks;
  logic [11:0] half_ticks;

  assign hop = tick_i.hop;
  assign period = (acc_t'(hop) <<< 12) - (acc_t'(hop) <<< 6) - (acc_t'(hop) <<< 5);
  assign period_ticks = (13'(hop) << 7) - (13'(hop) << 1) - 13'(hop);
  assign half_ticks = period_ticks[12:1];

  // position in the slot interval
  logic [PositionW-1:0] base_q;
  logic position_valid_q;
  logic [PositionW-1:0] position;

  assign position = (tick_i.slot ? SlotBase : base_q)
                  + (tick_i.sample ? PositionW'(CYCLES_PER_SAMPLE) : PositionW'(timebase_i.cycle));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q           <= SlotBase;
      position_valid_q <= 1'b0;
    end else if (restart) begin
      base_q           <= SlotBase;
      position_valid_q <= 1'b0;
    end else if (tick_i.slot) begin
      base_q           <= SlotBase;
      position_valid_q <= 1'b1;
    end else if (tick_i.sample) begin
      base_q <= position;
    end
  end

  // coarse step in flight
  logic pending_q;
  logic pending;

  // the slot that carries the step already starts the new grid
  assign pending = pending_q && !(tick_i.slot && timebase_i.coarse != '0);

  // receiver
  logic rx_open_q;
  logic [1:0] rx_gap_q;
  logic [CountW-1:0] rx_count_q;
  logic rx_sync_q;
  logic [15:0] rx_crc_q;
  logic [BIL_PAYLOAD_BITS-1:0] rx_payload_q;
  logic rx_stale_q;
  logic rx_timed_q;
  logic rx_bit;
  logic [CountW-1:0] rx_index;
  logic timestamp;
  logic judge;

  assign rx_bit = role_on && bin_bit_i.valid;
  assign rx_index = rx_open_q ? rx_count_q : '0;
  assign timestamp = rx_bit && rx_index == CountW'(BIL_SYNC_BITS - 1);

  // a bit in the third tick still belongs to the open burst
  assign judge = rx_open_q && tick_i.link_bit && !bin_bit_i.valid && rx_gap_q == 2'(BIL_GAP_TICKS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open_q  <= 1'b0;
      rx_gap_q   <= '0;
      rx_count_q <= '0;
    end else if (restart) begin
      rx_open_q  <= 1'b0;
      rx_gap_q   <= '0;
      rx_count_q <= '0;
    end else if (rx_bit) begin
      rx_open_q  <= 1'b1;
      rx_gap_q   <= '0;
      rx_count_q <= rx_index == '1 ? rx_index : rx_index + 1'b1;
    end else if (judge) begin
      rx_open_q <= 1'b0;
    end else if (rx_open_q && tick_i.link_bit) begin
      rx_gap_q <= rx_gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_bit) begin
      if (rx_index < CountW'(BIL_SYNC_BITS)) begin
        rx_sync_q <= (rx_index == '0 || rx_sync_q)
                  && bin_bit_i.data == BIL_SYNC[3'(BIL_SYNC_BITS-1)-rx_index[2:0]];
      end
      if (rx_index == '0) begin
        rx_crc_q <= CRC_INIT;
      end else if (rx_index >= CountW'(BIL_SYNC_BITS) && rx_index < CountW'(BIL_MESSAGE_BITS)) begin
        rx_crc_q <= crc_step(rx_crc_q, bin_bit_i.data);
      end
      if (rx_index >= CountW'(BIL_SYNC_BITS)
          && rx_index < CountW'(BIL_SYNC_BITS + BIL_PAYLOAD_BITS)) begin
        rx_payload_q <= {rx_payload_q[BIL_PAYLOAD_BITS-2:0], bin_bit_i.data};
      end
    end
    if (timestamp) begin
      rx_stale_q <= pending;
      rx_timed_q <= position_valid_q || tick_i.slot;
    end
  end

  // message judgement
  logic message_valid;
  logic message_role;
  logic [4:0] message_hop;
  logic [7:0] message_slot;
  logic [3:0] message_status;
  logic hop_match;
  logic steering;

  // running the crc over the received crc leaves zero
  assign message_valid = rx_count_q == CountW'(BIL_MESSAGE_BITS) && rx_sync_q && rx_crc_q == '0;
  assign {message_role, message_hop, message_slot, message_status} = rx_payload_q;
  assign hop_match = {1'b0, message_hop} + 1'b1 == hop;
  assign steering = judge && message_valid && follower && !message_role && hop_match
                 && !rx_stale_q && rx_timed_q;

  // decision datapath
  wci_bil_step_e step_q;
  logic [2:0] shift_q;
  acc_t acc_q;
  acc_t divisor;
  acc_t error;
  logic above;
  logic coarse_due;
  logic quotient_bit;

  logic locked_q;
  logic [7:0] run_q;
  logic saturated_q;
  word_t phase_q;
  word_t freq_q;
  word_t integral_q;
  word_t sum_q;

  assign divisor = step_q == BIL_STEP_DIVIDE ? acc_t'(CYCLES_PER_SAMPLE) <<< shift_q
                 : period <<< shift_q;
  assign above = acc_q >= divisor;
  assign error = acc_q >= (period >>> 1) ? acc_q - period : acc_q;
  assign coarse_due = !locked_q && (error > CoarseLimit || error < -CoarseLimit);
  assign quotient_bit = step_q == BIL_STEP_DIVIDE && above;

  // loop gain, one shifter for both gains
  logic [4:0] gain_shift;
  logic signed [WordW+BIL_FREQ_FRAC-1:0] scaled_wide;
  logic signed [ScaledW-1:0] scaled;
  sum_t sum;
  logic sum_over;

  assign gain_shift  = step_q == BIL_STEP_PROPORTIONAL ? cfg_i.kp_shift : cfg_i.ki_shift;
  assign scaled_wide = $signed({phase_q, BIL_FREQ_FRAC'(0)}) >>> gain_shift;

  // Values past the scaled range are saturated to its ends. Their sum with the integral is still
  // beyond one cycle per sample, so the saturation flag and the clamp are unchanged.
  always_comb begin
    if (scaled_wide[WordW+BIL_FREQ_FRAC-1:ScaledW-1] == '0
        || scaled_wide[WordW+BIL_FREQ_FRAC-1:ScaledW-1] == '1) begin
      scaled = scaled_wide[ScaledW-1:0];
    end else begin
      scaled = {
        scaled_wide[WordW+BIL_FREQ_FRAC-1], {(ScaledW - 1) {!scaled_wide[WordW+BIL_FREQ_FRAC-1]}}
      };
    end
  end

  assign sum = sum_t'(integral_q) + sum_t'(scaled);
  assign sum_over = sum > WordLimit || sum < -WordLimit;

  // lock decision
  word_t magnitude;
  logic in_window;
  logic [7:0] run_next;

  assign magnitude = phase_q < 0 ? -phase_q : phase_q;
  assign in_window = magnitude <= word_t'(cfg_i.lock_window);
  assign run_next  = !in_window ? '0 : run_q == '1 ? run_q : run_q + 1'b1;

  // slots without a steering message
  logic [7:0] since_q;
  logic [7:0] since_next;
  logic slot_check;
  logic holdover;
  logic loss;
  logic decide_lock;

  assign since_next = since_q == '1 ? since_q : since_q + 1'b1;
  assign slot_check = tick_i.slot && role_on && !steering;
  assign holdover = slot_check && follower && {1'b0, since_next} >= holdover_count;
  assign loss = slot_check && locked_q && since_next >= loss_count;
  assign decide_lock = step_q == BIL_STEP_INTEGRAL;

  logic lock_event_q;
  logic unlock_event_q;
  logic coarse_q;
  logic [HOP_W-1:0] samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q         <= BIL_STEP_IDLE;
      shift_q        <= '0;
      locked_q       <= 1'b0;
      run_q          <= '0;
      phase_q        <= '0;
      freq_q         <= '0;
      integral_q     <= '0;
      since_q        <= '0;
      pending_q      <= 1'b0;
      lock_event_q   <= 1'b0;
      unlock_event_q <= 1'b0;
      coarse_q       <= 1'b0;
      samples_q      <= '0;
    end else if (restart) begin
      step_q         <= BIL_STEP_IDLE;
      shift_q        <= '0;
      locked_q       <= 1'b0;
      run_q          <= '0;
      phase_q        <= '0;
      freq_q         <= '0;
      integral_q     <= '0;
      since_q        <= '0;
      pending_q      <= 1'b0;
      lock_event_q   <= 1'b0;
      unlock_event_q <= 1'b0;
      coarse_q       <= 1'b0;
      samples_q      <= '0;
    end else begin
      lock_event_q   <= 1'b0;
      unlock_event_q <= 1'b0;
      coarse_q       <= 1'b0;

      if (tick_i.slot && timebase_i.coarse != '0) pending_q <= 1'b0;

      // holdover and loss of lock
      if (steering) begin
        since_q <= '0;
      end else if (tick_i.slot) begin
        since_q <= since_next;
      end
      if (holdover) freq_q <= integral_q;
      if (loss) begin
        locked_q       <= 1'b0;
        run_q          <= '0;
        unlock_event_q <= 1'b1;
      end

      unique case (step_q)
        BIL_STEP_IDLE: begin
          if (steering) step_q <= BIL_STEP_OFFSET;
        end
        BIL_STEP_OFFSET: begin
          shift_q <= 3'(BIL_WRAP_STEPS - 1);
          step_q  <= BIL_STEP_WRAP;
        end
        BIL_STEP_WRAP: begin
          shift_q <= shift_q - 1'b1;
          if (shift_q == '0) step_q <= BIL_STEP_FOLD;
        end
        BIL_STEP_FOLD: step_q <= BIL_STEP_ERROR;
        BIL_STEP_ERROR: begin
          phase_q <= word_t'(error);
          if (coarse_due) begin
            run_q     <= '0;
            shift_q   <= 3'(BIL_DIVIDE_STEPS - 1);
            samples_q <= '0;
            step_q    <= BIL_STEP_DIVIDE;
          end else begin
            step_q <= BIL_STEP_PROPORTIONAL;
          end
        end
        BIL_STEP_DIVIDE: begin
          shift_q   <= shift_q - 1'b1;
          samples_q <= {samples_q[HOP_W-2:0], quotient_bit};
          if (shift_q == '0) begin
            coarse_q  <= 1'b1;
            pending_q <= 1'b1;
            step_q    <= BIL_STEP_IDLE;
          end
        end
        BIL_STEP_PROPORTIONAL: begin
          freq_q <= clamp_word(sum);
          step_q <= BIL_STEP_INTEGRAL;
        end
        BIL_STEP_INTEGRAL: begin
          if (!saturated_q) integral_q <= clamp_word(sum);
          run_q  <= run_next;
          step_q <= BIL_STEP_IDLE;
        end
        default:       step_q <= BIL_STEP_IDLE;
      endcase

      if (decide_lock) begin
        if (!locked_q && run_next >= lock_count) begin
          locked_q     <= 1'b1;
          lock_event_q <= 1'b1;
        end else if (locked_q && magnitude > word_t'(cfg_i.unlock_window)) begin
          locked_q       <= 1'b0;
          run_q          <= '0;
          unlock_event_q <= 1'b1;
        end
      end
    end
  end

  // The accumulator holds the timestamp until the burst is judged, then the error on its way
  // through the offset, the wrap into one frame period and the division by a sample period.
  always_ff @(posedge clk_i) begin
    if (timestamp) begin
      acc_q <= acc_t'(position);
    end else if (steering) begin
      acc_q <= acc_q - acc_t'(cfg_i.latency) - ArrivalCycles;
    end else begin
      unique case (step_q)
        BIL_STEP_OFFSET: acc_q <= acc_q + (acc_t'(cfg_i.offset) <<< 5);
        BIL_STEP_WRAP: begin
          if (above) begin
            acc_q <= acc_q - divisor;
          end else if (acc_q < 0) begin
            acc_q <= acc_q + divisor;
          end
        end
        BIL_STEP_FOLD: begin
          if (acc_q < 0) acc_q <= acc_q + period;
        end
        BIL_STEP_ERROR: acc_q <= acc_q + CoarseLimit;
        BIL_STEP_DIVIDE: begin
          if (above) acc_q <= acc_q - divisor;
        end
        default: ;
      endcase
    end
    if (step_q == BIL_STEP_PROPORTIONAL) saturated_q <= sum_over;
  end

  // fine corrections
  logic fine_q;
  logic lengthen_q;
  logic signed [WordW:0] sum_phase;

  assign sum_phase = {sum_q[WordW-1], sum_q} + {freq_q[WordW-1], freq_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q      <= '0;
      fine_q     <= 1'b0;
      lengthen_q <= 1'b0;
    end else if (restart) begin
      sum_q      <= '0;
      fine_q     <= 1'b0;
      lengthen_q <= 1'b0;
    end else begin
      fine_q <= 1'b0;
      if (tick_i.sample && follower) begin
        if (sum_phase >= (WordW + 1)'(WordLimit)) begin
          sum_q      <= word_t'(sum_phase - (WordW + 1)'(WordLimit));
          fine_q     <= 1'b1;
          lengthen_q <= 1'b1;
        end else if (sum_phase <= -(WordW + 1)'(WordLimit)) begin
          sum_q      <= word_t'(sum_phase + (WordW + 1)'(WordLimit));
          fine_q     <= 1'b1;
          lengthen_q <= 1'b0;
        end else begin
          sum_q <= word_t'(sum_phase);
        end
      end
    end
  end

  assign steer_o = '{fine: fine_q, lengthen: lengthen_q, coarse: coarse_q, samples: samples_q};

  // peer record and message events
  wci_bil_peer_t peer_q;
  logic conflict_event_q;
  logic mismatch_event_q;
  logic discard_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_q           <= '0;
      conflict_event_q <= 1'b0;
      mismatch_event_q <= 1'b0;
      discard_event_q  <= 1'b0;
    end else if (restart) begin
      peer_q           <= '0;
      conflict_event_q <= 1'b0;
      mismatch_event_q <= 1'b0;
      discard_event_q  <= 1'b0;
    end else begin
      conflict_event_q <= judge && message_valid && message_role == follower;
      mismatch_event_q <= judge && message_valid && !hop_match;
      discard_event_q  <= judge && !message_valid;
      if (judge && message_valid) begin
        peer_q <= '{
            valid: 1'b1,
            role: message_role,
            hop: {1'b0, message_hop} + 1'b1,
            slot: message_slot,
            status: message_status
        };
      end
    end
  end

  // message opportunities
  logic [7:0] countdown_q;
  logic [7:0] slot_count_q;
  logic sent_last_q;
  logic tx_wait_q;
  logic tx_active_q;
  logic opportunity;
  logic send;

  assign opportunity = tick_i.slot && role_on && countdown_q == '0;
  assign send = opportunity && !tx_wait_q && !tx_active_q
             && !(follower && !locked_q && sent_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      countdown_q  <= '0;
      slot_count_q <= '0;
      sent_last_q  <= 1'b0;
    end else if (restart) begin
      countdown_q  <= '0;
      slot_count_q <= '0;
      sent_last_q  <= 1'b0;
    end else if (tick_i.slot && role_on) begin
      countdown_q  <= countdown_q == '0 ? interval - 1'b1 : countdown_q - 1'b1;
      slot_count_q <= slot_count_q + 1'b1;
      if (opportunity) sent_last_q <= send;
    end
  end

  // start tick of the follower, half a frame period from its slot less the clamped offset
  typedef logic signed [16:0] ticks_t;

  localparam ticks_t StartEarliest = ticks_t'(BIL_TX_DELAY_TICKS + 1);

  ticks_t start_raw;
  ticks_t start_latest;
  logic [WaitW-1:0] start_ticks;

  assign start_raw = ticks_t'(BIL_TX_DELAY_TICKS) + ticks_t'(half_ticks) - ticks_t'(cfg_i.offset);
  assign start_latest = ticks_t'(BIL_TX_DELAY_TICKS - 1) + ticks_t'({half_ticks, 1'b0});

  always_comb begin
    if (!follower) begin
      start_ticks = WaitW'(BIL_TX_DELAY_TICKS);
    end else if (start_raw < StartEarliest) begin
      start_ticks = WaitW'(StartEarliest);
    end else if (start_raw > start_latest) begin
      start_ticks = WaitW'(start_latest);
    end else begin
      start_ticks = WaitW'(start_raw);
    end
  end

  // transmitter
  logic [WaitW-1:0] tx_wait_count_q;
  logic [CountW-1:0] tx_index_q;
  logic [CountW-1:0] tx_index_next;
  logic [BIL_PAYLOAD_BITS-1:0] tx_shift_q;
  logic [15:0] tx_crc_q;
  logic tx_q;
  logic tx_start;
  logic tx_strobe;

  assign tx_start = tick_i.link_bit && tx_wait_q && tx_wait_count_q == '0;
  assign tx_strobe = tick_i.link_bit && tx_active_q;
  assign tx_index_next = tx_index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_wait_q       <= 1'b0;
      tx_wait_count_q <= '0;
      tx_active_q     <= 1'b0;
      tx_index_q      <= '0;
      tx_q            <= 1'b0;
    end else if (restart) begin
      tx_wait_q       <= 1'b0;
      tx_wait_count_q <= '0;
      tx_active_q     <= 1'b0;
      tx_index_q      <= '0;
      tx_q            <= 1'b0;
    end else if (send) begin
      tx_wait_q       <= 1'b1;
      tx_wait_count_q <= start_ticks - 1'b1;
    end else if (tx_start) begin
      tx_wait_q   <= 1'b0;
      tx_active_q <= 1'b1;
      tx_index_q  <= '0;
      tx_q        <= BIL_SYNC[BIL_SYNC_BITS-1];
    end else if (tick_i.link_bit && tx_wait_q) begin
      tx_wait_count_q <= tx_wait_count_q - 1'b1;
    end else if (tx_strobe) begin
      tx_index_q <= tx_index_next;
      if (tx_index_q == CountW'(BIL_MESSAGE_BITS - 1)) begin
        tx_active_q <= 1'b0;
        tx_q        <= 1'b0;
      end else if (tx_index_next < CountW'(BIL_SYNC_BITS)) begin
        tx_q <= BIL_SYNC[3'(BIL_SYNC_BITS-1)-tx_index_next[2:0]];
      end else if (tx_index_next < CountW'(BIL_SYNC_BITS + BIL_PAYLOAD_BITS)) begin
        tx_q <= tx_shift_q[BIL_PAYLOAD_BITS-1];
      end else begin
        tx_q <= tx_crc_q[15];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      tx_shift_q <= {
        follower,
        5'(hop - 1'b1),
        slot_count_q,
        locked_q,
        stim_status_i.lockout,
        stim_status_i.stimulating,
        tick_i.asleep
      };
    end
    if (tx_start) begin
      tx_crc_q <= CRC_INIT;
    end else if (tx_strobe) begin
      if (tx_index_next >= CountW'(BIL_SYNC_BITS)
          && tx_index_next < CountW'(BIL_SYNC_BITS + BIL_PAYLOAD_BITS)) begin
        tx_shift_q <= {tx_shift_q[BIL_PAYLOAD_BITS-2:0], 1'b0};
        tx_crc_q   <= crc_step(tx_crc_q, tx_shift_q[BIL_PAYLOAD_BITS-1]);
      end else if (tx_index_next >= CountW'(BIL_SYNC_BITS + BIL_PAYLOAD_BITS)) begin
        tx_crc_q <= {tx_crc_q[14:0], 1'b0};
      end
    end
  end

  assign bin_tx_o = tx_q;
  assign bin_active_o = tx_active_q;

  assign status_o = '{
          locked: locked_q,
          lock_event: lock_event_q,
          unlock_event: unlock_event_q,
          conflict_event: conflict_event_q,
          mismatch_event: mismatch_event_q,
          discard_event: discard_event_q,
          phase_error: phase_q,
          freq: freq_q,
          peer: peer_q
      };

  // clock enable
  logic pulse_high;

  assign pulse_high = fine_q || coarse_q || lock_event_q || unlock_event_q || conflict_event_q
                   || mismatch_event_q || discard_event_q;
  assign busy_o = (tick_i.commit && (role_on || role_next != BIL_ROLE_OFF))
               || (role_on && (tick_i.sample || tick_i.slot || bin_bit_i.valid
                   || (tick_i.link_bit && (rx_open_q || tx_wait_q || tx_active_q))))
               || step_q != BIL_STEP_IDLE || pulse_high;

  logic unused_inputs;
  assign unused_inputs = ^{tick_i.pdm, tick_i.tdm_bit, tick_i.boundary, tick_i.frame_start,
                           tick_i.slot_frame, tick_i.wake, tick_i.frame_id,
                           stim_status_i.violation_event, cfg_i.reserved_w0, cfg_i.reserved_w2,
                           cfg_i.reserved_w2b, period_ticks[0]};

  // corrections
  `WCI_ASSERT_NEVER(steer_role_a, (steer_o.fine || steer_o.coarse) && !follower, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(steer_both_a, steer_o.fine && steer_o.coarse, clk_i, rst_ni)
  `WCI_ASSERT(coarse_range_a, !steer_o.coarse || (steer_o.samples != '0 && steer_o.samples < hop),
              clk_i, rst_ni)
  `WCI_ASSERT(freq_range_a, freq_q <= word_t'(WordLimit) && freq_q >= -word_t'(WordLimit), clk_i,
              rst_ni)
  `WCI_ASSERT(integral_range_a,
              integral_q <= word_t'(WordLimit) && integral_q >= -word_t'(WordLimit), clk_i, rst_ni)
  `WCI_ASSERT(sum_range_a, sum_q < word_t'(WordLimit) && sum_q > -word_t'(WordLimit), clk_i, rst_ni)
  `WCI_ASSERT(hop_range_a, !role_on || (hop >= HOP_W'(HOP_MIN) && hop <= HOP_W'(HOP_MAX)), clk_i,
              rst_ni)

  // the decision fits between two link ticks, so no tick, sample, slot or commit meets it
  `WCI_ASSERT_NEVER(decision_in_tick_a, tick_i.link_bit && step_q != BIL_STEP_IDLE, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(timestamp_in_decision_a, timestamp && step_q != BIL_STEP_IDLE, clk_i, rst_ni)
  `WCI_ASSERT(wrap_result_a, step_q != BIL_STEP_ERROR || (acc_q >= 0 && acc_q < period), clk_i,
              rst_ni)

  // messages
  `WCI_ASSERT_NEVER(tx_idle_low_a, bin_tx_o && !bin_active_o, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(tx_role_off_a, (bin_active_o || tx_wait_q) && !role_on, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(send_while_busy_a, send && (tx_wait_q || tx_active_q), clk_i, rst_ni)
  `WCI_ASSERT_NEVER(leader_locked_a, locked_q && !follower, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(outputs_known_a, {bin_tx_o, bin_active_o, steer_o, busy_o}, clk_i, rst_ni)

`ifndef SYNTHESIS
  // request spacing and message length, counted apart from the design
  logic fine_seen_q;
  logic coarse_seen_q;
  logic active_before_q;
  logic restart_before_q;
  logic [6:0] active_ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_seen_q      <= 1'b0;
      coarse_seen_q    <= 1'b0;
      active_before_q  <= 1'b0;
      restart_before_q <= 1'b0;
      active_ticks_q   <= '0;
    end else begin
      if (tick_i.sample) begin
        fine_seen_q   <= 1'b0;
        coarse_seen_q <= 1'b0;
      end
      if (steer_o.fine) fine_seen_q <= 1'b1;
      if (steer_o.coarse) coarse_seen_q <= 1'b1;
      active_before_q  <= bin_active_o;
      restart_before_q <= restart;
      if (!bin_active_o) begin
        active_ticks_q <= '0;
      end else if (tick_i.link_bit) begin
        active_ticks_q <= active_ticks_q + 1'b1;
      end
    end
  end

  `WCI_ASSERT_NEVER(fine_once_a, steer_o.fine && fine_seen_q, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(coarse_once_a, steer_o.coarse && coarse_seen_q, clk_i, rst_ni)
  `WCI_ASSERT(
      active_length_a,
      !active_before_q || bin_active_o || restart_before_q || active_ticks_q == 7'(BIL_MESSAGE_BITS),
      clk_i, rst_ni)
  `WCI_ASSERT(active_bound_a, active_ticks_q <= 7'(BIL_MESSAGE_BITS), clk_i, rst_ni)
`endif

  `WCI_COVER(lock_c, status_o.lock_event, clk_i, rst_ni)
  `WCI_COVER(unlock_c, status_o.unlock_event, clk_i, rst_ni)
  `WCI_COVER(coarse_c, steer_o.coarse, clk_i, rst_ni)
  `WCI_COVER(saturation_c, step_q == BIL_STEP_PROPORTIONAL && sum_over, clk_i, rst_ni)
  `WCI_COVER(holdover_c, holdover && freq_q != integral_q, clk_i, rst_ni)
  `WCI_COVER(loss_c, loss, clk_i, rst_ni)
  `WCI_COVER(stale_c,
             judge && message_valid && follower && !message_role && hop_match && rx_stale_q, clk_i,
             rst_ni)
  `WCI_COVER(skip_c, opportunity && !send, clk_i, rst_ni)

endmodule
