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

  // state of each block, with its value after reset and after a role change
  typedef struct packed {
    logic [PositionW-1:0] base;
    logic valid;
  } grid_t;

  typedef struct packed {
    logic open;
    logic [1:0] gap;
    logic [CountW-1:0] count;
  } burst_t;

  typedef struct packed {
    wci_bil_step_e step;
    logic [2:0] shift;
    logic locked;
    logic [7:0] run;
    logic settled;
    word_t phase;
    word_t freq;
    word_t integral;
    logic [7:0] since;
    logic pending;
    logic lock_event;
    logic unlock_event;
    logic coarse;
    logic [HOP_W-1:0] samples;
  } loop_t;

  typedef struct packed {
    word_t accumulator;
    logic  request;
    logic  lengthen;
  } fine_t;

  typedef struct packed {
    wci_bil_peer_t record;
    logic conflict_event;
    logic mismatch_event;
    logic discard_event;
  } peer_state_t;

  typedef struct packed {
    logic [7:0] countdown;
    logic [7:0] slot_count;
    logic sent_last;
  } schedule_t;

  typedef struct packed {
    logic waiting;
    logic [WaitW-1:0] wait_count;
    logic active;
    logic [CountW-1:0] index;
    logic data;
  } tx_t;

  localparam grid_t GridReset = '{base: SlotBase, valid: 1'b0};
  localparam burst_t BurstReset = '0;
  localparam loop_t LoopReset = '{step: BIL_STEP_IDLE, default: '0};
  localparam fine_t FineReset = '0;
  localparam peer_state_t PeerReset = '0;
  localparam schedule_t ScheduleReset = '0;
  localparam tx_t TxReset = '0;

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
  grid_t grid_q;
  grid_t grid_d;
  logic [PositionW-1:0] position;

  assign position = (tick_i.slot ? SlotBase : grid_q.base)
                  + (tick_i.sample ? PositionW'(CYCLES_PER_SAMPLE) : PositionW'(timebase_i.cycle));

  always_comb begin
    grid_d = grid_q;
    if (restart) begin
      grid_d = GridReset;
    end else if (tick_i.slot) begin
      grid_d.base  = SlotBase;
      grid_d.valid = 1'b1;
    end else if (tick_i.sample) begin
      grid_d.base = position;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_q <= GridReset;
    end else begin
      grid_q <= grid_d;
    end
  end

  // loop state and the coarse step in flight
  loop_t loop_q;
  loop_t loop_d;
  logic  pending;

  // the slot that carries the step already starts the new grid
  assign pending = loop_q.pending && !(tick_i.slot && timebase_i.coarse != '0);

  // receiver
  burst_t burst_q;
  burst_t burst_d;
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
  assign rx_index = burst_q.open ? burst_q.count : '0;
  assign timestamp = rx_bit && rx_index == CountW'(BIL_SYNC_BITS - 1);

  // a bit in the third tick still belongs to the open burst
  assign judge = burst_q.open && tick_i.link_bit && !bin_bit_i.valid
              && burst_q.gap == 2'(BIL_GAP_TICKS - 1);

  always_comb begin
    burst_d = burst_q;
    if (restart) begin
      burst_d = BurstReset;
    end else if (rx_bit) begin
      burst_d.open  = 1'b1;
      burst_d.gap   = '0;
      burst_d.count = rx_index == '1 ? rx_index : rx_index + 1'b1;
    end else if (judge) begin
      burst_d.open = 1'b0;
    end else if (burst_q.open && tick_i.link_bit) begin
      burst_d.gap = burst_q.gap + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= BurstReset;
    end else begin
      burst_q <= burst_d;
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
      rx_timed_q <= grid_q.valid || tick_i.slot;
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
  assign message_valid = burst_q.count == CountW'(BIL_MESSAGE_BITS) && rx_sync_q && rx_crc_q == '0;
  assign {message_role, message_hop, message_slot, message_status} = rx_payload_q;
  assign hop_match = {1'b0, message_hop} + 1'b1 == hop;
  assign steering = judge && message_valid && follower && !message_role && hop_match
                 && !rx_stale_q && rx_timed_q;

  // decision datapath
  acc_t acc_q;
  acc_t divisor;
  acc_t error;
  logic above;
  logic coarse_due;
  logic quotient_bit;

  logic saturated_q;

  assign divisor = loop_q.step == BIL_STEP_DIVIDE ? acc_t'(CYCLES_PER_SAMPLE) <<< loop_q.shift
                 : period <<< loop_q.shift;
  assign above = acc_q >= divisor;
  assign error = acc_q >= (period >>> 1) ? acc_q - period : acc_q;
  assign coarse_due = !loop_q.locked && (error > CoarseLimit || error < -CoarseLimit);

  // swing from the previous steering error
  typedef logic signed [WordW:0] swing_t;

  swing_t swing;
  swing_t settle_limit;
  logic   settled;

  assign swing = swing_t'(error) - swing_t'(loop_q.phase);
  assign settle_limit = swing_t'({1'b0, cfg_i.settle_window});
  assign settled = swing <= settle_limit && swing >= -settle_limit;
  assign quotient_bit = loop_q.step == BIL_STEP_DIVIDE && above;

  // loop gain, one shifter for both gains
  logic [4:0] gain_shift;
  logic signed [WordW+BIL_FREQ_FRAC-1:0] scaled_wide;
  logic signed [ScaledW-1:0] scaled;
  sum_t sum;
  logic sum_over;

  assign gain_shift  = loop_q.step == BIL_STEP_PROPORTIONAL ? cfg_i.kp_shift : cfg_i.ki_shift;
  assign scaled_wide = $signed({loop_q.phase, BIL_FREQ_FRAC'(0)}) >>> gain_shift;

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

  assign sum = sum_t'(loop_q.integral) + sum_t'(scaled);
  assign sum_over = sum > WordLimit || sum < -WordLimit;

  // lock decision
  word_t magnitude;
  logic in_window;
  logic run_counts;
  logic [7:0] run_next;

  assign magnitude  = loop_q.phase < 0 ? -loop_q.phase : loop_q.phase;
  assign in_window  = magnitude <= word_t'(cfg_i.lock_window);
  assign run_counts = in_window && loop_q.settled;
  assign run_next   = !run_counts ? '0 : loop_q.run == '1 ? loop_q.run : loop_q.run + 1'b1;

  // slots without a steering message
  logic [7:0] since_next;
  logic slot_check;
  logic holdover;
  logic loss;
  logic decide_lock;

  assign since_next = loop_q.since == '1 ? loop_q.since : loop_q.since + 1'b1;
  assign slot_check = tick_i.slot && role_on && !steering;
  assign holdover = slot_check && follower && {1'b0, since_next} >= holdover_count;
  assign loss = slot_check && loop_q.locked && since_next >= loss_count;
  assign decide_lock = loop_q.step == BIL_STEP_INTEGRAL;

  always_comb begin
    loop_d = loop_q;
    if (restart) begin
      loop_d = LoopReset;
    end else begin
      loop_d.lock_event   = 1'b0;
      loop_d.unlock_event = 1'b0;
      loop_d.coarse       = 1'b0;

      if (tick_i.slot && timebase_i.coarse != '0) loop_d.pending = 1'b0;

      // holdover and loss of lock
      if (steering) begin
        loop_d.since = '0;
      end else if (tick_i.slot) begin
        loop_d.since = since_next;
      end
      if (holdover) loop_d.freq = loop_q.integral;
      if (loss) begin
        loop_d.locked       = 1'b0;
        loop_d.run          = '0;
        loop_d.unlock_event = 1'b1;
      end

      unique case (loop_q.step)
        BIL_STEP_IDLE: begin
          if (steering) loop_d.step = BIL_STEP_OFFSET;
        end
        BIL_STEP_OFFSET: begin
          loop_d.shift = 3'(BIL_WRAP_STEPS - 1);
          loop_d.step  = BIL_STEP_WRAP;
        end
        BIL_STEP_WRAP: begin
          loop_d.shift = loop_q.shift - 1'b1;
          if (loop_q.shift == '0) loop_d.step = BIL_STEP_FOLD;
        end
        BIL_STEP_FOLD: loop_d.step = BIL_STEP_ERROR;
        BIL_STEP_ERROR: begin
          loop_d.phase   = word_t'(error);
          loop_d.settled = settled;
          if (coarse_due) begin
            loop_d.run     = '0;
            loop_d.shift   = 3'(BIL_DIVIDE_STEPS - 1);
            loop_d.samples = '0;
            loop_d.step    = BIL_STEP_DIVIDE;
          end else begin
            loop_d.step = BIL_STEP_PROPORTIONAL;
          end
        end
        BIL_STEP_DIVIDE: begin
          loop_d.shift   = loop_q.shift - 1'b1;
          loop_d.samples = {loop_q.samples[HOP_W-2:0], quotient_bit};
          if (loop_q.shift == '0) begin
            loop_d.coarse  = 1'b1;
            loop_d.pending = 1'b1;
            loop_d.step    = BIL_STEP_IDLE;
          end
        end
        BIL_STEP_PROPORTIONAL: begin
          loop_d.freq = clamp_word(sum);
          loop_d.step = BIL_STEP_INTEGRAL;
        end
        BIL_STEP_INTEGRAL: begin
          if (!saturated_q) loop_d.integral = clamp_word(sum);
          loop_d.run  = run_next;
          loop_d.step = BIL_STEP_IDLE;
        end
        default:       loop_d.step = BIL_STEP_IDLE;
      endcase

      if (decide_lock) begin
        if (!loop_q.locked && run_next >= lock_count) begin
          loop_d.locked     = 1'b1;
          loop_d.lock_event = 1'b1;
        end else if (loop_q.locked && magnitude > word_t'(cfg_i.unlock_window)) begin
          loop_d.locked       = 1'b0;
          loop_d.run          = '0;
          loop_d.unlock_event = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q <= LoopReset;
    end else begin
      loop_q <= loop_d;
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
      unique case (loop_q.step)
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
    if (loop_q.step == BIL_STEP_PROPORTIONAL) saturated_q <= sum_over;
  end

  // fine corrections
  fine_t fine_q;
  fine_t fine_d;
  logic signed [WordW:0] sum_phase;

  assign sum_phase = {fine_q.accumulator[WordW-1], fine_q.accumulator}
                   + {loop_q.freq[WordW-1], loop_q.freq};

  always_comb begin
    fine_d = fine_q;
    if (restart) begin
      fine_d = FineReset;
    end else begin
      fine_d.request = 1'b0;
      if (tick_i.sample && follower) begin
        if (sum_phase >= (WordW + 1)'(WordLimit)) begin
          fine_d.accumulator = word_t'(sum_phase - (WordW + 1)'(WordLimit));
          fine_d.request     = 1'b1;
          fine_d.lengthen    = 1'b1;
        end else if (sum_phase <= -(WordW + 1)'(WordLimit)) begin
          fine_d.accumulator = word_t'(sum_phase + (WordW + 1)'(WordLimit));
          fine_d.request     = 1'b1;
          fine_d.lengthen    = 1'b0;
        end else begin
          fine_d.accumulator = word_t'(sum_phase);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_q <= FineReset;
    end else begin
      fine_q <= fine_d;
    end
  end

  assign steer_o = '{
          fine: fine_q.request,
          lengthen: fine_q.lengthen,
          coarse: loop_q.coarse,
          samples: loop_q.samples
      };

  // peer record and message events
  peer_state_t peer_q;
  peer_state_t peer_d;

  always_comb begin
    peer_d = peer_q;
    if (restart) begin
      peer_d = PeerReset;
    end else begin
      peer_d.conflict_event = judge && message_valid && message_role == follower;
      peer_d.mismatch_event = judge && message_valid && !hop_match;
      peer_d.discard_event  = judge && !message_valid;
      if (judge && message_valid) begin
        peer_d.record = '{
            valid: 1'b1,
            role: message_role,
            hop: {1'b0, message_hop} + 1'b1,
            slot: message_slot,
            status: message_status
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_q <= PeerReset;
    end else begin
      peer_q <= peer_d;
    end
  end

  // message opportunities
  schedule_t schedule_q;
  schedule_t schedule_d;
  tx_t tx_q;
  tx_t tx_d;
  logic opportunity;
  logic send;

  assign opportunity = tick_i.slot && role_on && schedule_q.countdown == '0;
  assign send = opportunity && !tx_q.waiting && !tx_q.active
             && !(follower && !loop_q.locked && schedule_q.sent_last);

  always_comb begin
    schedule_d = schedule_q;
    if (restart) begin
      schedule_d = ScheduleReset;
    end else if (tick_i.slot && role_on) begin
      schedule_d.countdown  = schedule_q.countdown == '0 ? interval - 1'b1
                            : schedule_q.countdown - 1'b1;
      schedule_d.slot_count = schedule_q.slot_count + 1'b1;
      if (opportunity) schedule_d.sent_last = send;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      schedule_q <= ScheduleReset;
    end else begin
      schedule_q <= schedule_d;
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
  logic [CountW-1:0] tx_index_next;
  logic [BIL_PAYLOAD_BITS-1:0] tx_shift_q;
  logic [15:0] tx_crc_q;
  logic tx_start;
  logic tx_strobe;

  assign tx_start = tick_i.link_bit && tx_q.waiting && tx_q.wait_count == '0;
  assign tx_strobe = tick_i.link_bit && tx_q.active;
  assign tx_index_next = tx_q.index + 1'b1;

  always_comb begin
    tx_d = tx_q;
    if (restart) begin
      tx_d = TxReset;
    end else if (send) begin
      tx_d.waiting    = 1'b1;
      tx_d.wait_count = start_ticks - 1'b1;
    end else if (tx_start) begin
      tx_d.waiting = 1'b0;
      tx_d.active  = 1'b1;
      tx_d.index   = '0;
      tx_d.data    = BIL_SYNC[BIL_SYNC_BITS-1];
    end else if (tick_i.link_bit && tx_q.waiting) begin
      tx_d.wait_count = tx_q.wait_count - 1'b1;
    end else if (tx_strobe) begin
      tx_d.index = tx_index_next;
      if (tx_q.index == CountW'(BIL_MESSAGE_BITS - 1)) begin
        tx_d.active = 1'b0;
        tx_d.data   = 1'b0;
      end else if (tx_index_next < CountW'(BIL_SYNC_BITS)) begin
        tx_d.data = BIL_SYNC[3'(BIL_SYNC_BITS-1)-tx_index_next[2:0]];
      end else if (tx_index_next < CountW'(BIL_SYNC_BITS + BIL_PAYLOAD_BITS)) begin
        tx_d.data = tx_shift_q[BIL_PAYLOAD_BITS-1];
      end else begin
        tx_d.data = tx_crc_q[15];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_q <= TxReset;
    end else begin
      tx_q <= tx_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      tx_shift_q <= {
        follower,
        5'(hop - 1'b1),
        schedule_q.slot_count,
        loop_q.locked,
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

  assign bin_tx_o = tx_q.data;
  assign bin_active_o = tx_q.active;

  assign status_o = '{
          locked: loop_q.locked,
          lock_event: loop_q.lock_event,
          unlock_event: loop_q.unlock_event,
          conflict_event: peer_q.conflict_event,
          mismatch_event: peer_q.mismatch_event,
          discard_event: peer_q.discard_event,
          phase_error: loop_q.phase,
          freq: loop_q.freq,
          peer: peer_q.record
      };

  // clock enable
  logic pulse_high;

  assign pulse_high = fine_q.request || loop_q.coarse || loop_q.lock_event || loop_q.unlock_event
                   || peer_q.conflict_event || peer_q.mismatch_event || peer_q.discard_event;
  assign busy_o = (tick_i.commit && (role_on || role_next != BIL_ROLE_OFF))
               || (role_on && (tick_i.sample || tick_i.slot || bin_bit_i.valid
                   || (tick_i.link_bit && (burst_q.open || tx_q.waiting || tx_q.active))))
               || loop_q.step != BIL_STEP_IDLE || pulse_high;

  logic unused_inputs;
  assign unused_inputs = ^{tick_i.pdm, tick_i.tdm_bit, tick_i.boundary, tick_i.frame_start,
                           tick_i.slot_frame, tick_i.wake, tick_i.frame_id,
                           stim_status_i.violation_event, cfg_i.reserved_w0, cfg_i.reserved_w2,
                           cfg_i.reserved_w2b, cfg_i.reserved_w3, period_ticks[0]};

  // corrections
  `WCI_ASSERT_NEVER(steer_role_a, (steer_o.fine || steer_o.coarse) && !follower, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(steer_both_a, steer_o.fine && steer_o.coarse, clk_i, rst_ni)
  `WCI_ASSERT(coarse_range_a, !steer_o.coarse || (steer_o.samples != '0 && steer_o.samples < hop),
              clk_i, rst_ni)
  `WCI_ASSERT(freq_range_a, loop_q.freq <= word_t'(WordLimit) && loop_q.freq >= -word_t'(WordLimit),
              clk_i, rst_ni)
  `WCI_ASSERT(integral_range_a,
              loop_q.integral <= word_t'(WordLimit) && loop_q.integral >= -word_t'(WordLimit),
              clk_i, rst_ni)
  `WCI_ASSERT(sum_range_a,
              fine_q.accumulator < word_t'(WordLimit) && fine_q.accumulator > -word_t'(WordLimit),
              clk_i, rst_ni)
  `WCI_ASSERT(hop_range_a, !role_on || (hop >= HOP_W'(HOP_MIN) && hop <= HOP_W'(HOP_MAX)), clk_i,
              rst_ni)

  // the decision fits between two link ticks, so no tick, sample, slot or commit meets it
  `WCI_ASSERT_NEVER(decision_in_tick_a, tick_i.link_bit && loop_q.step != BIL_STEP_IDLE, clk_i,
                    rst_ni)
  `WCI_ASSERT_NEVER(timestamp_in_decision_a, timestamp && loop_q.step != BIL_STEP_IDLE, clk_i,
                    rst_ni)
  `WCI_ASSERT(wrap_result_a, loop_q.step != BIL_STEP_ERROR || (acc_q >= 0 && acc_q < period),
              clk_i, rst_ni)

  // messages
  `WCI_ASSERT_NEVER(tx_idle_low_a, bin_tx_o && !bin_active_o, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(tx_role_off_a, (bin_active_o || tx_q.waiting) && !role_on, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(send_while_busy_a, send && (tx_q.waiting || tx_q.active), clk_i, rst_ni)
  `WCI_ASSERT_NEVER(leader_locked_a, loop_q.locked && !follower, clk_i, rst_ni)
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
  // W at either end of its range
  logic freq_limit;
  assign freq_limit = loop_q.freq == word_t'(WordLimit) || loop_q.freq == -word_t'(WordLimit);
`endif

  `WCI_COVER(lock_c, status_o.lock_event, clk_i, rst_ni)
  `WCI_COVER(unlock_c, status_o.unlock_event, clk_i, rst_ni)
  `WCI_COVER(coarse_c, steer_o.coarse, clk_i, rst_ni)
  `WCI_COVER(saturation_c, loop_q.step == BIL_STEP_PROPORTIONAL && sum_over, clk_i, rst_ni)
  `WCI_COVER(holdover_c, holdover && loop_q.freq != loop_q.integral, clk_i, rst_ni)
  `WCI_COVER(holdover_saturated_c, holdover && freq_limit && loop_q.integral != loop_q.freq, clk_i,
             rst_ni)
  `WCI_COVER(settle_reject_c, decide_lock && in_window && !loop_q.settled, clk_i, rst_ni)
  `WCI_COVER(loss_c, loss, clk_i, rst_ni)
  `WCI_COVER(stale_c,
             judge && message_valid && follower && !message_role && hop_match && rx_stale_q, clk_i,
             rst_ni)
  `WCI_COVER(skip_c, opportunity && !send, clk_i, rst_ni)

endmodule
