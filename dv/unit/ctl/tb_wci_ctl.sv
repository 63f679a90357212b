module tb_wci_ctl;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned BlockSizes[BLOCK_COUNT] = '{
      CTL_CFG_WORDS,
      PDM_CFG_WORDS,
      FE_CFG_WORDS,
      FFT_CFG_WORDS,
      ENV_CFG_WORDS,
      FEAT_CFG_WORDS,
      TREE_CFG_WORDS,
      ARB_CFG_WORDS,
      SEL_CFG_WORDS,
      MAP_CFG_WORDS,
      STIM_CFG_WORDS,
      LINK_CFG_WORDS,
      BIL_CFG_WORDS,
      ACO_CFG_WORDS,
      ACO_SECTION_CFG_WORDS,
      ACO_SECTION_CFG_WORDS
  };
  localparam int unsigned WordCount = CTL_CFG_WORDS + PDM_CFG_WORDS + FE_CFG_WORDS + FFT_CFG_WORDS +
      ENV_CFG_WORDS + FEAT_CFG_WORDS + TREE_CFG_WORDS + ARB_CFG_WORDS + SEL_CFG_WORDS +
      MAP_CFG_WORDS + STIM_CFG_WORDS + LINK_CFG_WORDS + BIL_CFG_WORDS + ACO_CFG_WORDS +
      2 * ACO_SECTION_CFG_WORDS;
  localparam logic [WordCount*32-1:0] ResetWords = {
    ACO_SECTION_CFG_RESET,
    ACO_SECTION_CFG_RESET,
    ACO_CFG_RESET,
    BIL_CFG_RESET,
    LINK_CFG_RESET,
    STIM_CFG_RESET,
    MAP_CFG_RESET,
    SEL_CFG_RESET,
    ARB_CFG_RESET,
    TREE_CFG_RESET,
    FEAT_CFG_RESET,
    ENV_CFG_RESET,
    FFT_CFG_RESET,
    FE_CFG_RESET,
    PDM_CFG_RESET,
    CTL_CFG_RESET
  };
  localparam longint MaxCycles = 4_000_000;
  localparam logic [IRQ_COUNT-1:0] IrqAll = '1;

  // build word from the register description
  localparam logic [31:0] BuildLarge = 32'h8816_162E;
  localparam logic [31:0] BuildSmall = 32'h4410_1011;

  // acoustic reset words and status fields from the register description
  localparam logic [31:0] AcoResetWord0 = 32'h00A4_0600;
  localparam logic [31:0] AcoResetWord1 = 32'h0000_7FFF;
  localparam logic [31:0] SectionResetB0 = 32'h0001_0000;
  localparam int unsigned ClipMax = 65535;
  localparam int unsigned AcoOverflowBit = 16;
  localparam int unsigned AcoOverloadBit = 17;
  localparam int unsigned AcoOutputOnBit = 18;
  localparam int unsigned AcoSettledBit = 19;
  localparam int unsigned ClearAcousticBit = 6;

  // decoded transfer
  typedef enum int {
    KIND_NONE,
    KIND_LIVE,
    KIND_SHADOW,
    KIND_TABLE
  } kind_e;

  typedef struct {
    kind_e kind;
    int    index;
    int    unit;
    bit    read_only;
  } decode_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #7.812 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // dut ports
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic pdm_clk, tdm_bclk, tdm_fsync;
  logic bt_strobe = 1'b0;
  logic bt_data = 1'b0;
  wci_bt_bit_t bt_bit;
  logic bin_strobe = 1'b0;
  logic bin_data = 1'b0;
  wci_bt_bit_t bin_bit;
  wci_tick_t tick;
  wci_timebase_t timebase;
  wci_steer_t steer = '0;
  wci_command_t command;
  logic [UNIT_COUNT-1:0] clk_enable;
  logic [UNIT_COUNT-1:0] unit_busy = '0;
  wci_cfg_req_t [UNIT_COUNT-1:0] cfg_req;
  wci_cfg_rsp_t [UNIT_COUNT-1:0] cfg_rsp;
  wci_wake_t wake = '0;
  wci_pdm_cfg_t pdm_cfg;
  wci_fe_cfg_t fe_cfg;
  wci_fft_cfg_t fft_cfg;
  wci_env_cfg_t env_cfg;
  wci_feat_cfg_t feat_cfg;
  wci_tree_cfg_t tree_cfg;
  wci_arb_cfg_t arb_cfg;
  wci_sel_cfg_t sel_cfg;
  wci_map_cfg_t map_cfg;
  wci_stim_cfg_t stim_cfg;
  wci_link_cfg_t link_cfg;
  wci_bil_cfg_t bil_cfg;
  wci_aco_cfg_t aco_cfg;
  wci_aco_section_cfg_t [1:0] aco_section;
  wci_fft_status_t fft_status;
  wci_tree_status_t tree_status;
  wci_strategy_t strategy = '0;
  wci_stim_status_t stim_status;
  wci_link_status_t link_status;
  wci_fft_status_t fft_levels = '0;
  wci_tree_status_t tree_levels = '0;
  wci_stim_status_t stim_levels = '0;
  wci_link_status_t link_levels = '0;
  wci_bil_status_t bil_status;
  wci_bil_status_t bil_levels = '0;
  logic discard_event = 1'b0;
  wci_aco_status_t aco_status;
  wci_aco_status_t aco_levels = '0;
  logic clip_directed = 1'b0;
  logic overflow_directed = 1'b0;
  logic [2:0] aco_random_q = '0;
  logic [IRQ_COUNT-1:0] directed_events = '0;
  logic [IRQ_COUNT-1:0] random_events_q = '0;
  logic [IRQ_COUNT-1:0] events_in;

  // status levels and event pulses of the fake units
  assign events_in = directed_events | random_events_q;
  always_comb begin
    tree_status = tree_levels;
    tree_status.error_event = events_in[IRQ_IMAGE_ERROR];
    stim_status = stim_levels;
    stim_status.violation_event = events_in[IRQ_CHECKER];
    link_status = link_levels;
    link_status.telemetry_event = events_in[IRQ_TELEMETRY];
    link_status.compliance_event = events_in[IRQ_COMPLIANCE];
    link_status.fault_event = events_in[IRQ_FAULT];
    link_status.drop_event = events_in[IRQ_DROP];
    fft_status = fft_levels;
    fft_status.overflow_event = events_in[IRQ_OVERFLOW];
    bil_status = bil_levels;
    bil_status.conflict_event = events_in[IRQ_BIL_CONFLICT];
    bil_status.mismatch_event = events_in[IRQ_BIL_MISMATCH];
    bil_status.lock_event = events_in[IRQ_BIL_LOCK];
    bil_status.unlock_event = events_in[IRQ_BIL_UNLOCK];
    bil_status.discard_event = discard_event;

    // the small build has no acoustic unit, so its status stays zero
    aco_status = '0;
    if (HAS_ACOUSTIC) begin
      aco_status.output_on = aco_levels.output_on;
      aco_status.settled = aco_levels.settled;
      aco_status.clip_event = clip_directed | aco_random_q[0];
      aco_status.overflow_event = overflow_directed | aco_random_q[1];
      aco_status.overload_event = events_in[IRQ_ACO_OVERLOAD] | aco_random_q[2];
    end
  end
  logic irq;
  wci_status_t status;

  wci_ctl dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .pdm_clk_o    (pdm_clk),
      .tdm_bclk_o   (tdm_bclk),
      .tdm_fsync_o  (tdm_fsync),
      .bt_strobe_i  (bt_strobe),
      .bt_data_i    (bt_data),
      .bt_bit_o     (bt_bit),
      .bin_strobe_i (bin_strobe),
      .bin_data_i   (bin_data),
      .bin_bit_o    (bin_bit),
      .tick_o       (tick),
      .timebase_o   (timebase),
      .steer_i      (steer),
      .command_o    (command),
      .clk_enable_o (clk_enable),
      .unit_busy_i  (unit_busy),
      .cfg_req_o    (cfg_req),
      .cfg_rsp_i    (cfg_rsp),
      .wake_i       (wake),
      .pdm_cfg_o    (pdm_cfg),
      .fe_cfg_o     (fe_cfg),
      .fft_cfg_o    (fft_cfg),
      .env_cfg_o    (env_cfg),
      .feat_cfg_o   (feat_cfg),
      .tree_cfg_o   (tree_cfg),
      .arb_cfg_o    (arb_cfg),
      .sel_cfg_o    (sel_cfg),
      .map_cfg_o    (map_cfg),
      .stim_cfg_o   (stim_cfg),
      .link_cfg_o   (link_cfg),
      .bil_cfg_o    (bil_cfg),
      .aco_cfg_o    (aco_cfg),
      .aco_section_o(aco_section),
      .fft_status_i (fft_status),
      .tree_status_i(tree_status),
      .strategy_i   (strategy),
      .stim_status_i(stim_status),
      .link_status_i(link_status),
      .bil_status_i (bil_status),
      .aco_status_i (aco_status),
      .irq_o        (irq),
      .status_o     (status)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("%0t ERROR %s", $time, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // the message is formatted only on a failure
  `define CHECK(condition, message) if (!(condition)) fail(message);

  // watchdog
  longint cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
  end

  function automatic int block_offset(int block);
    int sum = 0;
    for (int b = 0; b < block; b++) sum += BlockSizes[b];
    return sum;
  endfunction

  // address map of the register description
  function automatic decode_t decode(logic [15:0] addr);
    decode_t result;
    int word_addr;
    result.kind = KIND_NONE;
    result.index = 0;
    result.unit = 0;
    result.read_only = 1'b0;
    word_addr = int'(addr) & 'hFFFC;
    if (addr[15:12] == 0) begin
      if (word_addr <= 'h44) begin
        result.kind = KIND_LIVE;
        result.index = word_addr;
        result.read_only = word_addr inside {'h00, 'h04, 'h0C, 'h1C, 'h20, 'h24, 'h28, 'h2C, 'h30,
                                             'h34, 'h38, 'h3C, 'h40, 'h44};
      end else if (word_addr >= 'h100 && word_addr < 'h100 + 'h20 * BLOCK_COUNT) begin
        int block = (word_addr - 'h100) / 'h20;
        int word = (word_addr % 'h20) / 4;
        if (word < int'(BlockSizes[block])) begin
          result.kind  = KIND_SHADOW;
          result.index = block_offset(block) + word;
        end
      end
    end else begin
      result.kind = KIND_TABLE;
      case (addr[15:12])
        4'h1: result.unit = UNIT_ENV;
        4'h2: result.unit = UNIT_SEL;
        4'h3: result.unit = UNIT_MAP;
        4'h4: result.unit = UNIT_STIM;
        4'h5: result.unit = UNIT_LINK;
        4'h6: result.unit = UNIT_ACO;
        4'h8, 4'h9, 4'hA, 4'hB: result.unit = UNIT_TREE;
        default: result.kind = KIND_NONE;
      endcase
    end
    return result;
  endfunction

  // fake table owners: registered ack after a per-unit latency
  int latency[UNIT_COUNT];
  logic [31:0] table_memory[UNIT_COUNT][logic [11:0]];
  localparam logic [11:0] TableLimit = 12'h200;

  // word index within the region, the tree region spans four regions
  function automatic logic [11:0] table_word(logic [15:0] addr);
    return (addr[15:14] == 2'b10) ? addr[13:2] : {2'b00, addr[11:2]};
  endfunction

  function automatic logic [31:0] table_default(int unit, logic [11:0] addr);
    return {4'(unit), 4'h5, 12'(addr), 12'hA5C};
  endfunction

  // the gain table has 32 entries, and the small build answers every acoustic access with an error
  function automatic bit table_error(int unit, logic [11:0] addr);
    if (unit == UNIT_ACO) return !HAS_ACOUSTIC || addr >= ACO_GAIN_ENTRIES;
    return addr >= TableLimit;
  endfunction

  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_fake
    if (unit == UNIT_ENV || unit == UNIT_SEL || unit == UNIT_MAP || unit == UNIT_STIM ||
        unit == UNIT_LINK || unit == UNIT_TREE || unit == UNIT_ACO) begin : g_owner
      int waited = 0;
      bit seen = 0;
      wci_cfg_req_t first;
      wci_cfg_rsp_t response_next = '0;

      // observe the request of this cycle, answer in the next one
      always @(negedge clk) begin
        response_next = '0;
        if (rst_n && cfg_req[unit].valid && !cfg_rsp[unit].ack) begin
          if (!seen) begin
            seen   = 1;
            first  = cfg_req[unit];
            waited = 0;
          end else begin
            `CHECK(cfg_req[unit] == first, $sformatf("unit %0d request changed before ack", unit));
            waited++;
          end
          if (waited >= latency[unit]) begin
            response_next.ack   = 1'b1;
            response_next.error = table_error(unit, cfg_req[unit].addr);
            response_next.rdata = {20'hBAD00, cfg_req[unit].addr};
            if (!response_next.error) begin
              if (cfg_req[unit].write) begin
                table_memory[unit][cfg_req[unit].addr] = cfg_req[unit].wdata;
              end else begin
                response_next.rdata = table_memory[unit].exists(cfg_req[unit].addr) ? table_memory[
                    unit][cfg_req[unit].addr] : table_default(unit, cfg_req[unit].addr);
              end
            end
          end
        end else begin
          seen = 0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_rsp[unit] <= '0;
          seen = 0;
          table_memory[unit].delete();
        end else begin
          #1;
          cfg_rsp[unit] <= response_next;
        end
      end
    end else begin : g_silent
      assign cfg_rsp[unit] = '0;
    end
  end

  // reference model of the register description and the timebase
  longint t;
  int next_boundary;
  int boundary_period;
  bit pending;
  bit commit_expected;
  bit asleep_m;
  bit wake_m;
  bit framed_m;
  int silence_m;
  logic [7:0] frame_id_m;
  logic [31:0] shadow_m[WordCount];
  logic [31:0] committed_m[WordCount];
  logic [IRQ_COUNT-1:0] irq_m, irq_enable_m;
  bit irq_expected;
  int drop_m, frame_count_m, telemetry_m, discard_m;
  int clip_m;
  bit aco_overflow_m, aco_overload_m;
  int clears_with_event;
  logic [4:0] electrode_m;
  wci_command_t command_m;
  bit in_transfer;
  decode_t transfer;
  logic [31:0] expected_rdata;
  bit expected_error;
  bit expected_request;
  int expected_access;
  int transfer_requests;
  logic [31:0] table_m[UNIT_COUNT][logic [11:0]];
  int frame_starts_seen, commits_seen, wakes_seen;

  // timebase position and corrections of the model
  int c_m;
  int period_m;
  bit repeated_m;
  bit fine_wait_m;
  bit fine_lengthen_m;
  int coarse_m;
  int coarse_period_m;
  int coarse_extra_m;
  int fine_applied, coarse_carried;

  // strobes of every sample period and link ticks of every slot interval
  int period_cycles, period_pdm, period_tdm, period_link;
  bit period_counted;
  int periods_long, periods_short;
  int slot_ticks;
  int slot_hop;
  bit slot_counted;
  int period_lengths[$];
  int slot_intervals[$];

  function automatic logic [31:0] hop_clamped(logic [31:0] word);
    logic [31:0] result = word;
    if (word[5:0] < 4) result[5:0] = 4;
    if (word[5:0] > 32) result[5:0] = 32;
    return result;
  endfunction

  function automatic void model_reset();
    t = 0;
    next_boundary = 7;
    boundary_period = -1;
    pending = 0;
    commit_expected = 0;
    asleep_m = 1;
    wake_m = 0;
    framed_m = 0;
    silence_m = 0;
    frame_id_m = 8'hFF;
    for (int w = 0; w < WordCount; w++) begin
      shadow_m[w] = ResetWords[32*w+:32];
      committed_m[w] = ResetWords[32*w+:32];
    end
    irq_m = '0;
    irq_enable_m = '0;
    irq_expected = 0;
    drop_m = 0;
    frame_count_m = 0;
    telemetry_m = 0;
    discard_m = 0;
    clip_m = 0;
    aco_overflow_m = 0;
    aco_overload_m = 0;
    c_m = 0;
    period_m = 0;
    repeated_m = 0;
    fine_wait_m = 0;
    fine_lengthen_m = 0;
    coarse_m = 0;
    coarse_period_m = -1;
    coarse_extra_m = 0;
    period_cycles = 0;
    period_pdm = 0;
    period_tdm = 0;
    period_link = 0;
    period_counted = 0;
    slot_ticks = 0;
    slot_hop = 0;
    slot_counted = 0;
    electrode_m = '0;
    command_m = '0;
    in_transfer = 0;
    for (int u = 0; u < UNIT_COUNT; u++) table_m[u].delete();
  endfunction

  function automatic logic [31:0] live_value(int addr);
    logic [31:0] value = '0;
    case (addr)
      'h00: value = 32'h5743_0100;
      'h04: value = BUILD_SMALL ? BuildSmall : BuildLarge;
      'h08: value = {19'd0, electrode_m, 6'd0, tree_status.swap_pending, pending};
      'h0C: begin
        value[0]   = asleep_m;
        value[1]   = stim_status.stimulating;
        value[2]   = stim_status.lockout;
        value[3]   = strategy.fading;
        value[6:4] = strategy.active;
        value[8]   = pending;
        value[9]   = tree_status.swap_pending;
        value[10]  = tree_status.active_image;
        value[11]  = tree_status.image_error;
        value[12]  = fft_status.overflow;
        value[13]  = link_status.telemetry_failure;
        value[14]  = bil_status.locked;
      end
      'h10: value = 32'(irq_m);
      'h14: value = 32'(irq_enable_m);
      'h1C: value = 32'(drop_m);
      'h20: value = 32'(frame_count_m);
      'h24: value = 32'(link_status.seq);
      'h28: value = 32'(link_status.fault);
      'h2C: value = 32'(link_status.compliance);
      'h30: value = {15'd0, link_status.telemetry_failure, 16'(telemetry_m)};
      'h34: value = {{14{bil_status.phase_error[17]}}, bil_status.phase_error};
      'h38: value = {{14{bil_status.freq[17]}}, bil_status.freq};
      'h3C: value = 32'(discard_m);
      'h40: begin
        value[7:0]   = bil_status.peer.slot;
        value[13:8]  = bil_status.peer.hop;
        value[16]    = bil_status.peer.role;
        value[27:24] = bil_status.peer.status;
        value[31]    = bil_status.peer.valid;
      end
      'h44: begin
        value[15:0] = 16'(clip_m);
        value[AcoOverflowBit] = aco_overflow_m;
        value[AcoOverloadBit] = aco_overload_m;
        value[AcoOutputOnBit] = aco_status.output_on;
        value[AcoSettledBit] = aco_status.settled;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  logic [(WordCount-1)*32-1:0] unit_cfg;
  assign unit_cfg = {
    aco_section,
    aco_cfg,
    bil_cfg,
    link_cfg,
    stim_cfg,
    map_cfg,
    sel_cfg,
    arb_cfg,
    tree_cfg,
    feat_cfg,
    env_cfg,
    fft_cfg,
    fe_cfg,
    pdm_cfg
  };

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      `CHECK(!pready, "pready high in reset");
      `CHECK(pdm_clk && tdm_bclk && tdm_fsync, "interface clocks not held high in reset");
      `CHECK(!bt_bit.valid, "back-telemetry bit in reset");
      `CHECK(!bin_bit.valid, "radio bit in reset");
      `CHECK(timebase == '0, "timebase not at zero in reset");
      for (int u = 0; u < UNIT_COUNT; u++) `CHECK(!cfg_req[u].valid, "table request in reset");
    end else begin : cycle
      automatic int c = c_m;
      automatic int period = period_m;
      automatic int expected_coarse = 0;
      automatic bit boundary = 0;
      automatic bit frame_start = 0;
      automatic bit slot;
      automatic bit slot_frame;
      automatic bit complete;
      automatic bit commit_write = 0;
      automatic bit clear_acoustic = 0;
      automatic logic [IRQ_COUNT-1:0] irq_clear = '0;
      automatic logic [IRQ_COUNT-1:0] events;
      automatic logic [31:0] old_shadow[WordCount];
      automatic wci_command_t command_next = '0;
      automatic logic [UNIT_COUNT-1:0] request_valid;

      // strobes of this cycle
      if (period == next_boundary && c == 512) begin
        boundary = 1;
        frame_start = !asleep_m;
        if (frame_start) frame_id_m++;
        framed_m = frame_start;
        boundary_period = period;
        next_boundary = period + int'(committed_m[0][5:0]) + coarse_extra_m;
        if (coarse_extra_m != 0) coarse_period_m = next_boundary;
        coarse_extra_m = 0;
      end
      slot = (c == 2912) && (period == boundary_period);
      slot_frame = slot && framed_m;
      if (slot && period == coarse_period_m) expected_coarse = coarse_m;

      `CHECK(pdm_clk == ((c % 50) < 25), $sformatf("pdm_clk_o at c=%0d", c));
      `CHECK(tdm_bclk == ((c % 125) < 63), $sformatf("tdm_bclk_o at c=%0d", c));
      `CHECK(tdm_fsync == (c < 125), $sformatf("tdm_fsync_o at c=%0d", c));
      `CHECK(tick.pdm == ((c % 50) == 25), $sformatf("tick.pdm at c=%0d", c));
      `CHECK(tick.tdm_bit == ((c % 125) == 63), $sformatf("tick.tdm_bit at c=%0d", c));
      `CHECK(tick.link_bit == ((c % 32) == 0), $sformatf("tick.link_bit at c=%0d", c));
      `CHECK(tick.sample == (c == 0), $sformatf("tick.sample at c=%0d", c));
      `CHECK(tick.boundary == boundary, $sformatf("tick.boundary at t=%0d", t));
      `CHECK(tick.frame_start == frame_start, $sformatf("tick.frame_start at t=%0d", t));
      `CHECK(tick.slot == slot, $sformatf("tick.slot at t=%0d", t));
      `CHECK(tick.slot_frame == slot_frame, $sformatf("tick.slot_frame at t=%0d", t));
      `CHECK(tick.commit == commit_expected, $sformatf("tick.commit at t=%0d", t));
      `CHECK(tick.wake == wake_m, $sformatf("tick.wake at t=%0d", t));
      `CHECK(tick.asleep == asleep_m, $sformatf("tick.asleep at t=%0d", t));
      `CHECK(tick.hop == committed_m[0][5:0], $sformatf("tick.hop at t=%0d", t));
      `CHECK(tick.frame_id == frame_id_m, $sformatf("tick.frame_id at t=%0d", t));
      `CHECK(timebase.cycle == 12'(c), $sformatf(
             "timebase.cycle %0d, expected %0d at t=%0d", timebase.cycle, c, t));
      `CHECK(int'(timebase.coarse) == expected_coarse, $sformatf(
             "timebase.coarse %0d, expected %0d at t=%0d", timebase.coarse, expected_coarse, t));

      // every sample period has 80 pdm, 32 tdm_bit and 125 link_bit strobes
      if (tick.sample) begin
        if (period_counted) begin
          `CHECK(period_pdm == 80 && period_tdm == 32 && period_link == 125, $sformatf(
                 "sample period of %0d cycles with %0d pdm, %0d tdm_bit and %0d link_bit strobes",
                 period_cycles,
                 period_pdm,
                 period_tdm,
                 period_link
                 ));
          `CHECK(period_cycles >= 3999 && period_cycles <= 4001, $sformatf(
                 "sample period of %0d cycles", period_cycles));
          if (period_cycles == 4001) periods_long++;
          if (period_cycles == 3999) periods_short++;
          period_lengths.push_back(period_cycles);
        end
        period_counted = 1;
        period_cycles = 0;
        period_pdm = 0;
        period_tdm = 0;
        period_link = 0;
      end
      period_cycles++;
      period_pdm += int'(tick.pdm);
      period_tdm += int'(tick.tdm_bit);
      period_link += int'(tick.link_bit);

      // the slot interval is 125 link ticks for every sample of its hop and of its coarse step
      if (tick.slot) begin
        if (slot_counted) begin
          slot_intervals.push_back(slot_ticks);
          `CHECK(slot_ticks == 125 * (slot_hop + int'(timebase.coarse)), $sformatf(
                 "slot interval of %0d ticks at hop %0d and step %0d",
                 slot_ticks,
                 slot_hop,
                 timebase.coarse
                 ));
        end
        slot_counted = 1;
        slot_ticks = 0;
        slot_hop = int'(tick.hop);
      end
      slot_ticks += int'(tick.link_bit);
      frame_starts_seen += int'(tick.frame_start);
      commits_seen += int'(tick.commit);
      wakes_seen += int'(tick.wake);

      // committed configuration
      for (int w = 1; w < WordCount; w++) begin
        `CHECK(unit_cfg[32*(w-1)+:32] == committed_m[w], $sformatf(
               "committed word %0d is %h, expected %h at t=%0d",
               w,
               unit_cfg[32*(w-1)+:32],
               committed_m[w],
               t
               ));
      end

      // outputs that follow the inputs
      for (int u = 0; u < UNIT_COUNT; u++) request_valid[u] = cfg_req[u].valid;
      `CHECK(clk_enable == (unit_busy | request_valid), "clk_enable_o");
      `CHECK(irq == irq_expected, $sformatf("irq_o at t=%0d", t));
      `CHECK(command == command_m, $sformatf(
             "command_o %h, expected %h at t=%0d", command, command_m, t));
      `CHECK(
          status.asleep == asleep_m && status.stimulating == stim_status.stimulating &&
                status.lockout == stim_status.lockout && status.strategy == strategy.active,
          "status_o");

      // host transfer
      if (psel && !in_transfer) begin
        in_transfer = 1;
        transfer = decode(paddr);
        transfer_requests = 0;
        expected_access = 1;
        expected_rdata = '0;
        expected_error = 0;
        expected_request = 0;
        case (transfer.kind)
          KIND_NONE: expected_error = 1;
          KIND_LIVE: begin
            expected_error = pwrite && transfer.read_only;
            if (!pwrite && !expected_error) expected_rdata = live_value(transfer.index);
          end
          KIND_SHADOW: if (!pwrite) expected_rdata = shadow_m[transfer.index];
          KIND_TABLE: begin
            if (pwrite && pstrb != 4'hF) begin
              expected_error = 1;
            end else begin
              expected_access  = latency[transfer.unit] + 3;
              expected_request = 1;
              expected_error   = table_error(transfer.unit, table_word(paddr));
              if (!pwrite && !expected_error) begin
                expected_rdata = table_m[transfer.unit].exists(table_word(paddr)) ?
                    table_m[transfer.unit][table_word(paddr)] :
                    table_default(transfer.unit, table_word(paddr));
              end
            end
          end
          default: ;
        endcase
      end
      if (in_transfer) begin
        for (int u = 0; u < UNIT_COUNT; u++) begin
          if (cfg_req[u].valid) begin
            transfer_requests++;
            `CHECK(expected_request && u == transfer.unit, $sformatf(
                   "unexpected table request to unit %0d", u));
            `CHECK(cfg_req[u].addr == table_word(paddr
                   ) && cfg_req[u].write == pwrite && (!pwrite || cfg_req[u].wdata == pwdata),
                   "table request content");
          end
        end
      end
      complete = in_transfer && psel && penable && pready;

      // state of the next cycle
      for (int w = 0; w < WordCount; w++) old_shadow[w] = shadow_m[w];
      if (complete) begin
        in_transfer = 0;
        `CHECK(transfer_requests > 0 || !expected_request, "table access without a request");
        if (pwrite && !expected_error) begin
          if (transfer.kind == KIND_SHADOW) begin
            for (int lane = 0; lane < 4; lane++) begin
              if (pstrb[lane]) shadow_m[transfer.index][8*lane+:8] = pwdata[8*lane+:8];
            end
          end else if (transfer.kind == KIND_TABLE) begin
            table_m[transfer.unit][table_word(paddr)] = pwdata;
          end else if (transfer.kind == KIND_LIVE) begin
            case (transfer.index)
              'h08: begin
                if (pstrb[1]) electrode_m = pwdata[12:8];
                if (pstrb[0]) begin
                  commit_write = pwdata[0];
                  command_next.swap_request = pwdata[1];
                  command_next.telemetry_request = pwdata[2];
                end
              end
              'h10: for (int i = 0; i < int'(IRQ_COUNT); i++) if (pstrb[i/8]) irq_clear[i] = pwdata[i];
              'h14: begin
                for (int i = 0; i < int'(IRQ_COUNT); i++) if (pstrb[i/8]) irq_enable_m[i] = pwdata[i];
              end
              'h18: begin
                if (pstrb[0]) begin
                  command_next.clear_image_error = pwdata[0];
                  command_next.clear_lockout = pwdata[1];
                  command_next.clear_overflow = pwdata[2];
                  command_next.clear_faults = pwdata[3];
                  command_next.clear_compliance = pwdata[4];
                  command_next.clear_telemetry = pwdata[5];
                  clear_acoustic = pwdata[ClearAcousticBit];
                end
              end
              default: ;
            endcase
          end
        end
      end
      command_next.telemetry_electrode = electrode_m;
      command_m = command_next;

      // commit at the edge into the boundary cycle
      commit_expected = 0;
      if (period == next_boundary && c == 511 && pending) begin
        commit_expected = 1;
        for (int w = 0; w < WordCount; w++) committed_m[w] = old_shadow[w];
        committed_m[0] = hop_clamped(old_shadow[0]);
        pending = commit_write;
      end else begin
        pending = pending || commit_write;
      end

      // sleep
      wake_m = 0;
      if (wake.valid && wake.above) begin
        silence_m = 0;
        wake_m = asleep_m;
        asleep_m = 0;
      end else if (wake.valid) begin
        if (silence_m < 65535) silence_m++;
        if (committed_m[0][31:16] != 0 && silence_m >= int'(committed_m[0][31:16])) asleep_m = 1;
      end

      // interrupts and counters
      events = '0;
      events[IRQ_IMAGE_ERROR] = tree_status.error_event;
      events[IRQ_CHECKER] = stim_status.violation_event;
      events[IRQ_TELEMETRY] = link_status.telemetry_event;
      events[IRQ_COMPLIANCE] = link_status.compliance_event;
      events[IRQ_FAULT] = link_status.fault_event;
      events[IRQ_DROP] = link_status.drop_event;
      events[IRQ_OVERFLOW] = fft_status.overflow_event;
      events[IRQ_BIL_CONFLICT] = bil_status.conflict_event;
      events[IRQ_BIL_MISMATCH] = bil_status.mismatch_event;
      events[IRQ_BIL_LOCK] = bil_status.lock_event;
      events[IRQ_BIL_UNLOCK] = bil_status.unlock_event;
      events[IRQ_ACO_OVERLOAD] = aco_status.overload_event;
      irq_m = (irq_m & ~irq_clear) | events;
      irq_expected = |(irq_m & irq_enable_m);
      if (link_status.drop_event && drop_m < 65535) drop_m++;
      if (link_status.telemetry_event) telemetry_m = (telemetry_m + 1) % 65536;
      if (frame_start) frame_count_m++;
      if (bil_status.discard_event && discard_m < 65535) discard_m++;

      // acoustic count and sticky bits, an event in the cycle of the clear is kept
      if (clear_acoustic) begin
        clip_m = 0;
        aco_overflow_m = 0;
        aco_overload_m = 0;
        if (aco_status.clip_event || aco_status.overflow_event || aco_status.overload_event) begin
          clears_with_event++;
        end
      end
      if (aco_status.clip_event && clip_m < ClipMax) clip_m++;
      if (aco_status.overflow_event) aco_overflow_m = 1;
      if (aco_status.overload_event) aco_overload_m = 1;

      // coarse step: k sample periods before the first boundary not yet decided, which is the
      // boundary after next from c = 511 of a boundary period on
      if (steer.coarse && steer.samples != 0 && coarse_m == 0) begin
        coarse_m = int'(steer.samples);
        if (period == next_boundary && c == 511) begin
          coarse_extra_m = coarse_m;
        end else begin
          next_boundary += coarse_m;
          coarse_period_m = next_boundary;
        end
      end else if (expected_coarse != 0) begin
        coarse_m = 0;
        coarse_period_m = -1;
        coarse_carried++;
      end

      // fine correction at the next c = 2001 after the request, a request while one waits is lost
      if (c == 2000 && (fine_wait_m ? !fine_lengthen_m : steer.fine && !steer.lengthen)) begin
        fine_wait_m = 0;
        fine_applied++;
        c_m = 2002;
        repeated_m = 0;
      end else if (c == 2001 && !repeated_m && fine_wait_m && fine_lengthen_m) begin
        fine_wait_m = 0;
        fine_applied++;
        repeated_m = 1;
      end else begin
        if (steer.fine && !fine_wait_m) begin
          fine_wait_m = 1;
          fine_lengthen_m = steer.lengthen;
        end
        repeated_m = 0;
        c_m = (c == 3999) ? 0 : c + 1;
        if (c_m == 0) period_m++;
      end
      t++;
    end
  end

  // host
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int access = 0;
    next_cycle();
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    next_cycle();
    penable = 1;
    do begin
      @(negedge clk);
      access ++;
      `CHECK(access < 200, "transfer does not complete");
    end while (!pready);
    rdata = prdata;
    error = pslverr;
    `CHECK(
        prdata == expected_rdata, $sformatf(
        "%s %h: prdata %h, expected %h", write ? "write" : "read", addr, prdata, expected_rdata));
    `CHECK(pslverr == expected_error, $sformatf(
           "%s %h: pslverr %0d, expected %0d",
           write ? "write" : "read",
           addr,
           pslverr,
           expected_error));
    `CHECK(access == expected_access, $sformatf(
           "%h: %0d access cycles, expected %0d", addr, access, expected_access));
    next_cycle();
    psel = 0;
    penable = 0;
  endtask

  task automatic write32(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb(1, addr, data, strb, rdata, error);
  endtask

  task automatic read32(logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb(0, addr, '0, '0, rdata, error);
  endtask

  task automatic expect_error(bit write, logic [15:0] addr, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb(write, addr, $urandom, strb, rdata, error);
    `CHECK(error, $sformatf("no pslverr for %s %h", write ? "write" : "read", addr));
    `CHECK(rdata == 0, "prdata not zero with pslverr");
  endtask

  task automatic wait_position(int period, int cycle);
    while (!(period_m == period && c_m == cycle)) next_cycle();
  endtask

  // the next boundary period whose position at the offset is still to come, with no step waiting
  function automatic int future_boundary(int samples_after, int cycle);
    int boundary_at = next_boundary;
    while (boundary_at + samples_after < period_m ||
           (boundary_at + samples_after == period_m && cycle <= c_m)) begin
      boundary_at += int'(tick.hop);
    end
    return boundary_at;
  endfunction

  task automatic pulse_steer(wci_steer_t request);
    steer = request;
    next_cycle();
    steer = '0;
  endtask

  function automatic wci_steer_t fine_request(bit lengthen);
    wci_steer_t request = '0;
    request.fine = 1;
    request.lengthen = lengthen;
    return request;
  endfunction

  function automatic wci_steer_t coarse_request(int samples);
    wci_steer_t request = '0;
    request.coarse = 1;
    request.samples = 6'(samples);
    return request;
  endfunction

  // one fine request at a cycle of the next full sample period, then the lengths of that period and
  // of the one after it
  task automatic fine_case(int cycle, bit lengthen, int expected_first, int expected_second,
                           string name);
    int first_period = period_m + 1;
    int lengths_before;
    wait_position(first_period, cycle);
    pulse_steer(fine_request(lengthen));
    lengths_before = period_lengths.size();
    wait_position(first_period + 2, 1);
    `CHECK(period_lengths.size() == lengths_before + 2, {name, ": sample periods not seen"});
    if (period_lengths.size() == lengths_before + 2) begin
      `CHECK(period_lengths[lengths_before] == expected_first && period_lengths[lengths_before+1] ==
             expected_second, $sformatf(
             "%s: sample periods of %0d and %0d cycles, expected %0d and %0d",
             name,
             period_lengths[lengths_before],
             period_lengths[lengths_before+1],
             expected_first,
             expected_second
             ));
    end
  endtask

  // one coarse request at a position relative to the next boundary, then the slot intervals from
  // the slot of that boundary on
  task automatic coarse_case(int samples_after, int cycle, int k, int expected_first,
                             int expected_second, string name);
    int boundary_at;
    int intervals_before;
    int carried_before = coarse_carried;
    boundary_at = future_boundary(samples_after, cycle);
    wait_position(boundary_at + samples_after, cycle);
    pulse_steer(coarse_request(k));
    intervals_before = slot_intervals.size();
    while (slot_intervals.size() < intervals_before + 2) next_cycle();
    `CHECK(slot_intervals[intervals_before] == expected_first && slot_intervals[intervals_before+1] ==
           expected_second, $sformatf(
           "%s: slot intervals of %0d and %0d ticks, expected %0d and %0d",
           name,
           slot_intervals[intervals_before],
           slot_intervals[intervals_before+1],
           expected_first,
           expected_second
           ));
    `CHECK(coarse_carried == carried_before + 1, {name, ": no slot carried the step"});
  endtask

  task automatic wait_cycle(longint target);
    while (t < target) next_cycle();
    `CHECK(t == target, "missed the target cycle");
  endtask

  function automatic longint next_boundary_cycle();
    return t + longint'(next_boundary - period_m) * 4000 + 512 - c_m;
  endfunction

  // wake samples from a fake front end at c = 300
  typedef enum int {
    WAKE_NONE,
    WAKE_LOUD,
    WAKE_QUIET,
    WAKE_RANDOM
  } wake_mode_e;
  wake_mode_e wake_mode = WAKE_NONE;

  always @(posedge clk) begin
    #1;
    wake.valid <= 1'b0;
    if (rst_n && wake_mode != WAKE_NONE && c_m == 300) begin
      wake.valid <= 1'b1;
      wake.above <= wake_mode == WAKE_LOUD || (wake_mode == WAKE_RANDOM && $urandom_range(3) == 0);
    end
  end

  // unit status and events
  bit random_events = 0;
  bit random_aco = 0;
  bit random_steer = 0;
  always @(posedge clk) begin
    #1;
    unit_busy <= UNIT_COUNT'($urandom);
    if (random_steer) begin
      steer = '0;
      if ($urandom_range(4999) == 0) steer = fine_request(1'($urandom));
      else if ($urandom_range(39999) == 0) steer = coarse_request($urandom_range(1, 62));
    end
    for (int i = 0; i < int'(IRQ_COUNT); i++) begin
      random_events_q[i] <= random_events && $urandom_range(99) == 0;
    end
    aco_random_q[0] <= (random_events && $urandom_range(99) == 0) ||
        (random_aco && $urandom_range(2) == 0);
    aco_random_q[1] <= (random_events && $urandom_range(99) == 0) ||
        (random_aco && $urandom_range(15) == 0);
    aco_random_q[2] <= random_aco && $urandom_range(15) == 0;
  end

  task automatic randomize_status();
    tree_levels.image_error = 1'($urandom);
    tree_levels.active_image = 1'($urandom);
    tree_levels.swap_pending = 1'($urandom);
    fft_levels.overflow = 1'($urandom);
    stim_levels.stimulating = 1'($urandom);
    stim_levels.lockout = 1'($urandom);
    strategy = wci_strategy_t'($urandom);
    link_levels.seq = 8'($urandom);
    link_levels.telemetry_failure = 1'($urandom);
    link_levels.fault = electrode_mask_t'($urandom);
    link_levels.compliance = electrode_mask_t'($urandom);
    bil_levels.locked = 1'($urandom);
    bil_levels.phase_error = 18'($urandom);
    bil_levels.freq = 18'($urandom);
    bil_levels.peer = wci_bil_peer_t'($urandom);
    aco_levels.output_on = 1'($urandom);
    aco_levels.settled = 1'($urandom);
  endtask

  task automatic pulse_aco(bit clip, bit overflow, bit overload);
    clip_directed = clip;
    overflow_directed = overflow;
    directed_events[IRQ_ACO_OVERLOAD] = overload;
    next_cycle();
    clip_directed = 0;
    overflow_directed = 0;
    directed_events = '0;
  endtask

  // a CLEAR write of the acoustic bit whose final edge meets the given events
  task automatic clear_with_events(bit clip, bit overflow, bit overload);
    next_cycle();
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = ADDR_CLEAR;
    pwdata = 32'(1 << ClearAcousticBit);
    pstrb = 4'hF;
    next_cycle();
    penable = 1;
    clip_directed = clip;
    overflow_directed = overflow;
    directed_events[IRQ_ACO_OVERLOAD] = overload;
    @(negedge clk);
    `CHECK(pready, "CLEAR write waited");
    next_cycle();
    psel = 0;
    penable = 0;
    clip_directed = 0;
    overflow_directed = 0;
    directed_events = '0;
  endtask

  function automatic logic [15:0] block_addr(int block, int word);
    return 16'(32'h100 + 32'h20 * block + 4 * word);
  endfunction

  // back telemetry
  bit bt_sent[$];
  bit bt_received[$];
  longint bt_rise_cycle[$];

  always @(negedge clk) begin
    if (rst_n && bt_bit.valid) begin
      bt_received.push_back(bt_bit.data);
      if (bt_rise_cycle.size() != 0) begin
        automatic longint latency_cycles = cycles - bt_rise_cycle.pop_front();
        `CHECK(latency_cycles == 3 || latency_cycles == 4, $sformatf(
               "back-telemetry bit after %0d edges", latency_cycles));
      end
    end
  end

  task automatic send_bt_bit(bit value, realtime half_period);
    bt_data = value;
    #(100ns + 13ns * $urandom_range(3));
    bt_strobe = 1;
    bt_sent.push_back(value);
    bt_rise_cycle.push_back(cycles);
    #(100ns + 7ns * $urandom_range(3));
    bt_data = 1'($urandom);
    #(half_period);
    bt_strobe = 0;
    #(half_period);
  endtask

  // binaural radio, with the same timing as back telemetry
  bit bin_sent[$];
  bit bin_received[$];
  longint bin_rise_cycle[$];

  always @(negedge clk) begin
    if (rst_n && bin_bit.valid) begin
      bin_received.push_back(bin_bit.data);
      if (bin_rise_cycle.size() != 0) begin
        automatic longint latency_cycles = cycles - bin_rise_cycle.pop_front();
        `CHECK(latency_cycles == 3 || latency_cycles == 4, $sformatf(
               "radio bit after %0d edges", latency_cycles));
      end
    end
  end

  task automatic send_bin_bit(bit value, realtime half_period);
    bin_data = value;
    #(100ns + 11ns * $urandom_range(3));
    bin_strobe = 1;
    bin_sent.push_back(value);
    bin_rise_cycle.push_back(cycles);
    #(100ns + 5ns * $urandom_range(3));
    bin_data = 1'($urandom);
    #(half_period);
    bin_strobe = 0;
    #(half_period);
  endtask

  logic [31:0] value;
  int seed;
  int clears_before;

  initial begin
    seed = 1;
    void'($urandom(seed));
    latency[UNIT_ENV]  = 0;
    latency[UNIT_SEL]  = 1;
    latency[UNIT_MAP]  = 3;
    latency[UNIT_STIM] = 2;
    latency[UNIT_LINK] = 5;
    latency[UNIT_TREE] = 20;
    latency[UNIT_ACO]  = 0;

    // access in the first cycle after reset
    repeat (5) next_cycle();
    rst_n = 1;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = ADDR_ID;
    next_cycle();
    penable = 1;
    @(negedge clk);
    `CHECK(pready && !pslverr && prdata == 32'h5743_0100, "first-cycle read of ID");
    next_cycle();
    psel = 0;
    penable = 0;

    // reset values of every register
    randomize_status();
    for (int a = 0; a <= 'h44; a += 4) read32(16'(a), value);
    read32(ADDR_BUILD, value);
    `CHECK(value == (BUILD_SMALL ? BuildSmall : BuildLarge), "BUILD");
    read32(block_addr(BLOCK_CTL, 0), value);
    `CHECK(value == 32'h0638_0008, "CTL block reset value");
    for (int b = 0; b < BLOCK_COUNT; b++) begin
      for (int k = 0; k < int'(BlockSizes[b]); k++) read32(block_addr(b, k), value);
    end

    // acoustic blocks and their committed outputs after reset
    read32(block_addr(BLOCK_ACO, 0), value);
    `CHECK(value == AcoResetWord0, $sformatf("ACO word 0 reset value %h", value));
    read32(block_addr(BLOCK_ACO, 1), value);
    `CHECK(value == AcoResetWord1, $sformatf("ACO word 1 reset value %h", value));
    `CHECK(!aco_cfg.enable && aco_cfg.fade_shift == 6 && aco_cfg.attack_shift == 4 &&
           aco_cfg.release_shift == 10 && aco_cfg.delay == 0 && aco_cfg.ceiling == 15'd32767,
           "aco_cfg_o after reset");
    for (int section = 0; section < 2; section++) begin
      for (int k = 0; k < int'(ACO_SECTION_CFG_WORDS); k++) begin
        read32(block_addr(int'(BLOCK_ACO_SECTION1) + section, k), value);
        `CHECK(value == (k == 0 ? SectionResetB0 : 32'd0), $sformatf(
               "ACO_SECTION%0d word %0d reset value %h", section + 1, k, value));
      end
      `CHECK(aco_section[section].b0 == 18'sd65536 && aco_section[section].b1 == 0 &&
             aco_section[section].b2 == 0 && aco_section[section].a1 == 0 &&
             aco_section[section].a2 == 0, $sformatf("aco_section_o[%0d] after reset", section));
    end
    read32(ADDR_ACO_STATUS, value);
    `CHECK(value[17:0] == 0, "ACO_STATUS count and sticky bits after reset");

    // status sources
    repeat (20) begin
      randomize_status();
      read32(ADDR_STATUS, value);
      read32(ADDR_CTRL, value);
      read32(ADDR_SEQUENCE, value);
      read32(ADDR_FAULT, value);
      read32(ADDR_COMPLIANCE, value);
      read32(ADDR_TELEMETRY, value);
      read32(ADDR_BIL_PHASE, value);
      read32(ADDR_BIL_FREQ, value);
      read32(ADDR_BIL_PEER, value);
    end

    // bilateral status fields and their sign extension
    bil_levels.locked = 1;
    bil_levels.phase_error = -18'sd3;
    bil_levels.freq = 18'sh20000;
    bil_levels.peer = '{valid: 1, role: 1, hop: 6'd32, slot: 8'hA5, status: 4'b1001};
    read32(ADDR_STATUS, value);
    `CHECK(value[14] == 1, "STATUS.BIL_LOCKED");
    read32(ADDR_BIL_PHASE, value);
    `CHECK(value == 32'hFFFF_FFFD, "BIL_PHASE sign extension");
    read32(ADDR_BIL_FREQ, value);
    `CHECK(value == 32'hFFFE_0000, "BIL_FREQ sign extension");
    read32(ADDR_BIL_PEER, value);
    `CHECK(value == 32'h8901_20A5, "BIL_PEER layout");
    bil_levels.freq = 18'sh1FFFF;
    read32(ADDR_BIL_FREQ, value);
    `CHECK(value == 32'h0001_FFFF, "BIL_FREQ positive");
    randomize_status();

    // error responses
    expect_error(0, 16'h0048);
    expect_error(0, 16'h00FC);
    expect_error(1, 16'h0040);
    expect_error(1, ADDR_ACO_STATUS);
    expect_error(0, 16'h0100 + 16'(BLOCK_COUNT * 'h20));
    expect_error(0, 16'h0FFC);
    expect_error(1, block_addr(BLOCK_CTL, 1));
    expect_error(0, block_addr(BLOCK_FFT, 1));
    expect_error(0, block_addr(BLOCK_STIM, int'(STIM_CFG_WORDS)));
    expect_error(0, block_addr(BLOCK_LINK, 7));
    expect_error(0, block_addr(BLOCK_ACO, int'(ACO_CFG_WORDS)));
    expect_error(1, block_addr(BLOCK_ACO_SECTION2, int'(ACO_SECTION_CFG_WORDS)));
    if (HAS_ACOUSTIC) expect_error(0, 16'h6000 | 16'(ACO_GAIN_ENTRIES << 2));
    else expect_error(0, 16'h6000);
    expect_error(1, 16'h6004, 4'h7);
    expect_error(1, 16'h7004);
    expect_error(0, 16'hC000);
    expect_error(1, 16'hF0F0);
    for (int a = 0; a <= 'h44; a += 4) begin
      if (a inside {'h00, 'h04, 'h0C, 'h1C, 'h20, 'h24, 'h28, 'h2C, 'h30, 'h34, 'h38, 'h3C, 'h40, 'h44})
      begin
        expect_error(1, 16'(a));
        read32(16'(a), value);
      end
    end
    expect_error(1, 16'h1010, 4'h7);
    expect_error(1, 16'h8000, 4'h0);
    expect_error(1, 16'h5FFC, 4'hE);
    expect_error(0, 16'h1000 | 16'(TableLimit << 2));
    expect_error(1, 16'hB000 | 16'(TableLimit << 2));

    // shadow words with byte strobes
    repeat (400) begin
      automatic int b = $urandom_range(BLOCK_COUNT - 1);
      automatic int k = $urandom_range(BlockSizes[b] - 1);
      write32(block_addr(b, k), $urandom, 4'($urandom));
      read32(block_addr(b, $urandom_range(BlockSizes[b] - 1)), value);
    end
    write32(ADDR_IRQ_ENABLE, 32'h7FF, 4'h0);
    read32(ADDR_IRQ_ENABLE, value);
    write32(ADDR_IRQ_ENABLE, 32'h55, 4'h1);
    read32(ADDR_IRQ_ENABLE, value);
    `CHECK(value == 32'h55, "IRQ_ENABLE write");
    write32(ADDR_IRQ_ENABLE, 32'h0000_0500, 4'h2);
    read32(ADDR_IRQ_ENABLE, value);
    `CHECK(value == 32'h555, "IRQ_ENABLE second byte");
    write32(ADDR_CTRL, 32'h0000_1707, 4'h2);
    read32(ADDR_CTRL, value);
    `CHECK(value[12:8] == 5'h17 && value[0] == 0, "CTRL electrode alone");
    write32(ADDR_CTRL, 32'h0000_0904, 4'h3);
    write32(ADDR_CTRL, 32'h0000_0004, 4'h1);
    write32(ADDR_CLEAR, 32'h3F, 4'h1);
    write32(ADDR_CLEAR, 32'h2A, 4'hE);
    write32(ADDR_CLEAR, 32'h15, 4'hF);
    read32(ADDR_CLEAR, value);

    // tables, with owners of different latency
    for (int region = 1; region < 16; region++) begin
      automatic logic [15:0] base = 16'(region << 12);
      repeat (4) begin
        automatic logic [15:0] addr = base | 16'($urandom_range(12'h3FF) << 2);
        write32(addr, $urandom);
        read32(addr, value);
        read32(base | 16'($urandom_range(12'h3FF) << 2), value);
      end
    end
    write32(16'h8120, 32'hFEED_F00D);
    write32(16'h1014, 32'h0BAD_CAFE);
    `CHECK(table_memory[UNIT_ENV][12'h005] == 32'h0BAD_CAFE, "env word address");
    read32(16'h8120, value);
    `CHECK(value == 32'hFEED_F00D, "tree table read back");
    `CHECK(table_memory[UNIT_TREE][12'h048] == 32'hFEED_F00D, "tree word address");
    if (HAS_ACOUSTIC) begin
      write32(16'h607C, 32'h0000_2000);
      `CHECK(table_memory[UNIT_ACO][12'h01F] == 32'h0000_2000, "gain table word address");
      read32(16'h607C, value);
      `CHECK(value == 32'h0000_2000, "gain table read back");
    end

    // commit applied at the boundary, not before
    for (int w = 0; w < 4; w++) begin
      for (int b = 1; b < BLOCK_COUNT; b++) begin
        for (int k = 0; k < int'(BlockSizes[b]); k++) write32(block_addr(b, k), $urandom);
      end
      write32(block_addr(BLOCK_CTL, 0), {16'd0, 10'd0, 6'(4 + 2 * w)});
      write32(ADDR_CTRL, 32'h1);
      read32(ADDR_STATUS, value);
      `CHECK(value[8] == 1, "commit pending in STATUS");
      wait_cycle(next_boundary_cycle() + 1);
      read32(ADDR_CTRL, value);
      `CHECK(value[0] == 0, "commit pending after the boundary");
    end

    // acoustic fields reach aco_cfg_o and aco_section_o with the commit
    write32(block_addr(BLOCK_ACO, 0), {8'd200, 4'd5, 4'd2, 4'd0, 4'd3, 7'd0, 1'b1});
    write32(block_addr(BLOCK_ACO, 1), 32'd1000);
    write32(block_addr(BLOCK_ACO_SECTION1, 1), 32'h0003_FFFD);
    write32(block_addr(BLOCK_ACO_SECTION2, 0), 32'h0000_C000);
    write32(block_addr(BLOCK_ACO_SECTION2, 4), 32'h0002_ABCD);
    write32(ADDR_CTRL, 32'h1);
    wait_cycle(next_boundary_cycle() + 1);
    `CHECK(aco_cfg.enable && aco_cfg.fade_shift == 3 && aco_cfg.attack_shift == 2 &&
           aco_cfg.release_shift == 5 && aco_cfg.delay == 200 && aco_cfg.ceiling == 1000,
           "aco_cfg_o fields after the commit");
    `CHECK(aco_section[0].b1 == -18'sd3, "aco_section_o[0].b1 after the commit");
    `CHECK(aco_section[1].b0 == 18'sd49152 && aco_section[1].a2 == -18'sd87091,
           "aco_section_o[1] after the commit");

    // write whose final edge is the commit edge stays in the shadow
    begin
      logic [31:0] old_word, new_word;
      longint boundary_cycle;
      write32(ADDR_CTRL, 32'h1);
      read32(block_addr(BLOCK_FE, 1), old_word);
      new_word = ~old_word;
      boundary_cycle = next_boundary_cycle();
      wait_cycle(boundary_cycle - 3);
      write32(block_addr(BLOCK_FE, 1), new_word);
      `CHECK(fe_cfg[63:32] == old_word, "same-cycle write reached the committed word");
      `CHECK(commits_seen > 0, "no commits seen");
      write32(ADDR_CTRL, 32'h1);
      wait_cycle(next_boundary_cycle() + 1);
      `CHECK(fe_cfg[63:32] == new_word, "same-cycle write missing from the next commit");

      // commit request on the commit edge waits for the next boundary
      boundary_cycle = next_boundary_cycle();
      wait_cycle(boundary_cycle - 3);
      write32(ADDR_CTRL, 32'h1);
      read32(ADDR_CTRL, value);
      `CHECK(value[0] == 1, "commit request on the boundary edge lost");
      write32(block_addr(BLOCK_FE, 1), old_word);
      write32(ADDR_CTRL, 32'h1);
      boundary_cycle = next_boundary_cycle();
      wait_cycle(boundary_cycle - 3);
      write32(ADDR_CTRL, 32'h1);
      `CHECK(fe_cfg[63:32] == old_word, "pending commit not applied");
      read32(ADDR_CTRL, value);
      `CHECK(value[0] == 1, "second request not pending");
      wait_cycle(next_boundary_cycle() + 1);
    end

    // hop clamp
    for (int i = 0; i < 4; i++) begin
      logic [5:0] hop_values[4] = '{6'd2, 6'd63, 6'd0, 6'd5};
      write32(block_addr(BLOCK_CTL, 0), {16'd0, 10'h3FF, hop_values[i]});
      write32(ADDR_CTRL, 32'h1);
      wait_cycle(next_boundary_cycle() + 1);
      read32(block_addr(BLOCK_CTL, 0), value);
      `CHECK(value[5:0] == hop_values[i], "shadow hop keeps the written value");
      `CHECK(tick.hop == (hop_values[i] < 4 ? 4 : hop_values[i] > 32 ? 32 : hop_values[i]),
             "committed hop clamp");
    end
    `CHECK(frame_starts_seen == 0, "frames started while asleep after reset");

    // sleep and wake
    write32(block_addr(BLOCK_CTL, 0), {16'd6, 10'd0, 6'd4});
    write32(ADDR_CTRL, 32'h1);
    wait_cycle(next_boundary_cycle() + 1);
    wake_mode = WAKE_LOUD;
    wait_cycle(t + 3 * 4000);
    `CHECK(!tick.asleep && wakes_seen == 1, "no wake on a loud sample");
    wait_cycle(t + 12 * 4000);
    `CHECK(frame_starts_seen >= 2, "no frames while awake");
    wake_mode = WAKE_QUIET;
    wait_cycle(t + 5 * 4000);
    `CHECK(!tick.asleep, "asleep too early");
    wait_cycle(t + 2 * 4000);
    `CHECK(tick.asleep, "not asleep after SLEEP_SAMPLES quiet samples");
    wait_cycle(t + 10 * 4000);
    wake_mode = WAKE_LOUD;
    wait_cycle(t + 2 * 4000);
    `CHECK(!tick.asleep && wakes_seen == 2, "no second wake");
    write32(block_addr(BLOCK_CTL, 0), {16'd0, 10'd0, 6'd5});
    write32(ADDR_CTRL, 32'h1);
    wait_cycle(next_boundary_cycle() + 1);
    wake_mode = WAKE_QUIET;
    wait_cycle(t + 8 * 4000);
    `CHECK(!tick.asleep, "asleep with sleep disabled");
    write32(block_addr(BLOCK_CTL, 0), {16'd3, 10'd0, 6'd4});
    write32(ADDR_CTRL, 32'h1);
    wake_mode = WAKE_RANDOM;
    wait_cycle(t + 24 * 4000);

    // clear and event in the same cycle
    write32(ADDR_IRQ_ENABLE, 32'(IrqAll));
    for (int bit_index = 0; bit_index < int'(IRQ_COUNT); bit_index++) begin
      if (!HAS_ACOUSTIC && bit_index == int'(IRQ_ACO_OVERLOAD)) continue;
      write32(ADDR_IRQ_STATUS, 32'(IrqAll));
      next_cycle();
      directed_events[bit_index] = 1;
      next_cycle();
      directed_events = '0;
      read32(ADDR_IRQ_STATUS, value);
      `CHECK(value == 32'(1 << bit_index) && irq, "event did not set its bit");

      // event on the final edge of the clear
      next_cycle();
      psel = 1;
      penable = 0;
      pwrite = 1;
      paddr = ADDR_IRQ_STATUS;
      pwdata = 32'(IrqAll);
      pstrb = 4'hF;
      next_cycle();
      penable = 1;
      directed_events[bit_index] = 1;
      @(negedge clk);
      `CHECK(pready, "IRQ_STATUS write waited");
      next_cycle();
      psel = 0;
      penable = 0;
      directed_events = '0;
      read32(ADDR_IRQ_STATUS, value);
      `CHECK(value == 32'(1 << bit_index), "clear beat a same-cycle event");
      write32(ADDR_IRQ_STATUS, 32'(1 << bit_index));
      read32(ADDR_IRQ_STATUS, value);
      `CHECK(value == 0 && !irq, "W1C did not clear");
    end

    // a clear with the strobe of the other byte has no effect
    directed_events[IRQ_BIL_UNLOCK] = 1;
    directed_events[IRQ_DROP] = 1;
    next_cycle();
    directed_events = '0;
    write32(ADDR_IRQ_STATUS, 32'(IrqAll), 4'h1);
    read32(ADDR_IRQ_STATUS, value);
    `CHECK(value == 32'(1 << IRQ_BIL_UNLOCK), "IRQ_STATUS clear of byte 0 reached byte 1");
    write32(ADDR_IRQ_STATUS, 32'(IrqAll), 4'h2);
    read32(ADDR_IRQ_STATUS, value);
    `CHECK(value == 0, "IRQ_STATUS clear of byte 1");
    random_events = 1;
    repeat (100) begin
      write32(ADDR_IRQ_ENABLE, $urandom, 4'($urandom));
      write32(ADDR_IRQ_STATUS, $urandom, 4'($urandom));
      read32(ADDR_IRQ_STATUS, value);
      read32(ADDR_TELEMETRY, value);
      read32(ADDR_DROP_COUNT, value);
      read32(ADDR_FRAME_COUNT, value);
    end
    random_events = 0;

    // random traffic over the whole map while the path sleeps and wakes, with corrections
    random_events = 1;
    random_steer = 1;
    wake_mode = WAKE_RANDOM;
    repeat (300) begin
      automatic logic [15:0] addr;
      automatic int choice = $urandom_range(9);
      if (choice < 4) addr = 16'($urandom_range(16'h48));
      else if (choice < 7) addr = 16'h100 + 16'($urandom_range(BLOCK_COUNT * 'h20));
      else addr = 16'($urandom);
      if (addr == ADDR_CTRL && $urandom_range(1) == 0) addr = block_addr(BLOCK_CTL, 0);
      if ($urandom_range(7) == 0) begin
        write32(block_addr(BLOCK_CTL, 0), {16'($urandom_range(12)), 10'd0, 6'($urandom_range(40))},
                4'($urandom));
        write32(ADDR_CTRL, 32'h1);
      end else if ($urandom_range(1) == 0) begin
        write32(addr, $urandom, 4'($urandom));
      end else begin
        read32(addr, value);
      end
      repeat ($urandom_range(2000)) next_cycle();
    end
    random_events = 0;
    random_steer = 0;
    repeat (2) next_cycle();
    while (coarse_m != 0 || fine_wait_m) next_cycle();
    wake_mode = WAKE_LOUD;

    // drop counter saturates
    directed_events[IRQ_DROP] = 1;
    repeat (65600) next_cycle();
    directed_events[IRQ_DROP] = 0;
    read32(ADDR_DROP_COUNT, value);
    `CHECK(value == 32'hFFFF, $sformatf("DROP_COUNT %h does not saturate", value));

    // discarded bursts, counted and saturating
    read32(ADDR_BIL_DISCARD, value);
    `CHECK(value == 0, "BIL_DISCARD before any discard");
    repeat (5) begin
      discard_event = 1;
      next_cycle();
      discard_event = 0;
      next_cycle();
    end
    read32(ADDR_BIL_DISCARD, value);
    `CHECK(value == 5, $sformatf("BIL_DISCARD %0d after 5 discards", value));
    discard_event = 1;
    repeat (65600) next_cycle();
    discard_event = 0;
    read32(ADDR_BIL_DISCARD, value);
    `CHECK(value == 32'hFFFF, $sformatf("BIL_DISCARD %h does not saturate", value));

    // acoustic status, which stays zero without the unit
    write32(ADDR_IRQ_STATUS, 32'(IrqAll));
    write32(ADDR_CLEAR, 32'(1 << ClearAcousticBit));
    read32(ADDR_ACO_STATUS, value);
    `CHECK(value[17:0] == 0, "ACO_STATUS count and sticky bits after a clear");
    if (!HAS_ACOUSTIC) begin
      repeat (20) begin
        write32(ADDR_CLEAR, $urandom, 4'($urandom));
        read32(ADDR_ACO_STATUS, value);
        `CHECK(value == 0, $sformatf("ACO_STATUS %h in the small build", value));
      end
    end else begin
      // count, sticky bits and levels
      aco_levels = '0;
      repeat (5) begin
        pulse_aco(1, 0, 0);
        next_cycle();
      end
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'd5, $sformatf("ACO_STATUS %h after 5 clip events", value));
      pulse_aco(0, 1, 0);
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h0001_0005, $sformatf("ACO_STATUS %h after an overflow event", value));
      read32(ADDR_IRQ_STATUS, value);
      `CHECK(value == 0, "an overflow event raised an interrupt");
      pulse_aco(0, 0, 1);
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h0003_0005, $sformatf("ACO_STATUS %h after an overload event", value));
      read32(ADDR_IRQ_STATUS, value);
      `CHECK(value == 32'(1 << IRQ_ACO_OVERLOAD), "overload event did not set IRQ bit 11");
      aco_levels.output_on = 1;
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h0007_0005, "ACO_STATUS.OUTPUT_ON");
      aco_levels.output_on = 0;
      aco_levels.settled = 1;
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h000B_0005, "ACO_STATUS.SETTLED");

      // other clears, and the acoustic clear with byte 0 not strobed, leave the state
      write32(ADDR_IRQ_STATUS, 32'(IrqAll));
      write32(ADDR_CLEAR, 32'h0000_003F);
      write32(ADDR_CLEAR, 32'(1 << ClearAcousticBit), 4'hE);
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h000B_0005, $sformatf("ACO_STATUS %h after other clears", value));
      pulse_aco(0, 0, 1);
      write32(ADDR_CLEAR, 32'(1 << ClearAcousticBit));
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h0008_0000, $sformatf("ACO_STATUS %h after the acoustic clear", value));
      read32(ADDR_IRQ_STATUS, value);
      `CHECK(value == 32'(1 << IRQ_ACO_OVERLOAD), "the acoustic clear reached IRQ_STATUS");
      write32(ADDR_IRQ_STATUS, 32'(IrqAll));
      aco_levels = '0;

      // events in the cycle of the clear count after it, singly and together
      for (int which = 0; which < 4; which++) begin
        automatic bit clip = which == 0 || which == 3;
        automatic bit overflow = which == 1 || which == 3;
        automatic bit overload = which == 2 || which == 3;
        repeat (3) pulse_aco(1, 1, 1);
        clear_with_events(clip, overflow, overload);
        read32(ADDR_ACO_STATUS, value);
        `CHECK(value == {14'd0, overload, overflow, 15'd0, clip}, $sformatf(
               "ACO_STATUS %h after a clear with clip %0d, overflow %0d, overload %0d",
               value, clip, overflow, overload));
      end
      write32(ADDR_IRQ_STATUS, 32'(IrqAll));

      // the clip count saturates and restarts at one with a clear in an event cycle
      write32(ADDR_CLEAR, 32'(1 << ClearAcousticBit));
      clip_directed = 1;
      repeat (65534) next_cycle();
      clip_directed = 0;
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'hFFFE, $sformatf("ACO_STATUS %h after 65534 clip events", value));
      repeat (3) pulse_aco(1, 0, 0);
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'hFFFF, $sformatf("ACO_STATUS %h does not saturate", value));
      clear_with_events(1, 0, 0);
      read32(ADDR_ACO_STATUS, value);
      `CHECK(value == 32'h1, $sformatf("ACO_STATUS %h after a clear of the saturated count", value));

      // random events against random clears and reads
      clears_before = clears_with_event;
      random_aco = 1;
      repeat (600) begin
        aco_levels.output_on = 1'($urandom);
        aco_levels.settled = 1'($urandom);
        case ($urandom_range(3))
          0: write32(ADDR_CLEAR, 32'($urandom_range(3) != 0) << ClearAcousticBit |
                     32'($urandom_range(63)), 4'($urandom));
          1: write32(ADDR_IRQ_STATUS, $urandom);
          default: read32(ADDR_ACO_STATUS, value);
        endcase
        read32($urandom_range(1) ? ADDR_ACO_STATUS : ADDR_IRQ_STATUS, value);
        repeat ($urandom_range(40)) next_cycle();
      end
      random_aco = 0;
      `CHECK(clears_with_event - clears_before > 10, $sformatf(
             "only %0d random acoustic clears met an event", clears_with_event - clears_before));
      $display("acoustic: %0d random clears met an event", clears_with_event - clears_before);
      aco_levels = '0;
    end

    // commands
    repeat (50) begin
      write32(ADDR_CTRL, $urandom & 32'h0000_1F06, 4'($urandom));
      write32(ADDR_CLEAR, $urandom, 4'($urandom));
    end

    // corrections at hop 4, with sleep off so that no wake sample is needed
    write32(block_addr(BLOCK_CTL, 0), {16'd0, 10'd0, 6'd4});
    write32(ADDR_CTRL, 32'h1);
    wait_cycle(next_boundary_cycle() + 1);
    wait_cycle(next_boundary_cycle() + 1);

    // fine: lengthening and shortening by one cycle, requests at c = 2000 and 2001 and while waiting
    fine_case(100, 1, 4001, 4000, "lengthening");
    fine_case(100, 0, 3999, 4000, "shortening");
    fine_case(2000, 0, 3999, 4000, "shortening requested at c = 2000");
    fine_case(2000, 1, 4001, 4000, "lengthening requested at c = 2000");
    fine_case(2001, 0, 4000, 3999, "shortening requested at c = 2001");
    fine_case(2001, 1, 4000, 4001, "lengthening requested at c = 2001");
    fine_case(3999, 1, 4000, 4001, "lengthening requested at c = 3999");
    begin
      automatic int first_period = period_m + 1;
      automatic int lengths_before;
      wait_position(first_period, 300);
      pulse_steer(fine_request(1));
      wait_position(first_period, 600);
      pulse_steer(fine_request(0));
      wait_position(first_period, 2001);
      pulse_steer(fine_request(1));
      `CHECK(c_m == 2001, "lengthening did not repeat c = 2001");
      pulse_steer(fine_request(0));
      lengths_before = period_lengths.size();
      wait_position(first_period + 2, 1);
      `CHECK(period_lengths[lengths_before] == 4001 && period_lengths[lengths_before+1] == 3999,
             $sformatf("request while waiting: sample periods of %0d and %0d cycles",
                       period_lengths[lengths_before], period_lengths[lengths_before+1]));
    end
    `CHECK(periods_long >= 5 && periods_short >= 5, "sample periods of 4,001 and 3,999 cycles");

    // coarse: the interval of a request before its boundary, the next one from c = 511 on
    coarse_case(-2, 1000, 3, 125 * (4 + 3), 125 * 4, "step before the boundary period");
    coarse_case(0, 510, 2, 125 * (4 + 2), 125 * 4, "step in the cycle before c = 511");
    coarse_case(0, 511, 2, 125 * 4, 125 * (4 + 2), "step at c = 511");
    coarse_case(0, 1500, 1, 125 * 4, 125 * (4 + 1), "step between boundary and slot");
    coarse_case(0, 2912, 3, 125 * (4 + 3), 125 * 4, "step in the slot cycle");
    coarse_case(0, 3999, 3, 125 * (4 + 3), 125 * 4, "step at the end of the boundary period");
    begin
      automatic int boundary_at = future_boundary(-1, 100);
      automatic int intervals_before;
      wait_position(boundary_at - 1, 100);
      pulse_steer(coarse_request(2));
      wait_position(boundary_at + 1, 100);
      pulse_steer(coarse_request(5));
      intervals_before = slot_intervals.size();
      while (slot_intervals.size() < intervals_before + 2) next_cycle();
      `CHECK(slot_intervals[intervals_before] == 125 * (4 + 2) &&
             slot_intervals[intervals_before+1] == 125 * 4,
             "a step while one is in progress was taken");
    end
    `CHECK(coarse_carried >= 6, "coarse steps carried by their slots");

    // a hop change and both corrections at once
    write32(block_addr(BLOCK_CTL, 0), {16'd0, 10'd0, 6'd9});
    write32(ADDR_CTRL, 32'h1);
    begin
      automatic int boundary_at = next_boundary;
      automatic int intervals_before;
      wait_position(boundary_at, 400);
      pulse_steer(fine_request(0));
      wait_position(boundary_at, 1800);
      steer = coarse_request(7);
      steer.fine = 1;
      steer.lengthen = 1;
      next_cycle();
      steer = '0;
      intervals_before = slot_intervals.size();
      while (slot_intervals.size() < intervals_before + 2) next_cycle();
      `CHECK(slot_intervals[intervals_before] == 125 * 4 && slot_intervals[intervals_before+1] ==
             125 * (9 + 7), "coarse step across a hop change");
    end

    // random corrections
    repeat (40) begin
      repeat ($urandom_range(20000)) next_cycle();
      if ($urandom_range(1) == 0) pulse_steer(fine_request(1'($urandom)));
      else pulse_steer(coarse_request($urandom_range(1, 62)));
    end
    while (coarse_m != 0) next_cycle();
    $display("corrections: %0d fine, %0d coarse carried, %0d long and %0d short periods",
             fine_applied, coarse_carried, periods_long, periods_short);

    // back telemetry
    wait_cycle(t + 10);
    bt_received.delete();
    bt_sent.delete();
    bt_rise_cycle.delete();
    bin_received.delete();
    bin_sent.delete();
    bin_rise_cycle.delete();
    fork
      repeat (64) send_bt_bit(1'($urandom), 100ns + 1ns * $urandom_range(80));
      repeat (80) send_bin_bit(1'($urandom), 100ns + 1ns * $urandom_range(60));
    join
    #200ns;
    `CHECK(bin_received.size() == bin_sent.size(), $sformatf(
           "%0d radio bits, sent %0d", bin_received.size(), bin_sent.size()));
    foreach (bin_sent[i]) begin
      if (i < bin_received.size()) `CHECK(bin_received[i] == bin_sent[i], "radio bit value");
    end
    `CHECK(bt_received.size() == bt_sent.size(), $sformatf(
           "%0d back-telemetry bits, sent %0d", bt_received.size(), bt_sent.size()));
    foreach (bt_sent[i]) begin
      if (i < bt_received.size()) `CHECK(bt_received[i] == bt_sent[i], "back-telemetry bit value");
    end

    // strobe high at reset release gives no bit
    next_cycle();
    bt_strobe = 1;
    bin_strobe = 1;
    rst_n = 0;
    repeat (3) next_cycle();
    bt_received.delete();
    bin_received.delete();
    rst_n = 1;
    repeat (20) next_cycle();
    bt_strobe = 0;
    bin_strobe = 0;
    repeat (20) next_cycle();
    `CHECK(bt_received.size() == 0, "bit from a strobe high at reset release");
    `CHECK(bin_received.size() == 0, "radio bit from a strobe high at reset release");

    // reset while a slow table read waits, access phase held through reset
    next_cycle();
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 16'h8010;
    next_cycle();
    penable = 1;
    repeat (5) next_cycle();
    `CHECK(!pready && cfg_req[UNIT_TREE].valid, "slow table read not waiting");
    rst_n = 0;
    #2;
    `CHECK(!pready && !cfg_req[UNIT_TREE].valid, "request or ready survives reset");
    repeat (3) next_cycle();
    rst_n = 1;
    begin
      automatic int access = 0;
      do begin
        @(negedge clk);
        access ++;
      end while (!pready && access < 100);
      `CHECK(access == latency[UNIT_TREE] + 4, $sformatf(
             "held access after reset: %0d cycles", access));
      `CHECK(prdata == table_default(UNIT_TREE, 12'h004) && !pslverr, "held access data");
    end
    next_cycle();
    psel = 0;
    penable = 0;

    // reset in the access cycle of a write, then a write in the first cycle after reset
    next_cycle();
    psel   = 1;
    pwrite = 1;
    paddr  = block_addr(BLOCK_STIM, 2);
    pwdata = 32'h1234_5678;
    pstrb  = 4'hF;
    next_cycle();
    penable = 1;
    rst_n = 0;
    psel = 0;
    penable = 0;
    repeat (2) next_cycle();
    rst_n = 1;
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = block_addr(BLOCK_STIM, 3);
    pwdata = 32'hCAFE_F00D;
    next_cycle();
    penable = 1;
    @(negedge clk);
    `CHECK(pready && !pslverr, "first-cycle write waited or failed");
    next_cycle();
    psel = 0;
    penable = 0;
    read32(block_addr(BLOCK_STIM, 2), value);
    `CHECK(value == ResetWords[32*(block_offset(BLOCK_STIM)+2)+:32], "abandoned write took effect");
    read32(block_addr(BLOCK_STIM, 3), value);
    `CHECK(value == 32'hCAFE_F00D, "first-cycle write lost");
    write32(ADDR_CTRL, 32'h1);
    wait_cycle(next_boundary_cycle() + 1);
    `CHECK(commits_seen > 0, "no commit after reset");

    repeat (10) next_cycle();
    $display("frames %0d commits %0d wakes %0d cycles %0d", frame_starts_seen, commits_seen,
             wakes_seen, cycles);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
