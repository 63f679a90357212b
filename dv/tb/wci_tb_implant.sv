module wci_tb_implant #(
    parameter string       SIDE        = "",
    parameter int unsigned ELECTRODES  = 22,
    parameter int unsigned SPACING_MIN = 63,
    parameter bit          TICK_GRID   = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        sync_rst_ni,
    input  logic        link_bit_i,
    input  logic        link_data_i,
    input  logic        link_active_i,
    input  logic [31:0] fault_i,
    output logic        bt_strobe_o,
    output logic        bt_data_o
);

  import wci_tb_pkg::*;

  localparam int unsigned BitCycles = 32;
  localparam int unsigned HoldoffTicks = 8700;
  // Pulses on the two sides of a reset need not keep the minimum gap. The hold-off leaves at least this
  // many ticks from the end of a pulse sent before the reset to the start of any pulse after it.
  localparam int unsigned ResetGapTicks = 232;
  localparam int unsigned HeldMax = 512;
  localparam int unsigned RecordCycles = 40 * BitCycles;

  typedef struct {
    longint start;
    longint stop;
    int electrode;
    int unsigned segment;
  } pulse_t;

  // rules in force, set by the test program
  int unsigned min_gap = 0;
  int unsigned spacing = SPACING_MIN;
  int charge_limit[32];
  int unsigned width_allowed[$];

  // reset bookkeeping from the test program, release_cycle is set by the testbench
  bit expect_restart = 1'b1;
  longint release_cycle = 0;
  longint release_time = 0;

  // Without TICK_GRID the time is the cycle count and a frame's bits are 32 cycles apart from its
  // first cycle. With TICK_GRID it is the time on the link tick grid, in 32 parts of a tick. A tick
  // starts in a link_bit cycle of the block, so a tick lengthened or shortened by a fine correction
  // still counts as one tick and the pulse rules hold on the tick timeline. In reset the ticks are
  // counted every 32 cycles.
  longint unsigned own_cycle = 0;
  longint tick_count = 0;
  int unsigned phase = 0;
  longint now = 0;
  bit tick_known = 1'b0;
  logic sync_q = 1'b0;
  int unsigned tick_short = 0;
  int unsigned tick_long = 0;

  // back-telemetry answers
  int unsigned impedance[32];
  logic [31:0] compliance = '0;
  int unsigned answer_errors = 0;
  int unsigned answer_delay_ticks = 40;
  real answer_period_ns = 1000.37;
  bit answer_enable = 1'b1;
  logic [31:0] silent = '0;
  int unsigned answer_into_frame = 0;
  int unsigned answers = 0;

  int log_fd = 0;
  int unsigned frames = 0;
  int unsigned keepalives = 0;
  int unsigned records = 0;
  int unsigned bad_frames = 0;
  int unsigned seq_last = 0;
  bit seq_known = 1'b0;

  // pulses held, each with the count of resets before it was received
  pulse_t held[$];
  int unsigned segment = 0;
  bit receiving = 1'b0;
  logic active_q = 1'b0;
  longint frame_start = 0;
  bit bits[$];

  // cycles of the frame start and of the first record bit, logged when the time runs on the tick grid
  longint start_cycle = 0;
  longint record_cycle = -1;

  // fault bits while a frame is received, as the times at which they changed
  longint fault_cycle[$];
  logic [31:0] fault_value[$];

  wci_tb_bt u_bt (
      .strobe_o(bt_strobe_o),
      .data_o  (bt_data_o)
  );

  function automatic void fail(string message);
    if (SIDE == "") wci_tb_pkg::fail(message);
    else wci_tb_pkg::fail($sformatf("side %s cycle %0d: %s", SIDE, own_cycle, message));
  endfunction

  initial begin
    for (int e = 0; e < 32; e++) begin
      charge_limit[e] = -1;
      impedance[e] = 5000;
    end
  end

  function automatic int unsigned field(int unsigned position, int unsigned width);
    int unsigned value = 0;
    for (int unsigned i = 0; i < width; i++) value = (value << 1) | int'(bits[position+i]);
    return value;
  endfunction

  function automatic logic [15:0] crc16(int unsigned first, int unsigned count);
    logic [15:0] crc = 16'hFFFF;
    for (int unsigned i = first; i < first + count; i++) begin
      logic feedback;
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  function automatic string raw_hex();
    string text = "";
    for (int unsigned i = 0; i < bits.size(); i += 4) begin
      int unsigned nibble = 0;
      for (int unsigned k = 0; k < 4; k++) begin
        nibble = (nibble << 1) | ((i + k < bits.size()) ? int'(bits[i+k]) : 0);
      end
      text = {text, $sformatf("%h", nibble[3:0])};
    end
    return text;
  endfunction

  // one pulse on the absolute timeline, checked against every pulse still held
  function automatic void add_pulse(longint start, int unsigned width, int unsigned gap,
                                    int electrode);
    pulse_t pulse;
    pulse.start = start;
    pulse.stop = start + longint'(2 * width + gap) * BitCycles;
    pulse.electrode = electrode;
    pulse.segment = segment;
    foreach (held[i]) begin
      longint gap_cycles = longint'(min_gap) * BitCycles;
      longint spacing_cycles = longint'(spacing < SPACING_MIN ? SPACING_MIN : spacing) * BitCycles;
      longint reset_gap_cycles = longint'(ResetGapTicks) * BitCycles;
      if (held[i].segment != pulse.segment) begin
        if (pulse.start < held[i].stop + reset_gap_cycles) begin
          fail($sformatf(
               "implant: pulse at %0d on e%0d is %0d ticks after pulse %0d..%0d on e%0d before a reset, below %0d",
               pulse.start,
               electrode,
               (pulse.start - held[i].stop) / longint'(BitCycles),
               held[i].start,
               held[i].stop,
               held[i].electrode,
               ResetGapTicks
               ));
        end
      end else if (held[i].start <= pulse.start) begin
        if (pulse.start < held[i].stop + gap_cycles) begin
          fail($sformatf(
               "implant: pulse at %0d on e%0d overlaps or is within the gap of pulse %0d..%0d on e%0d",
               pulse.start,
               electrode,
               held[i].start,
               held[i].stop,
               held[i].electrode
               ));
        end
      end else if (held[i].start < pulse.stop + gap_cycles) begin
        fail($sformatf(
             "implant: pulse at %0d..%0d on e%0d overlaps later pulse at %0d",
             pulse.start,
             pulse.stop,
             electrode,
             held[i].start
             ));
      end
      if (pulse.start - held[i].start < spacing_cycles && held[i].start - pulse.start < spacing_cycles) begin
        fail($sformatf(
             "implant: pulse starts %0d and %0d closer than the spacing of %0d ticks",
             held[i].start,
             pulse.start,
             spacing
             ));
      end
    end
    held.push_back(pulse);
    while (held.size() > HeldMax) void'(held.pop_front());
  endfunction

  // true when the electrode's fault bit was clear in at least one cycle of [first, last]
  function automatic bit fault_clear_within(longint first, longint last, int unsigned electrode);
    logic [31:0] value = '0;
    foreach (fault_cycle[i]) begin
      if (fault_cycle[i] <= first) value = fault_value[i];
      else if (fault_cycle[i] <= last && !fault_value[i][electrode]) return 1'b1;
    end
    return !value[electrode];
  endfunction

  function automatic logic [15:0] crc16_of(bit data[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (data[i]) begin
      logic feedback;
      feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  // answer a telemetry request after a short turnaround, optionally with one bit flipped
  task automatic answer(int unsigned request, int unsigned window, int unsigned length);
    bit frame_bits[$];
    bit body[$];
    logic [55:0] fields;
    logic [15:0] crc;
    int flip;
    fields = {2'(request >> 5), 1'b0, 5'(request), 16'(impedance[request&31]), compliance};
    for (int i = 55; i >= 0; i--) body.push_back(fields[i]);
    crc = crc16_of(body);
    for (int i = 7; i >= 0; i--) frame_bits.push_back(bit'(8'hE2 >> i));
    foreach (body[i]) frame_bits.push_back(body[i]);
    for (int i = 15; i >= 0; i--) frame_bits.push_back(crc[i]);
    flip = -1;
    if (answer_errors > 0) begin
      answer_errors--;
      flip = 8 + 20;
    end
    if (log_fd != 0)
      $fdisplay(
          log_fd,
          "%0d answer %0d %0d %0d %0d",
          now,
          (request >> 5) & 3,
          request & 31,
          impedance[request&31],
          flip >= 0
      );
    answers++;
    if (answer_into_frame > 0) begin
      // the answer completes this many ticks into the next frame
      int unsigned answer_ticks = int'(80.0 * answer_period_ns / 500.0) + 3;
      repeat ((window - length + answer_into_frame - answer_ticks) * BitCycles) @(negedge clk_i);
    end else begin
      repeat (answer_delay_ticks * BitCycles) @(negedge clk_i);
    end
    u_bt.send(frame_bits, answer_period_ns, flip);
    // the answer ends between clock edges, where only the cycle count is up to date
    if (log_fd != 0)
      $fdisplay(log_fd, "%0d answer_end %0d %0d %0d %0d %0d", TICK_GRID ? now : longint'(own_cycle),
                fields[55:54], fields[52:48], fields[47:32], flip >= 0, fields[31:0]);
  endtask

  function automatic void decode();
    int unsigned count = bits.size();
    int unsigned position;
    int unsigned kind;
    int unsigned restart;
    int unsigned seq;
    int unsigned hop;
    int unsigned telemetry;
    int unsigned window;
    longint epoch;
    int unsigned record_count = 0;
    int unsigned first_width = 0;
    bit ok = 1'b1;
    logic [15:0] crc;

    if (count < 48) begin
      fail($sformatf("implant: frame of %0d bits at %0d is too short", count, frame_start));
      bad_frames++;
      if (log_fd != 0) $fdisplay(log_fd, "%0d bad short %s", frame_start, raw_hex());
      return;
    end
    if (field(0, 8) != 8'hA7) begin
      fail($sformatf("implant: sync 0x%02h at %0d", field(0, 8), frame_start));
      ok = 1'b0;
    end
    kind = field(8, 1);
    restart = field(9, 1);
    seq = field(10, 8);
    hop = field(18, 5) + 1;
    telemetry = field(23, 8);
    window = 125 * hop;
    epoch = frame_start + longint'(window) * BitCycles;

    // records up to the end bit
    position = 31;
    while (position < count && bits[position] == 1'b1) begin
      position += 40;
      record_count++;
    end
    if (position + 17 != count) begin
      fail($sformatf(
           "implant: frame at %0d has %0d bits, records and trailer give %0d",
           frame_start,
           count,
           position + 17
           ));
      bad_frames++;
      if (log_fd != 0) $fdisplay(log_fd, "%0d bad length %s", frame_start, raw_hex());
      return;
    end
    crc = crc16(8, position + 1 - 8);
    if (crc != 16'(field(position + 1, 16))) begin
      fail($sformatf(
           "implant: crc 0x%04h, expected 0x%04h in frame at %0d",
           field(
               position + 1, 16
           ),
           crc,
           frame_start
           ));
      ok = 1'b0;
    end
    if (!ok) begin
      bad_frames++;
      if (log_fd != 0) $fdisplay(log_fd, "%0d bad crc %s", frame_start, raw_hex());
      return;
    end

    // sequence and restart
    if (restart) begin
      if (!expect_restart)
        fail($sformatf("implant: restart flag without a reset at %0d", frame_start));
      if (seq != 0) fail($sformatf("implant: restart frame with sequence %0d", seq));
    end else begin
      if (expect_restart)
        fail($sformatf("implant: first frame after reset at %0d has no restart flag", frame_start));
      if (seq_known && seq != ((seq_last + 1) % 256)) begin
        fail($sformatf("implant: sequence %0d after %0d at %0d", seq, seq_last, frame_start));
      end
    end
    expect_restart = 1'b0;
    seq_last = seq;
    seq_known = 1'b1;
    frames++;
    if (hop < 4 || hop > 32) fail($sformatf("implant: hop %0d out of range", hop));
    if (count > window)
      fail($sformatf("implant: frame of %0d bits does not fit a window of %0d ticks", count, window
           ));
    if (kind == 0) begin
      keepalives++;
      if (record_count != 0)
        fail($sformatf("implant: keepalive at %0d carries records", frame_start));
    end
    if (log_fd != 0) begin
      $fdisplay(log_fd, "%0d frame %0d %0d %0d %0d %0d %0d %s", frame_start, kind, restart, seq,
                hop, telemetry, record_count, raw_hex());
      if (TICK_GRID) $fdisplay(log_fd, "%0d cycles %0d %0d", frame_start, start_cycle, record_cycle);
    end

    if (telemetry[7] && answer_enable && !silent[telemetry[4:0]]) begin
      fork
        answer(telemetry, window, count);
      join_none
    end

    // pulses of this frame
    for (int unsigned r = 0; r < record_count; r++) begin
      int unsigned base = 31 + 40 * r;
      int unsigned electrode = field(base + 1, 5);
      int unsigned width = field(base + 6, 8);
      int unsigned gap = field(base + 14, 6);
      int unsigned code = field(base + 20, 8);
      int unsigned offset = field(base + 28, 12);
      longint start = epoch + longint'(offset) * BitCycles;
      longint take_first;
      longint take_last;
      records++;
      if (r == 0) first_width = width;
      if (width != first_width)
        fail($sformatf(
             "implant: mixed phase widths %0d and %0d in frame at %0d",
             first_width,
             width,
             frame_start
             ));
      if (width_allowed.size() > 0) begin
        bit allowed = 1'b0;
        foreach (width_allowed[i]) if (width_allowed[i] == width) allowed = 1'b1;
        if (!allowed) fail($sformatf("implant: phase width %0d not configured", width));
      end
      if (width == 0) fail("implant: record with zero phase width");
      if (electrode >= ELECTRODES)
        fail($sformatf("implant: electrode %0d does not exist", electrode));
      if (offset >= window)
        fail($sformatf("implant: offset %0d not below P = %0d", offset, window));
      if (charge_limit[electrode] < 0) begin
        fail($sformatf("implant: pulse on e%0d with no charge limit configured", electrode));
      end else if (int'(code * width) > charge_limit[electrode]) begin
        fail($sformatf(
             "implant: charge %0d x %0d above the limit %0d of e%0d",
             code,
             width,
             charge_limit[electrode],
             electrode
             ));
      end
      if (epoch < release_of() + longint'(HoldoffTicks) * BitCycles) begin
        fail($sformatf(
             "implant: pulse in frame at %0d with epoch %0d ticks after release, inside the hold-off",
             frame_start,
             (epoch - release_of()) / BitCycles
             ));
      end
      // wci_link takes a record up to 40 ticks before its presence bit is loaded (the first record not
      // before the frame's take), so the record is legal if its fault bit was clear in any such cycle
      take_last  = frame_start + longint'(base) * BitCycles - 2;
      take_first = frame_start + longint'(base) * BitCycles - RecordCycles;
      if (take_first < frame_start + 1) take_first = frame_start + 1;
      if (!fault_clear_within(take_first, take_last, electrode)) begin
        fail($sformatf(
             "implant: record for e%0d serialized at %0d, faulted through cycles %0d to %0d",
             electrode,
             frame_start + longint'(base) * BitCycles,
             take_first,
             take_last
             ));
      end
      if (log_fd != 0) begin
        $fdisplay(log_fd, "%0d record %0d %0d %0d %0d %0d %0d", frame_start, electrode, width, gap,
                  code, offset, start);
      end
      add_pulse(start, width, gap, int'(electrode));
    end
  endfunction

  // A fall of the reset starts a new segment of the pulse timeline and drops the frame on the wire. The
  // bits received up to then must still start with the sync word, and the frame is neither counted nor
  // decoded.
  always @(negedge rst_ni) begin
    segment++;
    if (receiving) begin
      for (int unsigned i = 0; i < bits.size() && i < 8; i++) begin
        if (bits[i] != bit'(8'hA7 >> (7 - i))) begin
          fail($sformatf(
               "implant: frame cut by reset at %0d does not start with the sync word", frame_start
               ));
          break;
        end
      end
      if (log_fd != 0) $fdisplay(log_fd, "%0d cut %0d %s", frame_start, bits.size(), raw_hex());
      receiving = 1'b0;
      bits.delete();
    end
  end

  always @(posedge clk_i) own_cycle++;

  function automatic longint release_of();
    return TICK_GRID ? release_time : release_cycle;
  endfunction

  // without the tick grid the first cycle of a frame has phase 1, like the first cycle of a tick
  function automatic void count_cycle();
    now = longint'(own_cycle);
    if (receiving) phase = int'((now - frame_start) % BitCycles) + 1;
    else phase = 1;
  endfunction

  // A tick out of reset lasts 32 cycles, or 31 or 33 in a sample with a fine correction.
  function automatic void count_tick();
    if (sync_rst_ni === 1'b1 && !sync_q) begin
      if (link_bit_i !== 1'b1) fail("implant: no link tick in the first cycle after reset");
      tick_count++;
      phase = 0;
      release_time = tick_count * BitCycles;
      tick_known = 1'b0;
    end else if (sync_rst_ni === 1'b1 && link_bit_i === 1'b1) begin
      if (tick_known && (phase + 1 < BitCycles - 1 || phase + 1 > BitCycles + 1))
        fail($sformatf("implant: link tick of %0d cycles", phase + 1));
      if (tick_known && phase + 1 < BitCycles) tick_short++;
      if (tick_known && phase + 1 > BitCycles) tick_long++;
      tick_count++;
      phase = 0;
      tick_known = 1'b1;
    end else if (sync_rst_ni !== 1'b1 && phase >= BitCycles - 1) begin
      tick_count++;
      phase = 0;
    end else begin
      phase++;
      if (sync_rst_ni === 1'b1 && phase > BitCycles + 1) begin
        fail($sformatf("implant: no link tick for %0d cycles", phase));
        tick_known = 1'b0;
      end
    end
    now = tick_count * BitCycles + longint'(phase);
    sync_q = sync_rst_ni === 1'b1;
  endfunction

  // A bit changes at the edge that ends a link tick cycle and is sampled half a tick later.
  always @(negedge clk_i) begin
    if (TICK_GRID) count_tick();
    else count_cycle();
    if (!link_active_i && link_data_i === 1'b1) fail("implant: link data high while not active");
    if ($isunknown({link_active_i, link_data_i})) fail("implant: link output unknown");
    if (link_active_i && !active_q) begin
      if (TICK_GRID && phase != 1)
        fail($sformatf("implant: link_active rose %0d cycles into a tick", phase));
      receiving   = 1'b1;
      frame_start = now;
      start_cycle = longint'(own_cycle);
      record_cycle = -1;
      bits.delete();
      fault_cycle.delete();
      fault_value.delete();
    end
    if (receiving && (fault_value.size() == 0 || fault_i !== fault_value[$])) begin
      fault_cycle.push_back(now);
      fault_value.push_back(fault_i);
    end
    if (receiving) begin
      if (phase == 1) begin
        if (now != frame_start && !link_active_i) begin
          receiving = 1'b0;
          decode();
        end
      end else if (link_active_i !== active_q) begin
        fail($sformatf("implant: link_active changed off the bit grid at %0d", now));
        receiving = 1'b0;
      end
      if (receiving && phase == 1 && bits.size() == 31) record_cycle = longint'(own_cycle);
      if (receiving && phase == BitCycles / 2 + 1) bits.push_back(link_data_i);
      if (receiving && bits.size() > 4200) begin
        fail("implant: frame longer than 4200 bits");
        receiving = 1'b0;
      end
    end
    active_q <= link_active_i;
  end

endmodule
